// Line lock length tests

class sfl_tb_lock_tests extends sfl_tb_holdoff_tests;
  localparam int unsigned LOCK_LIMIT = 12;
  localparam int LOCK_SET = 5;
  localparam int FILL_SET_FIRST = 40;
  localparam int unsigned FILL_SETS = 9;
  localparam int unsigned FILLS = 3;
  localparam int unsigned SHARED = 4;

  logic [41:0] lock_line;
  int unsigned next_fill_set;
  int unsigned spans[int unsigned];
  int unsigned largest_by[string];
  int unsigned largest_span;
  string largest_label = "none";
  int unsigned undecided;
  int unsigned beat_before_lock[2];
  int unsigned sc_results[2];
  int unsigned offsets_met[int];

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
    next_line = 42'h3b8_0000;
  endfunction

  task run_lock();
    case (name)
      "lock_set_snoops": set_snoops();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  // Load lines in E, then let SnpToShared leave each in S
  task share_lines(logic [41:0] lines[$], string label);
    int unsigned first = env.l2.waits.size();
    longint unsigned begin_cycle;
    warm_lines(0, lines, 0);
    if (env.stopped) return;
    foreach (lines[i]) while (!env.l2.inject(0, lines[i], SNP_TO_SHARED, "share")) tick();
    begin_cycle = sfl_tb_log::cycle;
    while (env.l2.waits.size() - first < lines.size()) begin
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle - begin_cycle > 2000) begin
        sfl_tb_log::error($sformatf("lock: %s: the SnpToShared of the shared lines were not answered", label));
        env.watchdog("the shared lines were not answered");
        return;
      end
    end
    quiet();
    foreach (lines[i])
      if (!env.l2.dir(lines[i]).sharers[0] || env.l2.dir(lines[i]).owner == 0)
        sfl_tb_log::error($sformatf("lock: %s: line %h is not held in S (owner %0d, sharers %b)", label, lines[i],
                                    env.l2.dir(lines[i]).owner, env.l2.dir(lines[i]).sharers));
  endtask

  // Drop lines with SnpToInvalid and wait for the answers
  task drop_lines(logic [41:0] lines[$], string label);
    int unsigned first = env.l2.waits.size();
    longint unsigned begin_cycle = sfl_tb_log::cycle;
    foreach (lines[i]) while (!env.l2.inject(0, lines[i], SNP_TO_INVALID, "drop")) tick();
    while (env.l2.waits.size() - first < lines.size()) begin
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle - begin_cycle > 2000) begin
        sfl_tb_log::error($sformatf("lock: %s: the SnpToInvalid of the round's lines were not answered", label));
        env.watchdog("the dropped lines were not answered");
        return;
      end
    end
    quiet();
  endtask

  // Take a cold line of the next fill set, whose ways 0 and 1 are valid, so its fill goes to way 2
  function logic [41:0] fill_line();
    int set = FILL_SET_FIRST + int'(next_fill_set % FILL_SETS);
    next_fill_set++;
    return fresh_line(set);
  endfunction

  // List cycles relative to a start
  function string cycle_list(longint unsigned cycles[$], longint unsigned from);
    string text = "";
    foreach (cycles[i]) text = {text, i == 0 ? "" : " ", $sformatf("%0d", longint'(cycles[i]) - longint'(from))};
    return text.len() == 0 ? "none" : text;
  endfunction

  // Give the length of the lock's hold-off, from the first to the last cycle
  // that only the lock explains, and fail a round whose channel opened inside it
  function int unsigned hold_off_span(string tag, string label, longint unsigned lows[$],
                                      longint unsigned lock_cycles[$], longint unsigned data_at);
    int unsigned span = int'(lock_cycles[$] - lock_cycles[0]) + 1;
    int unsigned low_count = 0;
    foreach (lows[i]) if (lows[i] >= lock_cycles[0] && lows[i] <= lock_cycles[$]) low_count++;
    if (low_count != span)
      sfl_tb_log::error($sformatf("%s: %s: the channel opened between the lock's hold-off cycles %0d and %0d",
                                  tag, label, int'(lock_cycles[0] - data_at), int'(lock_cycles[$] - data_at)));
    return span;
  endfunction

  // List beat cycles relative to a start, marking each first beat
  function string beat_list(longint unsigned cycles[$], bit lasts[$], longint unsigned from);
    string text = "";
    foreach (cycles[i])
      text = {text, i == 0 ? "" : " ", $sformatf("%0d%s", longint'(cycles[i]) - longint'(from), lasts[i] ? string'("") : string'("f"))};
    return text.len() == 0 ? "none" : text;
  endfunction

  // -------------------------------------------------------------------------
  // Lookups and line losses in the locked line's set
  // -------------------------------------------------------------------------

  // Line X is placed in way 2 of set 5, behind two lines loaded first, and
  // owned. In each round four other lines of set 5 are held in S, and an
  // AMO of X, or an SC of X after an LR, gets its data in a set cycle.
  // Three or four SnpToInvalid of the S lines are presented one a cycle,
  // the first from 3 cycles before to 8 cycles after the lock's predicted
  // first cycle R. With fills, three prefetched cold lines of other sets
  // are filled into way 2, which shares X's macro groups, with beats
  // presented back to back up to R.
  //
  // The lock holds the response channel off from R + 1, and the held
  // snoops can hold it off as well. A low l2_rsp_ready_o in cycle t + 1 is
  // counted for the lock only when no held snoop met the hold-off condition
  // in cycle t. The lock held its line in every cycle before such a cycle,
  // and a lock of at most 12 cycles (R to R + 11) holds the channel off in
  // R + 1 to R + 12 at most, so the lock's cycles from the first to the last
  // must span at most 12 cycles.
  task set_snoops();
    logic [41:0] early[$];
    logic [41:0] fillers[$];
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    start();
    cfg_init();

    // Place X in way 2 of set 5, and fill ways 0 and 1 of every fill set
    early.push_back(fresh_line(LOCK_SET));
    early.push_back(fresh_line(LOCK_SET));
    for (int s = 0; s < int'(FILL_SETS); s++) begin
      fillers.push_back(fresh_line(FILL_SET_FIRST + s));
      fillers.push_back(fresh_line(FILL_SET_FIRST + s));
    end
    foreach (fillers[i]) early.push_back(fillers[i]);
    warm_lines(0, early, 0);
    lock_line = fresh_line(LOCK_SET);
    begin
      logic [41:0] one[$];
      one.push_back(lock_line);
      warm_lines(0, one, 1);
    end
    if (env.stopped) return;
    sfl_tb_log::info($sformatf("lock: line X %h in set %0d, fill sets %0d to %0d", lock_line, LOCK_SET, FILL_SET_FIRST,
                               FILL_SET_FIRST + int'(FILL_SETS) - 1));

    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int kind = 0; kind < 2; kind++) begin
        bit conditional = kind == 1;
        string op_name = conditional ? string'("SC") : string'("AMO");
        int latency = -1;

        // Measure the lock's start without snoops or fills
        lock_round(model, conditional, -1, 0, 0, latency);
        if (env.stopped) return;
        if (latency < 0) begin
          sfl_tb_log::error($sformatf("lock: %s, %s: no lock hold-off seen in the calibration round", model.name(),
                                      op_name));
          continue;
        end
        sfl_tb_log::info($sformatf("lock: %s, %s: lock hold-off from %0d cycles after the data", model.name(), op_name,
                                   latency + 1));

        // Sweep the snoops around R, without and with fills
        for (int fill_phase = -1; fill_phase <= 1; fill_phase++)
          for (int count = 3; count <= 4; count++)
            for (int offset = -3; offset <= 8; offset++) begin
              lock_round(model, conditional, fill_phase, count, offset, latency);
              if (env.stopped) return;
            end
      end
    end

    // Report the spans
    foreach (spans[s]) sfl_tb_log::info($sformatf("lock: %0d rounds with the lock's hold-off over %0d cycles", spans[s], s));
    foreach (largest_by[k]) sfl_tb_log::info($sformatf("lock: %s: longest lock hold-off %0d cycles", k, largest_by[k]));
    foreach (offsets_met[o])
      sfl_tb_log::info($sformatf("lock: %0d rounds with the first snoop presented in cycle R%s%0d", offsets_met[o],
                                 o < 0 ? string'("") : string'("+"), o));
    sfl_tb_log::info($sformatf("lock: %0d rounds had a fill beat accepted in cycle R, %0d of them a last beat",
                               beat_before_lock[0] + beat_before_lock[1], beat_before_lock[1]));
    sfl_tb_log::info($sformatf("lock: SC %0d success, %0d failure", sc_results[0], sc_results[1]));
    $display("MEASURE line lock response hold-off with lookups and line losses in its set: longest %0d cycles (limit %0d) over %0d rounds, %0d rounds undecided, in %s",
             largest_span, LOCK_LIMIT, rounds, undecided, largest_label);
    if (undecided != 0)
      sfl_tb_log::error($sformatf("lock: %0d rounds showed no hold-off cycle that only the lock explains", undecided));
    report("snoops of S lines in the set of a locked line");
    report_response_wait();
    finish_run();
  endtask

  // One round. A fill phase of -1 sends no fills, and a count of 0 sends no
  // snoops and sets the latency from the data to the lock's first cycle.
  task lock_round(mem_model_e model, bit conditional, int fill_phase, int count, int offset, inout int latency);
    logic [41:0] shared[$];
    logic [41:0] cold[$];
    logic [41:0] leftover[$];
    sfl_tb_list_stimulus list = new();
    sfl_tb_op lr;
    sfl_tb_op op;
    sfl_tb_op op_done;
    sfl_tb_l2_txn fills[$];
    longint unsigned beats[$];
    bit beat_last[$];
    longint unsigned lows[$];
    longint unsigned lock_cycles[$];
    int unsigned first;
    longint unsigned begin_cycle;
    longint unsigned data_at;
    longint unsigned lock_at;
    longint unsigned snoop_at;
    longint unsigned lock_first;
    bit snoop_hold;
    bit calibrate = count == 0;
    int unsigned span;
    string key;
    string label;
    string result = "";
    rounds++;
    key = $sformatf("%s, %s, %0d snoops", conditional ? string'("SC") : string'("AMO"),
                    fill_phase < 0 ? string'("no fills") : $sformatf("fills at phase %0d", fill_phase), count);
    label = $sformatf("%s, %s, first snoop at R%s%0d", model.name(), key, offset < 0 ? string'("") : string'("+"),
                      offset);

    // Hold four other lines of X's set in S
    if (!calibrate) begin
      repeat (SHARED) shared.push_back(fresh_line(LOCK_SET));
      share_lines(shared, label);
      if (env.stopped) return;
    end

    // Prefetch cold lines into way 2 of other sets, then queue the op with its data held
    if (fill_phase >= 0) begin
      for (int i = 0; i < int'(FILLS); i++) begin
        cold.push_back(fill_line());
        void'(add_prefetch(list, {16'h0, cold[i], 6'h8}, 0, 0));
      end
    end
    if (conditional) begin
      lr = add_lr(list, {16'h0, lock_line, 6'h0}, SIZE_D);
      op = list.add(MOP_SC, {16'h0, lock_line, 6'h0}, SIZE_D, sfl_tb_random::word(), 0, hold);
    end else begin
      op = list.add(MOP_AMO, {16'h0, lock_line, 6'h0}, SIZE_D, sfl_tb_random::word(), 0, hold);
      op.amo_op = AMO_ADD;
    end
    start_list(0, list);
    begin_cycle = sfl_tb_log::cycle;
    if (fill_phase >= 0) hold_fills(0, cold, label, fills);
    if (env.stopped) return;

    // Wait for the op's dispatch and the LR's result, then let older ops retire
    forever begin
      sfl_tb_op current = live(0, op);
      if (current != null && current.dispatched && (!conditional || lr.done)) break;
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle - begin_cycle > 2000) begin
        sfl_tb_log::error($sformatf("lock: %s: the op was not dispatched within 2000 cycles", label));
        env.watchdog("the atomic op of a round was not dispatched");
        return;
      end
    end
    ticks(8);
    if (env.stopped) return;

    // Set the data, the fills and the snoops against the predicted R
    data_at = sfl_tb_log::cycle + 4;
    lock_at = data_at + (calibrate ? 64'd0 : longint'(latency));
    snoop_at = lock_at + longint'(offset);
    release_data(0, op, data_at);
    foreach (fills[i]) fills[i].eligible = lock_at - 6 + longint'(fill_phase) + longint'(2 * i);
    first = env.l2.waits.size();

    // Follow the channel until the op and the snoops are done
    snoop_hold = env.l2.ports[0].snoop_hold;
    forever begin
      bit answered = 1;
      if (!calibrate && sfl_tb_log::cycle + 1 == snoop_at)
        for (int i = 0; i < count; i++)
          if (!env.l2.inject(0, shared[i], SNP_TO_INVALID, "lock set"))
            sfl_tb_log::error($sformatf("lock: %s: the snoop of line %h could not be injected", label, shared[i]));
      tick();
      if (env.stopped) return;
      if (harts[0].l2_rsp_valid === 1'b1 && harts[0].l2_rsp_ready === 1'b1)
        foreach (fills[i])
          if (harts[0].l2_rsp.txn == fills[i].id) begin
            beats.push_back(sfl_tb_log::cycle);
            beat_last.push_back(harts[0].l2_rsp.last);
          end
      if (sfl_tb_log::cycle >= data_at && harts[0].l2_rsp_ready !== 1'b1) begin
        lows.push_back(sfl_tb_log::cycle);
        if (!snoop_hold) lock_cycles.push_back(sfl_tb_log::cycle);
      end
      snoop_hold = env.l2.ports[0].snoop_hold;
      if (!calibrate) for (int i = 0; i < count; i++) if (answered_since(first, shared[i], data_at) == 0) answered = 0;
      if (op.done && answered && !hart_busy(0) && sfl_tb_log::cycle > op.done_cycle + 4 &&
          sfl_tb_log::cycle > snoop_at)
        break;
      if (sfl_tb_log::cycle > data_at + 3000) begin
        sfl_tb_log::error($sformatf("lock: %s: the round did not finish within 3000 cycles", label));
        env.watchdog("a round of the line lock sweep did not finish");
        return;
      end
    end

    // Check the SC result
    op_done = retired_op(0, op);
    if (op_done == null) sfl_tb_log::error($sformatf("lock: %s: the op did not retire", label));
    else if (conditional) begin
      sc_results[op_done.seen == 0 ? 0 : 1]++;
      result = op_done.seen == 0 ? ", SC success" : ", SC failure";
      if (op_done.seen != 0)
        sfl_tb_log::error($sformatf("lock: %s: the SC failed, though no snoop or eviction took X", label));
    end

    // Measure the lock's hold-off
    if (lock_cycles.size() == 0) begin
      undecided++;
      sfl_tb_log::info($sformatf("lock: %s: no hold-off cycle that only the lock explains, channel low in %0d cycles",
                                 label, lows.size()));
    end else begin
      lock_first = lock_cycles[0];
      span = hold_off_span("lock", label, lows, lock_cycles, data_at);
      if (calibrate) latency = int'(lock_first - data_at) - 1;
      spans[span]++;
      if (!largest_by.exists(key) || span > largest_by[key]) largest_by[key] = span;
      if (span > largest_span) begin
        largest_span = span;
        largest_label = label;
      end
      if (!calibrate) offsets_met[int'(presented_at(0, shared[0], data_at)) - int'(lock_first) + 1]++;
      foreach (beats[i])
        if (beats[i] + 1 == lock_first) beat_before_lock[beat_last[i]]++;
      if (span > LOCK_LIMIT)
        sfl_tb_log::error($sformatf("lock: %s: the lock held the response channel off in cycles %0d to %0d after the data, %0d cycles, limit %0d (lock in cycle %0d to %0d)",
                                    label, int'(lock_first - data_at), int'(lock_cycles[$] - data_at), span,
                                    LOCK_LIMIT, int'(lock_first) - 1, int'(lock_cycles[$]) - 1));
    end
    sfl_tb_log::info($sformatf("lock: %s: lock hold-off %0d cycles from cycle %0d, channel low in cycles %s, fill beats in cycles %s%s",
                               label, lock_cycles.size() == 0 ? 0 : span,
                               lock_cycles.size() == 0 ? 0 : int'(lock_cycles[0]),
                               cycle_list(lows, lock_cycles.size() == 0 ? data_at : lock_cycles[0] - 1),
                               beat_list(beats, beat_last, lock_cycles.size() == 0 ? data_at : lock_cycles[0] - 1),
                               result));
    if (!calibrate) void'(check_round(first, data_at, label));

    // Drop the lines the round left in the set and in the fill sets
    foreach (shared[i]) if (i >= count) leftover.push_back(shared[i]);
    foreach (cold[i]) leftover.push_back(cold[i]);
    if (leftover.size() != 0) drop_lines(leftover, label);
    else quiet();
  endtask
endclass
