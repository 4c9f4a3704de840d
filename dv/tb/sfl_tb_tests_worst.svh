// Worst-case snoop answer tests

class sfl_tb_worst_tests extends sfl_tb_holdoff_tests;
  int unsigned answers_by_time[int unsigned];
  int unsigned op_results[string];
  int unsigned largest_by[string];
  int unsigned reached;
  string reached_label = "none";

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
    next_line = 42'h3e0_0000;
  endfunction

  task run_worst();
    case (name)
      "snoop_worst_answer": worst_answer(0);
      "snoop_worst_answer_wide": worst_answer(1);
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // AMO line read behind fill beats and a held merge at the budget end
  // -------------------------------------------------------------------------

  task worst_answer(bit wide);
    int way = (int'(seed) + 2) % 8;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    start();
    cfg_init();
    apply_ways(0, 8'(1 << way));
    sfl_tb_log::info($sformatf("worst answer: only way %0d enabled", way));
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      merge_sweep(model, wide);
      if (env.stopped) return;
      if (wide) reservation_sweep(model);
      if (env.stopped) return;
    end

    // Report the answers, and fail when the sweep never reached the 40-cycle case
    foreach (largest_by[k]) sfl_tb_log::info($sformatf("worst answer: %s: largest answer %0d", k, largest_by[k]));
    foreach (answers_by_time[t])
      if (t >= 30) sfl_tb_log::info($sformatf("worst answer: %0d answers of %0d cycles", answers_by_time[t], t));
    foreach (op_results[r]) sfl_tb_log::info($sformatf("worst answer: %0d rounds with %s", op_results[r], r));
    $display("MEASURE worst-case snoop answer, op line read behind fill beats and a held merge: largest %0d cycles (bound %0d, case at %0d) in %s",
             reached, BOUND, BOUND, reached_label);
    if (reached < BOUND)
      sfl_tb_log::error($sformatf("worst answer: the sweep did not reach the %0d-cycle case, largest answer %0d (%s)",
                                  BOUND, reached, reached_label));
    report("op line read behind fill beats and a held merge");
    report_response_wait();
    finish_run();
  endtask

  // Keep the largest answers
  function void record(string key, string label, int unsigned answer, int unsigned largest);
    answers_by_time[answer]++;
    if (!largest_by.exists(key) || largest > largest_by[key]) largest_by[key] = largest;
    if (answer > reached) begin
      reached = answer;
      reached_label = label;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Merge sweep: an AMO behind the partial entry of its own line
  // -------------------------------------------------------------------------

  // A store buffer entry of a cold line X holds a byte in word 0 and a byte
  // in word 4, so its two partial words go in two offers. Its MISS_OWN fill
  // opens the after-fill hold, and the snoop of X is presented as soon as
  // that fill is done. An AMO of X waits behind the entry for the empty
  // store buffer. Fill beats of prefetched cold lines are then written into
  // the way back to back, starting 0 to 7 cycles after X's fill, so that
  // the entry's first merge is held and its second word is refused while
  // the entry's write is under way, which keeps the snoop sent back. A gap
  // of free cycles lets the second word in, the store buffer empties and
  // the AMO is taken. The beats after the gap run until the response
  // hold-off ends them, so the second merge and the AMO's line read wait
  // until the budget is spent. With the AMO taken in cycle 21 that is the
  // 40-cycle case. The default run puts a gap of two cycles in cycle 13, 14
  // or 15 of the snoop's answer time, and the wide run puts one of one to
  // three cycles anywhere from cycle 12 to 20.
  task merge_sweep(mem_model_e model, bit wide);
    localparam int unsigned PREFETCHES = 11;
    int gap_cycles[$];
    int gap_lengths[$];
    gap_cycles = wide ? '{12, 13, 14, 15, 16, 17, 18, 19, 20} : '{13, 14, 15};
    gap_lengths = wide ? '{1, 2, 3} : '{2};
    foreach (gap_cycles[g]) foreach (gap_lengths[l]) for (int lead = 0; lead < 8; lead++) begin
      int gap = gap_cycles[g];
      int gap_length = gap_lengths[l];
      logic [41:0] line = fresh_line();
      logic [41:0] lines[$];
      l2_snp_op_e op = (lead + g + l) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
      sfl_tb_list_stimulus list = new();
      sfl_tb_op atomic;
      sfl_tb_op atomic_done;
      sfl_tb_l2_txn fills[$];
      sfl_tb_l2_txn own_fill;
      longint unsigned beats[$];
      int unsigned first = env.l2.waits.size();
      longint unsigned begin_cycle;
      longint unsigned own_at;
      longint unsigned inject_cycle = 0;
      longint unsigned presented;
      longint unsigned next_at;
      int unsigned answer = 0;
      int unsigned largest;
      string key;
      string label;
      rounds++;
      key = $sformatf("AMO behind its line's partial entry, %0d free cycle%s from cycle %0d", gap_length,
                      gap_length == 1 ? "" : "s", gap);
      label = $sformatf("%s, %s, %s, beats from %0d cycles after X's fill", model.name(), key, op.name(), lead);

      // Prefetch cold lines, then write two partial words of X and add to X
      for (int i = 0; i < int'(PREFETCHES); i++) begin
        lines.push_back(fresh_line());
        void'(add_prefetch(list, {16'h0, lines[i], 6'h8}, 0, 0));
      end
      void'(list.store({16'h0, line, 3'd0, 3'(1 + lead % 7)}, SIZE_B, 0, 0));
      void'(list.store({16'h0, line, 3'd4, 3'(1 + (lead + 3) % 7)}, SIZE_B, 0, 0));
      atomic = list.add(MOP_AMO, {16'h0, line, 6'h0}, SIZE_D, sfl_tb_random::word(), 0, 0);
      atomic.amo_op = AMO_ADD;
      start_list(0, list);
      begin_cycle = sfl_tb_log::cycle;
      lines.push_front(line);
      hold_fills(0, lines, label, fills);
      if (env.stopped) return;
      own_fill = fills.pop_front();

      // Present X's fill, then the beats back to back
      own_at = sfl_tb_log::cycle + 2;
      own_fill.eligible = own_at;
      foreach (fills[i]) fills[i].eligible = own_at + 2 + longint'(lead) + longint'(2 * i);

      // Snoop X once its fill is done
      while (inject_cycle == 0) begin
        tick();
        if (env.stopped) return;
        if (sfl_tb_log::cycle - begin_cycle > 2000) begin
          sfl_tb_log::error($sformatf("worst answer: %s: the fill of line %h did not finish", label, line));
          env.watchdog("the entry's fill did not finish");
          return;
        end
        if (!env.l2.fill_done_cycle.exists(line) || env.l2.fill_done_cycle[line] <= begin_cycle) continue;
        if (env.l2.inject(0, line, op, "partial entry's line")) inject_cycle = sfl_tb_log::cycle;
      end

      // Move the fills that would write in the gap to just after it
      next_at = inject_cycle + longint'(gap) + longint'(gap_length);
      foreach (fills[i])
        if (fills[i].eligible + 1 >= inject_cycle + longint'(gap)) begin
          fills[i].eligible = next_at;
          next_at += 2;
        end

      // Wait for the round to end, noting the fill beats taken
      while (hart_busy(0) || answered_since(first, line, inject_cycle) == 0) begin
        tick();
        if (env.stopped) return;
        if (harts[0].l2_rsp_valid === 1'b1 && harts[0].l2_rsp_ready === 1'b1)
          foreach (fills[i]) if (harts[0].l2_rsp.txn == fills[i].id) beats.push_back(sfl_tb_log::cycle);
        if (sfl_tb_log::cycle - begin_cycle > 4000) begin
          sfl_tb_log::error($sformatf("worst answer: %s: the round did not finish within 4000 cycles", label));
          env.watchdog("a round of the worst-case answer did not finish");
          return;
        end
      end

      // Record the answers and the AMO's result
      presented = presented_at(0, line, inject_cycle);
      largest = check_round(first, inject_cycle, label);
      count_long(first, inject_cycle);
      for (int i = first; i < env.l2.waits.size(); i++)
        if (env.l2.waits[i].line == line && env.l2.waits[i].presented >= inject_cycle)
          answer = env.l2.waits[i].wait_cycles;
      record(key, label, answer, largest);
      atomic_done = retired_op(0, atomic);
      if (atomic_done == null) op_results["AMO missing"]++;
      else if (atomic_done.done_cycle < presented + answer) op_results["the AMO done ahead of the snoop's answer"]++;
      else op_results["the AMO done after the snoop took its line"]++;
      sfl_tb_log::info($sformatf("worst answer: %s: answer %0d, AMO done in cycle %0d, fill beats taken in cycles %s",
                                 label, answer, atomic_done == null ? 0 : int'(atomic_done.done_cycle) - int'(presented),
                                 relative_cycles(beats, presented)));
      quiet();
      if (env.stopped) return;
    end
  endtask

  // -------------------------------------------------------------------------
  // Reservation sweep: an SC or AMO after an LR and a byte store
  // -------------------------------------------------------------------------

  // An LR of a cold line X reserves it, a byte store to X or to an owned
  // line Y follows, and an SC or AMO of X comes last. The snoop of X is
  // presented as soon as X's fill is done, so the after-fill hold and the
  // reservation send it back. The op performs only once the store buffer is
  // empty, so the store's data time sets the op's take. Fills of prefetched
  // cold lines leave one cycle free (the gap), in which the store's partial
  // word can be taken, and then run to the budget end, so that its merge
  // write waits for them.
  task reservation_sweep(mem_model_e model);
    int gaps[$];
    int fills_before[$];
    int targets[$];
    int store_last = 12;

    // Pick the fill patterns, a gap of 0 meaning beats without a gap up to cycle 23
    gaps = '{19, 19, 19, 17, 17, 21, 21, 0};
    fills_before = '{0, 1, 2, 0, 1, 0, 2, 0};
    targets = '{0, 1};

    foreach (gaps[p]) foreach (targets[t]) begin
      int gap = gaps[p];
      bit to_x = targets[t] == 1;
      int written[$];
      string pattern;

      // Work out the cycle in which each fill's last beat is written
      if (gap == 0) begin
        written = '{21, 23};
        pattern = "4 beats up to cycle 23, no gap";
      end else begin
        for (int w = gap - 1; w > gap - 1 - 2 * fills_before[p]; w -= 2) written.push_back(w);
        for (int w = 23; w > gap; w -= 2) written.push_back(w);
        pattern = $sformatf("gap in cycle %0d, %0d beats before it", gap, 2 * fills_before[p]);
      end

      for (int store_at = 4; store_at <= store_last; store_at++) begin
        for (int kind = 0; kind < 2; kind++) begin
          bit amo = kind == 1;
          logic [41:0] line = fresh_line();
          logic [41:0] other = fresh_line();
          logic [41:0] owned[$];
          logic [41:0] cold[$];
          l2_snp_op_e op = (store_at + kind + int'(model == MODEL_TSO)) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
          sfl_tb_list_stimulus list = new();
          sfl_tb_op lr;
          sfl_tb_op partial;
          sfl_tb_op atomic;
          sfl_tb_op atomic_done;
          sfl_tb_op lr_done;
          sfl_tb_l2_txn fills[$];
          longint unsigned beats[$];
          int unsigned first = env.l2.waits.size();
          longint unsigned begin_cycle;
          longint unsigned inject_cycle = 0;
          longint unsigned presented;
          int unsigned answer = 0;
          int unsigned largest;
          string key;
          string label;
          string result;
          rounds++;
          key = $sformatf("%s, store to %s, %s", amo ? "AMO" : "SC", to_x ? "X" : "Y", pattern);
          label = $sformatf("%s, %s, %s, store data %0d cycles after the snoop", model.name(), key, op.name(),
                            store_at);

          // Own Y in a set of its own
          if (!to_x) begin
            owned.push_back(other);
            warm_lines(0, owned, 1);
            if (env.stopped) return;
          end

          // Prefetch cold lines, reserve X, then queue the byte store and the op on X with their data held
          foreach (written[i]) begin
            cold.push_back(fresh_line());
            void'(add_prefetch(list, {16'h0, cold[i], 6'h8}, 0, 0));
          end
          lr = add_lr(list, {16'h0, line, 6'h0}, SIZE_D);
          partial = list.store({16'h0, to_x ? line : other, 3'(1 + store_at % 7), 3'(1 + store_at % 7)}, SIZE_B,
                               0, hold);
          atomic = list.add(amo ? MOP_AMO : MOP_SC, {16'h0, line, 6'h0}, SIZE_D, sfl_tb_random::word(), 0, hold);
          atomic.amo_op = AMO_ADD;
          start_list(0, list);
          begin_cycle = sfl_tb_log::cycle;
          hold_fills(0, cold, label, fills);
          if (env.stopped) return;

          // Snoop X once its fill is done
          while (inject_cycle == 0) begin
            tick();
            if (env.stopped) return;
            if (sfl_tb_log::cycle - begin_cycle > 2000) begin
              sfl_tb_log::error($sformatf("worst answer: %s: the fill of line %h did not finish", label, line));
              env.watchdog("the LR's fill did not finish");
              return;
            end
            if (!env.l2.fill_done_cycle.exists(line) || env.l2.fill_done_cycle[line] <= begin_cycle) continue;
            if (env.l2.inject(0, line, op, "reserved line")) inject_cycle = sfl_tb_log::cycle;
          end

          // Set the fills, the store's data and the op's data against the snoop
          foreach (fills[i]) fills[i].eligible = inject_cycle + longint'(written[i]) - 1;
          release_data(0, partial, inject_cycle + longint'(store_at));
          release_data(0, atomic, inject_cycle);

          // Wait for the round to end, noting the fill beats taken
          while (hart_busy(0) || answered_since(first, line, inject_cycle) == 0) begin
            tick();
            if (env.stopped) return;
            if (harts[0].l2_rsp_valid === 1'b1 && harts[0].l2_rsp_ready === 1'b1)
              foreach (fills[i]) if (harts[0].l2_rsp.txn == fills[i].id) beats.push_back(sfl_tb_log::cycle);
            if (sfl_tb_log::cycle - begin_cycle > 4000) begin
              sfl_tb_log::error($sformatf("worst answer: %s: the round did not finish within 4000 cycles", label));
              env.watchdog("a round of the worst-case answer did not finish");
              return;
            end
          end

          // Record the answers and the op's result
          presented = presented_at(0, line, inject_cycle);
          largest = check_round(first, inject_cycle, label);
          count_long(first, inject_cycle);
          for (int i = first; i < env.l2.waits.size(); i++)
            if (env.l2.waits[i].line == line && env.l2.waits[i].presented >= inject_cycle)
              answer = env.l2.waits[i].wait_cycles;
          record(key, label, answer, largest);
          lr_done = retired_op(0, lr);
          atomic_done = retired_op(0, atomic);
          result = atomic_done == null ? "missing" : amo ? "AMO done" :
                   atomic_done.seen == 0 ? "SC success" : "SC failure";
          op_results[result]++;
          sfl_tb_log::info($sformatf("worst answer: %s: answer %0d, LR done in cycle %0d, %s in cycle %0d, fill beats taken in cycles %s",
                                     label, answer, lr_done == null ? 0 : int'(lr_done.done_cycle) - int'(presented),
                                     result, atomic_done == null ? 0 : int'(atomic_done.done_cycle) - int'(presented),
                                     relative_cycles(beats, presented)));
          quiet();
          if (env.stopped) return;
        end
      end
    end
  endtask

  // List cycles relative to a start cycle
  function string relative_cycles(longint unsigned cycles[$], longint unsigned from);
    string text = "";
    foreach (cycles[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", longint'(cycles[i]) - longint'(from))};
    return text.len() == 0 ? "none" : text;
  endfunction
endclass
