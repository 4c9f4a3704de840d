// Ordering boundary and load hold tests

class sfl_tb_order_tests extends sfl_tb_sb_tests;
  // Port events by op order
  longint unsigned first_writeback[longint unsigned];
  longint unsigned result_cycle[longint unsigned];
  sfl_tb_op watched[$];
  longint unsigned left_cycle[longint unsigned];

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_order();
    case (name)
      "sb_epoch_amo": boundary_order("amo");
      "sb_epoch_lr": boundary_order("lr");
      "sb_epoch_sc": boundary_order("sc");
      "sb_epoch_release": boundary_order("release");
      "sb_epoch_sfence": boundary_order("sfence");
      "sb_epoch_cbo_clean": boundary_order("cbo_clean");
      "sb_epoch_cbo_flush": boundary_order("cbo_flush");
      "sb_epoch_cbo_inval": boundary_order("cbo_inval");
      "ld_hold_fence_acquire": load_holds();
      "tso_snoop_at_retire": snoop_at_retire();
      "dr05_sb_head_snoop": sb_head_snoop();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Port event recorder
  // -------------------------------------------------------------------------

  task tick();
    super.tick();
    record_events();
  endtask

  function void record_events();
    virtual sfl_lsu_if vif = harts[0];
    sfl_tb_core core = env.cores[0];
    if (vif.rst_n !== 1'b1) return;

    // Record the first writeback and the atomic result of each op
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (vif.ld_wb_valid[p] !== 1'b1 || !core.by_rob.exists(int'(vif.ld_wb[p].rob))) continue;
      begin
        sfl_tb_op op = core.by_rob[int'(vif.ld_wb[p].rob)];
        if (!first_writeback.exists(op.order)) first_writeback[op.order] = sfl_tb_log::cycle;
      end
    end
    if (vif.amo_done_valid === 1'b1 && core.by_rob.exists(int'(vif.amo_done.rob))) begin
      sfl_tb_op op = core.by_rob[int'(vif.amo_done.rob)];
      if (!result_cycle.exists(op.order)) result_cycle[op.order] = sfl_tb_log::cycle;
    end

    // Note the cycle in which each watched op left the core's window
    foreach (watched[i])
      if (!left_cycle.exists(watched[i].order) && left_core(0, watched[i]))
        left_cycle[watched[i].order] = sfl_tb_log::cycle;
  endfunction

  function void watch(sfl_tb_op op);
    watched.push_back(op);
  endfunction

  // -------------------------------------------------------------------------
  // Store buffer epochs closed by atomics, CBOs and SFENCE.VMA
  // -------------------------------------------------------------------------

  function logic [63:0] slow_store_addr(logic [41:0] lines[$]);
    return {16'h0, lines[$urandom_range(lines.size() - 1)], 3'($urandom()), 3'b000};
  endfunction

  // Add the op that closes the epoch in the middle of a group
  function void add_boundary(sfl_tb_list_stimulus list, string kind, int g, logic [63:0] atomic_addr,
                             logic [41:0] cbo_lines[$]);
    case (kind)
      "amo": void'(add_amo(list, amo_op_e'($urandom_range(8)), atomic_addr, SIZE_D, sfl_tb_random::word(),
                           $urandom_range(1), $urandom_range(1)));
      "lr": void'(add_lr(list, atomic_addr, SIZE_D, $urandom_range(1), $urandom_range(1)));
      "sc": void'(add_sc(list, atomic_addr, SIZE_D, sfl_tb_random::word(), $urandom_range(1), $urandom_range(1)));
      "release": begin
        if (g % 2 == 0) void'(add_amo(list, amo_op_e'($urandom_range(8)), atomic_addr, SIZE_D, sfl_tb_random::word(),
                                      0, 1));
        else void'(add_sc(list, atomic_addr, SIZE_D, sfl_tb_random::word(), 0, 1));
      end
      "cbo_clean", "cbo_flush", "cbo_inval": begin
        cbo_op_e cbo_op = kind == "cbo_clean" ? CBO_CLEAN : kind == "cbo_flush" ? CBO_FLUSH : CBO_INVAL;
        void'(add_cbo(list, cbo_op, {16'h0, cbo_lines[$urandom_range(cbo_lines.size() - 1)], 6'($urandom())}));
      end
      default: ;
    endcase
  endfunction

  // Stores to slow lines, a boundary, then stores to owned lines, while snoops expose what became visible
  task boundary_order(string kind);
    logic [41:0] slow_lines[$];
    logic [41:0] fast_lines[$];
    logic [41:0] atomic_lines[$];
    logic [41:0] all_lines[$];
    int unsigned counter = 0;
    int unsigned sfence_waits[$];
    new_env();
    quiet_core(0);
    env.cores[0].keep_retired = 0;
    env.cores[0].log_commits = 1;
    env.cores[0].knobs.dispatch_idle_pct = 10;
    env.cores[0].knobs.issue_delay_max = 3;
    // The core model counts a reservation as lost only at the snoop answer, which can come after an SC that
    // the snoop has already failed, so a failed SC is not checked against the reservation here
    env.cores[0].knobs.sc_strict = 0;
    region(42'h2f0_0000, 24, 1, slow_lines);
    region(42'h2f1_0000, 8, 1, fast_lines);
    region(42'h2f5_0000, 4, 1, atomic_lines);
    all_lines = slow_lines;
    foreach (fast_lines[i]) all_lines.push_back(fast_lines[i]);
    foreach (atomic_lines[i]) all_lines.push_back(atomic_lines[i]);
    env.l2.line_pool = all_lines;

    // Track no store to the atomic lines, because an AMO or SC overwrites it with a value the checker cannot name
    foreach (atomic_lines[i]) untracked[atomic_lines[i]] = 1;

    // Present SFENCE.VMA through the walker port, which then drives Bare translation in M mode
    if (kind == "sfence") begin
      env.walkers[0].drive_xlate = 1;
      env.walkers[0].hart = 0;
      env.walkers[0].core = env.cores[0];
      env.walkers[0].l2 = env.l2;
    end
    start();
    cfg_init();
    track_order = 1;
    for (int round = 0; round < 4; round++) begin
      mem_model_e model = round % 2 == 0 ? MODEL_RVWMO : MODEL_TSO;
      if (cfg[0].active().model != model) apply_model(0, model);
      sfl_tb_log::info($sformatf("round %0d: %s, boundary %s", round, model.name(), kind));

      // Own the fast and atomic lines and drop the slow ones, so the slow stores wait for ReadUnique
      env.l2.knobs.snoop_pct = 0;
      env.l2.knobs.latency = 30;
      warm_lines(0, fast_lines, 1);
      warm_lines(0, atomic_lines, 1);
      foreach (slow_lines[i])
        if (env.l2.dir(slow_lines[i]).owner == 0 || env.l2.dir(slow_lines[i]).sharers[0])
          while (!env.l2.inject(0, slow_lines[i], SNP_TO_INVALID, "drop")) tick();
      quiet();
      env.l2.knobs.latency = 60 + 20 * (round % 3);
      env.l2.knobs.snoop_pct = 6;
      env.l2.knobs.snoop_held_weight = 6;
      env.l2.knobs.snoop_absent_weight = 0;

      if (kind == "sfence") sfence_groups(round, slow_lines, fast_lines, counter, sfence_waits);
      else begin
        sfl_tb_list_stimulus list = new();
        for (int g = 0; g < 24; g++) begin
          int unsigned slow_count = $urandom_range(1, 3);
          int unsigned fast_count = $urandom_range(1, 3);
          logic [63:0] atomic_addr = {16'h0, atomic_lines[$urandom_range(atomic_lines.size() - 1)], 3'($urandom()),
                                      3'b000};
          logic [41:0] cbo_lines[$];

          // Aim each CBO at a slow or a fast line, so that a flush can meet the stores on either side
          cbo_lines = sfl_tb_random::chance(50) ? slow_lines : fast_lines;
          if (kind == "sc" || (kind == "release" && g % 2 == 1))
            void'(add_lr(list, atomic_addr, SIZE_D, $urandom_range(1), 0));
          for (int k = 0; k < slow_count; k++)
            void'(list.add(MOP_STORE, slow_store_addr(slow_lines), SIZE_D, {8'hb1, 24'(round), 32'(++counter)},
                           $urandom_range(2), $urandom_range(2)));
          add_boundary(list, kind, g, atomic_addr, cbo_lines);
          for (int k = 0; k < fast_count; k++)
            void'(list.add(MOP_STORE, slow_store_addr(fast_lines), SIZE_D, {8'hb1, 24'(round), 32'(++counter)},
                           $urandom_range(2), $urandom_range(2)));
          if (sfl_tb_random::chance(30)) void'(list.load(slow_store_addr(fast_lines), SIZE_D));
        end
        start_list(0, list);
        run_idle();
      end
      env.l2.knobs.snoop_pct = 0;
      quiet();
    end
    if (kind == "sfence") begin
      int unsigned worst = 0;
      foreach (sfence_waits[i]) if (sfence_waits[i] > worst) worst = sfence_waits[i];
      sfl_tb_log::info($sformatf("sfence: %0d SFENCE.VMA handshakes, at most %0d cycles from request to ready",
                                 sfence_waits.size(), worst));
    end
    if (kind inside {"sc", "release"})
      sfl_tb_log::info($sformatf("SC results: %0d succeeded, %0d failed", env.cores[0].sc_results[0],
                                 env.cores[0].sc_results[1]));
    report_order();
    if (decided_checks == 0) sfl_tb_log::error("order: no visibility check could be decided at the L2");
    finish_run();
  endtask

  // Per group: slow stores commit, SFENCE.VMA is presented with the fast stores dispatched and not issued
  task sfence_groups(int round, logic [41:0] slow_lines[$], logic [41:0] fast_lines[$], ref int unsigned counter,
                     ref int unsigned sfence_waits[$]);
    sfl_tb_walker walker = env.walkers[0];
    for (int g = 0; g < 24; g++) begin
      sfl_tb_list_stimulus list = new();
      sfl_tb_op older[$];
      sfl_tb_op younger[$];
      int unsigned slow_count = $urandom_range(1, 3);
      int unsigned fast_count = $urandom_range(1, 3);
      int unsigned done_before = walker.sfences_done;
      longint unsigned request_cycle;
      bit waiting;
      for (int k = 0; k < slow_count; k++)
        older.push_back(list.add(MOP_STORE, slow_store_addr(slow_lines), SIZE_D, {8'hb1, 24'(round), 32'(++counter)},
                                 $urandom_range(2), $urandom_range(2)));
      for (int k = 0; k < fast_count; k++)
        younger.push_back(list.add(MOP_STORE, slow_store_addr(fast_lines), SIZE_D,
                                   {8'hb1, 24'(round), 32'(++counter)}, hold, 0));
      start_list(0, list);

      // Wait until every older store has committed
      do begin
        waiting = 0;
        foreach (older[i]) if (!left_core(0, older[i])) waiting = 1;
        if (waiting) tick();
      end while (waiting);

      // Present the fence and check the slow lines at its handshake
      request_cycle = sfl_tb_log::cycle;
      walker.sfence(0, '0, 0, '0);
      while (walker.sfences_done == done_before) begin
        tick();
        if (sfl_tb_log::cycle - request_cycle > 3000) begin
          sfl_tb_log::error($sformatf("sfence: SFENCE.VMA requested in cycle %0d not accepted within 3000 cycles",
                                      request_cycle));
          void'(walker.sfence_queue.pop_front());
          break;
        end
      end
      sfence_waits.push_back(int'(sfl_tb_log::cycle - request_cycle));
      foreach (env.l2.pending[i]) begin
        sfl_tb_l2_txn txn = env.l2.pending[i];
        if (txn.injected || txn.hart != 0 || txn.state == TXN_DONE || !(txn.op inside {L2_READ_UNIQUE, L2_UPGRADE}))
          continue;
        foreach (older[k])
          if (txn.line == older[k].va[47:6]) begin
            sfl_tb_log::error($sformatf("sfence: SFENCE.VMA accepted in cycle %0d while the %s of line %h for older store %h is open",
                                        walker.sfence_done_cycle, txn.op.name(), txn.line, older[k].data));
            break;
          end
      end
      close_epoch(0, "SFENCE.VMA");

      // Let the younger stores issue only after the handshake
      foreach (younger[i]) release_op(0, younger[i], sfl_tb_log::cycle + 1);
      run_idle();
    end
  endtask

  // -------------------------------------------------------------------------
  // Holds on younger loads
  // -------------------------------------------------------------------------

  // Older misses, a fence or an acquire, then younger loads that hit; each younger load must write back after the release
  task load_holds();
    logic [41:0] hot_lines[$];
    fence_set_t r_only = '{i: 1'b0, o: 1'b0, r: 1'b1, w: 1'b0};
    fence_set_t w_only = '{i: 1'b0, o: 1'b0, r: 1'b0, w: 1'b1};
    string kinds[7] = '{"FENCE R,R", "FENCE R,W", "FENCE.TSO", "LR.aq", "AMO.aq", "SC.aq", "AMO"};
    int unsigned exercised[string];
    int unsigned checked[string];
    int unsigned early[string];
    int unsigned skipped = 0;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.issue_delay_max = 2;
    env.cores[0].knobs.commit_idle_pct = 0;
    region(42'h2f6_0000, 8, 1, hot_lines);
    start();
    cfg_init();
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = pass == 0 ? MODEL_RVWMO : MODEL_TSO;
      apply_model(0, model);
      env.l2.knobs.latency = 30;
      warm_lines(0, hot_lines, 1);
      env.l2.knobs.latency = 80;
      for (int g = 0; g < 84; g++) begin
        sfl_tb_list_stimulus list = new();
        string kind = kinds[g % 7];
        logic [41:0] cold = 42'h2f7_0000 + 42'(pass * 512 + g * 4);
        logic [63:0] atomic_addr = {16'h0, hot_lines[g % 8], 3'(g), 3'b000};
        logic [41:0] store_lines[$];
        sfl_tb_op hold_op;
        sfl_tb_op loads[$];
        longint unsigned release_at;
        int unsigned replays_before = env.cores[0].replays;
        bit must_hold = kind != "AMO" || model == MODEL_TSO;

        // Miss with two older stores and an older load
        for (int k = 0; k < 2; k++) begin
          store_lines.push_back(cold + 42'(k));
          void'(list.store({16'h0, cold + 42'(k), 3'($urandom()), 3'b000}, SIZE_D, 0, 0));
        end
        void'(list.load({16'h0, cold + 42'd2, 6'h0}, SIZE_D, 0));

        // Add the op that holds the younger loads
        case (kind)
          "FENCE R,R": hold_op = add_fence(list, r_only, r_only);
          "FENCE R,W": hold_op = add_fence(list, r_only, w_only);
          "FENCE.TSO": hold_op = list.add(MOP_FENCE_TSO, '0, SIZE_D);
          "LR.aq": hold_op = add_lr(list, atomic_addr, SIZE_D, 1, 0, 0);
          "AMO.aq": hold_op = add_amo(list, amo_op_e'($urandom_range(8)), atomic_addr, SIZE_D, sfl_tb_random::word(), 1,
                                      0, 0);
          "SC.aq": begin
            void'(add_lr(list, atomic_addr, SIZE_D, 0, 0, 0));
            hold_op = add_sc(list, atomic_addr, SIZE_D, sfl_tb_random::word(), 1, 0, 0);
          end
          default: hold_op = add_amo(list, amo_op_e'($urandom_range(8)), atomic_addr, SIZE_D, sfl_tb_random::word(), 0,
                                     0, 0);
        endcase
        watch(hold_op);

        // Load hot lines behind it, away from the atomic's word
        for (int k = 0; k < 3; k++)
          loads.push_back(list.load({16'h0, hot_lines[(g + 1 + k) % 8], 3'(k + 2), 3'b000}, SIZE_D, 0));
        start_list(0, list);
        run_idle();
        quiet();

        // Find the release point the hold table gives
        if (hold_op.mtype inside {MOP_FENCE, MOP_FENCE_TSO}) begin
          release_at = left_cycle.exists(hold_op.order) ? left_cycle[hold_op.order] : 0;
          foreach (store_lines[k])
            if (env.l2.fill_done_cycle.exists(store_lines[k]) && env.l2.fill_done_cycle[store_lines[k]] > release_at)
              release_at = env.l2.fill_done_cycle[store_lines[k]];
        end else begin
          release_at = result_cycle.exists(hold_op.order) ? result_cycle[hold_op.order] : 0;
        end
        if (release_at == 0) begin
          sfl_tb_log::error($sformatf("hold %s: no commit or result seen for %s", kind, hold_op.describe()));
          continue;
        end
        if (env.cores[0].replays != replays_before) begin
          skipped++;
          continue;
        end

        // Check every younger load against it
        foreach (loads[k]) begin
          longint unsigned first_wb;
          if (!first_writeback.exists(loads[k].order)) begin
            sfl_tb_log::error($sformatf("hold %s: younger load %h never wrote back", kind, loads[k].va));
            continue;
          end
          first_wb = first_writeback[loads[k].order];
          checked[kind]++;
          if (loads[k].addr_issue_cycle < release_at) exercised[kind]++;
          if (first_wb > release_at) continue;
          early[kind]++;
          if (must_hold)
            sfl_tb_log::error($sformatf("hold %s (%s): younger load of %h issued in cycle %0d wrote back in cycle %0d, before the release in cycle %0d",
                                        kind, model.name(), loads[k].va, loads[k].addr_issue_cycle, first_wb,
                                        release_at));
        end
      end
      foreach (kinds[i])
        sfl_tb_log::info($sformatf("hold %s, %s: %0d younger loads checked, %0d issued before the release, %0d wrote back before it",
                                   kinds[i], model.name(), checked[kinds[i]], exercised[kinds[i]], early[kinds[i]]));
      foreach (kinds[i]) if (kinds[i] != "AMO" && exercised[kinds[i]] == 0)
        sfl_tb_log::error($sformatf("hold %s, %s: no younger load issued before the release, so the hold was not exercised",
                                    kinds[i], model.name()));
      exercised.delete();
      checked.delete();
      early.delete();
    end
    if (skipped != 0) sfl_tb_log::info($sformatf("hold: %0d groups with a replay were not checked", skipped));
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // TSO invalidation around the retire of a performed load
  // -------------------------------------------------------------------------

  // Older load Y held from issue, younger load X performed; SnpToInvalid of X swept around the retire
  task snoop_at_retire();
    int unsigned outcomes[int][string];
    int unsigned must_replay = 0;
    int unsigned must_keep = 0;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    start();
    cfg_init();
    apply_model(0, MODEL_TSO);
    for (int round = 0; round < 68; round++) begin
      int planned = -14 + round % 17;
      logic [41:0] x_line = 42'h2f8_0000 + 42'(round * 2);
      logic [41:0] y_line = x_line + 1;
      logic [41:0] both[$];
      logic [63:0] x_addr = {16'h0, x_line, 3'(round), 3'b000};
      logic [63:0] y_addr = {16'h0, y_line, 6'h0};
      logic [63:0] old_value;
      logic [63:0] new_value;
      sfl_tb_list_stimulus list = new();
      sfl_tb_op older;
      sfl_tb_op younger;
      sfl_tb_op current;
      sfl_tb_op younger_done;
      longint unsigned issue_at;
      longint unsigned snoop_at;
      longint unsigned presented = 0;
      longint unsigned accepted = 0;
      longint unsigned answered = 0;
      longint unsigned retired = 0;
      longint unsigned older_wb = 0;
      longint unsigned begin_cycle;
      int unsigned answers_before;
      bit sent = 0;
      bit named = 0;
      int offset;
      string outcome;

      // Bring both lines in and place a new value for X behind the snoop
      both.push_back(x_line);
      both.push_back(y_line);
      warm_lines(0, both, 0);
      old_value = env.l2_memory.read_bytes(x_addr[47:0], 8);
      new_value = ~old_value ^ 64'(round);
      env.refmodel.mark_unknown(0, x_line);
      env.l2.write_after_snoop[x_line] = with_word(x_line, x_addr[5:3], new_value);

      older = list.load(y_addr, SIZE_D, hold);
      younger = list.load(x_addr, SIZE_D, 0);
      watch(older);
      watch(younger);
      start_list(0, list);
      begin_cycle = sfl_tb_log::cycle;
      do begin
        tick();
        current = live(0, younger);
        if (sfl_tb_log::cycle - begin_cycle > 2000) begin
          sfl_tb_log::error($sformatf("retire round %0d: younger load of %h did not perform", round, x_addr));
          break;
        end
      end while (current == null || !current.done);

      // Release the older load, which hits, so the pair retires five cycles after its issue
      issue_at = sfl_tb_log::cycle + 20;
      release_op(0, older, issue_at);
      snoop_at = longint'(issue_at) + 5 + planned;
      answers_before = env.l2.answers.size();
      while (!env.cores[0].idle() || !sent) begin
        if (!sent && sfl_tb_log::cycle + 1 >= snoop_at) sent = env.l2.inject(0, x_line, SNP_TO_INVALID, "at retire");
        tick();
        if (harts[0].l2_snp_valid === 1'b1 && harts[0].l2_snp.addr == x_line) begin
          if (presented == 0) presented = sfl_tb_log::cycle;
          if (accepted == 0 && harts[0].l2_snp_ready === 1'b1) accepted = sfl_tb_log::cycle;
        end
        if (answered == 0 && env.l2.answers.size() > answers_before) answered = env.l2.answers[answers_before].cycle;
        current = live(0, younger);
        if (harts[0].replay_valid === 1'b1 && current != null && current.dispatched && harts[0].replay_rob == current.rob)
          named = 1;
        if (older_wb == 0 && first_writeback.exists(older.order)) older_wb = first_writeback[older.order];
        if (sfl_tb_log::cycle - begin_cycle > 20000) begin
          sfl_tb_log::error($sformatf("retire round %0d: the round did not finish", round));
          break;
        end
      end

      // Wait for the answer when the load retired first
      while (env.l2.answers.size() == answers_before && sfl_tb_log::cycle - begin_cycle < 20000) tick();
      if (env.l2.answers.size() > answers_before) answered = env.l2.answers[answers_before].cycle;
      quiet();
      retired = left_cycle.exists(older.order) ? left_cycle[older.order] : 0;
      younger_done = retired_op(0, younger);
      if (younger_done == null || retired == 0 || presented == 0 || answered == 0) begin
        sfl_tb_log::error($sformatf("retire round %0d: incomplete (retired %0d, snoop presented %0d, answered %0d)",
                                    round, retired, presented, answered));
        continue;
      end
      offset = int'(presented) - int'(retired);
      outcome = younger_done.seen == new_value ? "new" : younger_done.seen == old_value ? "old" : "other";

      // Check the outcome the lost-line rule gives for this timing
      if (outcome == "other")
        sfl_tb_log::error($sformatf("retire round %0d: load of %h retired with %h, neither the old %h nor the new %h",
                                    round, x_addr, younger_done.seen, old_value, new_value));
      else if (answered + 2 <= older_wb) begin
        must_replay++;
        if (outcome != "new" || !named)
          sfl_tb_log::error($sformatf("retire round %0d (TSO): SnpToInvalid of %h presented in cycle %0d, answered in cycle %0d, while the older load of %h wrote back only in cycle %0d; the younger load retired with %s (%h) and was %snamed for replay, expected a replay and the new value %h",
                                      round, x_addr, presented, answered, y_addr, older_wb, outcome,
                                      younger_done.seen, named ? string'("") : string'("not "), new_value));
      end else if (accepted >= retired) begin
        must_keep++;
        if (outcome != "old" || named)
          sfl_tb_log::error($sformatf("retire round %0d (TSO): SnpToInvalid of %h accepted in cycle %0d, after the load retired in cycle %0d; the load ended with %s (%h) and was %snamed for replay, expected the old value %h",
                                      round, x_addr, accepted, retired, outcome, younger_done.seen,
                                      named ? string'("") : string'("not "), old_value));
      end else if (named != (outcome == "new")) begin
        sfl_tb_log::error($sformatf("retire round %0d (TSO): load of %h %s named for replay but retired with the %s value",
                                    round, x_addr, named ? string'("was") : string'("was not"), outcome));
      end
      outcomes[offset][$sformatf("%s%s", outcome, named ? string'(" after a replay") : string'(""))]++;
      sfl_tb_log::info($sformatf("retire round %0d: snoop presented %0d cycles from the retire (accepted %0d, answered %0d, older load written back %0d): %s%s",
                                 round, offset, int'(accepted) - int'(retired), int'(answered) - int'(retired),
                                 int'(older_wb) - int'(retired), outcome, named ? string'(" after a replay") : string'("")));
    end
    foreach (outcomes[o])
      foreach (outcomes[o][text])
        sfl_tb_log::info($sformatf("retire: snoop presented %0d cycles from the retire: %s in %0d rounds", o, text,
                                   outcomes[o][text]));
    for (int o = -2; o <= 2; o++)
      if (!outcomes.exists(o)) sfl_tb_log::error($sformatf("retire: offset %0d from the retire was never reached", o));
    sfl_tb_log::info($sformatf("retire: %0d rounds had to replay, %0d had to keep the old value", must_replay,
                               must_keep));
    if (must_replay == 0 || must_keep == 0)
      sfl_tb_log::error("retire: the sweep did not reach both a forced replay and a retire ahead of the snoop");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Store buffer head against a snoop after every fill
  // -------------------------------------------------------------------------

  // One LSU; the injector snoops the line a few cycles after each fill, as a steady writer on another hart would
  task sb_head_snoop();
    logic [41:0] line = 42'h2f9_0000;
    logic [63:0] addr = {16'h0, line, 6'h0};
    logic [63:0] values[$];
    longint unsigned commit_cycle[$];
    int unsigned committed = 0;
    int unsigned visible = 0;
    int unsigned armed = 0;
    int unsigned fills = 0;
    int unsigned snoops = 0;
    int unsigned fills_waiting = 0;
    int unsigned worst_fills = 0;
    longint unsigned last_fill = 0;
    longint unsigned snoop_due = 0;
    int unsigned answers_seen_here;
    new_env();
    env.watchdog_cycles = 1000;
    env.cores[0].log_commits = 1;
    env.cores[0].knobs.issue_delay_max = 3;
    env.l2.knobs.latency = 30;
    env.l2.knobs.ack_latency = 30;
    start();
    cfg_init();
    for (int round = 0; round < 2; round++) begin
      sfl_tb_list_stimulus list = new();
      mem_model_e model = round == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      sfl_tb_log::info($sformatf("head round %0d: %s", round, model.name()));
      for (int k = 0; k < 80; k++) begin
        logic [63:0] value = {8'hd5, 8'(round), 16'h0, 32'(k + 1)};
        void'(list.add(MOP_STORE, addr, SIZE_D, value, 0, 0));
        void'(list.add(MOP_FENCE, '0, SIZE_D));
        values.push_back(value);
      end
      start_list(0, list);
      answers_seen_here = env.l2.answers.size();
      while (hart_busy(0)) begin
        tick();

        // Follow the commits of the store
        while (env.cores[0].committed_ops.size() != 0) begin
          sfl_tb_op op = env.cores[0].committed_ops.pop_front();
          if (op.mtype == MOP_STORE) begin
            committed++;
            commit_cycle.push_back(sfl_tb_log::cycle);
          end
        end

        // Arm the check of the oldest unseen store at each fill, and snoop a few cycles later
        if (env.l2.fill_done_cycle.exists(line) && env.l2.fill_done_cycle[line] != last_fill) begin
          last_fill = env.l2.fill_done_cycle[line];
          fills++;
          fills_waiting++;
          snoop_due = sfl_tb_log::cycle + sfl_tb_random::range(1, 8);
          if (committed > visible && armed == 0) armed = visible + 1;
        end
        if (snoop_due != 0 && sfl_tb_log::cycle >= snoop_due &&
            env.l2.inject(0, line, sfl_tb_random::chance(75) ? SNP_TO_INVALID : SNP_TO_SHARED, "after fill")) begin
          snoop_due = 0;
          snoops++;
        end

        // Read the word after each answer of the line
        while (answers_seen_here < env.l2.answers.size()) begin
          sfl_tb_snoop_answer_t answer = env.l2.answers[answers_seen_here++];
          logic [63:0] word;
          if (answer.line != line) continue;
          word = env.l2_memory.read_bytes(addr[47:0], 8);
          foreach (values[i])
            if (values[i] == word && i + 1 > visible) begin
              if (fills_waiting > worst_fills) worst_fills = fills_waiting;
              fills_waiting = 0;
              visible = i + 1;
            end
          if (armed != 0 && visible < armed)
            sfl_tb_log::error($sformatf("head: store %0d of %h (value %h, committed in cycle %0d) is not in the snoop answer of cycle %0d, the first after the fill of cycle %0d",
                                        armed, addr, values[armed - 1], commit_cycle[armed - 1], answer.cycle, last_fill));
          armed = 0;
        end
      end
      quiet();
    end
    $display("MEASURE dr05 store side on one LSU: %0d stores, %0d fills, %0d snoops after a fill, at most %0d fills of the line before the next store became visible, worst snoop answer %0d cycles (budget 40)",
             values.size(), fills, snoops, worst_fills, env.l2.max_snoop_response);
    if (snoops == 0) sfl_tb_log::error("head: no snoop followed a fill, so the case was not reached");
    finish_run();
  endtask
endclass
