// Forced snoop lookup tests

class sfl_tb_hold_tests extends sfl_tb_snoop_tests;
  sfl_tb_snoop_wait_t worst = '{hart: 0, line: '0, op: SNP_TO_SHARED, presented: 0, held_off: 0, wait_cycles: 0};
  string worst_case = "none";
  int unsigned timed;
  int unsigned rounds;
  logic [41:0] next_line = 42'h3c0_0000;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_holds();
    case (name)
      "snoop_sc_after_refusal": sc_after_refusal();
      "snoop_three_sb_lines": three_sb_lines();
      "snoop_forced_set_eviction": forced_set_eviction();
      "snoop_late_partial_entry": late_partial_entry();
      "snoop_share_stack": share_stack();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  // Take an unused line
  function logic [41:0] fresh_line(int set = -1);
    logic [41:0] line = next_line;
    if (set >= 0) begin
      line = {next_line[41:7], 7'(set)};
      if (line < next_line) line += 42'd128;
    end
    next_line = line + 1;
    return line;
  endfunction

  // Release held store data
  function void release_data(int h, sfl_tb_op op, longint unsigned at);
    sfl_tb_op current = live(h, op);
    op.data_ready_cycle = at;
    if (current != null) current.data_ready_cycle = at;
  endfunction

  // Snoop other owned lines
  function void send_ahead(logic [41:0] lines[$], int unsigned count, string category);
    for (int i = 0; i < int'(count) && i < lines.size(); i++)
      void'(env.l2.inject(0, lines[i], i % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED, category));
  endfunction

  function int unsigned answered_since(int unsigned first, logic [41:0] line, longint unsigned since);
    int unsigned count = 0;
    for (int i = first; i < env.l2.waits.size(); i++)
      if (env.l2.waits[i].line == line && env.l2.waits[i].presented >= since) count++;
    return count;
  endfunction

  // Check the round's answers
  function int unsigned check_round(int unsigned first, longint unsigned since, string label);
    int unsigned largest = 0;
    for (int i = first; i < env.l2.waits.size(); i++) begin
      sfl_tb_snoop_wait_t item = env.l2.waits[i];
      if (item.presented < since) continue;
      timed++;
      if (item.wait_cycles > largest) largest = item.wait_cycles;
      if (item.wait_cycles > BOUND)
        sfl_tb_log::error($sformatf("%s: %s answered after %0d cycles, bound %0d", label, describe_wait(item),
                                    item.wait_cycles, BOUND));
      if (item.wait_cycles > worst.wait_cycles) begin
        worst = item;
        worst_case = label;
      end
    end
    return largest;
  endfunction

  function void report(string what);
    $display("MEASURE snoop answer, %s: worst %0d cycles (bound %0d) over %0d snoops in %0d rounds, %s (%s)", what,
             worst.wait_cycles, BOUND, timed, rounds, describe_wait(worst), worst_case);
  endfunction

  // Wait for the round to end
  task settle(int unsigned first, logic [41:0] line, longint unsigned since, string label);
    longint unsigned begin_cycle = sfl_tb_log::cycle;
    while (hart_busy(0) || answered_since(first, line, since) == 0) begin
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle - begin_cycle > 4000) begin
        sfl_tb_log::error($sformatf("%s: the snoop of line %h or the hart's ops did not finish within 4000 cycles",
                                    label, line));
        env.watchdog("a round did not finish");
        return;
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // SC lookup between a reservation refusal and the forced lookup
  // -------------------------------------------------------------------------

  task sc_after_refusal();
    int unsigned outcomes[string];
    int unsigned results[2] = '{0, 0};
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = seed % 2 == 1 ? 0 : 10;
    start();
    cfg_init();
    for (int cold = 0; cold < 2; cold++) begin
      for (int ahead = 0; ahead <= 3; ahead++) begin
        for (int delay = 0; delay < 36; delay++) begin
          logic [41:0] line = fresh_line();
          logic [41:0] others[$];
          logic [63:0] va = {16'h0, line, 3'(delay), 3'b000};
          l2_snp_op_e op = (delay + ahead + cold) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
          sfl_tb_list_stimulus list = new();
          sfl_tb_op lr;
          sfl_tb_op sc;
          sfl_tb_op sc_done;
          int unsigned first = env.l2.waits.size();
          longint unsigned begin_cycle;
          longint unsigned inject_cycle = 0;
          int unsigned largest;
          string label;
          string result;
          rounds++;

          // Own the lines to snoop
          for (int i = 0; i < int'(ahead); i++) others.push_back(fresh_line());
          if (cold == 0) others.push_back(line);
          if (others.size() != 0) warm_lines(0, others, 1);
          if (cold == 0) void'(others.pop_back());

          // Reserve the line and hold the SC data
          lr = add_lr(list, va, SIZE_D);
          sc = list.add(MOP_SC, va, SIZE_D, sfl_tb_random::word(), 0, hold);
          start_list(0, list);
          begin_cycle = sfl_tb_log::cycle;

          // Snoop after the fill or the LR result
          while (inject_cycle == 0) begin
            tick();
            if (env.stopped) return;
            if (sfl_tb_log::cycle - begin_cycle > 2000) begin
              sfl_tb_log::error($sformatf("sc after refusal: the LR of line %h did not finish", line));
              env.watchdog("the LR did not finish");
              return;
            end
            if (cold == 1 ? !env.l2.fill_done_cycle.exists(line) || env.l2.fill_done_cycle[line] <= begin_cycle :
                !lr.done)
              continue;
            send_ahead(others, ahead, "ahead of the reserved line");
            if (env.l2.inject(0, line, op, "reserved line")) inject_cycle = sfl_tb_log::cycle;
          end
          release_data(0, sc, inject_cycle + longint'(delay));
          label = $sformatf("%s line, %0d snoops ahead, %s, SC data %0d cycles after the snoop",
                            cold == 1 ? string'("filled") : string'("owned"), ahead, op.name(), delay);
          settle(first, line, inject_cycle, label);
          if (env.stopped) return;

          // Record the answers and the SC result
          largest = check_round(first, inject_cycle, label);
          sc_done = retired_op(0, sc);
          result = sc_done == null ? "SC missing" : sc_done.seen == 0 ? "SC success" : "SC failure";
          outcomes[$sformatf("%0d ahead, %s", ahead, result)]++;
          if (sc_done != null) results[sc_done.seen == 0 ? 0 : 1]++;
          sfl_tb_log::info($sformatf("sc after refusal: %s: %s in cycle %0d, largest answer %0d", label, result,
                                     sc_done == null ? 0 : int'(sc_done.done_cycle - inject_cycle), largest));
          quiet();
        end
      end
    end
    foreach (outcomes[o]) sfl_tb_log::info($sformatf("sc after refusal: %s in %0d rounds", o, outcomes[o]));
    if (results[0] == 0 || results[1] == 0)
      sfl_tb_log::error($sformatf("sc after refusal: the SC succeeded %0d times and failed %0d times, both must occur",
                                  results[0], results[1]));
    report("SC lookup swept past a reservation refusal");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Forced snoops on three lines that store buffer entries are writing
  // -------------------------------------------------------------------------

  function bit all_open(logic [41:0] lines[$]);
    int unsigned seen = 0;
    foreach (lines[i])
      foreach (env.l2.ports[0].snoop_open[id])
        if (env.l2.ports[0].snoop_open[id].snoop.addr == lines[i]) begin
          seen++;
          break;
        end
    return seen == lines.size();
  endfunction

  task three_sb_lines();
    int unsigned overlapped = 0;
    new_env();
    env.cores[0].knobs.commit_idle_pct = 0;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.issue_delay_max = 2;
    start();
    cfg_init();
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int delay = 0; delay < 28; delay++) begin
        logic [41:0] lines[$];
        bit owned = (delay + int'(seed)) % 3 != 0;
        bit interleaved = (delay / 2 + int'(seed)) % 2 == 0;
        sfl_tb_list_stimulus list = new();
        int unsigned first = env.l2.waits.size();
        int unsigned committed_before;
        int unsigned answered;
        longint unsigned begin_cycle;
        longint unsigned ready_cycle = 0;
        longint unsigned inject_cycle = 0;
        bit sent[3] = '{0, 0, 0};
        bit overlap = 0;
        string label;
        rounds++;
        repeat (3) lines.push_back(fresh_line());
        if (owned) warm_lines(0, lines, 1);

        // Fill the store buffer
        if (interleaved) begin
          for (int w = 0; w < 8; w++)
            foreach (lines[l]) void'(list.store({16'h0, lines[l], 3'(w), 3'b000}, SIZE_D, 0, 0));
        end else begin
          foreach (lines[l])
            for (int w = 0; w < 8; w++) void'(list.store({16'h0, lines[l], 3'(w), 3'b000}, SIZE_D, 0, 0));
        end
        committed_before = env.cores[0].committed_stores;
        start_list(0, list);
        begin_cycle = sfl_tb_log::cycle;
        label = $sformatf("%s, %s lines, %s entries, snoops %0d cycles after %s", model.name(),
                          owned ? string'("owned") : string'("cold"),
                          interleaved ? string'("alternating") : string'("one line after another"), delay,
                          owned ? string'("the first commit") : string'("the three fills"));

        // Snoop the three lines
        do begin
          tick();
          if (env.stopped) return;
          if (ready_cycle == 0) begin
            bit filled = 1;
            foreach (lines[l])
              if (!env.l2.fill_done_cycle.exists(lines[l]) || env.l2.fill_done_cycle[lines[l]] <= begin_cycle)
                filled = 0;
            if (owned ? env.cores[0].committed_stores != committed_before : filled) ready_cycle = sfl_tb_log::cycle;
          end
          if (ready_cycle != 0 && sfl_tb_log::cycle >= ready_cycle + longint'(delay)) begin
            foreach (lines[l])
              if (!sent[l])
                sent[l] = env.l2.inject(0, lines[l], (l + delay) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED,
                                        "three lines");
            if (inject_cycle == 0 && sent[0] && sent[1] && sent[2]) inject_cycle = sfl_tb_log::cycle;
          end
          if (all_open(lines)) overlap = 1;
          answered = 0;
          if (inject_cycle != 0) foreach (lines[l]) answered += answered_since(first, lines[l], begin_cycle);
          if (sfl_tb_log::cycle - begin_cycle > 4000) begin
            sfl_tb_log::error($sformatf("three lines: %s: the three snoops were not answered within 4000 cycles (%0d answered)",
                                        label, answered));
            env.watchdog("a round of three held snoops did not finish");
            return;
          end
        end while (answered < 3 || hart_busy(0));
        if (overlap) overlapped++;
        sfl_tb_log::info($sformatf("three lines: %s: all three open at once %0d, largest answer %0d", label, overlap,
                                   check_round(first, inject_cycle - 2, label)));
        quiet();
      end
    end
    sfl_tb_log::info($sformatf("three lines: all three snoops open at once in %0d of %0d rounds", overlapped, rounds));
    if (overlapped < rounds / 2)
      sfl_tb_log::error($sformatf("three lines: all three snoops were open at once in only %0d of %0d rounds",
                                  overlapped, rounds));
    report("three store buffer lines held");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Forced snoop beside a victim eviction or a way flush in the same set
  // -------------------------------------------------------------------------

  task forced_set_eviction();
    int unsigned outside = 0;
    int unsigned evicted = 0;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = seed % 2 == 1 ? 0 : 10;
    start();
    cfg_init();
    for (int flush = 0; flush < 2; flush++) begin
      for (int offset = -6; offset <= 34; offset++) begin
        int set = flush == 1 ? 0 : rounds % 128;
        logic [41:0] line;
        logic [41:0] victim;
        logic [41:0] newcomer;
        logic [41:0] others[$];
        logic [41:0] one[$];
        l2_snp_op_e op = (offset + flush) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
        sfl_tb_list_stimulus list = new();
        sfl_tb_op lr;
        sfl_tb_op miss;
        int unsigned first = env.l2.waits.size();
        longint unsigned begin_cycle;
        longint unsigned inject_cycle = 0;
        longint unsigned event_cycle = 0;
        longint unsigned flush_from;
        string label;
        rounds++;

        // Place the dirty victim and own three other lines. The flush rounds all use set 0, because the flush
        // walks the sets in order from its apply point and set 0 keeps the victim's read next to the apply.
        line = fresh_line(set);
        victim = fresh_line(set);
        newcomer = fresh_line(set);
        for (int i = 0; i < 3; i++) others.push_back(fresh_line(100 + (rounds % 9) * 3 + i));
        one.push_back(victim);
        if (cfg[0].active().way_enable != (flush == 1 ? 8'h01 : 8'h03)) apply_ways(0, flush == 1 ? 8'h01 : 8'h03);
        warm_lines(0, one, 1);
        if (flush == 1) apply_ways(0, 8'h03);
        warm_lines(0, others, 1);

        // Reserve the line and queue the miss
        lr = add_lr(list, {16'h0, line, 3'(offset), 3'b000}, SIZE_D);
        if (flush == 0) miss = list.load({16'h0, newcomer, 6'h0}, SIZE_D, hold);
        if (flush == 1) write_cfg(0, with_ways(0, 8'h02));
        start_list(0, list);
        begin_cycle = sfl_tb_log::cycle;

        // Snoop behind three others. Three held snoops cut the budget to 12 cycles, which the reservation outlasts.
        while (inject_cycle == 0) begin
          tick();
          if (env.stopped) return;
          if (sfl_tb_log::cycle - begin_cycle > 2000) begin
            sfl_tb_log::error($sformatf("set eviction: the LR of line %h did not finish", line));
            env.watchdog("the LR did not finish");
            return;
          end
          if (!lr.done) continue;
          send_ahead(others, 3, "ahead of the reserved line");
          if (env.l2.inject(0, line, op, "reserved line")) inject_cycle = sfl_tb_log::cycle;
        end

        // Start the eviction or the flush
        event_cycle = longint'(int'(inject_cycle) + offset);
        if (event_cycle < sfl_tb_log::cycle) event_cycle = sfl_tb_log::cycle;
        label = $sformatf("%s of set %0d %0d cycles from %s of the reserved line",
                          flush == 1 ? string'("way 0 flush") : string'("victim eviction"), set, offset, op.name());
        if (flush == 0) release_op(0, miss, event_cycle);
        else begin
          while (sfl_tb_log::cycle < event_cycle) tick();
          start_apply(0);
        end
        flush_from = flush == 1 ? sfl_tb_log::cycle : begin_cycle;
        settle(first, line, inject_cycle, label);
        if (flush == 1) wait_apply(0, 5000);
        if (env.stopped) return;

        // Count the evictions
        if (release_count(0, victim, begin_cycle) != 0) evicted++;
        if (release_count(0, line, flush_from) == 0) outside++;
        sfl_tb_log::info($sformatf("set eviction: %s: victim released %0d, reserved line released %0d, largest answer %0d",
                                   label, release_count(0, victim, begin_cycle), release_count(0, line, flush_from),
                                   check_round(first, inject_cycle - 4, label)));
        quiet();
      end
    end
    sfl_tb_log::info($sformatf("set eviction: the victim left in %0d of %0d rounds, the reserved line stayed in %0d",
                               evicted, rounds, outside));
    if (evicted < rounds / 2)
      sfl_tb_log::error($sformatf("set eviction: the victim left the L1 in only %0d of %0d rounds", evicted, rounds));
    report("forced lookup beside an eviction in its set");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Entry of partial words that starts around the end of a snoop's budget
  // -------------------------------------------------------------------------

  task late_partial_entry();
    int unsigned largest_by[string];
    new_env();
    env.cores[0].knobs.commit_idle_pct = 0;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.issue_delay_max = 2;
    env.l2.knobs.snp_rsp_stall_pct = seed % 2 == 1 ? 0 : 10;
    start();
    cfg_init();
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int ahead = 0; ahead <= 3; ahead++) begin
        for (int delay = 0; delay <= 40; delay++) begin
          logic [41:0] line = fresh_line();
          logic [41:0] blocker = fresh_line();
          logic [41:0] owned[$];
          int unsigned words = 5 + (delay + ahead + int'(seed)) % 4;
          l2_snp_op_e op = (delay + int'(seed)) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
          sfl_tb_list_stimulus list = new();
          sfl_tb_op store_fence;
          int unsigned first = env.l2.waits.size();
          int unsigned reads_before;
          int unsigned largest;
          int unsigned sent_ahead = 0;
          longint unsigned begin_cycle;
          longint unsigned request_cycle = 0;
          longint unsigned inject_cycle = 0;
          string key = $sformatf("%s, %0d snoops ahead", model.name(), ahead);
          string label;
          rounds++;

          // Own the snooped line and the lines of the snoops ahead
          owned.push_back(line);
          for (int i = 0; i < ahead; i++) owned.push_back(fresh_line());
          warm_lines(0, owned, 1);

          // Queue the partial words behind a store to a cold line and a store fence
          void'(list.store({16'h0, blocker, 6'h0}, SIZE_D, 0, 0));
          store_fence = list.add(MOP_FENCE, '0, SIZE_D);
          store_fence.fence_pred = '{i: 1'b0, o: 1'b0, r: 1'b0, w: 1'b1};
          store_fence.fence_succ = '{i: 1'b0, o: 1'b0, r: 1'b0, w: 1'b1};
          for (int w = 0; w < int'(words); w++)
            void'(list.store({16'h0, line, 3'(w), 3'((w * 3 + delay) % 8)}, SIZE_B, 0, 0));
          reads_before = env.l2.reads_of_line.exists(blocker) ? env.l2.reads_of_line[blocker] : 0;
          start_list(0, list);
          begin_cycle = sfl_tb_log::cycle;
          label = $sformatf("%s, %0d snoops ahead, %0d partial words, %s %0d cycles after the blocking ReadUnique",
                            model.name(), ahead, words, op.name(), delay);

          // Snoop the lines ahead, then the line, timed from the blocking store's request
          do begin
            tick();
            if (env.stopped) return;
            if (request_cycle == 0 && env.l2.reads_of_line.exists(blocker)
                && env.l2.reads_of_line[blocker] > reads_before)
              request_cycle = sfl_tb_log::cycle;
            if (request_cycle != 0 && inject_cycle == 0 && sfl_tb_log::cycle >= request_cycle + longint'(delay)) begin
              if (sent_ahead < ahead) begin
                if (env.l2.inject(0, owned[sent_ahead + 1], SNP_TO_INVALID, "ahead of the partial entry"))
                  sent_ahead++;
              end else if (env.l2.inject(0, line, op, "line of the partial entry")) begin
                inject_cycle = sfl_tb_log::cycle;
              end
            end
            if (sfl_tb_log::cycle - begin_cycle > 4000) begin
              sfl_tb_log::error($sformatf("late partial entry: %s: the round did not finish within 4000 cycles", label));
              env.watchdog("a round of the late partial entry did not finish");
              return;
            end
          end while (inject_cycle == 0 || hart_busy(0) || answered_since(first, line, inject_cycle) == 0);

          // Record the answers
          largest = check_round(first, inject_cycle - longint'(ahead) - 1, label);
          if (!largest_by.exists(key) || largest > largest_by[key]) largest_by[key] = largest;
          sfl_tb_log::info($sformatf("late partial entry: %s: largest answer %0d", label, largest));
          quiet();
        end
      end
    end
    foreach (largest_by[k]) sfl_tb_log::info($sformatf("late partial entry: %s: largest answer %0d", k, largest_by[k]));
    report("entry of partial words started around the end of the budget");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Reserved-line snoop whose budget is cut by three other held snoops
  // -------------------------------------------------------------------------

  // Work out the cycle of the answer time in which the snoop presented in cycle start spends its
  // budget, from the answers of the other snoops. A snoop counts as held from the cycle after its acceptance to the
  // cycle before its last transfer is taken, which leaves out the uncertain edge and can only
  // delay the result.
  function int unsigned spent_cycle(longint unsigned start, logic [41:0] line, int unsigned first);
    for (int unsigned c = 0; c < 23; c++) begin
      int unsigned held = 0;
      longint unsigned now = start + c;
      for (int i = first; i < env.l2.waits.size(); i++) begin
        sfl_tb_snoop_wait_t item = env.l2.waits[i];
        longint unsigned taken = item.presented + item.wait_cycles + item.held_off;
        if (item.hart != 0 || item.line == line) continue;
        if (item.presented + 1 <= now && now < taken) held++;
      end
      if (c + 6 * held >= 23) return c;
    end
    return 23;
  endfunction

  task share_stack();
    int unsigned outcomes[string];
    int unsigned judged = 0;
    int unsigned wrong = 0;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    start();
    cfg_init();
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int delay = 0; delay < 16; delay++) begin
        logic [41:0] line = fresh_line();
        logic [41:0] lines[$];
        logic [41:0] others[$];
        logic [63:0] va = {16'h0, line, 3'(delay + int'(seed)), 3'b000};
        l2_snp_op_e op = (delay + pass + int'(seed)) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
        sfl_tb_list_stimulus list = new();
        sfl_tb_op lr;
        sfl_tb_op sc;
        sfl_tb_op sc_done;
        int unsigned first = env.l2.waits.size();
        int unsigned sent = 0;
        int unsigned spent;
        int unsigned largest;
        longint unsigned begin_cycle;
        longint unsigned inject_cycle = 0;
        longint unsigned presented = 0;
        string label;
        string result;
        rounds++;

        // Own the reserved line and three more in M
        repeat (3) others.push_back(fresh_line());
        lines = others;
        lines.push_back(line);
        warm_lines(0, lines, 1);

        // Reserve the line and hold the SC data
        lr = add_lr(list, va, SIZE_D);
        sc = list.add(MOP_SC, va, SIZE_D, sfl_tb_random::word(), 0, hold);
        start_list(0, list);
        begin_cycle = sfl_tb_log::cycle;

        // Snoop the reserved line, then the three others right behind it
        while (presented == 0) begin
          tick();
          if (env.stopped) return;
          if (sfl_tb_log::cycle - begin_cycle > 2000) begin
            sfl_tb_log::error($sformatf("share stack: the LR of line %h or its snoop did not start", line));
            env.watchdog("the LR or its snoop did not start");
            return;
          end
          if (!lr.done) continue;
          if (inject_cycle == 0) begin
            if (!env.l2.inject(0, line, op, "reserved line")) continue;
            inject_cycle = sfl_tb_log::cycle;
            foreach (others[i])
              if (env.l2.inject(0, others[i], i % 2 == 0 ? SNP_TO_SHARED : SNP_TO_INVALID, "held beside it")) sent++;
          end
          foreach (env.l2.ports[0].snoop_queue[i])
            if (env.l2.ports[0].snoop_queue[i].snoop.addr == line) presented = env.l2.ports[0].snoop_queue[i].presented;
          foreach (env.l2.ports[0].snoop_open[id])
            if (env.l2.ports[0].snoop_open[id].snoop.addr == line) presented = env.l2.ports[0].snoop_open[id].presented;
        end
        if (sent != 3) sfl_tb_log::error($sformatf("share stack: only %0d of the other three snoops were sent", sent));

        // Let the SC data come a given number of cycles into the snoop's answer time
        release_data(0, sc, presented + longint'(delay));
        label = $sformatf("%s, %s, SC data in cycle %0d of the answer time", model.name(), op.name(), delay);
        settle(first, line, inject_cycle, label);
        foreach (others[i]) if (!env.stopped) settle(first, others[i], inject_cycle, label);
        if (env.stopped) return;

        // Once the budget is spent the port takes no atomics request until the forced lookup has
        // taken the line, which ends the reservation, so an SC whose data came in or after the
        // cycle in which the budget was spent must fail
        largest = check_round(first, inject_cycle, label);
        spent = spent_cycle(presented, line, first);
        sc_done = retired_op(0, sc);
        result = sc_done == null ? "SC missing" : sc_done.seen == 0 ? "SC success" : "SC failure";
        outcomes[$sformatf("data in cycle %0d, %s", delay, result)]++;
        if (sc_done == null) sfl_tb_log::error($sformatf("share stack: %s: the SC did not retire", label));
        if (sc_done != null && delay >= int'(spent)) begin
          judged++;
          if (sc_done.seen == 0) begin
            wrong++;
            sfl_tb_log::error($sformatf("share stack: %s: the SC succeeded, but the budget was spent in cycle %0d with the others held, so the forced lookup had ended the reservation",
                                        label, spent));
          end
        end
        begin
          string timing = "";
          for (int i = first; i < env.l2.waits.size(); i++)
            if (env.l2.waits[i].presented >= inject_cycle)
              timing = {timing, $sformatf(" %0s%0d+%0d", env.l2.waits[i].line == line ? "R@" : "",
                                          int'(env.l2.waits[i].presented) - int'(presented), env.l2.waits[i].wait_cycles)};
          sfl_tb_log::info($sformatf("share stack: %s: budget spent in cycle %0d, %s in cycle %0d, largest answer %0d, snoops%s",
                                     label, spent, result, sc_done == null ? -1 : int'(sc_done.done_cycle) - int'(presented),
                                     largest, timing));
        end
        quiet();
      end
    end
    foreach (outcomes[o]) sfl_tb_log::info($sformatf("share stack: %s in %0d rounds", o, outcomes[o]));
    if (judged == 0) sfl_tb_log::error("share stack: no SC came after the budget was spent, so nothing was judged");
    sfl_tb_log::info($sformatf("share stack: %0d SCs after the spent budget judged, %0d succeeded", judged, wrong));
    report("reserved line beside three held snoops");
    finish_run();
  endtask
endclass
