// L2 error responses on every request type, with crossing snoops

class sfl_tb_error_tests;
  sfl_tb_tests tests;
  sfl_tb_env env;

  function new(sfl_tb_tests owner);
    tests = owner;
  endfunction

  // Snoop the lines that are filling or being released as often as held ones
  function void crossing_snoops(logic [41:0] lines[$], int unsigned percent);
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = percent;
    env.l2.knobs.snoop_held_weight = 2;
    env.l2.knobs.snoop_filling_weight = 3;
    env.l2.knobs.snoop_writeback_weight = 3;
    env.l2.knobs.snoop_absent_weight = 1;
  endfunction

  function void require_errors(l2_req_op_e op);
    int unsigned sent = env.l2.errors_by_op.exists(op) ? env.l2.errors_by_op[op] : 0;
    if (sent == 0) sfl_tb_log::error($sformatf("errors: no %s error response was sent, so its outcome is untested",
                                               op.name()));
    else sfl_tb_log::info($sformatf("errors: %0d %s error responses sent", sent, op.name()));
  endfunction

  function void report();
    foreach (env.l2.errors_by_op[op])
      sfl_tb_log::info($sformatf("errors: %s %0d", op.name(), env.l2.errors_by_op[op]));
    sfl_tb_log::info($sformatf("errors: %0d bus errors reported", env.l2.bus_errors_seen));
  endfunction

  // Loads and stores over lines whose ReadShared fails now and then
  task read_shared();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    tests.new_env();
    env = tests.env;
    sfl_tb_tests::region(42'h260_0000, 40, 1, lines);
    stimulus = tests.random_source(lines, 4000);
    stimulus.load_pct = 75;
    env.l2.knobs.read_error_pct = 15;
    crossing_snoops(lines, 4);
    tests.start();
    tests.run_stimulus(0, stimulus);
    require_errors(L2_READ_SHARED);
    report();
    tests.finish_run();
  endtask

  // Stores to lines the L1 does not hold, so each needs ReadUnique
  task read_unique();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    tests.new_env();
    env = tests.env;
    sfl_tb_tests::region(42'h261_0000, 96, 1, lines);
    stimulus = tests.random_source(lines, 3000);
    stimulus.load_pct = 30;
    env.l2.knobs.unique_error_pct = 20;
    crossing_snoops(lines, 4);
    tests.start();
    tests.run_stimulus(0, stimulus);
    require_errors(L2_READ_UNIQUE);
    report();
    tests.finish_run();
  endtask

  // Lines made shared by a snoop, then stored to, so each store needs an Upgrade
  task upgrade();
    logic [41:0] lines[$];
    tests.new_env();
    env = tests.env;
    tests.start();
    for (int round = 0; round < 6; round++) begin
      logic [41:0] round_lines[$];
      sfl_tb_list_stimulus list = new();
      sfl_tb_tests::region(42'h262_0000 + 42'(round * 64), 24, 1, round_lines);
      tests.warm(0, round_lines);
      foreach (round_lines[i]) while (!env.l2.inject(0, round_lines[i], SNP_TO_SHARED, "make shared")) env.step();
      env.wait_quiet(50, 20000);
      env.l2.knobs.upgrade_error_pct = 25;
      crossing_snoops(round_lines, 3);
      foreach (round_lines[i]) begin
        logic [63:0] va = {16'h0, round_lines[i], 3'($urandom()), 3'b000};
        void'(list.store(va, SIZE_D));
        void'(list.load(va, SIZE_D));
      end
      tests.run_stimulus(0, list);
      env.l2.knobs.snoop_pct = 0;
      env.wait_quiet(50, 20000);
      foreach (round_lines[i]) lines.push_back(round_lines[i]);
    end
    require_errors(L2_UPGRADE);
    report();
    tests.finish_run();
  endtask

  // Stores to more lines of one set than it has ways, so dirty lines leave
  task writeback();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    tests.new_env();
    env = tests.env;
    sfl_tb_tests::region(42'h263_0000, 24, 128, lines);
    stimulus = tests.random_source(lines, 3000);
    stimulus.load_pct = 40;
    env.l2.knobs.writeback_error_pct = 20;
    crossing_snoops(lines, 3);
    tests.start();
    tests.run_stimulus(0, stimulus);
    require_errors(L2_WRITEBACK);
    report();
    tests.finish_run();
  endtask

  // Loads of more lines of one set than it has ways, so clean lines leave
  task evict();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    tests.new_env();
    env = tests.env;
    sfl_tb_tests::region(42'h264_0000, 24, 128, lines);
    stimulus = tests.random_source(lines, 3000);
    stimulus.load_pct = 95;
    env.l2.knobs.evict_error_pct = 20;
    crossing_snoops(lines, 3);
    tests.start();
    tests.run_stimulus(0, stimulus);
    require_errors(L2_EVICT);
    report();
    tests.finish_run();
  endtask

  // Random traffic with errors on every request type
  task mixed();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    tests.new_env();
    env = tests.env;
    sfl_tb_tests::region(42'h265_0000, 32, 1, lines);
    sfl_tb_tests::region(42'h265_0000 + 42'd4096, 16, 128, lines);
    stimulus = tests.random_source(lines, 6000);
    stimulus.fence_pct = 1;
    env.cores[0].knobs.kill_pct = 1;
    env.l2.knobs.read_error_pct = 3;
    env.l2.knobs.unique_error_pct = 3;
    env.l2.knobs.upgrade_error_pct = 3;
    env.l2.knobs.writeback_error_pct = 3;
    env.l2.knobs.evict_error_pct = 3;
    env.l2.knobs.req_stall_pct = 20;
    crossing_snoops(lines, 3);
    tests.start();
    tests.run_stimulus(0, stimulus);
    require_errors(L2_READ_SHARED);
    require_errors(L2_READ_UNIQUE);
    require_errors(L2_WRITEBACK);
    require_errors(L2_EVICT);
    report();
    tests.finish_run();
  endtask

  task run(string name, output bit known);
    known = 1;
    case (name)
      "err_read_shared": read_shared();
      "err_read_unique": read_unique();
      "err_upgrade": upgrade();
      "err_writeback": writeback();
      "err_evict": evict();
      "err_mixed": mixed();
      default: known = 0;
    endcase
  endtask
endclass
