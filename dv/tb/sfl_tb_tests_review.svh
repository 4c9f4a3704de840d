// Snoop during an atomic Upgrade, and reset with snoops held

class sfl_tb_review_tests extends sfl_tb_hold_tests;
  localparam int unsigned UPGRADE_DELAYS = 28;
  localparam int unsigned RESET_ROUNDS = 24;

  int unsigned crossed;
  int unsigned stale_responses;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
    next_line = 42'h3f0_0000;
  endfunction

  task run_review();
    case (name)
      "snoop_upgrade_amo": upgrade_snoop(0);
      "snoop_upgrade_lr": upgrade_snoop(1);
      "reset_held_snoops": reset_held_snoops();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  // Arrival cycle of the hart's waiting Upgrade of a line, or 0 when there is none
  function longint unsigned upgrade_arrival(logic [41:0] line);
    foreach (env.l2.pending[i]) begin
      sfl_tb_l2_txn txn = env.l2.pending[i];
      if (!txn.injected && txn.hart == 0 && txn.line == line && txn.op == L2_UPGRADE && txn.state == TXN_WAITING)
        return txn.arrival;
    end
    return 0;
  endfunction

  // Index of the first answer to a line from a point in the answer list on, or -1
  function int answer_of(int unsigned first, logic [41:0] line);
    for (int i = first; i < env.l2.answers.size(); i++) if (env.l2.answers[i].line == line) return i;
    return -1;
  endfunction

  // Read a line in E, then let a SnpToShared leave it in S
  task share_line(logic [41:0] line);
    logic [41:0] one[$];
    int unsigned first = env.l2.answers.size();
    longint unsigned begin_cycle = sfl_tb_log::cycle;
    one.push_back(line);
    warm_lines(0, one, 0);
    while (!env.l2.inject(0, line, SNP_TO_SHARED, "share")) tick();
    while (answer_of(first, line) < 0 && sfl_tb_log::cycle - begin_cycle < 2000) tick();
    quiet();
    if (!env.l2.dir(line).sharers[0] || env.l2.dir(line).owner == 0)
      sfl_tb_log::error($sformatf("upgrade: line %h is not held in S before the atomic op (owner %0d, sharers %b)", line,
                                  env.l2.dir(line).owner, env.l2.dir(line).sharers));
  endtask

  // -------------------------------------------------------------------------
  // SnpToInvalid of an S line while an AMO or LR at the SQ head waits for its Upgrade
  // -------------------------------------------------------------------------

  // The L2 answers the Upgrade only after the snoop's response, as it would
  // after another hart's ReadUnique, and that hart's write is placed in the
  // line when the snoop takes it. The Upgrade is then answered with data.
  // The test checks the atomic values itself, because the reference model
  // treats a line written by another agent as unknown.
  task upgrade_snoop(bit reserve);
    string kind = reserve ? "LR" : "AMO";
    int unsigned value_errors = 0;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    start();
    cfg_init();
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int delay = 0; delay < int'(UPGRADE_DELAYS); delay++) begin
        logic [41:0] line = fresh_line();
        logic [2:0] word = 3'(delay + int'(seed));
        logic [63:0] va = {16'h0, line, word, 3'b000};
        logic [63:0] other_value;
        logic [63:0] operand = sfl_tb_random::word();
        amo_op_e amo_op = amo_op_e'((delay + int'(seed)) % 9);
        sfl_tb_list_stimulus list = new();
        sfl_tb_op atomic;
        sfl_tb_op conditional;
        sfl_tb_op check;
        sfl_tb_op atomic_done;
        sfl_tb_op conditional_done;
        sfl_tb_op check_done;
        logic [63:0] expected;
        int unsigned first;
        int unsigned first_answer;
        int answer;
        longint unsigned begin_cycle;
        longint unsigned arrival = 0;
        longint unsigned inject_cycle = 0;
        bit waiting_at_inject;
        string label;
        rounds++;
        label = $sformatf("%s, %s, snoop %0d cycles after the Upgrade", kind, model.name(), delay);

        // Hold the line in S, and place another hart's value in it once the snoop takes it
        share_line(line);
        other_value = ~env.l2_memory.read_bytes(va[47:0], 8) ^ 64'(rounds);
        env.refmodel.mark_unknown(0, line);
        env.l2.write_after_snoop[line] = with_word(line, word, other_value);
        first = env.l2.waits.size();
        first_answer = env.l2.answers.size();

        // Run the atomic op at the SQ head, then load its word
        if (reserve) begin
          atomic = add_lr(list, va, SIZE_D, delay % 4 == 1, delay % 4 == 2);
          conditional = add_sc(list, va, SIZE_D, sfl_tb_random::word(), 0, delay % 4 == 3);
        end else begin
          atomic = add_amo(list, amo_op, va, SIZE_D, operand, delay % 4 == 1, delay % 4 >= 2);
        end
        check = list.load(va, SIZE_D, 0);
        start_list(0, list);
        begin_cycle = sfl_tb_log::cycle;

        // Present SnpToInvalid a set number of cycles after the Upgrade reached the L2
        while (inject_cycle == 0) begin
          tick();
          if (env.stopped) return;
          if (arrival == 0) arrival = upgrade_arrival(line);
          if (arrival == 0 && sfl_tb_log::cycle - begin_cycle > 2000) begin
            sfl_tb_log::error($sformatf("upgrade: %s: no Upgrade of line %h reached the L2", label, line));
            env.watchdog("the atomic op sent no Upgrade");
            return;
          end
          if (arrival == 0 || sfl_tb_log::cycle < arrival + longint'(delay)) continue;
          waiting_at_inject = upgrade_arrival(line) != 0;
          if (env.l2.inject(0, line, SNP_TO_INVALID, "upgrade")) inject_cycle = sfl_tb_log::cycle;
        end
        if (waiting_at_inject) crossed++;
        else sfl_tb_log::error($sformatf("upgrade: %s: the Upgrade was answered before the snoop", label));
        settle(first, line, inject_cycle, label);
        if (env.stopped) return;
        void'(check_round(first, inject_cycle, label));

        // The S copy is dropped without data, ahead of the Upgrade's answer
        answer = answer_of(first_answer, line);
        atomic_done = retired_op(0, atomic);
        if (answer < 0) begin
          sfl_tb_log::error($sformatf("upgrade: %s: the snoop was not answered", label));
        end else begin
          if (env.l2.answers[answer].state != MESI_I || env.l2.answers[answer].has_data)
            sfl_tb_log::error($sformatf("upgrade: %s: SnpToInvalid of the S line answered %s, data %0d; expected I without data",
                                        label, env.l2.answers[answer].state.name(), env.l2.answers[answer].has_data));
          if (atomic_done != null && env.l2.answers[answer].cycle > atomic_done.done_cycle)
            sfl_tb_log::error($sformatf("upgrade: %s: the %s result in cycle %0d came before the snoop's answer in cycle %0d",
                                        label, kind, atomic_done.done_cycle, env.l2.answers[answer].cycle));
        end

        // Check the values against the other hart's write
        check_done = retired_op(0, check);
        if (atomic_done == null || check_done == null) begin
          sfl_tb_log::error($sformatf("upgrade: %s: the atomic op or the load after it did not complete", label));
          value_errors++;
          continue;
        end
        if (atomic_done.seen != other_value) begin
          sfl_tb_log::error($sformatf("upgrade: %s: %s read %h, expected the other hart's %h", label, kind,
                                      atomic_done.seen, other_value));
          value_errors++;
        end
        if (reserve) begin
          conditional_done = retired_op(0, conditional);
          if (conditional_done == null || conditional_done.seen != 0) begin
            sfl_tb_log::error($sformatf("upgrade: %s: the SC after the LR failed with no event that clears the reservation",
                                        label));
            value_errors++;
          end
          expected = conditional_done != null && conditional_done.seen == 0 ? conditional.data : other_value;
        end else begin
          expected = sfl_tb_refmodel::amo_compute(amo_op, other_value, operand, SIZE_D);
        end
        if (check_done.seen != expected) begin
          sfl_tb_log::error($sformatf("upgrade: %s: the load after the %s read %h, expected %h", label, kind,
                                      check_done.seen, expected));
          value_errors++;
        end
        sfl_tb_log::info($sformatf("upgrade: %s: answer %0d cycles, %s done %0d cycles after the snoop", label,
                                   env.l2.waits[first].wait_cycles, kind, atomic_done.done_cycle - inject_cycle));
        quiet();
      end
    end
    sfl_tb_log::info($sformatf("upgrade: %0d of %0d snoops presented while the Upgrade waited, %0d value errors",
                               crossed, rounds, value_errors));
    report($sformatf("SnpToInvalid during the Upgrade of an %s", kind));
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Reset with snoops accepted and held
  // -------------------------------------------------------------------------

  // Flag any snoop response while the hart is in reset or before a new snoop was presented after it
  function void check_no_response(string label);
    if (harts[0].l2_snp_rsp_valid !== 1'b1) return;
    stale_responses++;
    sfl_tb_log::error($sformatf("reset: %s: snoop response for id %0d (state %s, data %0d) with no snoop accepted since the reset",
                                label, harts[0].l2_snp_rsp.id, harts[0].l2_snp_rsp.state.name(),
                                harts[0].l2_snp_rsp.has_data));
  endfunction

  function int unsigned open_snoops(int unsigned min_age);
    int unsigned count = 0;
    foreach (env.l2.ports[0].snoop_open[id])
      if (sfl_tb_log::cycle - env.l2.ports[0].snoop_open[id].presented >= longint'(min_age)) count++;
    return count;
  endfunction

  task reset_held_snoops();
    int unsigned discarded = 0;
    int unsigned held = 0;
    int unsigned held_rounds = 0;
    int unsigned opened = 0;
    logic [41:0] pool[$];
    new_env();
    env.cores[0].knobs.commit_idle_pct = 0;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.issue_delay_max = 2;
    start();
    cfg_init();
    for (int round = 0; round < int'(RESET_ROUNDS); round++) begin
      bit reserved_round = round % 2 == 0;
      logic [41:0] lines[$];
      sfl_tb_list_stimulus list = new();
      sfl_tb_op lr;
      int unsigned delay = 4 + (round / 2 + int'(seed)) % 14;
      int unsigned discarded_before = env.l2.snoops_discarded;
      int unsigned committed_before;
      int unsigned at_reset;
      int unsigned held_at_reset;
      int unsigned reset_cycles = 1 + (round + int'(seed)) % 8;
      longint unsigned begin_cycle;
      longint unsigned inject_cycle = 0;
      string label;
      rounds++;
      repeat (4) lines.push_back(fresh_line());
      warm_lines(0, lines, 1);

      // Hold a snoop with the reservation, or with store traffic on the snooped lines
      if (reserved_round) begin
        lr = add_lr(list, {16'h0, lines[0], 6'h0}, SIZE_D);
        void'(list.add(MOP_SC, {16'h0, lines[0], 6'h0}, SIZE_D, sfl_tb_random::word(), 0, hold));
        label = $sformatf("round %0d, reserved line, reset %0d cycles after the snoops", round, delay);
      end else begin
        for (int k = 0; k < 24; k++)
          void'(list.store({16'h0, lines[k % 4], 3'(k / 4), 3'b000}, k % 3 == 0 ? SIZE_B : SIZE_D, 0, 0));
        label = $sformatf("round %0d, store buffer lines, reset once a snoop is %0d cycles old", round, delay);
      end
      committed_before = env.cores[0].committed_stores;
      start_list(0, list);
      begin_cycle = sfl_tb_log::cycle;

      // Snoop the lines, then reset while the snoops are held
      forever begin
        tick();
        if (env.stopped) return;
        if (inject_cycle == 0) begin
          bit ready = reserved_round ? lr.done :
                      env.cores[0].committed_stores != committed_before;
          if (ready) begin
            foreach (lines[i]) void'(env.l2.inject(0, lines[i], i % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED, "reset"));
            inject_cycle = sfl_tb_log::cycle;
          end
        end else if (reserved_round ? sfl_tb_log::cycle >= inject_cycle + longint'(delay) : open_snoops(delay) != 0) begin
          break;
        end else if (!reserved_round && env.l2.ports[0].snoop_open.size() == 0 &&
                     env.l2.ports[0].snoop_queue.size() == 0) begin
          foreach (lines[i]) void'(env.l2.inject(0, lines[i], SNP_TO_INVALID, "reset"));
        end
        if (sfl_tb_log::cycle - begin_cycle > 3000) begin
          sfl_tb_log::info($sformatf("reset: %s: no snoop held for %0d cycles, reset anyway", label, delay));
          break;
        end
      end
      at_reset = env.l2.ports[0].snoop_open.size();
      held_at_reset = open_snoops(11);
      opened += at_reset;
      held += held_at_reset;
      if (held_at_reset != 0) held_rounds++;

      // Reset, and check that no response leaves the L1 in reset. The L2 model drops the open
      // snoops itself in the first reset cycle, so the test does not call its reset hook first.
      sfl_tb_log::info($sformatf("reset: %s: %0d snoops open (%0d for 11 cycles or more), reset for %0d cycles", label,
                                 at_reset, held_at_reset, reset_cycles));
      env.cores[0].restart();
      env.refmodel.resync(0, env.l2_memory);
      env.step_reset(0, 1'b0);
      check_no_response(label);
      repeat (reset_cycles - 1) begin
        env.step();
        check_no_response(label);
      end
      env.l2.hart_reset(0);
      env.refmodel.resync(0, env.l2_memory);
      env.cores[0].restart();
      cfg_reset(0);

      // The L2 counts every discarded snoop as answered I without data
      discarded += env.l2.snoops_discarded - discarded_before;
      if (env.l2.snoops_discarded - discarded_before != at_reset)
        sfl_tb_log::error($sformatf("reset: %s: the L2 counted %0d snoops as discarded, %0d were open",
                                    label, env.l2.snoops_discarded - discarded_before, at_reset));
      foreach (lines[i]) begin
        sfl_tb_dir_line entry = env.l2.dir(lines[i]);
        if (entry.owner == 0 || entry.sharers[0] || entry.awaited[0] || entry.busy)
          sfl_tb_log::error($sformatf("reset: %s: the L2 still counts line %h as held by the hart (owner %0d, sharers %b, awaited %b, busy %0d)",
                                      label, lines[i], entry.owner, entry.sharers, entry.awaited, entry.busy));
      end

      // Load and store the lines from the first cycle after reset, with no snoop presented for 100 cycles
      list = new();
      foreach (lines[i]) begin
        void'(list.load({16'h0, lines[i], 3'(i), 3'b000}, SIZE_D, 0));
        void'(list.store({16'h0, lines[i], 3'(i + 1), 3'b000}, SIZE_D, 0, 0));
      end
      start_list(0, list);
      env.step_reset(0, 1'b1);
      repeat (100) begin
        check_no_response(label);
        tick();
        if (env.stopped) return;
      end
      check_no_response(label);
      run_idle();
      quiet();

      // Random traffic with snoops on the same lines before the next round
      foreach (lines[i]) pool.push_back(lines[i]);
      env.l2.line_pool = pool;
      env.l2.knobs.snoop_pct = 3;
      run_list(0, random_list(lines, 150));
      env.l2.knobs.snoop_pct = 0;
      quiet();
    end
    sfl_tb_log::info($sformatf("reset: %0d rounds, %0d snoops open at reset, %0d of them for 11 cycles or more (in %0d rounds), %0d discarded, %0d stale responses",
                               rounds, opened, held, held_rounds, discarded, stale_responses));
    if (held_rounds < 3)
      sfl_tb_log::error($sformatf("reset: a snoop was open for 11 cycles or more in only %0d resets, fewer than 3",
                                  held_rounds));
    finish_run();
  endtask

  // Loads and stores over a few lines
  function sfl_tb_list_stimulus random_list(logic [41:0] lines[$], int unsigned count);
    sfl_tb_list_stimulus list = new();
    repeat (count) begin
      logic [63:0] va = {16'h0, lines[$urandom_range(lines.size() - 1)], 3'($urandom()), 3'b000};
      if (sfl_tb_random::chance(50)) void'(list.load(va, SIZE_D, -1));
      else void'(list.store(va, SIZE_D));
    end
    return list;
  endfunction
endclass
