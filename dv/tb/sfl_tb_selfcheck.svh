// Self-checks of the reference model and the L2 model

class sfl_tb_selfcheck;
  sfl_tb_ports ports;
  int unsigned failures;

  function new(sfl_tb_ports port_list);
    ports = port_list;
  endfunction

  // Check that a step raised exactly the expected number of model errors
  function void expect_errors(int unsigned prior, int unsigned wanted, string label);
    int unsigned raised = sfl_tb_log::errors - prior;
    if (raised != wanted) begin
      $display("selfcheck: %s raised %0d errors, expected %0d", label, raised, wanted);
      failures++;
    end else begin
      $display("selfcheck: %s: %0d errors as expected", label, wanted);
    end
  endfunction

  function void expect_bit(bit value, bit wanted, string label);
    if (value != wanted) begin
      $display("selfcheck: %s gave %0d, expected %0d", label, value, wanted);
      failures++;
    end else begin
      $display("selfcheck: %s: %0d as expected", label, wanted);
    end
  endfunction

  task refmodel_check();
    sfl_tb_memory image = new();
    sfl_tb_refmodel model = new(2, image);
    logic [63:0] value;
    logic [7:0] own;
    string why;
    int unsigned prior;
    logic [47:0] a = 48'h8000_1000;
    logic [511:0] line_data;
    int unsigned compared;
    int unsigned mismatches;

    // Program order within one hart
    model.store_dispatch(0, 1, 10, a, 8, 64'h1111_2222_3333_4444);
    model.load_expect(0, a + 2, 4, value, own);
    expect_bit(value[31:0] == 32'h2222_3333 && own == 8'h0f, 1, "load inside an older store");
    model.store_dispatch(0, 2, 11, a + 4, 2, 64'h0000_0000_0000_abcd);
    model.load_expect(0, a, 8, value, own);
    expect_bit(value == 64'h1111_abcd_3333_4444, 1, "youngest store wins per byte");
    model.kill(0, 11);
    model.load_expect(0, a, 8, value, own);
    expect_bit(value == 64'h1111_2222_3333_4444, 1, "killed store is gone");
    model.load_expect(0, a + 8, 8, value, own);
    expect_bit(value == image.read_bytes(a + 8, 8) && own == 0, 1, "untouched bytes read memory");
    expect_bit(model.check_load(0, a, 8, 64'h5, 8'hff, 64'h6, why), 0, "wrong load value is caught");

    // Data that reaches the L2
    line_data = image.read_line(a[47:6]);
    line_data[63:0] = 64'h1111_2222_3333_4444;
    prior = sfl_tb_log::errors;
    model.observe_l2_data(0, a[47:6], line_data, "selfcheck");
    expect_errors(prior, 8, "uncommitted store data seen by the L2");
    model.store_commit(0, 1);
    prior = sfl_tb_log::errors;
    model.observe_l2_data(0, a[47:6], line_data, "selfcheck");
    expect_errors(prior, 0, "committed store data seen by the L2");
    model.store_dispatch(0, 3, 12, a, 8, 64'h5555_6666_7777_8888);
    model.store_commit(0, 3);
    line_data[63:0] = 64'h5555_6666_7777_8888;
    model.observe_l2_data(0, a[47:6], line_data, "selfcheck");
    line_data[63:0] = 64'h1111_2222_3333_4444;
    prior = sfl_tb_log::errors;
    model.observe_l2_data(0, a[47:6], line_data, "selfcheck");
    expect_errors(prior, 8, "older version after a newer one");
    prior = sfl_tb_log::errors;
    model.store_commit(0, 9);
    expect_errors(prior, 1, "commit out of order");
    line_data[63:0] = 64'h5555_6666_7777_8888;
    image.write_line(a[47:6], line_data);
    model.final_compare(0, image, compared, mismatches);
    expect_bit(mismatches == 0 && compared == 8, 1, "final compare of the last committed store");

    // Multi-hart values, coherence order and AMO atomicity
    begin
      sfl_tb_memory shared_image = new();
      sfl_tb_refmodel shared = new(2, shared_image);
      logic [47:0] w = 48'h8000_2000;
      shared.shared_words = 1;
      sfl_tb_log::cycle = 100;
      shared.store_dispatch(0, 1, 1, w, 8, 64'h0100_0000_0000_0001);
      shared.store_dispatch(0, 2, 2, w, 8, 64'h0100_0000_0000_0002);
      shared.load_expect(1, w, 8, value, own);
      expect_bit(shared.check_load(1, w, 8, value, own, 64'h0100_0000_0000_0001, why), 0,
                 "uncommitted store of another hart is caught");
      shared.store_commit(0, 1);
      sfl_tb_log::cycle = 101;
      shared.store_commit(0, 2);
      expect_bit(shared.check_load(1, w, 8, value, own, 64'h0100_0000_0000_0001, why), 1,
                 "committed store of another hart is allowed");
      shared.load_retire(1, w, 64'h0100_0000_0000_0002);
      shared.load_retire(1, w, 64'h0100_0000_0000_0001);
      prior = sfl_tb_log::errors;
      shared.coherence_check();
      expect_errors(prior, 1, "reads against the coherence order");
      shared.harts[1].trace.delete();
      shared.load_retire(1, w, 64'h0100_0000_0000_0001);
      shared.load_retire(1, w, 64'h0100_0000_0000_0002);
      prior = sfl_tb_log::errors;
      shared.coherence_check();
      expect_errors(prior, 0, "reads in coherence order");
      shared.amo_record(0, 2);
      prior = sfl_tb_log::errors;
      shared.coherence_check();
      expect_errors(prior, 1, "store inside an AMO pair");
    end
    sfl_tb_log::errors = 0;
    sfl_tb_log::first_error = "";
    if (failures != 0) $display("TEST FAILED: refmodel self-check, %0d failures", failures);
    else $display("TEST PASSED");
    $finish;
  endtask

  // Serve four behavioral L1s from the L2 model and check data and single writer
  task l2_check();
    sfl_tb_memory memory = new();
    sfl_tb_l2 l2;
    sfl_tb_l1_agent agents[4];
    logic [41:0] lines[$];
    int unsigned cycles = 30000;
    for (int i = 0; i < 6; i++) lines.push_back(42'h300_0000 + 42'(i * 128));
    l2 = new(ports, 1, memory, null);
    l2.knobs.latency = 5;
    l2.knobs.ack_latency = 7;
    l2.knobs.snoop_pct = 3;

    // The agents refuse snoops and hold off responses at random to exercise the queues, which no LSU does
    l2.knobs.accept_check = 0;
    l2.knobs.hold_check = 0;
    l2.line_pool = lines;
    foreach (agents[a]) agents[a] = new(a, ports.loops[a], lines);
    foreach (ports.loops[a]) ports.loops[a].rst_n = 1'b0;
    repeat (2) @(negedge ports.loops[0].clk);
    foreach (ports.loops[a]) ports.loops[a].rst_n = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(negedge ports.loops[0].clk);
      sfl_tb_log::cycle++;
      l2.drive();
      foreach (agents[a]) agents[a].drive();
      #4;
      foreach (agents[a]) agents[a].sample(memory);
      l2.sample();
      foreach (lines[i]) begin
        int owners = 0;
        int holders = 0;
        foreach (agents[a]) begin
          if (agents[a].state[lines[i]] inside {MESI_E, MESI_M}) owners++;
          if (agents[a].state[lines[i]] != MESI_I) holders++;
        end
        if (owners > 1 || (owners == 1 && holders > 1))
          sfl_tb_log::error($sformatf("l2 check: line %h has %0d owners and %0d holders", lines[i], owners, holders));
      end
      if (c % 10000 == 0) sfl_tb_log::info($sformatf("l2 check: %0d cycles, %0d errors", c, sfl_tb_log::errors));
    end
    foreach (agents[a]) begin
      $display("selfcheck: agent %0d ReadShared %0d ReadUnique %0d Upgrade %0d WriteBack %0d Evict %0d snoops %0d", a,
               agents[a].issued[L2_READ_SHARED], agents[a].issued[L2_READ_UNIQUE], agents[a].issued[L2_UPGRADE],
               agents[a].issued[L2_WRITEBACK], agents[a].issued[L2_EVICT], agents[a].snoops_answered);
      $display("selfcheck: agent %0d held off a waiting response beat in %0d cycles", a, agents[a].rsp_held_cycles);
      foreach (agents[a].issued[op]) if (agents[a].issued[op] == 0) failures++;
      if (agents[a].rsp_held_cycles == 0) failures++;
      if (agents[a].issued.size() != 5 || agents[a].snoops_answered == 0) begin
        $display("selfcheck: agent %0d did not use every request type and snoops", a);
        failures++;
      end
    end
    $display("selfcheck: injected snoops %0d, largest snoop response %0d cycles", l2.snoops_injected,
             l2.max_snoop_response);
    if (sfl_tb_log::errors != 0 || failures != 0)
      $display("TEST FAILED: L2 self-check, %0d errors, first at %s", sfl_tb_log::errors, sfl_tb_log::first_error);
    else $display("TEST PASSED");
    $finish;
  endtask
endclass
