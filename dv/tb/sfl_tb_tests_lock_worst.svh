// Longest line lock and way flush tests

class sfl_tb_lock_worst_tests extends sfl_tb_lock_bound_tests;
  localparam logic [7:0] PAIR_WAYS = 8'h11;
  localparam int unsigned FILL_SLOTS = 3;
  localparam int X_SET = 11;
  localparam int SNOOP_SET[2] = '{12, 13};
  localparam int FILL_SET_BASE[2] = '{16, 20};
  localparam int FLUSH_SET_FIRST = 48;
  localparam int unsigned FLUSH_LINES = 20;
  localparam int unsigned FLUSH_LIMIT = 3000;

  typedef struct {
    int          fill_way;
    int unsigned fills;
    int          phase;
    int          snoop_way;
    int          offset;
    l2_snp_op_e  snoop_op;
    bit          merge;
    int          merge_way;
    int          merge_lead;
  } longest_t;

  // Lines of the pair of ways 0 and 4, indexed by way
  logic [41:0] snoop_line[2];
  logic [41:0] merge_line[2];
  logic [41:0] fill_lines[2][$];

  int unsigned lock_ends[int];
  int unsigned reached_rounds;
  string reached_label = "none";
  int unsigned late_rounds;
  int unsigned started_late;
  int unsigned unmerged_rounds;
  int unsigned beat_at_r;

  // Way flush lines of the flush sets, indexed by way
  logic [41:0] pair_lines[2][$];
  int unsigned flush_longest;
  int unsigned flush_rounds_overlapped;
  int unsigned flush_rounds_streaming;
  int stream_first = -1;
  int stream_last = -1;
  int unsigned flush_results[string];

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
    next_line = 42'h3f8_0000;
  endfunction

  task run_lock_worst();
    case (name)
      "lock_longest": longest();
      "lock_way_flush": way_flush();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  static function string relative(longint unsigned cycle, longint unsigned base);
    longint delta = longint'(cycle) - longint'(base);
    return $sformatf("R%s%0d", delta < 0 ? string'("") : string'("+"), delta);
  endfunction

  // Own lines and wait until the directory records each at the hart
  task own_lines(logic [41:0] lines[$], string label);
    mesi_e states[$];
    foreach (lines[i]) states.push_back(MESI_M);
    place_lines(lines, states, label);
  endtask

  // Split the low cycles of l2_rsp_ready_o into runs of consecutive cycles, and check each run's lock cycles
  function int unsigned lock_runs(longint unsigned lows[$], longint unsigned lock_cycles[$], string label);
    int unsigned longest_run = 0;
    int unsigned index = 0;
    while (index < lows.size()) begin
      int unsigned last = index;
      longint unsigned first_lock = 0;
      longint unsigned last_lock = 0;
      while (last + 1 < lows.size() && lows[last + 1] == lows[last] + 1) last++;
      foreach (lock_cycles[k])
        if (lock_cycles[k] >= lows[index] && lock_cycles[k] <= lows[last]) begin
          if (first_lock == 0) first_lock = lock_cycles[k];
          last_lock = lock_cycles[k];
        end
      if (first_lock != 0) begin
        int unsigned span = int'(last_lock - first_lock) + 1;
        if (span > longest_run) longest_run = span;
        if (span > LOCK_LIMIT)
          sfl_tb_log::error($sformatf("lock worst: %s: the lock held the response channel off in cycles %0d to %0d, %0d cycles, limit %0d",
                                      label, int'(first_lock), int'(last_lock), span, LOCK_LIMIT));
      end
      index = last + 1;
    end
    return longest_run;
  endfunction

  // -------------------------------------------------------------------------
  // Longest line lock
  // -------------------------------------------------------------------------

  // Place every line of the test in way 0 or way 4, which share their macro
  // groups. With only those two ways enabled, a fill takes the invalid one of
  // a set whose other way is valid, so each line's way is set by the order
  // in which the sets are filled. X and the way-0 lines are owned with way 0
  // alone enabled, and the way-4 lines after way 4 is enabled again.
  task place_pair();
    logic [41:0] first_lines[$];
    logic [41:0] second_lines[$];
    logic [41:0] placeholders[$];
    logic [41:0] blockers[2][$];
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    env.l2.knobs.latency = 20;
    start();
    cfg_init();

    // Own X, the way-0 lines and the way-0 blockers of the way-4 sets
    apply_ways(0, 8'h01);
    lock_line = fresh_line(X_SET);
    snoop_line[0] = fresh_line(SNOOP_SET[0]);
    blockers[0].push_back(fresh_line(SNOOP_SET[1]));
    for (int i = 0; i < int'(FILL_SLOTS); i++) begin
      blockers[0].push_back(fresh_line(FILL_SET_BASE[1] + i));
      placeholders.push_back(fresh_line(FILL_SET_BASE[0] + i));
    end
    first_lines.push_back(lock_line);
    first_lines.push_back(snoop_line[0]);
    foreach (blockers[0][i]) first_lines.push_back(blockers[0][i]);
    foreach (placeholders[i]) first_lines.push_back(placeholders[i]);
    own_lines(first_lines, "placing the way-0 lines");
    if (env.stopped) return;

    // Own the way-4 lines in sets whose way 0 is taken
    apply_ways(0, PAIR_WAYS);
    snoop_line[1] = fresh_line(SNOOP_SET[1]);
    blockers[1].push_back(fresh_line(SNOOP_SET[0]));
    for (int i = 0; i < int'(FILL_SLOTS); i++) blockers[1].push_back(fresh_line(FILL_SET_BASE[0] + i));
    second_lines.push_back(snoop_line[1]);
    foreach (blockers[1][i]) second_lines.push_back(blockers[1][i]);
    own_lines(second_lines, "placing the way-4 lines");
    if (env.stopped) return;

    // Empty way 0 of the way-0 fill sets, and name the merge and fill lines
    drop_lines(placeholders, "placing the fill sets");
    merge_line[0] = blockers[0][1];
    merge_line[1] = blockers[1][1];
    for (int w = 0; w < 2; w++)
      for (int i = 0; i < int'(FILL_SLOTS); i++) fill_lines[w].push_back(fresh_line(FILL_SET_BASE[w] + i));
    sfl_tb_log::info($sformatf("lock worst: X %h in way 0 of set %0d, M lines %h in way 0 and %h in way 4, merge lines %h and %h, fill sets %0d to %0d (way 0) and %0d to %0d (way 4)",
                               lock_line, X_SET, snoop_line[0], snoop_line[1], merge_line[0], merge_line[1],
                               FILL_SET_BASE[0], FILL_SET_BASE[0] + int'(FILL_SLOTS) - 1, FILL_SET_BASE[1],
                               FILL_SET_BASE[1] + int'(FILL_SLOTS) - 1));
  endtask

  function string longest_name(longest_t plan);
    string text = $sformatf("%0d fill%s into way %0d, last first beat at R%s%0d, %s of the M line in way %0d at R%s%0d",
                            plan.fills, plan.fills == 1 ? string'("") : string'("s"), plan.fill_way * 4,
                            plan.phase < 0 ? string'("") : string'("+"), plan.phase,
                            plan.snoop_op == SNP_TO_INVALID ? string'("SnpToInvalid") : string'("SnpToShared"),
                            plan.snoop_way * 4, plan.offset < 0 ? string'("") : string'("+"), plan.offset);
    if (plan.merge)
      text = {text, $sformatf(", byte store into way %0d with its data %0d cycles ahead", plan.merge_way * 4,
                              plan.merge_lead)};
    return text;
  endfunction

  // One round. The lock starts in cycle R, predicted from a calibration
  // round without fills or snoops as the cycle before the first low
  // l2_rsp_ready_o. A low l2_rsp_ready_o in cycle t + 1 counts for the lock
  // only when no held snoop met the hold-off condition in cycle t.
  task longest_round(mem_model_e model, bit conditional, longest_t plan, bit calibrate, inout int latency,
                     output int unsigned span);
    sfl_tb_list_stimulus list = new();
    sfl_tb_op lr;
    sfl_tb_op op;
    sfl_tb_op merge_store;
    sfl_tb_op op_done;
    sfl_tb_l2_txn fills[$];
    logic [41:0] cold[$];
    logic [41:0] target;
    longint unsigned beats[$];
    bit beat_last[$];
    longint unsigned lows[$];
    longint unsigned lock_cycles[$];
    int unsigned first;
    int unsigned answers_first;
    longint unsigned begin_cycle;
    longint unsigned data_at;
    longint unsigned lock_at;
    longint unsigned snoop_at;
    longint unsigned lock_first;
    longint unsigned lock_last;
    bit snoop_hold;
    bit with_data = 0;
    bit first_beat_at_r = 0;
    int lock_end;
    int answer = -1;
    string label;
    string result = "";
    span = 0;
    rounds++;
    label = $sformatf("%s, %s, %s", model.name(), conditional ? string'("SC") : string'("AMO"),
                      calibrate ? (plan.merge ? $sformatf("calibration with a byte store %0d cycles ahead", plan.merge_lead) :
                                   string'("calibration")) : longest_name(plan));

    // Own the snooped line again, which the last round's snoop took
    target = snoop_line[plan.snoop_way];
    if (!calibrate && env.l2.dir(target).owner != 0) begin
      logic [41:0] one[$];
      one.push_back(target);
      own_lines(one, label);
      if (env.stopped) return;
    end

    // Prefetch the cold lines, then queue the byte store and the op with their data held
    if (!calibrate)
      for (int i = 0; i < int'(plan.fills); i++) begin
        cold.push_back(fill_lines[plan.fill_way][i]);
        void'(add_prefetch(list, {16'h0, cold[i], 6'h8}, 0, 0));
      end
    if (conditional) lr = add_lr(list, {16'h0, lock_line, 6'h0}, SIZE_D);
    if (plan.merge)
      merge_store = list.add(MOP_STORE, {16'h0, merge_line[plan.merge_way], 3'(rounds % 8), 3'd1}, SIZE_B,
                             sfl_tb_random::word(), 0, hold);
    op = list.add(conditional ? MOP_SC : MOP_AMO, {16'h0, lock_line, 6'h0}, SIZE_D, sfl_tb_random::word(), 0, hold);
    if (!conditional) op.amo_op = AMO_ADD;
    start_list(0, list);
    begin_cycle = sfl_tb_log::cycle;
    if (cold.size() != 0) hold_fills(0, cold, label, fills);
    if (env.stopped) return;

    // Wait for the op's dispatch and the LR's result, then let older ops retire
    forever begin
      sfl_tb_op current = live(0, op);
      if (current != null && current.dispatched && (!conditional || lr.done)) break;
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle - begin_cycle > 2000) begin
        sfl_tb_log::error($sformatf("lock worst: %s: the op was not dispatched within 2000 cycles", label));
        env.watchdog("the atomic op of a round was not dispatched");
        return;
      end
    end
    ticks(8);
    if (env.stopped) return;

    // Set the data, the fills and the snoop against the predicted R
    data_at = sfl_tb_log::cycle + 6;
    lock_at = data_at + (calibrate ? 64'd0 : longint'(latency));
    snoop_at = lock_at + longint'(plan.offset);
    if (plan.merge) release_data(0, merge_store, data_at - longint'(plan.merge_lead));
    release_data(0, op, data_at);
    foreach (fills[i]) fills[i].eligible = lock_at + longint'(plan.phase) - longint'(2 * (fills.size() - 1 - i));
    first = env.l2.waits.size();
    answers_first = env.l2.answers.size();

    // Follow the channel until the op, the snoop and the fills are done
    snoop_hold = env.l2.ports[0].snoop_hold;
    forever begin
      bit finished;
      if (!calibrate && sfl_tb_log::cycle + 1 == snoop_at)
        if (!env.l2.inject(0, target, plan.snoop_op, "lock worst"))
          sfl_tb_log::error($sformatf("lock worst: %s: the snoop of line %h could not be injected", label, target));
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
      finished = op.done && !hart_busy(0) && sfl_tb_log::cycle > op.done_cycle + 4 && sfl_tb_log::cycle > snoop_at;
      if (!calibrate && answered_since(first, target, data_at) == 0) finished = 0;
      foreach (fills[i]) if (!fills[i].filled) finished = 0;
      if (finished) break;
      if (sfl_tb_log::cycle > data_at + 3000) begin
        sfl_tb_log::error($sformatf("lock worst: %s: the round did not finish within 3000 cycles", label));
        env.watchdog("a round of the longest line lock did not finish");
        return;
      end
    end

    // Check the SC result, which nothing in the round can fail
    op_done = retired_op(0, op);
    if (op_done == null) sfl_tb_log::error($sformatf("lock worst: %s: the op did not retire", label));
    else if (conditional) begin
      sc_results[op_done.seen == 0 ? 0 : 1]++;
      result = op_done.seen == 0 ? string'(", SC success") : string'(", SC failure");
      if (op_done.seen != 0)
        sfl_tb_log::error($sformatf("lock worst: %s: the SC failed, though no snoop or eviction took X", label));
    end

    // Measure the lock's hold-off, which must be one unbroken run of at most 12 cycles
    if (lock_cycles.size() == 0) begin
      undecided++;
      sfl_tb_log::error($sformatf("lock worst: %s: no low l2_rsp_ready_o that only the lock explains, channel low in %0d cycles",
                                  label, lows.size()));
      quiet(20);
      return;
    end
    lock_first = lock_cycles[0];
    lock_last = lock_cycles[$];
    span = hold_off_span("lock worst", label, lows, lock_cycles, data_at);
    if (span > LOCK_LIMIT)
      sfl_tb_log::error($sformatf("lock worst: %s: the lock held the response channel off in cycles %0d to %0d, %0d cycles, limit %0d",
                                  label, int'(lock_first), int'(lock_last), span, LOCK_LIMIT));
    if (calibrate) begin
      latency = int'(lock_first - data_at) - 1;
      quiet(20);
      return;
    end
    spans[span]++;
    if (span > largest_span) begin
      largest_span = span;
      largest_label = label;
    end

    // Place the lock's end against the predicted R. A first beat accepted
    // in R keeps the channel open in R + 1, so the hold-off then starts in
    // R + 2, and the lock's last cycle is the one before its last low cycle.
    foreach (beats[i]) if (!beat_last[i] && beats[i] == lock_at) first_beat_at_r = 1;
    if (first_beat_at_r) beat_at_r++;
    lock_end = int'(lock_last) - int'(lock_at) - 1;
    lock_ends[lock_end]++;
    if (lock_end == int'(LOCK_LIMIT) - 2 && first_beat_at_r && lock_first == lock_at + 2) unmerged_rounds++;
    if (lock_end >= int'(LOCK_LIMIT) - 1 && lock_first == lock_at + (first_beat_at_r ? 2 : 1)) begin
      if (lock_end == int'(LOCK_LIMIT) - 1) begin
        reached_rounds++;
        reached_label = label;
      end else begin
        late_rounds++;
        sfl_tb_log::info($sformatf("lock worst: %s: the channel stayed low until R+%0d, so the lock lasted past R+11 if it began in the predicted R",
                                   label, lock_end + 1));
      end
    end

    if (lock_first > lock_at + 2) started_late++;

    // Check the answers, and that the M line's answer carried data
    for (int i = first; i < env.l2.waits.size(); i++)
      if (env.l2.waits[i].line == target) answer = int'(env.l2.waits[i].wait_cycles);
    foreach (env.l2.answers[i])
      if (i >= answers_first && env.l2.answers[i].line == target && env.l2.answers[i].has_data) with_data = 1;
    if (!with_data)
      sfl_tb_log::error($sformatf("lock worst: %s: the snoop of M line %h was answered without data", label, target));
    void'(check_round(first, data_at, label));
    sfl_tb_log::info($sformatf("lock worst: %s: lock hold-off %0d cycles from %s to %s, lock end %s, channel low in %s, fill beats in %s, snoop presented in %s and answered in %0d cycles%s",
                               label, span, relative(lock_first, lock_at), relative(lock_last, lock_at),
                               relative(lock_last - 1, lock_at), cycle_list(lows, lock_at),
                               beat_list(beats, beat_last, lock_at),
                               relative(presented_at(0, target, data_at), lock_at), answer, result));

    // Drop the fill lines, so that each fill set has its way free again
    if (cold.size() != 0) drop_lines(cold, label);
    else quiet(20);
  endtask

  // Rounds of one op in one mode. One fill into X's way and the snoop of
  // the M line in X's way, which lengthen the lock most, are swept from the
  // fill's first beat in R - 2 to R + 1 and the snoop from R + 2 to R + 6,
  // and three fills from R - 1 to R and R + 3 to R + 5. The other three
  // pairs of ways take the beat in R - 1 or R and the snoop in R + 3 or
  // R + 4. A byte store to a line of either way ahead of the op, with its
  // data 0 to 4 cycles ahead of the op's, meets one or three fills into
  // that way with the last first beat in R, so that its merge write can
  // wait for the beats.
  function void longest_plans(int shift, ref longest_t plans[$]);
    longest_t plan = '{fill_way: 0, fills: 1, phase: 0, snoop_way: 0, offset: 0, snoop_op: SNP_TO_INVALID,
                       merge: 0, merge_way: 0, merge_lead: 0};
    for (int phase = -2; phase <= 1; phase++)
      for (int offset = 2; offset <= 6; offset++) begin
        plan.phase = phase;
        plan.offset = offset;
        plans.push_back(plan);
      end
    plan.fills = FILL_SLOTS;
    for (int phase = -1; phase <= 0; phase++)
      for (int offset = 3; offset <= 5; offset++) begin
        plan.phase = phase;
        plan.offset = offset;
        plans.push_back(plan);
      end
    for (int pair = 1; pair < 4; pair++)
      for (int phase = -1; phase <= 0; phase++)
        for (int offset = 3; offset <= 4; offset++) begin
          plan.fill_way = pair % 2;
          plan.snoop_way = pair / 2;
          plan.fills = offset == 3 ? 1 : FILL_SLOTS;
          plan.phase = phase;
          plan.offset = offset;
          plans.push_back(plan);
        end
    foreach (plans[i]) plans[i].snoop_op = ((i + shift) / 2) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
    plan.merge = 1;
    plan.snoop_way = 0;
    plan.phase = 0;
    for (int way = 0; way < 2; way++)
      for (int lead = 0; lead <= 4; lead++)
        for (int three = 0; three < 2; three++) begin
          plan.merge_way = way;
          plan.fill_way = way;
          plan.merge_lead = lead;
          plan.fills = three == 1 ? FILL_SLOTS : 1;
          plan.offset = 4 + three;
          plan.snoop_op = (lead + shift) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
          plans.push_back(plan);
        end
  endfunction

  task longest();
    place_pair();
    if (env.stopped) return;
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int kind = 0; kind < 2; kind++) begin
        bit conditional = kind == 1;
        string op_name = conditional ? string'("SC") : string'("AMO");
        int latency[int];
        longest_t plans[$];
        int unsigned span;
        bit calibrated = 1;

        // Measure the lock's start alone and behind a byte store with each lead
        longest_plans(int'(seed) + pass + kind, plans);
        foreach (plans[i]) begin
          int key = plans[i].merge ? plans[i].merge_lead : -1;
          if (latency.exists(key)) continue;
          latency[key] = -1;
          longest_round(model, conditional, plans[i], 1, latency[key], span);
          if (env.stopped) return;
          if (latency[key] < 0) calibrated = 0;
          sfl_tb_log::info($sformatf("lock worst: %s, %s%s: the lock starts %0d cycles after the data", model.name(),
                                     op_name, key < 0 ? string'("") : $sformatf(" behind a byte store %0d cycles ahead", key),
                                     latency[key]));
        end
        if (!calibrated) continue;
        foreach (plans[i]) begin
          longest_round(model, conditional, plans[i], 0, latency[plans[i].merge ? plans[i].merge_lead : -1], span);
          if (env.stopped) return;
        end
      end
    end

    // Report the hold-offs and whether the longest case was reached
    foreach (spans[s]) sfl_tb_log::info($sformatf("lock worst: %0d rounds with the lock's hold-off over %0d cycles", spans[s], s));
    foreach (lock_ends[e])
      sfl_tb_log::info($sformatf("lock worst: %0d rounds with the channel low until R+%0d", lock_ends[e], e + 1));
    sfl_tb_log::info($sformatf("lock worst: %0d rounds with a first fill beat accepted in R, %0d rounds with the hold-off from after R+2, SC %0d success, %0d failure",
                               beat_at_r, started_late, sc_results[0], sc_results[1]));
    $display("MEASURE longest line lock: hold-off longest %0d cycles (limit %0d) over %0d rounds, in %s",
             largest_span, LOCK_LIMIT, rounds, largest_label);
    $display("MEASURE longest line lock: the specification's 12-cycle case (hold-off from R+2 to R+12 after a first beat in R) %s in %0d rounds%s, %0d rounds low past R+12 by the predicted R",
             reached_rounds != 0 ? string'("reached") : string'("not reached"), reached_rounds,
             reached_rounds != 0 ? $sformatf(", last in %s", reached_label) : string'(""), late_rounds);
    $display("MEASURE longest line lock: the 11-cycle case without a held merge (hold-off from R+2 to R+11 after a first beat in R) reached in %0d rounds",
             unmerged_rounds);
    report("longest line lock");
    report_response_wait();
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Way flush during a lock
  // -------------------------------------------------------------------------

  // Lines of the flush sets, indexed by way (0 for way 0, 1 for way 4)
  function void flush_roles(int flush_way, output logic [41:0] flushed[$], output logic [41:0] anchors[$]);
    flushed = pair_lines[flush_way];
    anchors = pair_lines[1 - flush_way];
  endfunction

  // One round. Way 0 and way 4 are enabled, the anchors fill the other way
  // of each flush set, and the flushed lines are owned in the leaving way,
  // so the flush reads and writes back every one of them. X is a flushed
  // line or an anchor, and the op's data comes a set number of cycles after
  // the apply point t. Two anchors get SnpToShared around the op's lock.
  task flush_round(mem_model_e model, bit conditional, int flush_way, bit x_flushed, int delay, int unsigned index);
    logic [41:0] flushed[$];
    logic [41:0] anchors[$];
    logic [41:0] checked[$];
    logic [41:0] snooped[$];
    logic [7:0] staying = flush_way == 0 ? 8'h10 : 8'h01;
    bit dirty[int];
    sfl_tb_list_stimulus list = new();
    sfl_tb_op lr;
    sfl_tb_op op;
    sfl_tb_op op_done;
    sfl_tb_op lr_done;
    longint unsigned lows[$];
    longint unsigned lock_cycles[$];
    longint unsigned t;
    longint unsigned data_at;
    longint unsigned begin_cycle;
    longint unsigned first_release = 0;
    longint unsigned last_release = 0;
    int unsigned first;
    int unsigned k = 6 + index % 8;
    int unsigned span;
    bit snoop_hold;
    string label;
    string result = "";
    rounds++;
    flush_roles(flush_way, flushed, anchors);
    lock_line = x_flushed ? flushed[k] : anchors[k];
    label = $sformatf("%s, %s on the %s line of set %0d, way %0d flushed, data %0d cycles after t", model.name(),
                      conditional ? string'("SC after an LR") : string'("AMO"),
                      x_flushed ? string'("flushed") : string'("anchor"), FLUSH_SET_FIRST + int'(k), flush_way * 4,
                      delay);

    // Own the anchors with the leaving way still disabled, then the flushed lines with both ways enabled
    own_lines(anchors, label);
    if (env.stopped) return;
    apply_ways(0, PAIR_WAYS);
    own_lines(flushed, label);
    if (env.stopped) return;

    // Queue the op with its data held, and write the way mask to the shadow set
    write_cfg(0, with_ways(0, staying));
    if (conditional) lr = add_lr(list, {16'h0, lock_line, 6'h0}, SIZE_D);
    op = list.add(conditional ? MOP_SC : MOP_AMO, {16'h0, lock_line, 3'(index % 8), 3'b000}, SIZE_D,
                  sfl_tb_random::word(), 0, hold);
    if (!conditional) op.amo_op = amo_op_e'(index % 2 == 0 ? AMO_ADD : AMO_XOR);
    start_list(0, list);
    begin_cycle = sfl_tb_log::cycle;
    forever begin
      sfl_tb_op current = live(0, op);
      if (current != null && current.dispatched && (!conditional || lr.done)) break;
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle - begin_cycle > 2000) begin
        sfl_tb_log::error($sformatf("lock flush: %s: the op was not dispatched within 2000 cycles", label));
        env.watchdog("the atomic op of a flush round was not dispatched");
        return;
      end
    end

    // Start the flush, and let the op's data and the snoops come during it
    start_apply(0);
    tick();
    t = cfg[0].apply_cycle;
    data_at = t + longint'(delay);
    release_data(0, op, data_at);
    snooped.push_back(anchors[(k + 1) % FLUSH_LINES]);
    snooped.push_back(anchors[(k + 3) % FLUSH_LINES]);
    first = env.l2.waits.size();
    snoop_hold = env.l2.ports[0].snoop_hold;
    forever begin
      bit finished;
      foreach (snooped[i])
        if (sfl_tb_log::cycle + 1 == data_at + 5 + longint'(4 * i))
          if (!env.l2.inject(0, snooped[i], SNP_TO_SHARED, "lock flush"))
            sfl_tb_log::error($sformatf("lock flush: %s: the snoop of anchor %h could not be injected", label, snooped[i]));
      tick();
      if (env.stopped) return;
      if (harts[0].l2_rsp_ready !== 1'b1) begin
        lows.push_back(sfl_tb_log::cycle);
        if (!snoop_hold) lock_cycles.push_back(sfl_tb_log::cycle);
      end
      snoop_hold = env.l2.ports[0].snoop_hold;
      finished = op.done && !env.cfg_apply[0] && !hart_busy(0) && sfl_tb_log::cycle > data_at + 20;
      foreach (snooped[i]) if (answered_since(first, snooped[i], t) == 0) finished = 0;
      if (finished) break;
      if (sfl_tb_log::cycle - t > FLUSH_LIMIT) begin
        sfl_tb_log::error($sformatf("lock flush: %s: the flush, the op or the snoops did not finish within %0d cycles of t (acknowledge %s)",
                                    label, FLUSH_LIMIT, env.cfg_apply[0] ? string'("missing") : string'("given")));
        env.watchdog("a way flush round did not finish");
        return;
      end
    end
    quiet(20);
    if (env.stopped) return;

    // Check the lock's hold-off in every run of low cycles
    span = lock_runs(lows, lock_cycles, label);
    if (span > flush_longest) begin
      flush_longest = span;
      largest_label = label;
    end

    // Check that the flush took every flushed line once with a WriteBack, and left the anchors alone
    foreach (flushed[i])
      if (flushed[i] != lock_line) begin
        checked.push_back(flushed[i]);
        dirty[checked.size() - 1] = 1;
      end
    check_flushed(0, checked, dirty, t, label);
    foreach (anchors[i]) begin
      // A flushed X that the op fetched again after the flush evicts its own set's anchor
      if (x_flushed && i == k) continue;
      if (release_count(0, anchors[i], t) != 0)
        sfl_tb_log::error($sformatf("lock flush: %s: anchor %h in the staying way left the L1 during the flush", label,
                                    anchors[i]));
    end
    if (x_flushed && release_count(0, lock_line, t) != 1)
      sfl_tb_log::error($sformatf("lock flush: %s: X %h of the leaving way left the L1 %0d times, expected once", label,
                                  lock_line, release_count(0, lock_line, t)));
    if (!x_flushed && release_count(0, lock_line, t) != 0)
      sfl_tb_log::error($sformatf("lock flush: %s: X %h of the staying way left the L1", label, lock_line));
    foreach (checked[i])
      if (releases.exists(0) && releases[0].exists(checked[i]))
        foreach (releases[0][checked[i]][r])
          if (releases[0][checked[i]][r].cycle >= t) begin
            longint unsigned cycle = releases[0][checked[i]][r].cycle;
            if (first_release == 0 || cycle < first_release) first_release = cycle;
            if (cycle > last_release) last_release = cycle;
          end

    // Check the SC, which must succeed unless the flush took X after the reservation's window
    op_done = retired_op(0, op);
    if (op_done == null) begin
      sfl_tb_log::error($sformatf("lock flush: %s: the op did not retire", label));
      return;
    end
    if (conditional) begin
      lr_done = retired_op(0, lr);
      result = op_done.seen == 0 ? string'("SC success") : string'("SC failure");
      flush_results[result]++;
      if (op_done.seen != 0) begin
        if (!x_flushed)
          sfl_tb_log::error($sformatf("lock flush: %s: the SC on a line of the staying way failed", label));
        else if (lr_done != null && op_done.done_cycle <= lr_done.done_cycle + 63)
          sfl_tb_log::error($sformatf("lock flush: %s: the SC failed in cycle %0d, inside the window of the LR that returned in cycle %0d",
                                      label, op_done.done_cycle, lr_done.done_cycle));
      end
    end else begin
      result = "AMO done";
    end

    // Check that an op that wrote its word held the channel off, which an SC that failed without its lookup need not
    if (lock_cycles.size() == 0) begin
      undecided++;
      if (!conditional || op_done.seen == 0)
        sfl_tb_log::error($sformatf("lock flush: %s: no low l2_rsp_ready_o that only the lock explains, though the op wrote its word",
                                    label));
    end
    if (op_done.done_cycle < cfg[0].ack_cycle) flush_rounds_overlapped++;
    if (lock_cycles.size() != 0 && first_release != 0 && lock_cycles[$] + 10 >= first_release &&
        lock_cycles[0] <= last_release)
      flush_rounds_streaming++;
    if (first_release != 0) begin
      stream_first = int'(first_release - t);
      stream_last = int'(last_release - t);
    end
    void'(check_round(first, t, label));
    sfl_tb_log::info($sformatf("lock flush: %s: acknowledge at t+%0d, flushed lines released from t+%0d to t+%0d, %s at t+%0d, lock hold-off %0d cycles, channel low in %s",
                               label, int'(cfg[0].ack_cycle - t), int'(first_release - t), int'(last_release - t),
                               result, int'(op_done.done_cycle - t), span, cycle_list(lows, t)));
  endtask

  // For the AMO and the SC after an LR in each mode, way 0 and then way 4
  // is flushed with 20 dirty lines in consecutive sets, and the op's line
  // is a flushed line or the anchor in the other way of the pair. A first
  // round with the op's data 30 cycles after the apply point t finds the
  // cycles in which the flush writes the dirty lines back. The data of
  // every later round comes at one of four points spread over that stream,
  // taken from the round before, so that the lock meets the flush's line
  // reads.
  task way_flush();
    int unsigned index = 0;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;

    // The core model sees a lost reservation only when the WriteBack is on the request channel, which can come
    // after an SC that the flush failed, so the round checks the SC outcome itself
    env.cores[0].knobs.sc_strict = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    env.l2.knobs.req_stall_pct = 0;
    env.l2.knobs.latency = 20;
    start();
    cfg_init();
    for (int w = 0; w < 2; w++)
      for (int i = 0; i < int'(FLUSH_LINES); i++) pair_lines[w].push_back(fresh_line(FLUSH_SET_FIRST + i));
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int flush_way = 0; flush_way < 2; flush_way++) begin
        // Keep only the staying way, which flushes the other lines of the test
        apply_ways(0, flush_way == 0 ? 8'h10 : 8'h01);
        if (stream_first < 0) begin
          flush_round(model, 0, flush_way, 0, 30, index + seed);
          index++;
          if (env.stopped) return;
          if (stream_first < 0) begin
            sfl_tb_log::error("lock flush: the first flush wrote no dirty line back");
            finish_run();
            return;
          end
          sfl_tb_log::info($sformatf("lock flush: the flush writes the dirty lines back from t+%0d to t+%0d",
                                     stream_first, stream_last));
        end
        for (int kind = 0; kind < 2; kind++)
          for (int place = 0; place < 2; place++)
            for (int point = 0; point < 4; point++) begin
              int delay = stream_first - 16 + ((point + pass) % 4) * (stream_last - stream_first + 8) / 4;
              flush_round(model, kind == 1, flush_way, place == 0, delay < 1 ? 1 : delay, index + seed);
              index++;
              if (env.stopped) return;
            end
      end
    end

    // Report the rounds
    foreach (flush_results[r]) sfl_tb_log::info($sformatf("lock flush: %0d rounds with %s", flush_results[r], r));
    sfl_tb_log::info($sformatf("lock flush: %0d of %0d rounds had the op done before the acknowledge, %0d had the lock's hold-off within 10 cycles of the WriteBack stream of the dirty lines, %0d showed no lock hold-off",
                               flush_rounds_overlapped, rounds, flush_rounds_streaming, undecided));
    if (flush_rounds_streaming == 0) sfl_tb_log::error("lock flush: no lock met the WriteBack stream of its flush");
    $display("MEASURE line lock during a way flush: hold-off longest %0d cycles (limit %0d) over %0d rounds, in %s",
             flush_longest, LOCK_LIMIT, rounds, largest_label);
    report("line lock during a way flush");
    report_response_wait();
    finish_run();
  endtask
endclass
