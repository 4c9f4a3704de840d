// Snoop answer bound and translation apply point tests

// Random loads and stores that stop at chosen points for a change of the translation settings
class sfl_tb_apply_stimulus extends sfl_tb_random_stimulus;
  int unsigned next_change = 30;
  int unsigned gap_min = 10;
  int unsigned gap_max = 90;
  bit hold;

  virtual function sfl_tb_op next_op(int hart);
    sfl_tb_op op = super.next_op(hart);
    if (op != null && generated >= next_change) begin
      hold = 1;
      next_change = generated + $urandom_range(gap_min, gap_max);
    end
    return op;
  endfunction

  virtual function bit waiting(int hart);
    return hold;
  endfunction
endclass

// One round snoop and what it gave
typedef struct {
  int              combo;
  int              offset;
  int              after_fill;
  l2_snp_op_e      op;
  int unsigned     ahead;
  int unsigned     wait_cycles;
  longint unsigned presented;
} sfl_tb_bound_case_t;

// Directory view of the round line when its snoop was sent
typedef struct {
  bit    owner;
  bit    sharer;
  bit    releasing;
  mesi_e grant;
} sfl_tb_bound_state_t;

class sfl_tb_bound_tests extends sfl_tb_cfg_tests;
  localparam int COMBOS = 12;
  localparam int unsigned BUDGET = 40;

  // Round state
  logic [41:0] round_line;
  longint unsigned arrival;
  longint unsigned fill_cycle;
  longint unsigned inject_cycle;
  bit released_since_inject;
  logic [41:0] request_line[int];
  mesi_e grant_of[logic [41:0]];

  // Results
  sfl_tb_bound_case_t worst;
  sfl_tb_bound_case_t worst_of_combo[COMBOS];
  int unsigned rounds_of_combo[COMBOS];
  int unsigned answers_by_kind[string];

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_bounds();
    case (name)
      "snoop_bound_stack": snoop_bound_stack();
      "snoop_bound_stack_mh": snoop_bound_stack_mh();
      "xl_apply_point": apply_point();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  static function string combo_name(int combo);
    case (combo)
      0: return "load miss + SB";
      1: return "SB entries";
      2: return "LR + load + SB + SC";
      3: return "LR + SC";
      4: return "AMO + load + SB";
      5: return "SB + AMO + load";
      6: return "load miss + SB + LR + SC";
      7: return "load miss + SB + LR + SB + SC";
      8: return "load miss + SB + AMO + SB";
      9: return "eight merged load misses + SB";
      10: return "LR + SB on another line + SC";
      default: return "S copy: Upgrade + load + SB + AMO";
    endcase
  endfunction

  static function string describe(sfl_tb_bound_case_t item);
    return $sformatf("%s after %s, offset %0d after the request and %0d after the fill, %0d snoops ahead",
                     item.op.name(), combo_name(item.combo), item.offset, item.after_fill, item.ahead);
  endfunction

  // -------------------------------------------------------------------------
  // Port observer for the stacked rounds
  // -------------------------------------------------------------------------

  virtual task tick();
    super.tick();
    observe_round();
  endtask

  function void observe_round();
    virtual sfl_lsu_if vif = harts[0];
    int txn;
    if (vif.rst_n !== 1'b1) return;

    // Note the read requests, the first one of the round line and its releases
    if (vif.l2_req_valid === 1'b1 && vif.l2_req_ready === 1'b1 && !vif.l2_req.beat) begin
      if (vif.l2_req.op inside {L2_READ_SHARED, L2_READ_UNIQUE, L2_UPGRADE}) begin
        request_line[int'(vif.l2_req.txn)] = vif.l2_req.addr;
        if (vif.l2_req.addr == round_line && arrival == 0) arrival = sfl_tb_log::cycle;
      end else if (vif.l2_req.addr == round_line && inject_cycle != 0) begin
        released_since_inject = 1;
      end
    end

    // Note the state each read granted, and the fill of the round line
    txn = int'(vif.l2_rsp.txn);
    if (vif.l2_rsp_valid === 1'b1 && vif.l2_rsp_ready === 1'b1 && vif.l2_rsp.last && !vif.l2_rsp.error &&
        vif.l2_rsp.op != L2_RSP_WB_ACK && request_line.exists(txn)) begin
      grant_of[request_line[txn]] = vif.l2_rsp.grant;
      if (request_line[txn] == round_line && fill_cycle == 0) fill_cycle = sfl_tb_log::cycle;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Snoop answer bound with the holds stacked on one line
  // -------------------------------------------------------------------------

  // Build the ops of one combination on the round line
  function sfl_tb_list_stimulus combo_list(int combo, logic [63:0] base);
    sfl_tb_list_stimulus list = new();
    int unsigned words[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
    logic [63:0] w[4];
    words.shuffle();
    foreach (w[i]) w[i] = base + 64'(words[i] * 8);
    case (combo)
      0: begin
        void'(list.load(w[0], SIZE_D, 0));
        void'(list.load(w[1], SIZE_W, 1));
        void'(list.store(w[2], SIZE_D, 0, 0));
        void'(list.store(w[3] + 1, SIZE_B, 0, 0));
        void'(list.load(w[2], SIZE_D, 2));
      end
      1: begin
        void'(list.store(w[0], SIZE_D, 0, 0));
        void'(list.store(w[1] + 2, SIZE_H, 0, 0));
        void'(list.store(w[2] + 4, SIZE_W, 0, 0));
        void'(list.store(w[3], SIZE_D, 1, 0));
      end
      2: begin
        void'(add_lr(list, w[0], SIZE_D, 0, 0, 0));
        void'(list.load(w[1], SIZE_D, 0));
        void'(list.store(w[2], SIZE_D, 0, 0));
        void'(list.store(w[3] + 4, SIZE_W, 0, 0));
        void'(add_sc(list, w[0], SIZE_D, sfl_tb_random::word(), 0, 0, 0));
      end
      3: begin
        void'(add_lr(list, w[0], SIZE_D, 0, 0, 0));
        void'(add_sc(list, w[0], SIZE_D, sfl_tb_random::word(), 0, 0, 0));
      end
      4: begin
        void'(add_amo(list, AMO_ADD, w[0], SIZE_D, sfl_tb_random::word(), 0, 0, 0));
        void'(list.load(w[0], SIZE_D, 0));
        void'(list.store(w[1], SIZE_D, 0, 0));
        void'(list.load(w[2], SIZE_W, 0));
      end
      5: begin
        void'(list.store(w[1], SIZE_D, 0, 0));
        void'(list.store(w[2] + 3, SIZE_B, 0, 0));
        void'(add_amo(list, AMO_SWAP, w[0], SIZE_D, sfl_tb_random::word(), 0, 0, 0));
        void'(list.load(w[1], SIZE_D, 0));
      end
      6: begin
        void'(list.load(w[0], SIZE_D, 0));
        void'(list.store(w[1], SIZE_D, 0, 0));
        void'(add_lr(list, w[2], SIZE_D, 0, 0, 0));
        void'(list.load(w[1], SIZE_D, 0));
        void'(add_sc(list, w[2], SIZE_D, sfl_tb_random::word(), 0, 0, 0));
      end
      7: begin
        void'(list.load(w[0], SIZE_W, 0));
        void'(list.store(w[1], SIZE_D, 0, 0));
        void'(add_lr(list, w[2], SIZE_D, 0, 0, 0));
        void'(list.store(w[3], SIZE_D, 0, 0));
        void'(add_sc(list, w[2], SIZE_D, sfl_tb_random::word(), 0, 0, 0));
      end
      8: begin
        void'(list.load(w[0], SIZE_D, 0));
        void'(list.store(w[1], SIZE_D, 0, 0));
        void'(add_amo(list, AMO_OR, w[2], SIZE_W, sfl_tb_random::word(), 0, 0, 0));
        void'(list.store(w[3], SIZE_H, 0, 0));
        void'(list.load(w[3], SIZE_D, 0));
      end
      9: begin
        foreach (words[i]) void'(list.load(base + 64'(words[i] * 8), SIZE_D, i / 4));
        void'(list.store(w[1] + 4, SIZE_W, 0, 0));
      end
      // The store to a cold line keeps the SC waiting, so the reservation must hold the snoop
      10: begin
        void'(add_lr(list, w[0], SIZE_D, 0, 0, 0));
        void'(list.store(base + 64'h800_0000, SIZE_D, 0, 0));
        void'(list.store(w[1], SIZE_D, 0, 0));
        void'(add_sc(list, w[0], SIZE_D, sfl_tb_random::word(), 0, 0, 0));
      end
      default: begin
        void'(list.load(w[0], SIZE_D, 0));
        void'(list.store(w[1], SIZE_D, 0, 0));
        void'(add_amo(list, AMO_MAXU, w[2], SIZE_D, sfl_tb_random::word(), 0, 0, 0));
        void'(list.load(w[2], SIZE_D, 0));
      end
    endcase
    return list;
  endfunction

  // Widen every op to an aligned doubleword, as the multi-hart reference model needs
  static function void whole_words(sfl_tb_list_stimulus list);
    foreach (list.ops[i]) begin
      list.ops[i].size = SIZE_D;
      list.ops[i].va = {list.ops[i].va[63:3], 3'b000};
    end
  endfunction

  // Bring the round line in as S: a load takes it in E, and SnpToShared leaves the copy shared
  task make_shared(logic [41:0] line);
    sfl_tb_list_stimulus list = new();
    sfl_tb_dir_line entry;
    longint unsigned begin_cycle = sfl_tb_log::cycle;
    void'(list.load({16'h0, line, 6'h0}, SIZE_D, 0));
    start_list(0, list);
    while (hart_busy(0)) tick();
    while (!env.l2.inject(0, line, SNP_TO_SHARED, "bound setup")) tick();
    while (!env.l2.quiet() && sfl_tb_log::cycle - begin_cycle < 2000) tick();
    entry = env.l2.dir(line);
    if (!entry.sharers[0]) sfl_tb_log::error($sformatf("bound: setup of line %h left no shared copy", line));
  endtask

  // Send up to three snoops to other held lines, then the snoop of the round line behind them
  function bit send_stack(l2_snp_op_e op, int unsigned ahead, output sfl_tb_bound_state_t state);
    sfl_tb_dir_line entry = env.l2.dir(round_line);
    logic [41:0] others[$];
    state = '{owner: 1'b0, sharer: 1'b0, releasing: 1'b0, grant: MESI_I};
    if (entry.busy) return 0;
    foreach (env.l2.directory[line]) begin
      sfl_tb_dir_line other = env.l2.directory[line];
      if (line == round_line || other.busy || env.l2.ports[0].releasing(line)) continue;
      if (other.owner == 0 || other.sharers[0]) others.push_back(line);
    end
    others.shuffle();
    for (int i = 0; i < int'(ahead) && i < others.size(); i++) begin
      l2_snp_op_e other_op = sfl_tb_random::chance(50) ? SNP_TO_INVALID : SNP_TO_SHARED;
      void'(env.l2.inject(0, others[i], other_op, "bound ahead"));
    end
    state.owner = entry.owner == 0;
    state.sharer = entry.sharers[0];
    state.releasing = env.l2.ports[0].releasing(round_line);
    state.grant = grant_of.exists(round_line) ? grant_of[round_line] : MESI_I;
    void'(env.l2.inject(0, round_line, op, "bound"));
    return 1;
  endfunction

  // Check the answer against the snoop outcome table for the state the directory recorded
  function void check_outcome(sfl_tb_bound_case_t item, sfl_tb_bound_state_t state, sfl_tb_snoop_answer_t answer);
    string seen = $sformatf("%s%s", answer.state.name(), answer.has_data ? " with data" : "");
    string held = $sformatf("owner %0d, sharer %0d, grant %s", state.owner, state.sharer, state.grant.name());
    bit gone = state.releasing || released_since_inject;
    mesi_e expected_state = MESI_I;
    int expected_data = 0;
    answers_by_kind[$sformatf("%s %s", item.op.name(), seen)]++;

    // An owner granted E may have written the line since, so only an M grant fixes the SnpToShared data
    if (!gone && state.owner) begin
      expected_state = item.op == SNP_TO_SHARED ? MESI_S : MESI_I;
      expected_data = item.op == SNP_TO_INVALID || state.grant == MESI_M ? 1 : -1;
    end else if (!gone && state.sharer) begin
      expected_state = item.op == SNP_TO_SHARED ? MESI_S : MESI_I;
    end else if (gone) begin
      expected_data = -1;
    end

    // A release in flight may answer I, so only the data flag is held to the table then
    if (answer.state != expected_state && !(gone && answer.state == MESI_I))
      sfl_tb_log::error($sformatf("bound: %s: line %h answered %s in cycle %0d, expected %s (%s)", describe(item),
                                  round_line, seen, answer.cycle, expected_state.name(), held));
    if (expected_data >= 0 && int'(answer.has_data) != expected_data)
      sfl_tb_log::error($sformatf("bound: %s: line %h answered %s in cycle %0d, expected data %0d (%s)",
                                  describe(item), round_line, seen, answer.cycle, expected_data, held));
  endfunction

  // Run one combination with its snoop sent a given number of cycles after the line's first request
  task bound_round(int combo, int offset, l2_snp_op_e op, int unsigned ahead);
    sfl_tb_list_stimulus list;
    sfl_tb_bound_state_t state;
    sfl_tb_bound_case_t item;
    longint unsigned begin_cycle;
    int unsigned waits_seen = env.l2.waits.size();
    int unsigned answers_seen = env.l2.answers.size();
    bit sent = 0;
    bit timed = 0;
    bit answered = 0;
    if (combo == COMBOS - 1) make_shared(round_line);
    arrival = 0;
    fill_cycle = 0;
    inject_cycle = 0;
    released_since_inject = 0;
    list = combo_list(combo, {16'h0, round_line, 6'h0});
    start_list(0, list);
    begin_cycle = sfl_tb_log::cycle;
    item = '{combo: combo, offset: offset, after_fill: 0, op: op, ahead: ahead, wait_cycles: 0, presented: 0};
    while (!answered || hart_busy(0)) begin
      tick();

      // Send the stack once the offset after the first request has passed
      if (!sent && arrival == 0 && !hart_busy(0)) arrival = begin_cycle;
      if (!sent && arrival != 0 && sfl_tb_log::cycle >= arrival + longint'(offset)) begin
        sent = send_stack(op, ahead, state);
        if (sent) inject_cycle = sfl_tb_log::cycle;
      end

      // Take the answer time of the round snoop
      while (sent && !timed && waits_seen < env.l2.waits.size()) begin
        sfl_tb_snoop_wait_t wait_item = env.l2.waits[waits_seen++];
        if (wait_item.hart != 0 || wait_item.line != round_line || wait_item.presented < inject_cycle) continue;
        item.wait_cycles = wait_item.wait_cycles;
        item.presented = wait_item.presented;
        timed = 1;
      end

      // Check the outcome once the last beat of the answer was taken
      while (sent && timed && !answered && answers_seen < env.l2.answers.size()) begin
        sfl_tb_snoop_answer_t answer = env.l2.answers[answers_seen++];
        if (answer.hart != 0 || answer.line != round_line || answer.cycle < item.presented) continue;
        answered = 1;
        item.after_fill = fill_cycle == 0 ? -1 : int'(item.presented) - int'(fill_cycle);
        check_outcome(item, state, answer);
      end

      if (sfl_tb_log::cycle - begin_cycle > 3000) begin
        sfl_tb_log::error($sformatf("bound: %s, offset %0d: %s of line %h not answered within 3000 cycles (sent %0d)",
                                    combo_name(combo), offset, op.name(), round_line, sent));
        env.watchdog("a stacked snoop round did not finish");
        return;
      end
    end

    // Keep the worst answer with the case that gave it
    rounds_of_combo[combo]++;
    if (item.wait_cycles > BUDGET)
      sfl_tb_log::error($sformatf("bound: %s: line %h answered after %0d cycles, bound %0d", describe(item),
                                  round_line, item.wait_cycles, BUDGET));
    if (item.wait_cycles > worst.wait_cycles) worst = item;
    if (item.wait_cycles > worst_of_combo[combo].wait_cycles) worst_of_combo[combo] = item;
  endtask

  task snoop_bound_stack();
    int unsigned latency;
    int unsigned rounds = 0;
    logic [41:0] ahead_lines[$];
    new_env();
    env.cores[0].knobs.issue_delay_max = 2;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.commit_idle_pct = 0;
    latency = env.l2.knobs.latency;
    worst = '{combo: 0, offset: 0, after_fill: 0, op: SNP_TO_SHARED, ahead: 0, wait_cycles: 0, presented: 0};
    foreach (worst_of_combo[c]) worst_of_combo[c] = worst;
    start();
    cfg_init();

    // Own a few lines that the snoops sent ahead can take
    region(42'h3b0_0040, 12, 1, ahead_lines);
    warm(0, ahead_lines, 1);

    // Sweep the snoop across the round: every fourth cycle while the read is outstanding, then every
    // second cycle. Odd and even seeds take the other half of the cycles, and the snoop kind alternates
    // with the seed, so seeds 1 to 5 together place both kinds at every offset of the dense part.
    for (int combo = 0; combo < COMBOS; combo++) begin
      mem_model_e model = (combo + seed) % 2 == 0 ? MODEL_RVWMO : MODEL_TSO;
      apply_model(0, model);
      sfl_tb_log::info($sformatf("bound: %s in %s", combo_name(combo), model.name()));
      for (int offset = int'(seed) % 4; offset < int'(latency) + 60; offset += offset < int'(latency) - 8 ? 4 : 2) begin
        l2_snp_op_e op = (offset / 2 + combo + int'(seed) / 2) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
        int unsigned ahead = (offset / 2 + combo + int'(seed)) % 4;
        round_line = 42'h3c0_0000 + 42'(rounds);
        rounds++;
        bound_round(combo, offset, op, ahead);
        if (env.stopped) return;
      end
      sfl_tb_log::info($sformatf("bound: %s, %0d rounds, worst answer %0d cycles (%s)", combo_name(combo),
                                 rounds_of_combo[combo], worst_of_combo[combo].wait_cycles,
                                 describe(worst_of_combo[combo])));
    end

    // Report the worst case and the answers seen
    foreach (answers_by_kind[k]) sfl_tb_log::info($sformatf("bound: %0d answers %s", answers_by_kind[k], k));
    sfl_tb_log::info($sformatf("bound: SC results %0d success, %0d failure", env.cores[0].sc_results[0],
                               env.cores[0].sc_results[1]));
    $display("MEASURE snoop answer with stacked holds: worst %0d cycles (bound %0d) over %0d rounds, %s",
             worst.wait_cycles, BUDGET, rounds, describe(worst));
    if (env.cores[0].sc_results[0] == 0 || env.cores[0].sc_results[1] == 0)
      sfl_tb_log::error("bound: the SCs did not both succeed and fail, so the reservation cases were not reached");
    finish_run();
  endtask

  // The same combinations on hart 0 of the four-LSU bench, with the snoop sent by the L2 for a load
  // (SnpToShared) or a store (SnpToInvalid) of hart 1 to the round line
  task snoop_bound_stack_mh();
    int unsigned rounds = 0;
    int unsigned snoops_seen = 0;
    sfl_tb_snoop_wait_t worst_wait;
    string worst_case = "none";
    new_env(1);
    if (env.num_harts < 2) begin
      $display("TEST FAILED: snoop_bound_stack_mh needs the four-hart build");
      $finish;
    end
    env.refmodel.shared_words = 1;
    for (int h = 2; h < env.num_harts; h++) env.active[h] = 0;
    for (int h = 0; h < 2; h++) begin
      env.cores[h].knobs.issue_delay_max = 2;
      env.cores[h].knobs.dispatch_idle_pct = 0;
      env.cores[h].knobs.commit_idle_pct = 0;
    end
    worst_wait = '{hart: 0, line: '0, op: SNP_TO_SHARED, presented: 0, held_off: 0, wait_cycles: 0};
    start();
    cfg_init();

    // Start hart 1's access every fourth cycle from the round's start, so its snoop lands before,
    // across and after hart 0's fill and the holds that follow. Seeds 1 to 5 shift the cycles and
    // alternate the load and the store.
    for (int combo = 0; combo < COMBOS - 1; combo++) begin
      mem_model_e model = (combo + seed) % 2 == 0 ? MODEL_RVWMO : MODEL_TSO;
      apply_model(0, model);
      apply_model(1, model);
      sfl_tb_log::info($sformatf("bound mh: %s in %s", combo_name(combo), model.name()));
      for (int delta = int'(seed) % 4; delta < 100; delta += 4) begin
        sfl_tb_list_stimulus list = combo_list(combo, {16'h0, 42'h3e0_0000 + 42'(rounds), 6'h0});
        sfl_tb_list_stimulus other = new();
        sfl_tb_op op;
        logic [63:0] word = {16'h0, 42'h3e0_0000 + 42'(rounds), 3'($urandom()), 3'b000};
        bit store = (delta / 4 + combo + int'(seed) / 4) % 2 == 0;
        int unsigned waits_seen = env.l2.waits.size();
        longint unsigned begin_cycle = sfl_tb_log::cycle;
        round_line = word[47:6];
        rounds++;
        whole_words(list);
        if (store) op = other.add(MOP_STORE, word, SIZE_D, {8'h2, 24'(rounds), 32'(delta)}, 0, 0);
        else op = other.load(word, SIZE_D, 0);
        op.dispatch_at = begin_cycle + longint'(delta) + 1;
        start_list(0, list);
        start_list(1, other);
        while (hart_busy(0) || hart_busy(1) || !env.l2.quiet()) begin
          tick();
          if (sfl_tb_log::cycle - begin_cycle > 3000) begin
            env.watchdog($sformatf("bound mh: %s, delta %0d did not finish within 3000 cycles", combo_name(combo),
                                   delta));
            return;
          end
        end

        // Take every snoop of the round line, to either hart
        for (int i = waits_seen; i < env.l2.waits.size(); i++) begin
          sfl_tb_snoop_wait_t item = env.l2.waits[i];
          if (item.line != round_line) continue;
          snoops_seen++;
          if (item.wait_cycles > worst_wait.wait_cycles) begin
            worst_wait = item;
            worst_case = $sformatf("%s to hart %0d after %s, hart 1 %s %0d cycles after the round start",
                                   item.op.name(), item.hart, combo_name(combo),
                                   store ? string'("store") : string'("load"), delta);
          end
        end
      end
    end

    // Report the worst answer; the L2 model fails any answer above the bound
    sfl_tb_log::info($sformatf("bound mh: SC results %0d success, %0d failure", env.cores[0].sc_results[0],
                               env.cores[0].sc_results[1]));
    $display("MEASURE snoop answer with stacked holds, four-LSU bench: worst %0d cycles (bound %0d) over %0d snoops in %0d rounds, %s",
             worst_wait.wait_cycles, BUDGET, snoops_seen, rounds, worst_case);
    if (snoops_seen < rounds / 2)
      sfl_tb_log::error($sformatf("bound mh: only %0d snoops in %0d rounds", snoops_seen, rounds));
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Apply point of the translation, PMP and PMA settings
  // -------------------------------------------------------------------------

  // Change one setting in the walker, which presents it from the next cycle and gives the next op its expectation
  function string change_setting(sfl_tb_walker walker, int kind, ref int unsigned pmp_step, ref int unsigned pma_step);
    pmp_cfg_t napot_read = '{lock: 1'b0, reserved: 2'b00, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b0, r: 1'b1};
    case (kind)
      0: begin
        walker.cfg.asid = walker.cfg.asid == 16'h0001 ? 16'h0002 : 16'h0001;
        return $sformatf("ASID %0d", walker.cfg.asid);
      end
      1: begin
        walker.cfg.mode = walker.cfg.mode == SATP_BARE ? SATP_SV39 : SATP_BARE;
        return $sformatf("satp mode %s", walker.cfg.mode.name());
      end
      2: begin
        priv_e next;
        do next = priv_e'($urandom_range(3)); while (next == 2'd2 || next == walker.cfg.priv);
        walker.cfg.priv = next;
        return $sformatf("privilege %s", next.name());
      end
      3: begin
        walker.cfg.sum = !walker.cfg.sum;
        return $sformatf("SUM %0d", walker.cfg.sum);
      end
      4: begin
        walker.cfg.mxr = !walker.cfg.mxr;
        return $sformatf("MXR %0d", walker.cfg.mxr);
      end

      // Step PMP entry 0 through a read-only and a closed 32 KiB region over each group of frames
      5: begin
        pmp_step = (pmp_step + 1) % 4;
        walker.pmp_cfg[0] = pmp_step == 0 ? pmp_cfg_t'('0) : napot_read;
        case (pmp_step)
          1: walker.pmp_addr[0] = pmp_addr_t'(48'h8100_0000 >> 2) | pmp_addr_t'(46'hfff);
          2: begin
            walker.pmp_cfg[0].r = 1'b0;
            walker.pmp_addr[0] = pmp_addr_t'(48'h8200_0000 >> 2) | pmp_addr_t'(46'hfff);
          end
          3: walker.pmp_addr[0] = pmp_addr_t'(48'h10_0000_0000 >> 2) | pmp_addr_t'(46'hfff);
          default: ;
        endcase
        return $sformatf("PMP entry 0 step %0d", pmp_step);
      end

      // Take one attribute away from one PMA region at a time
      default: begin
        pma_step = (pma_step + 1) % 4;
        for (int i = 0; i < 3; i++) begin
          walker.pma[i].readable = 1'b1;
          walker.pma[i].writable = 1'b1;
          walker.pma[i].cacheable = 1'b1;
        end
        case (pma_step)
          1: walker.pma[0].writable = 1'b0;
          2: walker.pma[1].cacheable = 1'b0;
          3: walker.pma[2].readable = 1'b0;
          default: ;
        endcase
        return $sformatf("PMA step %0d", pma_step);
      end
    endcase
  endfunction

  task apply_point();
    localparam int KINDS = 7;
    localparam logic [63:0] BASE = 64'h10_0000_0000;
    sfl_tb_walker walker;
    sfl_tb_apply_stimulus stimulus = new();
    logic [41:0] lines[$];
    pte_flags_t first_flags[8];
    pte_flags_t second_flags[8];
    pma_region_t region_all;
    int unsigned changes[KINDS];
    int unsigned pmp_step = 0;
    int unsigned pma_step = 0;
    int unsigned settle = 0;
    int unsigned applied = 0;
    int unsigned last_report = 0;
    new_env();
    walker = xlate_setup(0, SATP_SV39, PRIV_S, 16'h0001);
    walker.latency_spread = 20;

    // Map the same eight pages to other frames and permissions under two ASIDs
    first_flags = '{pte_flags(1, 1), pte_flags(1, 1), pte_flags(1, 0), pte_flags(0, 0, 1), pte_flags(1, 1, 0, 1),
                    pte_flags(1, 0, 0, 1), pte_flags(1, 1), pte_flags(1, 1, 1)};
    second_flags = '{pte_flags(1, 1, 0, 1), pte_flags(1, 1), pte_flags(1, 1), pte_flags(1, 0), pte_flags(0, 0, 1),
                     pte_flags(1, 1), pte_flags(1, 1, 0, 1), pte_flags(1, 0)};
    walker.new_root(16'h0001);
    walker.new_root(16'h0002);
    for (int k = 0; k < 8; k++) begin
      walker.map(BASE + 64'(k) * 64'h1000, 44'h8_1000 + 44'(k), 0, first_flags[k], SATP_SV39, 16'h0001);
      walker.map(BASE + 64'(k) * 64'h1000, 44'h8_2000 + 44'(7 - k), 0, second_flags[k], SATP_SV39, 16'h0002);
      page_lines(BASE + 64'(k) * 64'h1000, 6, lines);
    end

    // Give each group of frames a PMA region of its own. The specification gives no order among
    // overlapping regions, so no region overlaps another.
    region_all = '{valid: 1'b1, base: '0, mask: ~36'h7, readable: 1'b1, writable: 1'b1, cacheable: 1'b1,
                   atomic: 1'b1};
    walker.pma[0] = region_all;
    walker.pma[0].base = 36'h8_1000;
    walker.pma[1] = region_all;
    walker.pma[1].base = 36'h8_2000;
    walker.pma[2] = region_all;
    walker.pma[2].base = BASE[47:12];

    stimulus.use_lines(lines);
    stimulus.ops_total = 4000;
    stimulus.page_cross_pct = 0;
    env.cores[0].knobs.issue_delay_max = 3;
    start();
    env.cores[0].stimulus = stimulus;
    env.cores[0].stimulus_done = 0;
    while (!env.cores[0].idle()) begin
      env.step();
      if (env.stopped) return;

      // Change a setting once every older op has retired, one to three cycles later
      if (stimulus.hold && env.cores[0].stream.size() == 0) begin
        if (settle == 0) settle = $urandom_range(1, 3);
        else if (--settle == 0) begin
          int kind = $urandom_range(KINDS - 1);
          string what = change_setting(walker, kind, pmp_step, pma_step);
          changes[kind]++;
          applied++;
          sfl_tb_log::debug($sformatf("apply point %0d in cycle %0d after op %0d: %s", applied, sfl_tb_log::cycle,
                                      stimulus.generated - 1, what));
          stimulus.hold = 0;
        end
      end

      if (sfl_tb_log::cycle / 5000 != last_report) begin
        last_report = sfl_tb_log::cycle / 5000;
        env.progress();
      end
      if (sfl_tb_log::cycle > 300000) begin
        env.watchdog("the apply point traffic did not finish within 300000 cycles");
        return;
      end
    end

    // Require every kind of change, and faults as well as clean accesses
    sfl_tb_log::info($sformatf("apply point: %0d changes (ASID %0d, mode %0d, privilege %0d, SUM %0d, MXR %0d, PMP %0d, PMA %0d)",
                               applied, changes[0], changes[1], changes[2], changes[3], changes[4], changes[5],
                               changes[6]));
    sfl_tb_log::info($sformatf("apply point: %0d ops trapped, %0d loads retired, %0d walks",
                               env.cores[0].trapped_ops.size(), env.cores[0].retired_loads, walker.walks));
    foreach (changes[k])
      if (changes[k] < 3)
        sfl_tb_log::error($sformatf("apply point: change kind %0d made only %0d times", k, changes[k]));
    if (env.cores[0].trapped_ops.size() == 0) sfl_tb_log::error("apply point: no op faulted");
    if (env.cores[0].retired_loads < 500) sfl_tb_log::error("apply point: fewer than 500 loads retired");
    finish_run();
  endtask
endclass
