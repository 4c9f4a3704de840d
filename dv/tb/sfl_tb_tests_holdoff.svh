// Response hold-off and write priority tests

class sfl_tb_holdoff_tests extends sfl_tb_review_tests;
  localparam longint unsigned NEVER = 64'h0000_00ff_ffff_ffff;
  localparam int unsigned NEVER_LATENCY = 32'h0fff_ffff;

  int unsigned answers_over_30;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
    next_line = 42'h3a0_0000;
  endfunction

  task run_holdoff();
    case (name)
      "snoop_next_entry_way": next_entry_way();
      "snoop_late_accept_fill": late_accept_fill();
      "snoop_sc_read_fill": sc_read_fill(0);
      "snoop_sc_read_fill_burst": sc_read_fill(1);
      "snoop_holdoff_stream_mh": holdoff_stream_mh();
      "reset_rsp_in_flight": reset_rsp_in_flight();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  // Read of a line that waits in the L2 for its latency, or null
  function sfl_tb_l2_txn waiting_read(int h, logic [41:0] line);
    foreach (env.l2.pending[i]) begin
      sfl_tb_l2_txn txn = env.l2.pending[i];
      if (!txn.injected && txn.hart == h && txn.line == line && txn.state == TXN_WAITING) return txn;
    end
    return null;
  endfunction

  // Keep the responses to the reads of some lines back until the test sets their cycles
  task hold_fills(int h, logic [41:0] lines[$], string label, output sfl_tb_l2_txn txns[$]);
    longint unsigned begin_cycle = sfl_tb_log::cycle;
    txns.delete();
    foreach (lines[i]) txns.push_back(null);
    forever begin
      int unsigned left = 0;
      foreach (lines[i]) begin
        if (txns[i] != null) continue;
        txns[i] = waiting_read(h, lines[i]);
        if (txns[i] != null) txns[i].eligible = NEVER;
        else left++;
      end
      if (left == 0) return;
      if (sfl_tb_log::cycle - begin_cycle > 600) begin
        sfl_tb_log::error($sformatf("%s: %0d of %0d reads did not reach the L2 within 600 cycles", label, left,
                                    lines.size()));
        env.watchdog("a read that the test waits for was not sent");
        return;
      end
      tick();
      if (env.stopped) return;
    end
  endtask

  task hold_fill(int h, logic [41:0] line, string label, output sfl_tb_l2_txn txn);
    logic [41:0] one[$];
    sfl_tb_l2_txn txns[$];
    one.push_back(line);
    hold_fills(h, one, label, txns);
    txn = txns.size() != 0 ? txns[0] : null;
  endtask

  // Cycle in which the hart's snoop of a line was first presented, from a cycle on, or 0
  function longint unsigned presented_at(int h, logic [41:0] line, longint unsigned since);
    foreach (env.l2.ports[h].snoop_open[id])
      if (env.l2.ports[h].snoop_open[id].snoop.addr == line && env.l2.ports[h].snoop_open[id].presented >= since)
        return env.l2.ports[h].snoop_open[id].presented;
    foreach (env.l2.waits[i])
      if (env.l2.waits[i].hart == h && env.l2.waits[i].line == line && env.l2.waits[i].presented >= since)
        return env.l2.waits[i].presented;
    return 0;
  endfunction

  // Count the answers above 30 cycles, which only a forced lookup sent back or stacked snoops give
  function void count_long(int unsigned first, longint unsigned since);
    for (int i = first; i < env.l2.waits.size(); i++)
      if (env.l2.waits[i].presented >= since && env.l2.waits[i].wait_cycles > 30) answers_over_30++;
  endfunction

  function void report_response_wait();
    $display("MEASURE largest L2 response wait: %0d cycles (limit %0d), %0d cycles with a snoop deferred behind a waiting response",
             env.l2.max_rsp_wait, env.l2.knobs.rsp_wait_limit, env.l2.snoops_deferred);
  endfunction

  function sfl_tb_op store_fence(sfl_tb_list_stimulus list);
    sfl_tb_op fence = list.add(MOP_FENCE, '0, SIZE_D);
    fence.fence_pred = '{i: 1'b0, o: 1'b0, r: 1'b0, w: 1'b1};
    fence.fence_succ = '{i: 1'b0, o: 1'b0, r: 1'b0, w: 1'b1};
    return fence;
  endfunction

  // -------------------------------------------------------------------------
  // Forced snoop sent back by an entry, with the next entry of another set ready
  // -------------------------------------------------------------------------

  // One way is enabled, so every line of a round shares the way. An LR
  // reserves line X and its SC waits for data, so the reservation sends the
  // snoop of X back for up to 8 cycles. Two or three snoops of other owned
  // lines go just ahead of it, so its budget is spent in cycle 11 or 5 of
  // its answer time, while the reservation still holds it. The stores of an
  // entry of five to eight partial words of X get their data 8 to 0 cycles
  // before that cycle, so the entry starts writing around the budget end,
  // and up to two fills of prefetches sent ahead of the LR are presented 3
  // and 1 cycles before it into the same way to refuse its words.
  // Prefetches are used because a load that misses behind the stores with
  // held data does not send its read. A full entry of line Z, owned in
  // another set, follows in order, so it is ready to start when the forced
  // lookup is repeated.
  task next_entry_way();
    int way = (int'(seed) + 1) % 8;
    int unsigned largest_by[string];
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    start();
    cfg_init();
    apply_ways(0, 8'(1 << way));
    sfl_tb_log::info($sformatf("next entry: only way %0d enabled", way));
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int step = 0; step < 10; step++) begin
        logic [41:0] line = fresh_line();
        logic [41:0] next_entry = fresh_line();
        logic [41:0] cold[$];
        logic [41:0] owned[$];
        int unsigned ahead = 2 + step % 2;
        int spent = 23 - 6 * int'(ahead);
        int lead = 8 - 2 * (step / 2) + int'(seed) % 2;
        int unsigned extra = (step / 2 + pass) % 3;
        int unsigned words = 5 + (step + int'(seed)) % 4;
        int unsigned first = env.l2.waits.size();
        l2_snp_op_e op = (step / 2 + pass) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
        sfl_tb_list_stimulus list = new();
        sfl_tb_op lr;
        sfl_tb_op sc;
        sfl_tb_op partial[$];
        sfl_tb_l2_txn fills[$];
        longint unsigned begin_cycle;
        longint unsigned snoop_from;
        longint unsigned budget_end;
        longint unsigned presented;
        int unsigned largest;
        string key = $sformatf("%s, %0d snoops ahead", model.name(), ahead);
        string label;
        rounds++;
        label = $sformatf("%s, %s, %0d snoops ahead, %0d partial words with data %0d cycles before the budget end, %0d more fills",
                          model.name(), op.name(), ahead, words, lead, extra);

        // Own X, Z and the lines of the snoops ahead
        owned.push_back(line);
        owned.push_back(next_entry);
        for (int i = 0; i < int'(ahead); i++) owned.push_back(fresh_line());
        warm_lines(0, owned, 1);

        // Prefetch cold lines, reserve X, then queue the partial entry of X and the full entry of Z
        for (int i = 0; i < int'(extra); i++) begin
          cold.push_back(fresh_line());
          void'(add_prefetch(list, {16'h0, cold[i], 6'h8}, 0, 0));
        end
        lr = add_lr(list, {16'h0, line, 6'h0}, SIZE_D);
        for (int w = 0; w < int'(words); w++)
          partial.push_back(list.store({16'h0, line, 3'(w), 3'((w * 3 + step) % 8)}, SIZE_B, 0, hold));
        if (model == MODEL_RVWMO) void'(store_fence(list));
        for (int w = 0; w < 8; w++) void'(list.store({16'h0, next_entry, 3'(w), 3'b000}, SIZE_D, 0, 0));
        sc = list.add(MOP_SC, {16'h0, line, 6'h0}, SIZE_D, sfl_tb_random::word(), 0, hold);
        start_list(0, list);
        begin_cycle = sfl_tb_log::cycle;
        if (extra != 0) hold_fills(0, cold, label, fills);
        if (env.stopped) return;
        while (!lr.done) begin
          tick();
          if (env.stopped) return;
          if (sfl_tb_log::cycle - begin_cycle > 1000) begin
            sfl_tb_log::error($sformatf("next entry: %s: the LR did not finish within 1000 cycles", label));
            env.watchdog("the LR of a round did not finish");
            return;
          end
        end

        // Present the snoops ahead and the snoop of X, and set the partial words and the fills against its budget end
        snoop_from = sfl_tb_log::cycle + 1;
        budget_end = snoop_from + longint'(ahead) + longint'(spent);
        foreach (partial[i]) release_data(0, partial[i], budget_end - longint'(lead));
        foreach (fills[i]) fills[i].eligible = budget_end - 3 + longint'(2 * i);
        release_data(0, sc, budget_end + 60);
        send_ahead(owned[2:$], ahead, "ahead of the reserved line");
        void'(env.l2.inject(0, line, op, "reserved line with a partial entry"));
        settle(first, line, snoop_from, label);
        if (env.stopped) return;
        presented = presented_at(0, line, snoop_from);
        if (presented != snoop_from + longint'(ahead))
          sfl_tb_log::error($sformatf("next entry: %s: the snoop of X was presented %0d cycles after the first snoop ahead",
                                      label, int'(presented) - int'(snoop_from)));

        // Record the answers
        largest = check_round(first, snoop_from, label);
        count_long(first, snoop_from);
        if (!largest_by.exists(key) || largest > largest_by[key]) largest_by[key] = largest;
        sfl_tb_log::info($sformatf("next entry: %s: answer of X %0d, largest answer %0d", label,
                                   env.l2.waits[env.l2.waits.size() - 1].line == line ?
                                   env.l2.waits[env.l2.waits.size() - 1].wait_cycles : 0, largest));
        quiet();
      end
    end
    foreach (largest_by[k]) sfl_tb_log::info($sformatf("next entry: %s: largest answer %0d", k, largest_by[k]));
    sfl_tb_log::info($sformatf("next entry: %0d answers above 30 cycles", answers_over_30));
    report("forced lookup sent back by an entry, next entry of another set in the same way");
    report_response_wait();
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // SC line read beside fill beats in its way
  // -------------------------------------------------------------------------

  // One way is enabled, so every line of a round shares the way. An LR of a
  // cold line X reserves it while its SC waits for data, and a lone snoop of
  // X is presented as soon as X's fill is done, so the after-fill hold and
  // the reservation send it back until its budget runs out. The SC's data
  // comes 0 to 35 cycles after the snoop, which sweeps the SC's read past
  // the budget end in cycle 23. The fill of a prefetched cold line, sent
  // ahead of the LR, is presented so that its last beat is written into the
  // way in cycle 23, one cycle before it or one after, or no fill is sent.
  // With burst set, three fills are presented back to back in each group,
  // their last beat written 1, 8 or 15 cycles before the budget end, so that
  // an earlier SC read waits for six beats.
  task sc_read_fill(bit burst);
    int way = (int'(seed) + 4) % 8;
    int unsigned largest_by[string];
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    start();
    cfg_init();
    apply_ways(0, 8'(1 << way));
    sfl_tb_log::info($sformatf("sc read fill: only way %0d enabled", way));
    for (int shift = burst ? -1 : -2; shift <= 1; shift++) begin
      bit with_fill = shift != -2;
      int unsigned fill_count = burst ? 3 : 1;
      int lead = burst ? 2 * (fill_count - 1) + 8 * (shift + 1) : 0;
      for (int delay = 0; delay < 36; delay++) begin
        logic [41:0] line = fresh_line();
        logic [41:0] cold[$];
        l2_snp_op_e op = (delay + shift) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
        sfl_tb_list_stimulus list = new();
        sfl_tb_op lr;
        sfl_tb_op sc;
        sfl_tb_op sc_done;
        sfl_tb_l2_txn fills[$];
        int unsigned first = env.l2.waits.size();
        longint unsigned begin_cycle;
        longint unsigned inject_cycle = 0;
        longint unsigned budget_end;
        int unsigned largest;
        string key;
        string label;
        string result;
        rounds++;
        key = with_fill ? $sformatf("%s, last beat in cycle %0d", burst ? string'("three fills") : string'("one fill"),
                                    23 + shift - lead + 2 * (int'(fill_count) - 1)) : string'("no fill");
        label = $sformatf("%s, %s, SC data %0d cycles after the snoop", key, op.name(), delay);

        // Prefetch cold lines, reserve X and hold the SC's data
        if (with_fill) begin
          for (int i = 0; i < int'(fill_count); i++) begin
            cold.push_back(fresh_line());
            void'(add_prefetch(list, {16'h0, cold[i], 6'h8}, 0, 0));
          end
        end
        lr = add_lr(list, {16'h0, line, 6'h0}, SIZE_D);
        sc = list.add(MOP_SC, {16'h0, line, 6'h0}, SIZE_D, sfl_tb_random::word(), 0, hold);
        start_list(0, list);
        begin_cycle = sfl_tb_log::cycle;
        if (with_fill) hold_fills(0, cold, label, fills);
        if (env.stopped) return;

        // Snoop X once its fill is done
        while (inject_cycle == 0) begin
          tick();
          if (env.stopped) return;
          if (sfl_tb_log::cycle - begin_cycle > 2000) begin
            sfl_tb_log::error($sformatf("sc read fill: %s: the fill of line %h did not finish", label, line));
            env.watchdog("the LR's fill did not finish");
            return;
          end
          if (!env.l2.fill_done_cycle.exists(line) || env.l2.fill_done_cycle[line] <= begin_cycle) continue;
          if (env.l2.inject(0, line, op, "reserved line")) inject_cycle = sfl_tb_log::cycle;
        end

        // Set the SC and the fills against the budget end
        budget_end = inject_cycle + 1 + 23;
        foreach (fills[i])
          fills[i].eligible = budget_end - 2 + longint'(shift) - longint'(lead) + longint'(2 * i);
        release_data(0, sc, inject_cycle + longint'(delay));
        settle(first, line, inject_cycle, label);
        if (env.stopped) return;

        // Record the answers and the SC result
        largest = check_round(first, inject_cycle, label);
        count_long(first, inject_cycle);
        if (!largest_by.exists(key) || largest > largest_by[key]) largest_by[key] = largest;
        sc_done = retired_op(0, sc);
        result = sc_done == null ? "SC missing" : sc_done.seen == 0 ? "SC success" : "SC failure";
        sfl_tb_log::info($sformatf("sc read fill: %s: %s in cycle %0d, largest answer %0d", label, result,
                                   sc_done == null ? 0 : int'(sc_done.done_cycle - inject_cycle), largest));
        quiet();
      end
    end
    foreach (largest_by[k]) sfl_tb_log::info($sformatf("sc read fill: %s: largest answer %0d", k, largest_by[k]));
    sfl_tb_log::info($sformatf("sc read fill: %0d answers above 30 cycles", answers_over_30));
    report("SC line read beside fill beats in its way");
    report_response_wait();
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Snoop whose acceptance spends another's budget, with a fill's first beat in that cycle
  // -------------------------------------------------------------------------

  // A reservation sends snoop A back until its budget is spent. Snoop B of
  // another owned line is presented in A's cycle b, from 16 on, so that B,
  // counted from cycle b + 1, spends A's budget. The first beat of a load
  // miss's fill is presented one cycle before, with or one cycle after B.
  task late_accept_fill();
    int unsigned placed = 0;
    int unsigned held_off_rounds = 0;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    start();
    cfg_init();
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int step = 0; step < 9; step++) begin
        int b = step < 3 ? 16 : step < 6 ? 17 : 17 + int'(seed);
        int f = step % 3 - 1;
        logic [41:0] line = fresh_line();
        logic [41:0] other = fresh_line();
        logic [41:0] missed = fresh_line();
        logic [41:0] owned[$];
        l2_snp_op_e op_a = (step + pass) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
        l2_snp_op_e op_b = (step / 2 + pass) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
        sfl_tb_list_stimulus list = new();
        sfl_tb_op lr;
        sfl_tb_op sc;
        sfl_tb_l2_txn fill;
        int unsigned first = env.l2.waits.size();
        longint unsigned begin_cycle;
        longint unsigned presented = 0;
        longint unsigned fill_seen = 0;
        bit fill_held = 0;
        int unsigned largest;
        string label;
        rounds++;
        label = $sformatf("%s, %s of the reserved line, %s of another line in its cycle %0d, fill's first beat in cycle %0d",
                          model.name(), op_a.name(), op_b.name(), b, b + f);

        // Own both snooped lines, reserve the first, hold the SC's data and miss on a third line
        owned.push_back(line);
        owned.push_back(other);
        warm_lines(0, owned, 1);
        lr = add_lr(list, {16'h0, line, 3'(step), 3'b000}, SIZE_D);
        sc = list.add(MOP_SC, {16'h0, line, 3'(step), 3'b000}, SIZE_D, sfl_tb_random::word(), 0, hold);
        void'(list.load({16'h0, missed, 3'(step + 1), 3'b000}, SIZE_D, 0));
        start_list(0, list);
        begin_cycle = sfl_tb_log::cycle;
        hold_fill(0, missed, label, fill);
        if (env.stopped) return;
        while (!lr.done) begin
          tick();
          if (env.stopped) return;
          if (sfl_tb_log::cycle - begin_cycle > 1000) begin
            sfl_tb_log::error($sformatf("late accept: %s: the LR did not finish within 1000 cycles", label));
            env.watchdog("the LR of a round did not finish");
            return;
          end
        end

        // Present A, then B in A's cycle b with the fill's first beat set against it
        void'(env.l2.inject(0, line, op_a, "reserved line"));
        tick();
        presented = presented_at(0, line, begin_cycle);
        if (presented != sfl_tb_log::cycle) begin
          sfl_tb_log::error($sformatf("late accept: %s: the snoop of the reserved line was not presented at once", label));
          env.watchdog("a snoop was not presented");
          return;
        end
        fill.eligible = presented + longint'(b + f);
        release_data(0, sc, presented + 48);
        while (sfl_tb_log::cycle < presented + longint'(b) - 1) begin
          tick();
          if (env.stopped) return;
          if (fill_seen == 0 && harts[0].l2_rsp_valid === 1'b1 && harts[0].l2_rsp.txn == fill.id)
            fill_seen = sfl_tb_log::cycle;
        end
        void'(env.l2.inject(0, other, op_b, "spends the budget"));
        while (answered_since(first, line, presented) == 0 || answered_since(first, other, presented) == 0 ||
               hart_busy(0)) begin
          tick();
          if (env.stopped) return;
          if (fill_seen == 0 && harts[0].l2_rsp_valid === 1'b1 && harts[0].l2_rsp.txn == fill.id)
            fill_seen = sfl_tb_log::cycle;
          if (harts[0].l2_rsp_valid === 1'b1 && harts[0].l2_rsp_ready !== 1'b1 && harts[0].l2_rsp.txn == fill.id)
            fill_held = 1;
          if (sfl_tb_log::cycle - presented > 2000) begin
            sfl_tb_log::error($sformatf("late accept: %s: the round did not finish within 2000 cycles", label));
            env.watchdog("a round of the late accepted snoop did not finish");
            return;
          end
        end

        // Check that the round met its timing, then record the answers
        if (presented_at(0, other, presented) != presented + longint'(b))
          sfl_tb_log::error($sformatf("late accept: %s: snoop B presented in A's cycle %0d", label,
                                      int'(presented_at(0, other, presented)) - int'(presented)));
        else if (fill_seen != presented + longint'(b + f))
          sfl_tb_log::error($sformatf("late accept: %s: the fill's first beat was presented in A's cycle %0d", label,
                                      int'(fill_seen) - int'(presented)));
        else placed++;
        if (fill_held) held_off_rounds++;
        largest = check_round(first, presented, label);
        count_long(first, presented);
        sfl_tb_log::info($sformatf("late accept: %s: fill held off %0d, largest answer %0d", label, fill_held, largest));
        quiet();
      end
    end
    sfl_tb_log::info($sformatf("late accept: %0d of %0d rounds placed B and the fill as planned, the fill was held off in %0d, %0d answers above 30 cycles",
                               placed, rounds, held_off_rounds, answers_over_30));
    report("snoop accepted in the cycle before another's budget end, with a fill's first beat beside it");
    report_response_wait();
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Four SnpToInvalid of M lines kept outstanding while misses wait
  // -------------------------------------------------------------------------

  task holdoff_stream_mh();
    localparam int unsigned LINES = 40;
    localparam int unsigned MISSES = 8;
    logic [41:0] misses[4][$];
    sfl_tb_l2_txn fills[4][$];
    int unsigned latency;
    int unsigned full_cycles[4] = '{0, 0, 0, 0};
    int unsigned held_cycles[4] = '{0, 0, 0, 0};
    int unsigned streamed = 0;
    sfl_tb_snoop_wait_t worst;
    int unsigned snoops;
    new_env(1);
    if (env.num_harts < 4) begin
      $display("TEST FAILED: snoop_holdoff_stream_mh needs the four-hart build");
      $finish;
    end
    foreach (env.cores[h]) begin
      env.cores[h].knobs.commit_idle_pct = 0;
      env.cores[h].knobs.dispatch_idle_pct = 0;
      env.cores[h].knobs.issue_delay_max = 2;
    end
    env.l2.knobs.snp_rsp_stall_pct = 0;
    latency = env.l2.knobs.latency;
    start();
    cfg_init();
    for (int round = 0; round < 2; round++) begin
      logic [41:0] lines[4][$];
      longint unsigned begin_cycle;

      // Write every line of each hart's own region, so the L1s hold them in M
      foreach (env.cores[h]) apply_model(h, (h + round + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO);
      foreach (env.cores[h]) begin
        sfl_tb_list_stimulus list = new();
        logic [41:0] mine[$];
        region(42'h3a8_0000 + 42'(h) * 42'h1_0000 + 42'(round) * 42'h100, LINES, 1, mine);
        foreach (mine[i]) void'(list.store({16'h0, mine[i], 3'($urandom()), 3'b000}, SIZE_D));
        lines[h] = mine;
        start_list(h, list);
      end
      run_idle();
      quiet();
      if (env.stopped) return;

      // Miss on cold lines and keep every read in the L2, which answers them while the snoops stream.
      // The L1 would send no miss while the stream keeps its coherence port busy.
      env.l2.knobs.latency = NEVER_LATENCY;
      foreach (env.cores[h]) begin
        sfl_tb_list_stimulus list = new();
        logic [41:0] cold[$];
        for (int i = 0; i < int'(MISSES); i++) begin
          cold.push_back(42'h3ac_0000 + 42'(h) * 42'h1_0000 + 42'(round * MISSES + i));
          void'(list.load({16'h0, cold[i], 6'h8}, SIZE_D, 0));
        end
        misses[h] = cold;
        start_list(h, list);
      end
      foreach (env.cores[h]) begin
        sfl_tb_l2_txn caught[$];
        hold_fills(h, misses[h], "stream", caught);
        if (env.stopped) return;
        fills[h] = caught;
      end
      env.l2.knobs.latency = latency;
      foreach (fills[h]) foreach (fills[h][i]) fills[h][i].eligible = sfl_tb_log::cycle + 12 + longint'(i * 8);

      // Keep one snoop queued behind four outstanding, so each is presented in the cycle a slot frees
      begin_cycle = sfl_tb_log::cycle;
      forever begin
        bit busy = 0;
        foreach (env.cores[h]) begin
          sfl_tb_l2_port port = env.l2.ports[h];
          if (port.snoop_queue.size() == 0 && lines[h].size() != 0) begin
            if (env.l2.inject(h, lines[h][0], SNP_TO_INVALID, "stream")) begin
              void'(lines[h].pop_front());
              streamed++;
            end
          end
          if (lines[h].size() != 0 || port.snoop_queue.size() != 0 || port.snoop_open.size() != 0 || hart_busy(h))
            busy = 1;
        end
        if (!busy) break;
        tick();
        if (env.stopped) return;
        foreach (env.cores[h]) begin
          if (env.l2.ports[h].snoop_open.size() == SNOOP_MAX) full_cycles[h]++;
          if (harts[h].l2_rsp_valid === 1'b1 && harts[h].l2_rsp_ready !== 1'b1) held_cycles[h]++;
        end
        if (sfl_tb_log::cycle - begin_cycle > 5000) begin
          env.watchdog("the snoop stream did not finish within 5000 cycles");
          return;
        end
      end
      foreach (env.cores[h])
        sfl_tb_log::info($sformatf("stream round %0d: hart %0d had four snoops open in %0d cycles and a response held off in %0d",
                                   round, h, full_cycles[h], held_cycles[h]));
      quiet();
    end

    // Report the largest response wait and answer; the L2 model checks both limits
    worst = worst_wait(0, snoops);
    $display("MEASURE snoop answer under a stream of four SnpToInvalid of M lines, four-LSU bench: worst %0d cycles (bound %0d) over %0d snoops, %s",
             worst.wait_cycles, BOUND, snoops, describe_wait(worst));
    report_response_wait();
    foreach (full_cycles[h])
      if (full_cycles[h] < 40)
        sfl_tb_log::error($sformatf("stream: hart %0d had four snoops open in only %0d cycles", h, full_cycles[h]));
    if (streamed != 2 * 4 * LINES)
      sfl_tb_log::error($sformatf("stream: %0d of %0d snoops were sent", streamed, 2 * 4 * LINES));
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Resets with responses in flight
  // -------------------------------------------------------------------------

  // Reset with the L2 model left to drop what it owed, then miss from the first cycle after the reset
  task reset_with_misses(int unsigned cycles, logic [41:0] again[$], string label);
    sfl_tb_list_stimulus list = new();
    logic [41:0] fresh = fresh_line();
    int unsigned reads_before[$];
    int unsigned presented = 0;
    sfl_tb_log::info($sformatf("reset: %s: %0d response beats owed, reset for %0d cycles", label,
                               env.l2.ports[0].rsp_queue.size(), cycles));
    env.cores[0].restart();
    env.refmodel.resync(0, env.l2_memory);
    env.step_reset(0, 1'b0);
    repeat (cycles - 1) begin
      if (harts[0].l2_rsp_valid === 1'b1) presented++;
      env.step();
    end
    if (harts[0].l2_rsp_valid === 1'b1) presented++;
    if (presented != 0)
      sfl_tb_log::error($sformatf("reset: %s: the L2 presented a response in %0d reset cycles", label, presented));
    if (env.l2.ports[0].rsp_queue.size() != 0 || env.l2.ports[0].read_open.size() != 0 ||
        env.l2.ports[0].release_line.size() != 0)
      sfl_tb_log::error($sformatf("reset: %s: the L2 model still owes %0d beats, %0d reads and %0d releases", label,
                                  env.l2.ports[0].rsp_queue.size(), env.l2.ports[0].read_open.size(),
                                  env.l2.ports[0].release_line.size()));
    env.refmodel.resync(0, env.l2_memory);
    env.cores[0].restart();
    cfg_reset(0);

    // Load a fresh line first, so it takes the first MSHR, then the lines whose fills were dropped
    again.push_front(fresh);
    foreach (again[i]) begin
      reads_before.push_back(env.l2.reads_of_line.exists(again[i]) ? env.l2.reads_of_line[again[i]] : 0);
      void'(list.load({16'h0, again[i], 3'(i), 3'b000}, SIZE_D, 0));
    end
    void'(list.store({16'h0, fresh, 3'(7), 3'b000}, SIZE_D, 0, 0));
    start_list(0, list);
    env.step_reset(0, 1'b1);
    run_idle();
    if (env.stopped) return;
    foreach (again[i])
      if ((env.l2.reads_of_line.exists(again[i]) ? env.l2.reads_of_line[again[i]] : 0) == reads_before[i])
        sfl_tb_log::error($sformatf("reset: %s: the load of line %h after the reset was not read from the L2", label,
                                    again[i]));
    quiet();
  endtask

  task reset_rsp_in_flight();
    localparam int unsigned ROUNDS = 12;
    int unsigned kinds[string];
    new_env();
    env.cores[0].knobs.commit_idle_pct = 0;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.issue_delay_max = 2;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    start();
    cfg_init();
    for (int round = 0; round < int'(ROUNDS); round++) begin
      int kind = round % 3;
      int unsigned cycles = 1 + (round + int'(seed)) % 4;
      logic [41:0] cold[$];
      sfl_tb_list_stimulus list = new();
      longint unsigned begin_cycle;
      string label;
      string outcome;
      string category;
      rounds++;
      apply_model(0, (round / 3 + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO);

      // Response held off: stream snoops of owned lines while misses wait, reset once a beat waits
      if (kind == 0) begin
        logic [41:0] owned[$];
        int unsigned wait_for = 1 + (round / 3 + int'(seed)) % 4;
        int unsigned waited = 0;
        sfl_tb_l2_txn fills[$];
        repeat (16) owned.push_back(fresh_line());
        warm_lines(0, owned, 1);
        repeat (8) cold.push_back(fresh_line());
        foreach (cold[i]) void'(list.load({16'h0, cold[i], 6'h10}, SIZE_D, 0));
        start_list(0, list);
        hold_fills(0, cold, "reset with a beat held off", fills);
        if (env.stopped) return;

        // Present seven fills during the stream and keep the last for its end
        for (int i = 0; i < 7; i++) fills[i].eligible = sfl_tb_log::cycle + 10 + longint'(i * 6);
        begin_cycle = sfl_tb_log::cycle;
        outcome = "no beat presented";
        category = "with no hold-off seen";
        forever begin
          if (env.l2.ports[0].snoop_queue.size() == 0 && owned.size() != 0)
            if (env.l2.inject(0, owned[0], SNP_TO_INVALID, "stream before reset")) void'(owned.pop_front());
          if (owned.size() == 0 && fills[7].eligible == NEVER) fills[7].eligible = sfl_tb_log::cycle + 5;
          tick();
          if (env.stopped) return;
          if (harts[0].l2_rsp_valid === 1'b1 && harts[0].l2_rsp_ready !== 1'b1) waited++;
          else waited = 0;
          if (waited >= wait_for) begin
            outcome = $sformatf("a beat held off for %0d cycles", waited);
            category = "with a beat held off";
            break;
          end
          // Without a hold-off, reset behind a presented first beat once the stream is over
          if (owned.size() == 0 && harts[0].l2_rsp_valid === 1'b1 && !harts[0].l2_rsp.last) begin
            outcome = "no hold-off seen, a first beat presented";
            break;
          end
          if (sfl_tb_log::cycle - begin_cycle > 1500) break;
        end

      // Between the two beats of a fill
      end else if (kind == 1) begin
        int unsigned skip = (round / 3 + int'(seed)) % 4;
        repeat (4) cold.push_back(fresh_line());
        foreach (cold[i]) void'(list.load({16'h0, cold[i], 6'h18}, SIZE_D, 0));
        start_list(0, list);
        begin_cycle = sfl_tb_log::cycle;
        outcome = "no first beat accepted";
        category = "with no first beat accepted";
        forever begin
          tick();
          if (env.stopped) return;
          if (harts[0].l2_rsp_valid === 1'b1 && harts[0].l2_rsp_ready === 1'b1 && !harts[0].l2_rsp.last) begin
            if (skip == 0) begin
              outcome = $sformatf("after the first beat of txn %0d", harts[0].l2_rsp.txn);
              category = "between two beats";
              break;
            end
            skip--;
          end
          if (sfl_tb_log::cycle - begin_cycle > 1500) break;
        end

      // Twelve fills queued back to back
      end else begin
        sfl_tb_l2_txn fills[$];
        int unsigned beats = (round * 5 + int'(seed)) % 20;
        int unsigned taken = 0;
        repeat (12) cold.push_back(fresh_line());
        foreach (cold[i]) void'(list.load({16'h0, cold[i], 6'h20}, SIZE_D, 0));
        start_list(0, list);
        hold_fills(0, cold, "reset with fills queued", fills);
        if (env.stopped) return;
        foreach (fills[i]) fills[i].eligible = sfl_tb_log::cycle + 1;
        begin_cycle = sfl_tb_log::cycle;
        outcome = $sformatf("fills queued, %0d beats accepted", beats);
        category = "with twelve fills queued";
        while (taken < beats) begin
          tick();
          if (env.stopped) return;
          if (harts[0].l2_rsp_valid === 1'b1 && harts[0].l2_rsp_ready === 1'b1) taken++;
          if (sfl_tb_log::cycle - begin_cycle > 500) break;
        end
      end
      label = $sformatf("round %0d, %s", round, outcome);
      kinds[category]++;
      reset_with_misses(cycles, cold, label);
      if (env.stopped) return;
    end
    foreach (kinds[k]) sfl_tb_log::info($sformatf("reset: %0d resets %s", kinds[k], k));
    sfl_tb_log::info($sformatf("reset: %0d response beats dropped by the resets", env.l2.beats_dropped));
    if (env.l2.beats_dropped == 0) sfl_tb_log::error("reset: no reset found a response beat owed");
    report_response_wait();
    finish_run();
  endtask
endclass
