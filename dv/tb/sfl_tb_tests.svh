// Top-level tests

typedef class sfl_tb_cfg_tests;
typedef class sfl_tb_sb_tests;
typedef class sfl_tb_mdp_tests;
typedef class sfl_tb_order_tests;
typedef class sfl_tb_mutant_tests;
typedef class sfl_tb_bound_tests;
typedef class sfl_tb_fwd_tests;
typedef class sfl_tb_pressure_tests;
typedef class sfl_tb_snoop_tests;
typedef class sfl_tb_hold_tests;
typedef class sfl_tb_storm_tests;
typedef class sfl_tb_review_tests;
typedef class sfl_tb_corner_tests;
typedef class sfl_tb_holdoff_tests;
typedef class sfl_tb_worst_tests;
typedef class sfl_tb_lock_tests;
typedef class sfl_tb_lock_bound_tests;
typedef class sfl_tb_lock_worst_tests;
typedef class sfl_tb_join_tests;
typedef class sfl_tb_mshr_tests;
typedef class sfl_tb_xlate_fault_tests;
typedef class sfl_tb_coh_fault_tests;
typedef class sfl_tb_walk_wait_tests;
typedef class sfl_tb_ways_tests;

class sfl_tb_tests;
  sfl_tb_env env;
  sfl_tb_ports ports;
  virtual sfl_lsu_if harts[$];
  string name;
  int unsigned seed;
  int unsigned lq_depth;
  int unsigned sq_depth;
  bit ideal;
  int hold = 100000;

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
      "cfg_smoke": cfg_smoke();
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
      "sr1_refetch_during_writeback": sr1_refetch_during_writeback();
      "sr2_stale_tag_fill": sr2_stale_tag_fill();
      "sr3_corr_unresolved": sr3_corr_unresolved();
      "dr02_snoop_stage": dr02_snoop_stage();
      "test_l2_snoop_invalid_clean_exclusive": snoop_invalid_clean_exclusive();
      "lsu_throughput": throughput();
      "lsu_throughput_way0": throughput_way0();
      "dr01_mode_switch_mp", "dr07_way_disable_dirty", "dr12_flush_during_upgrade", "cfg_mode_switch_time",
      "cfg_mode_random", "cfg_fwd_random", "cfg_mdp_random", "cfg_lq_limit_random", "cfg_sq_limit_random",
      "cfg_mshr_limit_random", "cfg_way_random", "cfg_all_random", "cfg_reject", "cfg_back_to_back",
      "cfg_reset_mid_apply", "cfg_reset_mid_flush", "cfg_flush_snoop_all", "cfg_flush_sb_owner",
      "cfg_way_disable_fill", "cfg_way_capacity", "cfg_fwd_disable_inflight", "cfg_mode_switch_busy",
      "cfg_mode_switch_busy_sc", "dr12_flush_upgrade_lrsc", "cfg_way_disable_reservation": begin
        sfl_tb_cfg_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_cfg();
      end
      "sb_epoch_fence", "sb_epoch_fence_tso", "sb_epoch_mode_change", "sb_tso_order", "sb_rvwmo_coalesce",
      "sb_tso_order_mh", "dr05_sb_head_writer": begin
        sfl_tb_sb_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_sb();
      end
      "sb_epoch_amo", "sb_epoch_lr", "sb_epoch_sc", "sb_epoch_release", "sb_epoch_sfence", "sb_epoch_cbo_clean",
      "sb_epoch_cbo_flush", "sb_epoch_cbo_inval", "ld_hold_fence_acquire", "tso_snoop_at_retire",
      "dr05_sb_head_snoop": begin
        sfl_tb_order_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_order();
      end
      "mdp_pair_trains", "mdp_disable_traffic", "mdp_clear", "mdp_kill_reuse", "mdp_replay_count": begin
        sfl_tb_mdp_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_mdp();
      end
      "mshr_flush_victim_room": begin
        sfl_tb_mutant_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_mutant();
      end
      "snoop_bound_stack", "snoop_bound_stack_mh", "xl_apply_point": begin
        sfl_tb_bound_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_bounds();
      end
      "lsu_forward_younger": begin
        sfl_tb_fwd_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_fwd();
      end
      "amo_load_pressure": begin
        sfl_tb_pressure_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_pressure();
      end
      "snoop_stack_random_mh", "snoop_two_sb_lines", "lrsc_progress_mh", "lq_snoop_older_result": begin
        sfl_tb_snoop_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_snoop();
      end
      "snoop_sc_after_refusal", "snoop_three_sb_lines", "snoop_forced_set_eviction",
      "snoop_late_partial_entry", "snoop_share_stack": begin
        sfl_tb_hold_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_holds();
      end
      "snoop_fill_storm_mh": begin
        sfl_tb_storm_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_storm();
      end
      "snoop_upgrade_amo", "snoop_upgrade_lr", "reset_held_snoops": begin
        sfl_tb_review_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_review();
      end
      "amo_sc_window_edge", "cfg_switch_sc_snoop_sb_full": begin
        sfl_tb_corner_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_corner();
      end
      "snoop_next_entry_way", "snoop_late_accept_fill", "snoop_holdoff_stream_mh", "reset_rsp_in_flight",
          "snoop_sc_read_fill", "snoop_sc_read_fill_burst": begin
        sfl_tb_holdoff_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_holdoff();
      end
      "snoop_worst_answer", "snoop_worst_answer_wide": begin
        sfl_tb_worst_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_worst();
      end
      "lock_set_snoops": begin
        sfl_tb_lock_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_lock();
      end
      "lock_set_snoops_three", "lock_set_pressure": begin
        sfl_tb_lock_bound_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_lock_bound();
      end
      "lock_longest", "lock_way_flush": begin
        sfl_tb_lock_worst_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_lock_worst();
      end
      "sb_join_at_pick": begin
        sfl_tb_join_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_join();
      end
      "mshr_release_reuse", "mshr_amo_same_cycle", "mshr_release_random", "mshr_sb_one_way": begin
        sfl_tb_mshr_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_mshr();
      end
      "xl_walk_id_head", "xl_cbo_perm_mix", "xl_walk_id_takeover": begin
        sfl_tb_xlate_fault_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_xlate_faults();
      end
      "release_after_snoop", "cbo_upgrade_race", "write_under_way_merge": begin
        sfl_tb_coh_fault_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_coh_faults();
      end
      "xl_walk_id_wait_younger", "xl_dirty_random": begin
        sfl_tb_walk_wait_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_walk_wait();
      end
      "ways_fill_readback": begin
        sfl_tb_ways_tests extension = new(ports, lq_depth, sq_depth, name, seed);
        extension.ideal = ideal;
        extension.run_ways();
      end
      "dr05_reader_writer": reader_writer();
      "mh_random": multi_hart_random();
      "xl_sv39_pages": xlate_pages(SATP_SV39);
      "xl_sv48_pages": xlate_pages(SATP_SV48);
      "xl_permissions": xlate_permissions();
      "xl_split_fault": xlate_split_fault();
      "xl_pmp_pma": xlate_pmp_pma();
      "xl_walks": xlate_walks();
      "xl_sfence_asid": xlate_sfence_asid();
      "xl_accessed_on_fault": xlate_accessed_on_fault();
      "dr10_remap": dr10_remap();
      "sr5_sfence_split_superpage": sr5_sfence_split_superpage();
      "sr6_speculative_dirty": sr6_speculative_dirty();
      "amo_ops": amo_ops();
      "amo_lrsc": amo_lrsc();
      "amo_cbo": amo_cbo();
      "amo_snoop_lock": amo_snoop_lock();
      "amo_prefetch": amo_prefetch();
      "amo_random": amo_random();
      "dr12_lrsc_way_disable": dr12_lrsc_way_disable();
      "sr4_sc_aq_sb": sr4_sc_aq_sb();
      "mh_atomics": mh_atomics();
      "dtlb_smoke": dtlb_smoke();
      "amo_smoke": amo_smoke();
      default: begin
        bit known;
        sfl_tb_mh_tests::run(this, known);
        if (!known) begin
          $display("TEST FAILED: unknown test %s", name);
          $finish;
        end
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

  // 2-load 1-store throughput over 20,000 cycles of L1 hits spread over every set and way of a warm cache
  task throughput();
    logic [41:0] load_lines[$];
    logic [41:0] store_lines[$];
    bit ok;
    new_env();
    region(42'h200_f000, 512, 1, load_lines);
    region(42'h200_f000 + 42'd512, 512, 1, store_lines);
    start();
    warm(0, load_lines);
    warm(0, store_lines, 1);
    measure_throughput("random RVWMO", load_lines, store_lines, 0);
    measure_throughput("sequential RVWMO", load_lines, store_lines, 1);
    env.configure(0, REG_MODEL, CFG_DATA_W'(MODEL_TSO), ok);
    if (!ok) sfl_tb_log::error("throughput: TSO could not be applied");
    measure_throughput("random TSO", load_lines, store_lines, 0);
    measure_throughput("sequential TSO", load_lines, store_lines, 1);
    finish_run();
  endtask

  // Throughput with the lines of an empty cache packed into one or two ways
  task throughput_way0();
    logic [41:0] load_lines[$];
    logic [41:0] store_lines[$];
    sfl_tb_list_stimulus flush = new();
    bit ok;
    new_env();
    start();

    // Place all 128 lines in way 0
    region(42'h200_f000, 64, 1, load_lines);
    region(42'h200_f000 + 42'd64, 64, 1, store_lines);
    warm(0, load_lines);
    warm(0, store_lines, 1);
    measure_throughput("way 0 random", load_lines, store_lines, 0);
    measure_throughput("way 0 sequential", load_lines, store_lines, 1);

    // Empty the cache with CBO.FLUSH
    foreach (load_lines[i]) void'(add_cbo(flush, CBO_FLUSH, {16'h0, load_lines[i], 6'h0}));
    foreach (store_lines[i]) void'(add_cbo(flush, CBO_FLUSH, {16'h0, store_lines[i], 6'h0}));
    run_stimulus(0, flush);
    env.wait_quiet(50, 20000);

    // Place the load lines in way 0 and the store lines of sets 0 to 31 in way 1
    store_lines.delete();
    region(42'h200_f000 + 42'd128, 32, 1, store_lines);
    warm(0, load_lines);
    warm(0, store_lines, 1);
    measure_throughput("two ways random RVWMO", load_lines, store_lines, 0);
    env.configure(0, REG_MODEL, CFG_DATA_W'(MODEL_TSO), ok);
    if (!ok) sfl_tb_log::error("throughput_way0: TSO could not be applied");
    measure_throughput("two ways random TSO", load_lines, store_lines, 0);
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
    $display("MEASURE throughput %s: %0d loads and %0d stores in 20000 cycles, %0.1f%% of the 2-load 1-store peak, target 90%%",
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
  // Directed cases from the design review
  // -------------------------------------------------------------------------

  // Find an op as the core holds it now; null once it has retired
  function sfl_tb_op live(int h, sfl_tb_op op);
    if (op.pc == 0) return op;
    foreach (env.cores[h].stream[i]) if (env.cores[h].stream[i].order == op.order) return env.cores[h].stream[i];
    return null;
  endfunction

  // Let a held load issue from a given cycle on, also after a replay copied it
  function void release_op(int h, sfl_tb_op op, longint unsigned at);
    sfl_tb_op current = live(h, op);
    op.issue_at = at;
    if (current == null) return;
    current.issue_at = at;
    if (current.dispatched) current.addr_ready_cycle = at;
  endfunction

  function sfl_tb_op retired_op(int h, sfl_tb_op op);
    foreach (env.cores[h].retired_ops[i]) if (env.cores[h].retired_ops[i].order == op.order)
      return env.cores[h].retired_ops[i];
    return null;
  endfunction

  function void start_list(int h, sfl_tb_list_stimulus list);
    env.cores[h].stimulus = list;
    env.cores[h].stimulus_done = 0;
  endfunction

  function void quiet_core(int h);
    env.cores[h].knobs.issue_idle_pct = 0;
    env.cores[h].knobs.dispatch_idle_pct = 0;
    env.cores[h].knobs.issue_delay_max = 0;
    env.cores[h].keep_retired = 1;
  endfunction

  // Line with one doubleword replaced
  function logic [511:0] with_word(logic [41:0] line, logic [2:0] word, logic [63:0] value);
    logic [511:0] data = env.l2_memory.read_line(line);
    data[int'(word)*64 +: 64] = value;
    return data;
  endfunction

  // Dirty victim evicted under slow WriteBack acknowledges, then loaded again at once
  task sr1_refetch_during_writeback();
    new_env();
    quiet_core(0);
    start();
    for (int round = 0; round < 6; round++) begin
      logic [41:0] victim = 42'h220_0000 + 42'(round * 3 + 5);
      logic [41:0] own[$];
      sfl_tb_list_stimulus list = new();
      sfl_tb_op reloads[$];
      bit evicted = 0;
      longint unsigned begin_cycle;
      int unsigned reads_before;
      own.delete();
      reloads.delete();
      env.l2.knobs.ack_latency = 60 + round * 40;
      sfl_tb_log::info($sformatf("sr1 round %0d: line %h, WriteBack acknowledge after %0d cycles", round, victim,
                                 env.l2.knobs.ack_latency));

      // Make the line dirty and let the store drain
      own.push_back(victim);
      warm(0, own, 1);
      reads_before = env.l2.reads_of_line.exists(victim) ? env.l2.reads_of_line[victim] : 0;

      // Fill its set, with reloads held until the WriteBack is seen
      for (int k = 1; k <= 12; k++) void'(list.load({16'h0, victim + 42'(k * 128), 6'h0}, SIZE_D, 0));
      if (round % 2 == 1) reloads.push_back(list.store({16'h0, victim, 6'h0} + 64'(8 * 7), SIZE_D, hold, 0));
      for (int k = 0; k < 4; k++) reloads.push_back(list.load({16'h0, victim, 6'h0} + 64'(k * 8), SIZE_D, hold));
      start_list(0, list);
      begin_cycle = sfl_tb_log::cycle;
      while (!env.cores[0].idle()) begin
        env.step();
        if (evicted) continue;
        if (env.l2.ports[0].releasing(victim)) begin
          evicted = 1;
          sfl_tb_log::info($sformatf("sr1 round %0d: WriteBack of %h seen in cycle %0d, %0d held ops issue next cycle",
                                     round, victim, sfl_tb_log::cycle, reloads.size()));
          foreach (reloads[i]) release_op(0, reloads[i], sfl_tb_log::cycle + 1);
        end else if (sfl_tb_log::cycle - begin_cycle > 1500) begin
          evicted = 1;
          sfl_tb_log::error($sformatf("sr1 round %0d: line %h was never written back", round, victim));
          foreach (reloads[i]) release_op(0, reloads[i], sfl_tb_log::cycle + 1);
        end
      end
      env.wait_quiet(50, 20000);

      // Check the reload missed; the L2 model checks it waited for the acknowledge
      if (!env.l2.reads_of_line.exists(victim) || env.l2.reads_of_line[victim] == reads_before)
        sfl_tb_log::error($sformatf("sr1 round %0d: no read of %h followed its WriteBack", round, victim));
    end
    finish_run();
  endtask

  // Loads of an evicted line around the last beat of the fill that replaced it
  task sr2_stale_tag_fill();
    int unsigned offsets[int];
    int victim_index = -1;
    longint unsigned first_issue[int];
    new_env();
    quiet_core(0);
    env.l2.knobs.req_stall_pct = 0;
    env.l2.knobs.ack_latency = 100;
    start();
    for (int round = 0; round < 6; round++) begin
      logic [41:0] first = 42'h230_0000 + 42'(round * 5 + 3);
      logic [41:0] set_lines[$];
      logic [41:0] fill_line = first + 42'(8 * 128);
      logic [41:0] victim;
      sfl_tb_list_stimulus list = new();
      sfl_tb_op probes[$];
      sfl_tb_l2_txn fill_txn;
      bit have_victim = 0;
      longint unsigned begin_cycle;
      longint unsigned last_beat;
      int unsigned reads_before;

      // Fill the set with dirty lines of known data
      set_lines.delete();
      probes.delete();
      fill_txn = null;
      region(first, 8, 128, set_lines);
      warm(0, set_lines, 1);

      // Miss to a ninth line and wait for its read and its victim
      void'(list.load({16'h0, fill_line, 6'h0}, SIZE_D, 0));
      start_list(0, list);
      begin_cycle = sfl_tb_log::cycle;
      while (fill_txn == null || !have_victim) begin
        env.step();
        if (fill_txn == null)
          foreach (env.l2.pending[i])
            if (!env.l2.pending[i].injected && env.l2.pending[i].line == fill_line) fill_txn = env.l2.pending[i];
        if (!have_victim)
          foreach (set_lines[i])
            if (env.l2.ports[0].releasing(set_lines[i])) begin
              victim = set_lines[i];
              victim_index = i;
              have_victim = 1;
            end

        // A victim released late is taken from the way an earlier round lost
        if (!have_victim && fill_txn != null && victim_index >= 0 && sfl_tb_log::cycle + 14 >= fill_txn.eligible) begin
          victim = set_lines[victim_index];
          have_victim = 1;
          sfl_tb_log::info($sformatf("sr2 round %0d: no release yet, taking %h as the victim", round, victim));
        end
        if (sfl_tb_log::cycle - begin_cycle > 200) begin
          sfl_tb_log::error($sformatf("sr2 round %0d: no read of %h or no victim within 200 cycles", round,
                                      fill_line));
          break;
        end
      end
      if (fill_txn == null || !have_victim) continue;
      reads_before = env.l2.reads_of_line.exists(victim) ? env.l2.reads_of_line[victim] : 0;

      // Both beats follow the read latency back to back, because nothing else is queued
      last_beat = fill_txn.eligible + 1;
      sfl_tb_log::info($sformatf("sr2 round %0d: %h evicts %h, last fill beat expected in cycle %0d", round,
                                 fill_line, victim, last_beat));
      if (last_beat < sfl_tb_log::cycle + 12)
        sfl_tb_log::error($sformatf("sr2 round %0d: too late to place the loads around cycle %0d", round, last_beat));

      // Place two loads of the victim in every cycle from four before to four after
      for (int offset = -4; offset <= 4; offset++) begin
        for (int pipe = 0; pipe < 2; pipe++) begin
          sfl_tb_op probe = list.load({16'h0, victim, 6'h0} + 64'(pipe * 8), SIZE_D, hold);
          probe.issue_at = longint'(last_beat) + offset;
          probes.push_back(probe);
        end
      end
      env.cores[0].stimulus_done = 0;
      first_issue.delete();
      while (!env.cores[0].idle()) begin
        env.step();
        foreach (probes[i]) begin
          sfl_tb_op current = live(0, probes[i]);
          if (current != null && current.addr_issued && !first_issue.exists(i))
            first_issue[i] = current.addr_issue_cycle;
        end
      end
      env.wait_quiet(50, 20000);

      // Report where the loads issued against the real last beat
      if (!env.l2.fill_done_cycle.exists(fill_line) || env.l2.fill_done_cycle[fill_line] != last_beat)
        sfl_tb_log::error($sformatf("sr2 round %0d: last fill beat in cycle %0d, expected %0d", round,
                                    env.l2.fill_done_cycle.exists(fill_line) ? env.l2.fill_done_cycle[fill_line] : 0,
                                    last_beat));
      foreach (probes[i]) begin
        if (retired_op(0, probes[i]) == null)
          sfl_tb_log::error($sformatf("sr2 round %0d: a load of %h never retired", round, victim));
        if (first_issue.exists(i)) offsets[int'(first_issue[i]) - int'(last_beat)]++;
      end
      if (!env.l2.reads_of_line.exists(victim) || env.l2.reads_of_line[victim] == reads_before)
        sfl_tb_log::error($sformatf("sr2 round %0d: loads of evicted line %h never read it from the L2", round,
                                    victim));
    end
    foreach (offsets[o])
      sfl_tb_log::info($sformatf("sr2: loads of the victim issued %0d cycles from the last fill beat: %0d", o,
                                 offsets[o]));
    for (int o = -4; o <= 4; o++)
      if (!offsets.exists(o)) sfl_tb_log::error($sformatf("sr2: no load issued at offset %0d", o));
    finish_run();
  endtask

  // Same-address loads split by a snoop, the older one without an address
  task sr3_corr_unresolved();
    int unsigned outcomes[string];
    int unsigned early = 0;
    new_env();
    quiet_core(0);
    start();
    for (int round = 0; round < 12; round++) begin
      logic [41:0] line = 42'h240_0000 + 42'(round * 2);
      logic [41:0] own[$];
      logic [63:0] addr = {16'h0, line, 3'(round), 3'b000};
      logic [63:0] old_value;
      logic [63:0] new_value;
      sfl_tb_list_stimulus list = new();
      sfl_tb_op older;
      sfl_tb_op younger;
      sfl_tb_op current;
      sfl_tb_op older_done;
      sfl_tb_op younger_done;
      int unsigned gap = round;
      bit snooped = 0;
      longint unsigned snoop_cycle;
      longint unsigned begin_cycle;

      // Hold the line clean and give another agent a new value behind the snoop
      own.delete();
      own.push_back(line);
      warm(0, own);
      old_value = env.l2_memory.read_bytes(addr[47:0], 8);
      new_value = ~old_value ^ 64'(round);
      env.refmodel.mark_unknown(0, line);
      env.l2.write_after_snoop[line] = with_word(line, addr[5:3], new_value);

      older = list.load(addr, SIZE_D, hold);
      younger = list.load(addr, SIZE_D, 0);
      start_list(0, list);
      begin_cycle = sfl_tb_log::cycle;
      while (!env.cores[0].idle()) begin
        env.step();
        current = live(0, younger);
        if (snooped) continue;

        // Snoop after the younger writeback, or anyway once it has waited too long
        if (current != null && current.done) early++;
        else if (sfl_tb_log::cycle - begin_cycle > 300)
          sfl_tb_log::info($sformatf("sr3 round %0d: younger load of %h did not perform ahead of the older one",
                                     round, addr));
        else continue;
        while (!env.l2.inject(0, line, SNP_TO_INVALID, "sr3")) env.step();
        snooped = 1;
        snoop_cycle = sfl_tb_log::cycle + 1;
        release_op(0, older, snoop_cycle + gap);
      end
      env.wait_quiet(50, 20000);

      // Check the pair in program order
      older_done = retired_op(0, older);
      younger_done = retired_op(0, younger);
      if (older_done == null || younger_done == null) begin
        sfl_tb_log::error($sformatf("sr3 round %0d: a load of %h did not retire", round, addr));
        continue;
      end
      if ((older_done.seen != old_value && older_done.seen != new_value) ||
          (younger_done.seen != old_value && younger_done.seen != new_value))
        sfl_tb_log::error($sformatf("sr3 round %0d: loads of %h returned %h and %h, allowed %h or %h", round, addr,
                                    older_done.seen, younger_done.seen, old_value, new_value));
      else if (older_done.seen == new_value && younger_done.seen == old_value)
        sfl_tb_log::error($sformatf("sr3 round %0d: CoRR broken at %h, older load (issued cycle %0d) read the new value %h, younger load (issued cycle %0d) the old value %h; snoop presented in cycle %0d",
                                    round, addr, older_done.addr_issue_cycle, new_value, younger_done.addr_issue_cycle,
                                    old_value, snoop_cycle));
      outcomes[$sformatf("older %s, younger %s", older_done.seen == new_value ? "new" : "old",
                         younger_done.seen == new_value ? "new" : "old")]++;
    end
    foreach (outcomes[o]) sfl_tb_log::info($sformatf("sr3: %s: %0d rounds", o, outcomes[o]));
    sfl_tb_log::info($sformatf("sr3: younger load performed ahead of the older one in %0d of 12 rounds", early));
    if (early == 0) sfl_tb_log::error("sr3: the younger load never performed first, so the case was not reached");
    finish_run();
  endtask

  // TSO: SnpToInvalid while a hitting load is in E1 to E4 and an older load has no address
  task dr02_snoop_stage();
    int unsigned offsets[int];
    bit ok;
    logic [CFG_DATA_W-1:0] active_model;
    new_env();
    quiet_core(0);
    start();
    env.configure(0, REG_MODEL, CFG_DATA_W'(MODEL_TSO), ok);
    if (!ok) begin
      sfl_tb_log::error("dr02: TSO could not be applied through the configuration port");
      finish_run();
      return;
    end
    env.config_read(0, REG_ACTIVE_OFFSET + REG_MODEL, active_model, ok);
    sfl_tb_log::info($sformatf("dr02: TSO applied, ACTIVE_MODEL reads %h in cycle %0d", active_model,
                               sfl_tb_log::cycle));
    if (ok && active_model[0] != 1'b1) sfl_tb_log::error("dr02: ACTIVE_MODEL does not read TSO after the apply");
    for (int round = 0; round < 16; round++) begin
      int offset = round % 4;
      logic [41:0] line = 42'h250_0000 + 42'(round * 2);
      logic [41:0] own[$];
      logic [63:0] addr = {16'h0, line, 3'(round), 3'b000};
      logic [63:0] old_value;
      logic [63:0] new_value;
      sfl_tb_list_stimulus list = new();
      sfl_tb_op older;
      sfl_tb_op younger;
      sfl_tb_op current;
      sfl_tb_op younger_done;
      longint unsigned issue_cycle;
      longint unsigned first_issue = 0;
      bit answered = 0;
      int unsigned answers_before;

      own.delete();
      own.push_back(line);
      warm(0, own);
      old_value = env.l2_memory.read_bytes(addr[47:0], 8);
      new_value = ~old_value ^ 64'(round);
      env.refmodel.mark_unknown(0, line);
      env.l2.write_after_snoop[line] = with_word(line, addr[5:3], new_value);

      // Dispatch both loads held
      older = list.load({16'h0, 42'h251_0000 + 42'(round), 6'h0}, SIZE_D, hold);
      younger = list.load(addr, SIZE_D, hold);
      start_list(0, list);
      do begin
        env.step();
        current = live(0, younger);
      end while (current == null || !current.dispatched);

      // Issue the younger load, then present the snoop at the chosen stage
      issue_cycle = sfl_tb_log::cycle + 2;
      release_op(0, younger, issue_cycle);
      while (sfl_tb_log::cycle + 1 < issue_cycle + offset) env.step();
      answers_before = env.l2.answers.size();
      if (!env.l2.inject(0, line, SNP_TO_INVALID, "dr02"))
        sfl_tb_log::error($sformatf("dr02 round %0d: line %h busy, snoop not injected", round, line));
      while (!env.cores[0].idle()) begin
        env.step();
        current = live(0, younger);
        if (first_issue == 0 && current != null && current.addr_issued) first_issue = current.addr_issue_cycle;
        if (!answered && env.l2.answers.size() != answers_before) begin
          answered = 1;
          release_op(0, older, sfl_tb_log::cycle + 1);
        end
      end
      env.wait_quiet(50, 20000);

      // The younger load must end with the value written after the snoop
      if (first_issue != 0) offsets[int'(issue_cycle + offset) - int'(first_issue)]++;
      younger_done = retired_op(0, younger);
      if (younger_done == null)
        sfl_tb_log::error($sformatf("dr02 round %0d: load of %h did not retire", round, addr));
      else if (younger_done.seen != new_value)
        sfl_tb_log::error($sformatf("dr02 round %0d: load of %h issued in cycle %0d, SnpToInvalid presented in cycle %0d (stage E%0d), older load unperformed: retired with %h, expected the value after the snoop %h (old %h)",
                                    round, addr, first_issue, issue_cycle + offset, offset + 1, younger_done.seen,
                                    new_value, old_value));
    end
    foreach (offsets[o]) sfl_tb_log::info($sformatf("dr02: snoop presented %0d cycles after the load issued: %0d rounds", o,
                                                   offsets[o]));
    for (int o = 0; o <= 3; o++)
      if (!offsets.exists(o)) sfl_tb_log::error($sformatf("dr02: offset %0d was never reached", o));
    finish_run();
  endtask

  // A clean E line answers SnpToInvalid with its data
  task snoop_invalid_clean_exclusive();
    logic [41:0] lines[$];
    sfl_tb_list_stimulus list = new();
    new_env();
    env.l2.knobs.awaited_strict = 1;
    region(42'h260_0000, 16, 1, lines);
    start();
    warm(0, lines);
    foreach (lines[i]) begin
      int unsigned answers_before = env.l2.answers.size();
      longint unsigned begin_cycle = sfl_tb_log::cycle;
      sfl_tb_snoop_answer_t answer;
      if (env.l2.dir(lines[i]).owner != 0) begin
        sfl_tb_log::error($sformatf("pm2: line %h was not granted E after its load", lines[i]));
        continue;
      end
      while (!env.l2.inject(0, lines[i], SNP_TO_INVALID, "clean E")) env.step();
      while (env.l2.answers.size() == answers_before && sfl_tb_log::cycle - begin_cycle < 100) env.step();
      if (env.l2.answers.size() == answers_before) begin
        sfl_tb_log::error($sformatf("pm2: no answer to SnpToInvalid of line %h", lines[i]));
        continue;
      end
      answer = env.l2.answers[$];
      sfl_tb_log::info($sformatf("pm2: line %h answered %s with data %0d after %0d cycles", lines[i],
                                 answer.state.name(), answer.has_data, answer.cycle - begin_cycle));
      if (answer.line != lines[i] || answer.state != MESI_I || !answer.has_data)
        sfl_tb_log::error($sformatf("pm2: SnpToInvalid of clean E line %h answered %s, data %0d; expected I with data",
                                    lines[i], answer.state.name(), answer.has_data));
    end

    // Load every line again and check the values
    foreach (lines[i]) void'(list.load({16'h0, lines[i], 6'h0} + 64'($urandom_range(7) * 8), SIZE_D, 0));
    run_stimulus(0, list);
    env.wait_quiet(100, 20000);
    finish_run();
  endtask

  `include "sfl_tb_tests_dtlb_smoke.svh"
  `include "sfl_tb_tests_cfg_smoke.svh"

  // -------------------------------------------------------------------------
  // Model self-checks
  // -------------------------------------------------------------------------

`include "sfl_tb_tests_xlate.svh"
`include "sfl_tb_tests_amo.svh"
`include "sfl_tb_tests_amo_smoke.svh"

endclass

`include "sfl_tb_tests_cfg.svh"
`include "sfl_tb_tests_sb.svh"
`include "sfl_tb_tests_order.svh"
`include "sfl_tb_tests_mdp.svh"
`include "sfl_tb_tests_mutants.svh"
`include "sfl_tb_tests_bounds.svh"
`include "sfl_tb_tests_fwd.svh"
`include "sfl_tb_tests_pressure.svh"
`include "sfl_tb_tests_snoop.svh"
`include "sfl_tb_tests_holds.svh"
`include "sfl_tb_tests_storm.svh"
`include "sfl_tb_tests_review.svh"
`include "sfl_tb_tests_corner.svh"
`include "sfl_tb_tests_holdoff.svh"
`include "sfl_tb_tests_worst.svh"
`include "sfl_tb_tests_lock.svh"
`include "sfl_tb_tests_lock_bound.svh"
`include "sfl_tb_tests_lock_worst.svh"
`include "sfl_tb_tests_join.svh"
`include "sfl_tb_tests_mshr.svh"
`include "sfl_tb_tests_xlate_faults.svh"
`include "sfl_tb_tests_coh_faults.svh"
`include "sfl_tb_tests_walk_wait.svh"
`include "sfl_tb_tests_ways.svh"
