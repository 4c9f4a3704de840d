// Directed tests for mutant rows

class sfl_tb_mutant_tests extends sfl_tb_cfg_tests;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_mutant();
    case (name)
      "mshr_flush_victim_room": flush_victim_room();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // Misses that need a dirty victim while four dirty ways are flushed. Slow
  // WriteBack acknowledges keep the release entries nearly full, so the
  // victim engine meets the flush lines still pending on the same entries.
  task flush_victim_room();
    logic [41:0] base = 42'h2e0_0000;
    logic [41:0] leaving_lines[$];
    logic [41:0] staying_lines[$];
    logic [41:0] fresh_lines[$];
    sfl_tb_list_stimulus list = new();
    bit dirty[int];
    longint unsigned t;
    longint unsigned misses_start;
    int flush_delay = 24;
    void'($value$plusargs("FLUSH_DELAY=%d", flush_delay));
    new_env();
    env.l2.knobs.latency = 30;
    env.l2.knobs.ack_latency = 30;
    env.l2.knobs.req_stall_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    for (int k = 0; k < 4; k++) region(base + 42'(k * 128), 128, 1, leaving_lines);
    for (int k = 4; k < 8; k++) region(base + 42'(k * 128), 128, 1, staying_lines);
    for (int k = 8; k < 10; k++) region(base + 42'(k * 128), 56, 1, fresh_lines);
    start();
    cfg_init();
    if (cfg[0].build_ways != 8) begin
      sfl_tb_log::error($sformatf("the test needs 8 ways, the build has %0d", cfg[0].build_ways));
      finish_run();
      return;
    end

    // Dirty ways 0 to 3 with the leaving lines, then ways 4 to 7 with the others
    sfl_tb_log::info("victim room: dirtying every line of the cache");
    apply_ways(0, 8'h0f);
    warm_lines(0, leaving_lines, 1);
    foreach (leaving_lines[i]) dirty[i] = 1;
    apply_ways(0, cfg[0].ways_mask());
    warm_lines(0, staying_lines, 1);

    // Miss on fresh lines, then disable ways 0 to 3 while the misses evict
    env.l2.knobs.ack_latency = 150;
    misses_start = sfl_tb_log::cycle;
    foreach (fresh_lines[i]) begin
      logic [63:0] va = {16'h0, fresh_lines[i], 3'(i), 3'b000};
      if (i % 2 == 0) void'(list.load(va, SIZE_D, 0));
      else void'(list.store(va, SIZE_D, 0, 0));
    end
    start_list(0, list);

    // Allow a long stop, because dispatch stays stopped for the whole flush
    // of 512 dirty lines, about 5,000 cycles at 150 cycles per acknowledge
    env.watchdog_cycles = 10000;
    // Start the flush 24 cycles after the first fresh read. With each way
    // spread over eight data macros, a sweep of this delay over the even
    // values from 0 to 100 met the victim engine asking for release room
    // with flush lines pending only at 4, 24, 46, 54, 68 and 88 cycles.
    while (read_count(0, fresh_lines[0]) == 0 && hart_busy(0)) tick();
    ticks(flush_delay);
    sfl_tb_log::info($sformatf("victim room: disabling ways 0 to 3 in cycle %0d with misses in flight",
                               sfl_tb_log::cycle));
    write_cfg(0, with_ways(0, 8'hf0));
    start_apply(0);
    tick();
    t = cfg[0].apply_cycle;
    wait_apply(0, 60000);
    sfl_tb_log::info($sformatf("victim room: flush acknowledged after %0d cycles", cfg[0].ack_cycle - t));
    run_idle();
    quiet();

    // Count from the first miss, because a leaving line may go as a victim before the apply
    check_flushed(0, leaving_lines, dirty, misses_start, "victim room");
    env.l2.knobs.ack_latency = 30;
    apply_ways(0, cfg[0].ways_mask());
    finish_run();
  endtask

endclass
