// Line lock bound tests

class sfl_tb_lock_bound_tests extends sfl_tb_lock_tests;
  localparam int BOUND_SET = 9;
  localparam int FIRST_WAY_SET = 20;
  localparam int unsigned SET_WAYS = 8;
  localparam int unsigned PRESSURE_ROUNDS = 48;

  typedef enum int {
    EXTRA_NONE,
    EXTRA_WAY_FILL,
    EXTRA_SET_FILL,
    EXTRA_EVICTION
  } extra_e;

  typedef struct {
    int unsigned count;
    int          offset;
    mesi_e       state[4];
    l2_snp_op_e  op[4];
    extra_e      extra;
    int          phase;
  } plan_t;

  logic [41:0] set_lines[$];
  int unsigned way_sets_used;
  int unsigned longest_answer;
  string longest_answer_label = "none";
  int unsigned offset_misses;
  int unsigned data_answers;
  int unsigned extra_rounds[int];
  int unsigned extra_seen[int];
  int extra_earliest[int];
  int extra_latest[int];
  int unsigned lock_line_left;
  int unsigned free_way_misses;
  int unsigned presented_from[int];

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
    next_line = 42'h3d0_0000;
  endfunction

  task run_lock_bound();
    case (name)
      "lock_set_snoops_three": set_snoops_three();
      "lock_set_pressure": set_pressure();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  static function string extra_name(extra_e extra);
    case (extra)
      EXTRA_WAY_FILL: return "fill into X's way";
      EXTRA_SET_FILL: return "fill into X's set";
      EXTRA_EVICTION: return "eviction in X's set";
      default: return "no fill";
    endcase
  endfunction

  static function string state_name(mesi_e state);
    case (state)
      MESI_S: return "S";
      MESI_E: return "E";
      MESI_M: return "M";
      default: return "I";
    endcase
  endfunction

  function string plan_name(plan_t plan);
    string text = $sformatf("%0d snoops from R%s%0d", plan.count, plan.offset < 0 ? string'("") : string'("+"),
                            plan.offset);
    for (int i = 0; i < int'(plan.count); i++)
      text = {text, i == 0 ? " (" : ", ", plan.op[i] == SNP_TO_INVALID ? "SnpToInvalid " : "SnpToShared ",
              state_name(plan.state[i]), i == int'(plan.count) - 1 ? ")" : ""};
    if (plan.extra != EXTRA_NONE)
      text = {text, $sformatf(", %s at R%s%0d", extra_name(plan.extra), plan.phase < 0 ? string'("") : string'("+"),
                              plan.phase)};
    return text;
  endfunction

  // Place X alone in an empty set, owned, so that its way is the one an empty set fills first
  task place_lock_line();
    logic [41:0] one[$];
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    start();
    cfg_init();
    lock_line = fresh_line(BOUND_SET);
    one.push_back(lock_line);
    warm_lines(0, one, 1);
    sfl_tb_log::info($sformatf("lock bound: line X %h, first line of set %0d, owned", lock_line, BOUND_SET));
  endtask

  // Drop every line of X's set that the hart still holds, other than X
  task clear_set(string label);
    logic [41:0] held[$];
    foreach (set_lines[i])
      if (env.l2.dir(set_lines[i]).owner == 0 || env.l2.dir(set_lines[i]).sharers[0]) held.push_back(set_lines[i]);
    set_lines.delete();
    if (held.size() != 0) drop_lines(held, label);
  endtask

  // Load or own each line, then let SnpToShared leave the S lines in S
  task place_lines(logic [41:0] lines[$], mesi_e states[$], string label);
    sfl_tb_list_stimulus list = new();
    logic [41:0] shared[$];
    int unsigned first;
    longint unsigned begin_cycle;
    foreach (lines[i]) begin
      if (states[i] == MESI_M) void'(list.store({16'h0, lines[i], 3'($urandom()), 3'b000}, SIZE_D));
      else void'(list.load({16'h0, lines[i], 3'($urandom()), 3'b000}, SIZE_D));
      if (states[i] == MESI_S) shared.push_back(lines[i]);
    end
    run_list(0, list);
    if (env.stopped) return;

    // Wait for every line to be owned, because a committed store asks for its line only when it drains
    begin_cycle = sfl_tb_log::cycle;
    forever begin
      bit owned = 1;
      foreach (lines[i]) if (env.l2.dir(lines[i]).owner != 0) owned = 0;
      if (owned) break;
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle - begin_cycle > 2000) begin
        sfl_tb_log::error($sformatf("lock bound: %s: the lines of the round were not owned within 2000 cycles", label));
        env.watchdog("the lines of a round were not owned");
        return;
      end
    end
    quiet(20);
    if (env.stopped) return;

    first = env.l2.waits.size();
    begin_cycle = sfl_tb_log::cycle;
    foreach (shared[i]) while (!env.l2.inject(0, shared[i], SNP_TO_SHARED, "share")) tick();
    while (env.l2.waits.size() - first < shared.size()) begin
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle - begin_cycle > 2000) begin
        sfl_tb_log::error($sformatf("lock bound: %s: the SnpToShared of the S lines were not answered", label));
        env.watchdog("the S lines of a round were not answered");
        return;
      end
    end
    if (shared.size() != 0) quiet(20);

    // Check the states the directory records
    foreach (lines[i]) begin
      sfl_tb_dir_line entry = env.l2.dir(lines[i]);
      bit good = states[i] == MESI_S ? entry.sharers[0] && entry.owner != 0 : entry.owner == 0;
      if (!good)
        sfl_tb_log::error($sformatf("lock bound: %s: line %h is not held in %s (owner %0d, sharers %b)", label,
                                    lines[i], state_name(states[i]), entry.owner, entry.sharers));
    end
  endtask

  // Take a line of a set that no earlier round touched
  function logic [41:0] way_fill_line();
    int set = FIRST_WAY_SET + int'(way_sets_used);
    way_sets_used++;
    if (set >= 128) begin
      sfl_tb_log::error("lock bound: no untouched set is left for a fill into X's way");
      set = FIRST_WAY_SET;
    end
    return fresh_line(set);
  endfunction

  // -------------------------------------------------------------------------
  // One round
  // -------------------------------------------------------------------------

  // The lock starts in cycle R, predicted from a calibration round as the
  // cycle before the first low l2_rsp_ready_o. A low l2_rsp_ready_o in
  // cycle t + 1 is counted for the lock only when no held snoop met the
  // hold-off condition in cycle t, so the other reason that the Response
  // hold-off text gives is left out. Each such cycle follows a cycle of the
  // lock, so the span from the first to the last of them is at most the
  // lock's length and must not pass 12 cycles.
  task bound_round(mem_model_e model, bit conditional, plan_t plan, bit calibrate, inout int latency,
                   output int unsigned span);
    logic [41:0] targets[$];
    logic [41:0] placed[$];
    mesi_e placed_states[$];
    logic [41:0] extra_line;
    sfl_tb_list_stimulus list = new();
    sfl_tb_op lr;
    sfl_tb_op op;
    sfl_tb_op op_done;
    sfl_tb_op extra_op;
    sfl_tb_l2_txn fills[$];
    longint unsigned beats[$];
    longint unsigned lows[$];
    longint unsigned lock_cycles[$];
    longint unsigned extra_cycle = 0;
    longint unsigned victim_cycle = 0;
    int unsigned first;
    int unsigned answers_first;
    longint unsigned begin_cycle;
    longint unsigned data_at;
    longint unsigned lock_at;
    longint unsigned snoop_at;
    longint unsigned lock_first;
    string snoop_cycles = "";
    bit snoop_hold;
    int unsigned largest;
    int unsigned round_data = 0;
    string label;
    string result = "";
    span = 0;
    rounds++;
    label = $sformatf("%s, %s, %s", model.name(), conditional ? string'("SC") : string'("AMO"),
                      calibrate ? string'("calibration") : plan_name(plan));

    // Clear the set, then place the snooped lines and, before an eviction, fill the set
    clear_set(label);
    if (env.stopped) return;
    for (int i = 0; i < int'(plan.count); i++) begin
      targets.push_back(fresh_line(BOUND_SET));
      placed.push_back(targets[i]);
      placed_states.push_back(plan.state[i]);
    end
    if (plan.extra == EXTRA_EVICTION)
      while (placed.size() < SET_WAYS - 1) begin
        placed.push_back(fresh_line(BOUND_SET));
        placed_states.push_back(MESI_E);
      end
    foreach (placed[i]) set_lines.push_back(placed[i]);
    if (placed.size() != 0) place_lines(placed, placed_states, label);
    if (env.stopped) return;

    // Touch X last, so that no victim pick in its set prefers it
    void'(list.load({16'h0, lock_line, 6'h8}, SIZE_D, 0));

    // Prefetch a cold line whose fill is held, then queue the op with its data held
    if (plan.extra == EXTRA_WAY_FILL) extra_line = way_fill_line();
    else if (plan.extra != EXTRA_NONE) extra_line = fresh_line(BOUND_SET);
    if (plan.extra inside {EXTRA_SET_FILL, EXTRA_EVICTION}) set_lines.push_back(extra_line);
    if (plan.extra inside {EXTRA_WAY_FILL, EXTRA_SET_FILL}) void'(add_prefetch(list, {16'h0, extra_line, 6'h8}, 0, 0));
    if (conditional) begin
      lr = add_lr(list, {16'h0, lock_line, 6'h0}, SIZE_D);
      op = list.add(MOP_SC, {16'h0, lock_line, 6'h0}, SIZE_D, sfl_tb_random::word(), 0, hold);
    end else begin
      op = list.add(MOP_AMO, {16'h0, lock_line, 6'h0}, SIZE_D, sfl_tb_random::word(), 0, hold);
      op.amo_op = AMO_ADD;
    end

    // Queue the eviction's miss behind the op, held until its cycle
    if (plan.extra == EXTRA_EVICTION) extra_op = add_prefetch(list, {16'h0, extra_line, 6'h8}, 0, hold);
    start_list(0, list);
    begin_cycle = sfl_tb_log::cycle;
    if (plan.extra inside {EXTRA_WAY_FILL, EXTRA_SET_FILL}) begin
      logic [41:0] one[$];
      one.push_back(extra_line);
      hold_fills(0, one, label, fills);
      if (env.stopped) return;
    end

    // Wait for the op's dispatch and the LR's result, then let older ops retire
    forever begin
      sfl_tb_op current = live(0, op);
      if (current != null && current.dispatched && (!conditional || lr.done)) break;
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle - begin_cycle > 2000) begin
        sfl_tb_log::error($sformatf("lock bound: %s: the op was not dispatched within 2000 cycles", label));
        env.watchdog("the atomic op of a round was not dispatched");
        return;
      end
    end
    ticks(8);
    if (env.stopped) return;

    // Set the data, the fill, the eviction and the snoops against the predicted R
    data_at = sfl_tb_log::cycle + 4;
    lock_at = data_at + (calibrate ? 64'd0 : longint'(latency));
    snoop_at = lock_at + longint'(plan.offset);
    release_data(0, op, data_at);
    foreach (fills[i]) fills[i].eligible = lock_at + longint'(plan.phase);
    if (plan.extra == EXTRA_EVICTION) release_op(0, extra_op, lock_at + longint'(plan.phase));
    first = env.l2.waits.size();
    answers_first = env.l2.answers.size();

    // Follow the channel until the op, the snoops and the fill are done
    snoop_hold = env.l2.ports[0].snoop_hold;
    forever begin
      bit answered = 1;
      if (sfl_tb_log::cycle + 1 == snoop_at)
        for (int i = 0; i < int'(plan.count); i++)
          if (!env.l2.inject(0, targets[i], plan.op[i], "lock set"))
            sfl_tb_log::error($sformatf("lock bound: %s: the snoop of line %h could not be injected", label,
                                        targets[i]));
      tick();
      if (env.stopped) return;
      if (harts[0].l2_rsp_valid === 1'b1 && harts[0].l2_rsp_ready === 1'b1)
        foreach (fills[i]) if (harts[0].l2_rsp.txn == fills[i].id) beats.push_back(sfl_tb_log::cycle);
      if (sfl_tb_log::cycle >= data_at && harts[0].l2_rsp_ready !== 1'b1) begin
        lows.push_back(sfl_tb_log::cycle);
        if (!snoop_hold) lock_cycles.push_back(sfl_tb_log::cycle);
      end
      snoop_hold = env.l2.ports[0].snoop_hold;
      for (int i = 0; i < int'(plan.count); i++) if (answered_since(first, targets[i], data_at) == 0) answered = 0;
      foreach (fills[i]) if (!fills[i].filled) answered = 0;
      if (op.done && answered && !hart_busy(0) && sfl_tb_log::cycle > op.done_cycle + 4 &&
          sfl_tb_log::cycle > snoop_at)
        break;
      if (sfl_tb_log::cycle > data_at + 3000) begin
        sfl_tb_log::error($sformatf("lock bound: %s: the round did not finish within 3000 cycles", label));
        env.watchdog("a round of the line lock bound did not finish");
        return;
      end
    end

    // Wait for the victim's release, which can follow the miss's fill, and note a miss that found a free way
    if (plan.extra == EXTRA_EVICTION) begin
      begin_cycle = sfl_tb_log::cycle;
      while (victim_cycle == 0 && sfl_tb_log::cycle - begin_cycle < 200) begin
        foreach (placed[i])
          if (releases.exists(0) && releases[0].exists(placed[i]))
            foreach (releases[0][placed[i]][k])
              if (releases[0][placed[i]][k].cycle >= data_at) victim_cycle = releases[0][placed[i]][k].cycle;
        if (victim_cycle != 0) break;
        tick();
        if (env.stopped) return;
      end
      if (victim_cycle == 0) free_way_misses++;
    end

    // Check the SC result
    op_done = retired_op(0, op);
    if (op_done == null) sfl_tb_log::error($sformatf("lock bound: %s: the op did not retire", label));
    else if (conditional) begin
      sc_results[op_done.seen == 0 ? 0 : 1]++;
      result = op_done.seen == 0 ? ", SC success" : ", SC failure";
      if (op_done.seen != 0)
        sfl_tb_log::error($sformatf("lock bound: %s: the SC failed, though no snoop or eviction took X", label));
    end

    // Measure the lock's hold-off
    lock_first = lock_cycles.size() == 0 ? data_at : lock_cycles[0];
    for (int i = 0; i < int'(plan.count); i++)
      snoop_cycles = {snoop_cycles, i == 0 ? "" : " ",
                      $sformatf("%0d", int'(presented_at(0, targets[i], data_at)) - int'(lock_first) + 1)};
    if (lock_cycles.size() == 0) begin
      undecided++;
      sfl_tb_log::error($sformatf("lock bound: %s: no low l2_rsp_ready_o that only the lock explains, channel low in %0d cycles",
                                  label, lows.size()));
    end else begin
      span = hold_off_span("lock bound", label, lows, lock_cycles, data_at);
      if (calibrate) latency = int'(lock_first - data_at) - 1;
      spans[span]++;
      if (span > largest_span) begin
        largest_span = span;
        largest_label = label;
      end
      if (span > LOCK_LIMIT)
        sfl_tb_log::error($sformatf("lock bound: %s: the lock held the response channel off in cycles %0d to %0d, %0d cycles, limit %0d (lock from cycle %0d)",
                                    label, int'(lock_first), int'(lock_cycles[$]), span, LOCK_LIMIT,
                                    int'(lock_first) - 1));

      // Record where the snoops and the extra event fell against the measured R
      if (plan.count != 0) begin
        int presented = int'(presented_at(0, targets[0], data_at)) - int'(lock_first) + 1;
        presented_from[presented]++;
        if (presented != plan.offset) offset_misses++;
      end
      if (plan.extra == EXTRA_EVICTION) extra_cycle = victim_cycle;
      if (plan.extra != EXTRA_EVICTION && beats.size() != 0) extra_cycle = beats[$];
      if (plan.extra != EXTRA_NONE) begin
        int kind = int'(plan.extra);
        int from_lock = int'(extra_cycle) + 1 - int'(lock_first);
        extra_rounds[kind]++;
        if (extra_cycle != 0) begin
          if (!extra_seen.exists(kind) || from_lock < extra_earliest[kind]) extra_earliest[kind] = from_lock;
          if (!extra_seen.exists(kind) || from_lock > extra_latest[kind]) extra_latest[kind] = from_lock;
          extra_seen[kind]++;
        end
      end
    end

    // Check the answers
    for (int i = answers_first; i < env.l2.answers.size(); i++)
      if (env.l2.answers[i].cycle >= data_at && env.l2.answers[i].has_data) round_data++;
    data_answers += round_data;
    largest = calibrate ? 0 : check_round(first, data_at, label);
    if (largest > longest_answer) begin
      longest_answer = largest;
      longest_answer_label = label;
    end
    if (release_count(0, lock_line, data_at) != 0) lock_line_left++;

    sfl_tb_log::info($sformatf("lock bound: %s: lock hold-off %0d cycles from cycle %0d, channel low in cycles %s, snoops presented %s cycles after R, %s in cycle %s, %0d answers with data, largest answer %0d%s",
                               label, span, int'(lock_first), cycle_list(lows, lock_first - 1),
                               snoop_cycles.len() == 0 ? string'("none") : snoop_cycles,
                               plan.extra == EXTRA_EVICTION ? string'("last release") : string'("last fill beat"),
                               extra_cycle == 0 ? string'("none") : $sformatf("R%s%0d",
                                 longint'(extra_cycle) + 1 < longint'(lock_first) ? string'("") : string'("+"),
                                 longint'(extra_cycle) + 1 - longint'(lock_first)),
                               round_data, largest, result));
    quiet(20);
  endtask

  // Measure R for one op in one mode
  task calibrate_round(mem_model_e model, bit conditional, output int latency);
    plan_t plan = '{count: 0, offset: 0, state: '{MESI_S, MESI_S, MESI_S, MESI_S},
                    op: '{SNP_TO_INVALID, SNP_TO_INVALID, SNP_TO_INVALID, SNP_TO_INVALID}, extra: EXTRA_NONE,
                    phase: 0};
    int unsigned span;
    latency = -1;
    bound_round(model, conditional, plan, 1, latency, span);
    if (latency < 0)
      sfl_tb_log::error($sformatf("lock bound: %s, %s: no lock hold-off seen in the calibration round", model.name(),
                                  conditional ? string'("SC") : string'("AMO")));
    else
      sfl_tb_log::info($sformatf("lock bound: %s, %s: the lock starts %0d cycles after the data", model.name(),
                                 conditional ? string'("SC") : string'("AMO"), latency));
  endtask

  task report_bound(string what);
    foreach (spans[s]) sfl_tb_log::info($sformatf("lock bound: %0d rounds with the lock's hold-off over %0d cycles", spans[s], s));
    foreach (presented_from[o])
      sfl_tb_log::info($sformatf("lock bound: %0d rounds with the first snoop presented in cycle R%s%0d", presented_from[o],
                                 o < 0 ? string'("") : string'("+"), o));
    foreach (extra_rounds[e])
      if (extra_seen.exists(e))
        sfl_tb_log::info($sformatf("lock bound: %s: %0d rounds, %s from R%s%0d to R%s%0d in %0d of them",
                                   extra_name(extra_e'(e)), extra_rounds[e],
                                   extra_e'(e) == EXTRA_EVICTION ? string'("victim released") : string'("last beat accepted"),
                                   extra_earliest[e] < 0 ? string'("") : string'("+"), extra_earliest[e],
                                   extra_latest[e] < 0 ? string'("") : string'("+"), extra_latest[e], extra_seen[e]));
    sfl_tb_log::info($sformatf("lock bound: %0d snoop answers with data, %0d rounds with the first snoop off its planned cycle, X left the L1 in %0d rounds, %0d eviction rounds without a victim",
                               data_answers, offset_misses, lock_line_left, free_way_misses));
    $display("MEASURE line lock response hold-off, %s: longest %0d cycles (limit %0d) over %0d rounds, in %s", what,
             largest_span, LOCK_LIMIT, rounds, largest_label);
    $display("MEASURE line lock rounds, %s: longest snoop answer %0d cycles (bound %0d), in %s", what, longest_answer,
             BOUND, longest_answer_label);
    report(what);
    report_response_wait();
  endtask

  // -------------------------------------------------------------------------
  // Three SnpToInvalid of S lines of the set during an AMO's lock
  // -------------------------------------------------------------------------

  // X is owned, and three other lines of its set are loaded and left in S
  // by SnpToShared. An AMO.D of X gets its data at the ROB head under RVWMO,
  // and three SnpToInvalid of the S lines are presented one a cycle from
  // R + 3, where R is the lock's first cycle. A second round presents them
  // from R + 2.
  task set_snoops_three();
    int latency;
    int unsigned span;
    int starts[2] = '{3, 2};
    place_lock_line();
    if (env.stopped) return;
    apply_model(0, MODEL_RVWMO);
    calibrate_round(MODEL_RVWMO, 0, latency);
    if (env.stopped || latency < 0) begin
      finish_run();
      return;
    end
    foreach (starts[i]) begin
      plan_t plan = '{count: 3, offset: starts[i], state: '{MESI_S, MESI_S, MESI_S, MESI_S},
                      op: '{SNP_TO_INVALID, SNP_TO_INVALID, SNP_TO_INVALID, SNP_TO_INVALID}, extra: EXTRA_NONE,
                      phase: 0};
      int unsigned misses = offset_misses;
      bound_round(MODEL_RVWMO, 0, plan, 0, latency, span);
      if (env.stopped) return;
      if (offset_misses != misses)
        sfl_tb_log::error($sformatf("lock bound: the first snoop was not presented in cycle R+%0d", starts[i]));
    end
    report_bound("three SnpToInvalid of S lines of the set from R + 3 and R + 2");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Snoops, fills and an eviction in the set around the lock
  // -------------------------------------------------------------------------

  // For the AMO and the SC after an LR in each mode, 48 rounds sweep the
  // first snoop from R - 2 to R + 9 and the count from 1 to 4. The snooped
  // lines are in S, E or M and get SnpToInvalid or SnpToShared in turn, so
  // some answers carry data and read lines of other ways. Each round has no
  // fill, the held fill of a prefetch into X's way (the first line of an
  // untouched set, like X), the held fill of a prefetch of another line of
  // X's set, or a prefetch in X's full set that evicts a victim, timed from
  // R - 3 to R + 2.
  task set_pressure();
    mesi_e states[3] = '{MESI_S, MESI_E, MESI_M};
    place_lock_line();
    if (env.stopped) return;
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int kind = 0; kind < 2; kind++) begin
        bit conditional = kind == 1;
        int latency;
        int unsigned longest = 0;
        calibrate_round(model, conditional, latency);
        if (env.stopped) return;
        if (latency < 0) continue;
        for (int r = 0; r < int'(PRESSURE_ROUNDS); r++) begin
          plan_t plan;
          int unsigned span;
          int mix = r + int'(seed) + 2 * pass + kind;
          plan.count = 1 + r % 4;
          plan.offset = -2 + (r / 4) % 12;
          for (int i = 0; i < 4; i++) begin
            plan.state[i] = states[(mix + i) % 3];
            plan.op[i] = ((mix / 3 + i) % 2) == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
          end
          plan.extra = extra_e'((r + r / 4 + pass) % 4);
          plan.phase = -3 + (mix + r / 8) % 6;
          bound_round(model, conditional, plan, 0, latency, span);
          if (env.stopped) return;
          if (span > longest) longest = span;
        end
        sfl_tb_log::info($sformatf("lock bound: %s, %s: longest lock hold-off %0d cycles over %0d rounds", model.name(),
                                   conditional ? string'("SC") : string'("AMO"), longest, PRESSURE_ROUNDS));
      end
    end
    sfl_tb_log::info($sformatf("lock bound: SC %0d success, %0d failure", sc_results[0], sc_results[1]));

    // Check that the fills came and that most eviction rounds evicted
    foreach (extra_rounds[e])
      if (extra_e'(e) != EXTRA_EVICTION && (!extra_seen.exists(e) || extra_seen[e] != extra_rounds[e]))
        sfl_tb_log::error($sformatf("lock bound: %s: the held fill was not seen in every round", extra_name(extra_e'(e))));
    if (!extra_rounds.exists(int'(EXTRA_EVICTION)) || 2 * free_way_misses > extra_rounds[int'(EXTRA_EVICTION)])
      sfl_tb_log::error($sformatf("lock bound: %0d eviction rounds had no victim, more than half", free_way_misses));
    report_bound("snoops, fills and an eviction in the set of a locked line");
    finish_run();
  endtask
endclass
