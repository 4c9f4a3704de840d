// Directed tests from the protocol model counterexamples

class sfl_tb_protocol_tests;
  sfl_tb_tests tests;
  sfl_tb_env env;
  string label;

  function new(sfl_tb_tests owner);
    tests = owner;
  endfunction

  // Start with one way enabled, so that every miss in a set evicts the line there
  task start_one_way();
    bit ok;
    tests.new_env();
    env = tests.env;
    tests.start();
    env.configure(0, REG_WAY_ENABLE, CFG_DATA_W'(1), ok);
    if (!ok) sfl_tb_log::error($sformatf("%s: one way could not be enabled", label));
  endtask

  static function logic [63:0] addr_of(logic [41:0] line, int word = 0);
    return {16'h0, line, 3'(word), 3'b000};
  endfunction

  // Run a list, presenting a snoop to a line in a given cycle
  task run_with_snoop(sfl_tb_list_stimulus list, logic [41:0] line, l2_snp_op_e op, longint unsigned at);
    bit sent = 0;
    env.cores[0].stimulus = list;
    env.cores[0].stimulus_done = 0;
    while (!env.cores[0].idle() || !sent) begin
      if (!sent && sfl_tb_log::cycle >= at) sent = env.l2.inject(0, line, op, label);
      env.step();
      if (sfl_tb_log::cycle > at + 20000) begin
        sfl_tb_log::error($sformatf("%s: the round did not finish", label));
        break;
      end
    end
    env.wait_quiet(60, 20000);
  endtask

  function sfl_tb_list_stimulus loads(logic [41:0] line, int count, longint unsigned at);
    sfl_tb_list_stimulus list = new();
    for (int k = 0; k < count; k++) begin
      sfl_tb_op op = list.load(addr_of(line, k), SIZE_D, 0);
      op.issue_at = at;
    end
    return list;
  endfunction

  // MSG-1: SnpToShared to an E line meets its eviction; the L2 must see the answer before the Evict
  task evict_after_snoop_response();
    label = "msg1";
    start_one_way();
    for (int offset = -4; offset <= 12; offset++) begin
      logic [41:0] x = 42'h270_0000 + 42'(128 * 2 * (offset + 4));
      logic [41:0] y = x + 42'd128;
      longint unsigned at;
      tests.run_stimulus(0, loads(x, 1, 0));
      env.wait_quiet(40, 20000);
      at = sfl_tb_log::cycle + 20;
      run_with_snoop(loads(y, 1, at), x, SNP_TO_SHARED, at + longint'(offset + 4));
      tests.run_stimulus(0, loads(x, 2, 0));
    end
    tests.finish_run();
  endtask

  // PROBE-1: a miss to a line whose Evict is unacknowledged is held until the acknowledge
  task miss_held_behind_writeback();
    label = "probe1";
    start_one_way();
    env.l2.knobs.ack_latency = 90;
    for (int round = 0; round < 12; round++) begin
      logic [41:0] x = 42'h271_0000 + 42'(128 * 2 * round);
      logic [41:0] y = x + 42'd128;
      sfl_tb_list_stimulus list = new();
      sfl_tb_op op;
      tests.run_stimulus(0, loads(x, 1, 0));
      env.wait_quiet(40, 20000);
      if (round % 2 == 0) begin
        while (!env.l2.inject(0, x, SNP_TO_SHARED, "make shared")) env.step();
        env.wait_quiet(40, 20000);
      end
      op = list.load(addr_of(y), SIZE_D, 0);
      op = list.load(addr_of(x, 1), SIZE_D, 0);
      op.issue_at = sfl_tb_log::cycle + 40 + longint'(round * 3);
      tests.run_stimulus(0, list);
    end
    tests.finish_run();
  endtask

  // PIPE-1: a store drains to X while a store miss to Y in the same set takes X as victim
  task victim_vs_drain_select();
    label = "pipe1";
    start_one_way();
    for (int gap = 0; gap < 12; gap++) begin
      logic [41:0] x = 42'h272_0000 + 42'(128 * 2 * gap);
      logic [41:0] y = x + 42'd128;
      sfl_tb_list_stimulus list = new();
      sfl_tb_op op;
      tests.run_stimulus(0, loads(x, 1, 0));
      env.wait_quiet(40, 20000);
      op = list.store(addr_of(x, gap % 8), SIZE_D, 0, 0);
      for (int k = 0; k < gap % 4; k++) void'(list.add(MOP_FENCE, '0, SIZE_D));
      op = list.store(addr_of(y, gap % 8), SIZE_D, 0, 0);
      op = list.load(addr_of(x, gap % 8), SIZE_D, 30);
      env.cores[0].knobs.commit_idle_pct = 0;
      tests.run_stimulus(0, list);
    end
    tests.finish_run();
  endtask

  // PIPE-2: SnpToShared to an M line in the cycle a load miss takes it as victim
  task victim_vs_snoop();
    label = "pipe2";
    start_one_way();
    for (int offset = -4; offset <= 8; offset++) begin
      logic [41:0] x = 42'h273_0000 + 42'(128 * 2 * (offset + 4));
      logic [41:0] y = x + 42'd128;
      sfl_tb_list_stimulus list = new();
      longint unsigned at;
      void'(list.store(addr_of(x), SIZE_D, 0, 0));
      tests.run_stimulus(0, list);
      env.wait_quiet(40, 20000);
      at = sfl_tb_log::cycle + 20;
      run_with_snoop(loads(y, 1, at), x, SNP_TO_SHARED, at + longint'(offset + 4));
      tests.run_stimulus(0, loads(x, 2, 0));
    end
    tests.finish_run();
  endtask

  // PIPE-3: two snoops open, the older waits through a fill and its merged loads; both keep the budget
  task snoop_oldest_first_budget();
    label = "pipe3";
    tests.new_env();
    env = tests.env;
    tests.start();
    for (int round = 0; round < 16; round++) begin
      logic [41:0] x = 42'h274_0000 + 42'(2 * round);
      logic [41:0] y = x + 42'd1;
      sfl_tb_list_stimulus list;
      tests.run_stimulus(0, loads(y, 1, 0));
      env.wait_quiet(40, 20000);
      env.l2.knobs.snoop_after_fill_pct = 100;
      list = loads(x, 6, 0);
      env.cores[0].stimulus = list;
      env.cores[0].stimulus_done = 0;
      while (!env.cores[0].idle()) begin
        if (env.l2.fill_done_cycle.exists(x) && sfl_tb_log::cycle == env.l2.fill_done_cycle[x] + longint'(round % 4))
          void'(env.l2.inject(0, y, SNP_TO_INVALID, label));
        env.step();
      end
      env.l2.knobs.snoop_after_fill_pct = 0;
      env.wait_quiet(40, 20000);
    end
    sfl_tb_log::info($sformatf("pipe3: largest snoop response %0d cycles", env.l2.max_snoop_response));
    tests.finish_run();
  endtask

  // PROBE-2: SnpToInvalid right after a fill must not keep the merged loads from completing
  task fill_hold_reader_progress();
    label = "probe2";
    tests.new_env();
    env = tests.env;
    env.watchdog_cycles = 1000;
    env.l2.knobs.snoop_after_fill_pct = 100;
    tests.start();
    for (int round = 0; round < 24; round++) begin
      logic [41:0] x = 42'h275_0000 + 42'(round);
      tests.run_stimulus(0, loads(x, 1 + round % 8, 0));
    end
    env.l2.knobs.snoop_after_fill_pct = 0;
    tests.finish_run();
  endtask

  task run(string name, output bit known);
    known = 1;
    case (name)
      "test_l2_evict_after_snoop_response": evict_after_snoop_response();
      "test_mshr_miss_held_behind_writeback": miss_held_behind_writeback();
      "test_mshr_victim_vs_drain_select": victim_vs_drain_select();
      "test_mshr_victim_vs_snoop": victim_vs_snoop();
      "test_snoop_oldest_first_budget": snoop_oldest_first_budget();
      "test_mshr_fill_hold_reader_progress": fill_hold_reader_progress();
      default: known = 0;
    endcase
  endtask
endclass
