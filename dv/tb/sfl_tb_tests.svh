// Top-level tests

class sfl_tb_tests;
  sfl_tb_env env;
  sfl_tb_ports ports;
  virtual sfl_lsu_if harts[$];
  string name;
  int unsigned seed;
  int unsigned lq_depth;
  int unsigned sq_depth;
  bit ideal;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    ports = port_list;
    foreach (port_list.harts[h]) harts.push_back(port_list.harts[h]);
    lq_depth = lq_size;
    sq_depth = sq_size;
    name = test_name;
    seed = test_seed;
  endfunction

  // Lines of one region: count lines, stride in lines
  static function void region(logic [41:0] first, int unsigned count, int unsigned stride, ref logic [41:0] lines[$]);
    for (int i = 0; i < count; i++) lines.push_back(first + 42'(i * stride));
  endfunction

  // Single-hart tests leave every other instance idle
  function void new_env(bit all_harts = 0);
    env = new(ports, lq_depth, sq_depth);
    env.ideal = ideal;
    if (!all_harts) for (int h = 1; h < env.num_harts; h++) env.active[h] = 0;
    env.test_name = name;
    env.seed = seed;
  endfunction

  task run();
    case (name)
      "tb_refmodel_check": begin
        sfl_tb_selfcheck check = new(ports);
        check.refmodel_check();
      end
      "tb_l2_check": begin
        sfl_tb_selfcheck check = new(ports);
        check.l2_check();
      end
      "reset_only": reset_only();
      "reset_first_access": reset_first_access();
      "reset_mid_traffic": reset_mid_traffic();
      "lsu_hit_miss": hit_miss();
      "lsu_forward": forward();
      "lsu_split": split();
      "dr02_store_load_gap": store_load_gap();
      "lsu_kill": kill_mid_miss();
      "lsu_macro_conflict": macro_conflict();
      "lsu_random": random_traffic();
      "lsu_min_random": random_traffic();
      "lsu_snoop": snoop_traffic();
      "dr03_snoop_sb_nonhead": sb_snoop(0);
      "dr03_thrash_during_drain": sb_snoop(1);
      "dr06_replay_storm": wakeup_mix();
      "dr11_split_late_store": split_late_store();
      "lsu_throughput": throughput();
      "dr05_reader_writer": reader_writer();
      "mh_random": multi_hart_random();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  task start(int unsigned reset_cycles = 8);
    env.reset_all(reset_cycles);
  endtask

  task run_stimulus(int h, sfl_tb_stimulus stimulus);
    env.cores[h].stimulus = stimulus;
    env.cores[h].stimulus_done = 0;
    env.run_until_idle();
  endtask

  task finish_run(bit compare = 1);
    env.drain_and_compare(compare);
    env.finish();
  endtask

  // Load every line once and wait for the fills
  task warm(int h, logic [41:0] lines[$], bit own = 0);
    sfl_tb_list_stimulus list = new();
    foreach (lines[i]) begin
      if (own) void'(list.store({16'h0, lines[i], 6'h0}, SIZE_D));
      else void'(list.load({16'h0, lines[i], 6'h0}, SIZE_D));
    end
    run_stimulus(h, list);
    env.wait_quiet(50, 20000);
  endtask

  function sfl_tb_random_stimulus random_source(logic [41:0] lines[$], int unsigned ops);
    sfl_tb_random_stimulus stimulus = new();
    stimulus.use_lines(lines);
    stimulus.ops_total = ops;
    return stimulus;
  endfunction

  // -------------------------------------------------------------------------
  // Reset
  // -------------------------------------------------------------------------

  // Hold reset with random valid inputs, then check the LSU stays quiet
  task reset_only();
    logic [41:0] lines[$];
    new_env();
    env.reset_noise = 1;
    env.reset_all(30);
    env.reset_noise = 0;
    repeat (200) begin
      env.step();
      if (harts[0].l2_req_valid === 1'b1 || harts[0].replay_valid === 1'b1 || harts[0].ld_wb_valid !== 2'b00 ||
          harts[0].st_done_valid === 1'b1 || harts[0].bus_err_valid === 1'b1 || harts[0].walk_req_valid === 1'b1)
        sfl_tb_log::error("an output is valid with no traffic after reset");
    end
    sfl_tb_log::info("reset_only: idle after reset checked for 200 cycles");
    region(42'h200_0000, 8, 1, lines);
    run_stimulus(0, random_source(lines, 200));
    finish_run();
  endtask

  // Present traffic in the first cycle after reset ends
  task reset_first_access();
    logic [41:0] lines[$];
    sfl_tb_list_stimulus list = new();
    new_env();
    region(42'h200_0100, 4, 1, lines);
    void'(list.load({16'h0, lines[0], 6'h8}, SIZE_D, 0));
    void'(list.store({16'h0, lines[1], 6'h0}, SIZE_D, 0, 0));
    void'(list.load({16'h0, lines[1], 6'h0}, SIZE_W, 0));
    env.cores[0].stimulus = list;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.issue_idle_pct = 0;
    env.first_cycle_snoop = 1;
    env.first_cycle_snoop_line = lines[2];
    env.reset_all(8);
    env.run_until_idle();
    run_stimulus(0, random_source(lines, 300));
    finish_run();
  endtask

  // Reset the hart two or three times in the middle of random traffic
  task reset_mid_traffic();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    int resets = $urandom_range(2, 3);
    new_env();
    region(42'h200_0200, 24, 1, lines);
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = 2;
    start();
    stimulus = random_source(lines, 6000);
    env.cores[0].stimulus = stimulus;
    for (int r = 0; r < resets; r++) begin
      repeat ($urandom_range(300, 1500)) env.step();
      env.reset_hart(0, $urandom_range(1, 12));
    end
    env.run_until_idle();
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Directed single-hart tests
  // -------------------------------------------------------------------------

  // Misses then hits on both pipes, with load-to-use on hits
  task hit_miss();
    logic [41:0] lines[$];
    sfl_tb_list_stimulus list = new();
    new_env();
    region(42'h200_1000, 32, 3, lines);
    foreach (lines[i]) void'(list.load({16'h0, lines[i], 6'h0} + 64'($urandom_range(7) * 8), SIZE_D, 0, TAG_MISS));
    for (int k = 0; k < 4; k++) begin
      foreach (lines[i]) begin
        mem_size_e size = mem_size_e'($urandom_range(3));
        logic [63:0] va = {16'h0, lines[i], 6'h0} + 64'($urandom_range(63) & ~(32'(1 << size) - 1));
        if (k == 3 && i % 4 == 0) void'(list.store(va, size));
        else void'(list.load(va, size, 150, TAG_HIT));
      end
    end
    env.cores[0].knobs.window = 240;
    start();
    run_stimulus(0, list);
    env.latency_report(TAG_HIT, "L1 hit", 4, 1);
    check_both_pipes();
    finish_run();
  endtask

  function void check_both_pipes();
    foreach (env.cores[h]) begin
      if (!env.active[h]) continue;
      if (env.cores[h].wb_per_pipe[0] == 0 || env.cores[h].wb_per_pipe[1] == 0)
        sfl_tb_log::error($sformatf("hart %0d: writebacks per pipe %0d and %0d, both pipes must be used", h,
                                    env.cores[h].wb_per_pipe[0], env.cores[h].wb_per_pipe[1]));
      else
        sfl_tb_log::info($sformatf("hart %0d: writebacks on pipe 0: %0d, pipe 1: %0d", h, env.cores[h].wb_per_pipe[0],
                                   env.cores[h].wb_per_pipe[1]));
    end
  endfunction

  // Forwarding from the SQ and SB: full, partial and multi-store overlap
  task forward();
    logic [41:0] lines[$];
    logic [41:0] cold = 42'h210_0000;
    sfl_tb_list_stimulus list = new();
    new_env();
    region(42'h200_2000, 16, 1, lines);
    start();
    warm(0, lines, 1);
    for (int g = 0; g < 120; g++) begin
      logic [63:0] va = {16'h0, lines[g % 16], 6'h0} + 64'(($urandom_range(7)) * 8);
      int kind = g % 6;
      // A cold miss ahead of the group keeps its stores in the SQ
      if (kind != 4) void'(list.load({16'h0, cold + 42'(g), 6'h0}, SIZE_D, 0));
      case (kind)
        0: begin
          mem_size_e size = mem_size_e'($urandom_range(3));
          void'(list.store(va, size, 0, 0));
          void'(list.load(va, size, 6, TAG_FORWARD));
        end
        1: begin
          void'(list.store(va, SIZE_D, 0, 0));
          void'(list.load(va + 64'($urandom_range(1) * 4), SIZE_W, 6, TAG_FORWARD));
        end
        2: begin
          void'(list.store(va, SIZE_W, 0, 0));
          void'(list.load(va, SIZE_D, 6));
        end
        3: begin
          void'(list.store(va, SIZE_W, 0, 0));
          void'(list.store(va + 4, SIZE_W, 0, 0));
          void'(list.load(va, SIZE_D, 6));
        end
        4: begin
          void'(list.store(va, SIZE_D, 0, 0));
          void'(list.load(va + 64'($urandom_range(3) * 2), SIZE_H, 60));
        end
        default: begin
          void'(list.store(va, SIZE_D, 0, 15));
          void'(list.load(va, SIZE_D, 3));
        end
      endcase
    end
    run_stimulus(0, list);
    env.latency_report(TAG_FORWARD, "SQ forward", 5, 1);
    finish_run();
  endtask

  // Misaligned loads and stores across words, lines and pages
  task split();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    new_env();
    region(42'h200_3000 + 42'd63, 12, 64, lines);
    region(42'h200_4000, 12, 1, lines);
    stimulus = random_source(lines, 3000);
    stimulus.misaligned_pct = 60;
    stimulus.line_cross_pct = 20;
    stimulus.page_cross_pct = 12;
    stimulus.alias_pct = 35;
    start();
    run_stimulus(0, stimulus);
    finish_run();
  endtask

  // Store resolved 0 to 4 cycles before and after an overlapping younger load
  task store_load_gap();
    logic [41:0] lines[$];
    logic [41:0] cold = 42'h211_0000;
    sfl_tb_list_stimulus list = new();
    int unsigned pairs = 0;
    int unsigned seen[int];
    new_env();
    region(42'h200_5000, 16, 1, lines);
    start();
    warm(0, lines);
    // Each pair gets its own 40-cycle slot: dispatch at its start, load issue 16 cycles in
    for (int rep = 0; rep < 8; rep++) begin
      for (int gap = -4; gap <= 4; gap++) begin
        logic [63:0] va = {16'h0, lines[(rep * 9 + gap + 4) % 16], 6'h0} + 64'($urandom_range(7) * 8);
        mem_size_e size = mem_size_e'($urandom_range(3));
        longint unsigned slot = sfl_tb_log::cycle + 20 + 40 * pairs;
        sfl_tb_op miss_op;
        sfl_tb_op store_op;
        sfl_tb_op load_op;
        miss_op = list.load({16'h0, cold + 42'(pairs), 6'h0}, SIZE_D, 0);
        miss_op.dispatch_at = slot;
        store_op = list.store(va, SIZE_D, -1, 0);
        store_op.issue_at = slot + 16 + longint'(gap);
        load_op = list.load(va + 64'($urandom_range(7) & ~(32'(1 << size) - 1)), size);
        load_op.issue_at = slot + 16;
        store_op.pair_id = pairs;
        load_op.pair_id = pairs;
        pairs++;
      end
    end
    env.cores[0].knobs.full_width = 1;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.issue_idle_pct = 0;
    run_stimulus(0, list);
    foreach (env.cores[0].pair_store_issue[p]) begin
      if (env.cores[0].pair_load_issue.exists(p))
        seen[int'(env.cores[0].pair_store_issue[p]) - int'(env.cores[0].pair_load_issue[p])]++;
    end
    foreach (seen[gap])
      sfl_tb_log::info($sformatf("dr02: store address issued %0d cycles after the load: %0d pairs", gap, seen[gap]));
    for (int gap = -4; gap <= 4; gap++)
      if (!seen.exists(gap)) sfl_tb_log::error($sformatf("dr02: gap %0d was never reached", gap));
    finish_run();
  endtask

  // Random mispredictions over misses and split accesses
  task kill_mid_miss();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    new_env();
    region(42'h200_6000, 200, 7, lines);
    stimulus = random_source(lines, 4000);
    stimulus.misaligned_pct = 30;
    stimulus.line_cross_pct = 15;
    env.cores[0].knobs.kill_pct = 4;
    start();
    run_stimulus(0, stimulus);
    finish_run();
  endtask

  // Load pairs to one bank at different rows, issued together
  task macro_conflict();
    logic [41:0] lines[$];
    sfl_tb_list_stimulus list = new();
    new_env();
    region(42'h200_7000, 64, 1, lines);
    start();
    warm(0, lines);
    for (int p = 0; p < 400; p++) begin
      logic [1:0] bank = 2'($urandom());
      logic [41:0] first = lines[$urandom_range(63)];
      logic [41:0] second = lines[$urandom_range(63)];
      logic half_a = 1'($urandom());
      logic half_b = p % 4 == 0 ? half_a : 1'($urandom());
      if (p % 4 == 0) second = first;
      void'(list.load({16'h0, first, half_a, bank, 3'b000}, SIZE_D, 4));
      void'(list.load({16'h0, second, half_b, bank, 3'b000}, SIZE_D, 4));
    end
    env.cores[0].knobs.full_width = 1;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.issue_idle_pct = 0;
    run_stimulus(0, list);
    check_both_pipes();
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Random single-hart tests
  // -------------------------------------------------------------------------

  task random_traffic();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    new_env();
    region(42'h200_8000, 48, 1, lines);
    region(42'h200_8000 + 42'd128, 16, 128, lines);
    stimulus = random_source(lines, 6000);
    stimulus.fence_pct = 1;
    env.cores[0].knobs.kill_pct = 1;
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = 2;
    env.l2.knobs.read_error_pct = 2;
    env.l2.knobs.req_stall_pct = 25;
    env.l2.knobs.snp_rsp_stall_pct = 25;
    env.walkers[0].ready_stall_pct = 25;
    env.cores[0].knobs.issue_idle_pct = 25;
    env.cores[0].knobs.dispatch_idle_pct = 25;
    env.cores[0].knobs.commit_idle_pct = 25;
    start();
    run_stimulus(0, stimulus);
    finish_run();
  endtask

  task snoop_traffic();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    new_env();
    region(42'h200_9000, 32, 1, lines);
    stimulus = random_source(lines, 4000);
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = 8;
    env.l2.knobs.snoop_after_fill_pct = 20;
    start();
    run_stimulus(0, stimulus);
    finish_run();
  endtask

  // Snoops to lines of non-head SB entries, or loads thrashing one set during SB drains
  task sb_snoop(bit thrash);
    logic [41:0] load_lines[$];
    logic [41:0] store_lines[$];
    sfl_tb_random_stimulus stimulus;
    new_env();
    region(42'h200_a000, 16, 128, load_lines);
    region(42'h200_a000 + 42'd1024, 4, 128, store_lines);
    region(42'h200_a000 + 42'd5, 20, 3, store_lines);
    stimulus = new();
    stimulus.load_lines = load_lines;
    stimulus.store_lines = store_lines;
    stimulus.ops_total = 5000;
    stimulus.load_pct = thrash ? 50 : 30;
    stimulus.alias_pct = 5;
    if (!thrash) stimulus.load_lines = store_lines;
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.line_pool = store_lines;
    env.l2.knobs.snoop_pct = thrash ? 1 : 6;
    env.l2.knobs.snoop_held_weight = 8;
    env.l2.knobs.snoop_filling_weight = 4;
    start();
    run_stimulus(0, stimulus);
    finish_run();
  endtask

  // Many miss wake-ups interleaved with new issue on both pipes
  task wakeup_mix();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    new_env();
    region(42'h200_c000, 600, 1, lines);
    stimulus = random_source(lines, 6000);
    stimulus.load_pct = 85;
    stimulus.misaligned_pct = 10;
    env.cores[0].knobs.issue_delay_max = 2;
    env.cores[0].knobs.issue_idle_pct = 0;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    start();
    run_stimulus(0, stimulus);
    check_both_pipes();
    finish_run();
  endtask

  // Split loads with older stores to either half resolving late
  task split_late_store();
    logic [41:0] lines[$];
    logic [41:0] cold = 42'h212_0000;
    sfl_tb_list_stimulus list = new();
    new_env();
    region(42'h200_e000, 16, 1, lines);
    start();
    warm(0, lines);
    for (int g = 0; g < 160; g++) begin
      int kind = g % 4;
      logic [63:0] word = {16'h0, lines[g % 16], 6'h0} + 64'($urandom_range(kind == 3 ? 7 : 6) * 8);
      logic [63:0] va = word + 64'($urandom_range(1, 7));
      if (kind == 3) va = {word[63:6], 6'h3c} + 64'($urandom_range(1, 3));
      void'(list.load({16'h0, cold + 42'(g), 6'h0}, SIZE_D, 0));
      case (kind)
        // Older store to the second half resolves late; a younger older store covers the first half
        0: begin
          void'(list.store({va[63:3], 3'b000} + 8, SIZE_D, 14, 0));
          void'(list.store({va[63:3], 3'b000}, SIZE_D, 0, 0));
          void'(list.load(va, SIZE_D, 3, TAG_SPLIT));
        end
        1: begin
          void'(list.store({va[63:3], 3'b000}, SIZE_D, 14, 0));
          void'(list.load(va, SIZE_D, 3, TAG_SPLIT));
        end
        2: begin
          void'(list.store({va[63:3], 3'b000} + 8, SIZE_D, 14, 0));
          void'(list.load(va, SIZE_D, 3, TAG_SPLIT));
        end
        default: begin
          void'(list.store({va[63:3], 3'b000} + 8, SIZE_D, 14, 0));
          void'(list.store({va[63:3], 3'b000}, SIZE_D, 0, 0));
          void'(list.load(va, SIZE_W, 3, TAG_SPLIT));
        end
      endcase
    end
    run_stimulus(0, list);
    finish_run();
  endtask

  // 2-load 1-store throughput over 20,000 cycles of L1 hits
  task throughput();
    logic [41:0] load_lines[$];
    logic [41:0] store_lines[$];
    new_env();
    region(42'h200_f000, 64, 1, load_lines);
    region(42'h200_f000 + 42'd64, 64, 1, store_lines);
    start();
    warm(0, load_lines);
    warm(0, store_lines, 1);
    measure_throughput("random", load_lines, store_lines, 0);
    measure_throughput("sequential", load_lines, store_lines, 1);
    finish_run();
  endtask

  task measure_throughput(string label, logic [41:0] load_lines[$], logic [41:0] store_lines[$], bit sequential);
    sfl_tb_throughput_stimulus stimulus = new();
    sfl_tb_core core = env.cores[0];
    int unsigned loads_before;
    int unsigned stores_before;
    real percent;
    stimulus.load_lines = load_lines;
    stimulus.store_lines = store_lines;
    stimulus.sequential = sequential;
    core.knobs.full_width = 1;
    core.knobs.dispatch_idle_pct = 0;
    core.knobs.issue_idle_pct = 0;
    core.knobs.issue_delay_max = 0;
    core.knobs.commit_idle_pct = 0;
    core.knobs.rob_gap_max = 0;
    core.knobs.window = 220;
    core.stimulus = stimulus;
    core.stimulus_done = 0;
    repeat (500) env.step();
    loads_before = core.loads_done;
    stores_before = core.stores_done;
    core.dispatch_short = 0;
    core.load_port_stalls = 0;
    core.store_port_stalls = 0;
    repeat (20000) env.step();
    sfl_tb_log::info($sformatf("throughput %s: dispatch short of the offered slots in %0d cycles, load issue refused %0d times, store issue refused %0d times, %0d replays so far",
                               label, core.dispatch_short, core.load_port_stalls, core.store_port_stalls,
                               core.replays));
    percent = 100.0 * real'((core.loads_done - loads_before) + (core.stores_done - stores_before)) / (3.0 * 20000.0);
    $display("MEASURE throughput %s: %0d loads and %0d stores in 20000 cycles, %0.1f%% of the 2-load 1-store peak (target 90%%)",
             label, core.loads_done - loads_before, core.stores_done - stores_before, percent);
    if (percent < 90.0) sfl_tb_log::error($sformatf("throughput %s is %0.1f%%, target 90%%", label, percent));
    stimulus.stop = 1;
    env.run_until_idle();
  endtask

  // -------------------------------------------------------------------------
  // Multi-hart tests
  // -------------------------------------------------------------------------

  // Writer stores a word every 35 cycles; the reader keeps loading it
  task reader_writer();
    logic [41:0] lines[$];
    sfl_tb_list_stimulus writer = new();
    sfl_tb_list_stimulus reader = new();
    logic [63:0] word = 64'h8040_0008;
    new_env(1);
    if (env.num_harts < 2) begin
      $display("TEST FAILED: dr05_reader_writer needs the four-hart build");
      $finish;
    end
    env.refmodel.shared_words = 1;
    for (int h = 2; h < env.num_harts; h++) env.active[h] = 0;
    for (int k = 0; k < 300; k++) begin
      sfl_tb_op op = writer.add(MOP_STORE, word, SIZE_D, {8'h1, 24'h0, 32'(k + 1)}, 0, 0);
      op.dispatch_at = 20 + 35 * k;
    end
    for (int k = 0; k < 900; k++) begin
      sfl_tb_op op = reader.load(word, SIZE_D, 0);
      op.dispatch_at = 20 + 12 * k;
    end
    env.watchdog_cycles = 1000;
    env.cores[0].stimulus = writer;
    env.cores[1].stimulus = reader;
    start();
    env.run_until_idle();
    finish_run();
  endtask

  task multi_hart_random();
    logic [41:0] lines[$];
    new_env(1);
    if (env.num_harts < 2) begin
      $display("TEST FAILED: mh_random needs the four-hart build");
      $finish;
    end
    env.refmodel.shared_words = 1;
    region(42'h201_0000, 8, 1, lines);
    region(42'h201_0000 + 42'd128, 4, 128, lines);
    foreach (env.cores[h]) begin
      sfl_tb_random_stimulus stimulus = random_source(lines, 2000);
      stimulus.shared_words = 1;
      stimulus.load_pct = 60;
      env.cores[h].stimulus = stimulus;
      env.cores[h].knobs.kill_pct = 1;
    end
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = 2;
    start();
    env.run_until_idle();
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Model self-checks
  // -------------------------------------------------------------------------

endclass
