// Reservation window edge and apply corner tests

class sfl_tb_corner_tests extends sfl_tb_cfg_tests;
  localparam int unsigned WINDOW = 64;
  localparam int unsigned WINDOW_EDGE = 4;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_corner();
    case (name)
      "amo_sc_window_edge": sc_window_edge();
      "cfg_switch_sc_snoop_sb_full": switch_sc_snoop_sb_full();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // SC in the last cycles of the reservation window
  // -------------------------------------------------------------------------

  // Run one LR and an SC whose address is released at a set age of the window. With snoop set, a SnpToInvalid
  // of the reserved line is sent early in the window so that its hold runs out long before the SC.
  task lrsc_at_age(logic [41:0] line, int unsigned release_age, bit snoop, output sfl_tb_op sc_done,
                   output longint unsigned lr_cycle, output longint unsigned answer_cycle);
    sfl_tb_list_stimulus list = new();
    logic [63:0] x = {16'h0, line, 6'h0};
    sfl_tb_op lr_op;
    sfl_tb_op sc_op;
    longint unsigned began;
    int unsigned answers_before;
    sc_done = null;
    answer_cycle = 0;
    warm_line(0, line);

    // Hold the SC's address until the release age
    lr_op = add_lr(list, x, SIZE_D);
    sc_op = add_sc(list, x, SIZE_D, sfl_tb_random::word(), 0, 0, hold);
    sc_op.data_delay = 0;
    start_list(0, list);
    began = sfl_tb_log::cycle;
    while (!lr_op.done && sfl_tb_log::cycle - began < 2000) tick();
    if (!lr_op.done) begin
      sfl_tb_log::error($sformatf("sc window: LR to line %h did not return", line));
      return;
    end
    lr_cycle = lr_op.done_cycle;

    // Snoop the reserved line early in the window
    answers_before = env.l2.answers.size();
    if (snoop) begin
      while (sfl_tb_log::cycle < lr_cycle + 16) tick();
      while (!env.l2.inject(0, line, SNP_TO_INVALID, "reservation")) tick();
    end
    release_op(0, sc_op, lr_cycle + release_age);
    run_idle();
    quiet();

    foreach (env.l2.answers[i])
      if (i >= answers_before && env.l2.answers[i].line == line && answer_cycle == 0)
        answer_cycle = env.l2.answers[i].cycle;
    sc_done = retired_op(0, sc_op);
    if (sc_done == null || !sc_done.done)
      sfl_tb_log::error($sformatf("sc window: SC to line %h did not complete", line));
  endtask

  // Perform SCs around the end of the window, alone and after a held snoop has been served
  task sc_window_edge();
    logic [41:0] lines[$];
    int unsigned latency;
    int unsigned edge_outcomes[2];
    sfl_tb_op sc_done;
    longint unsigned lr_cycle;
    longint unsigned answer_cycle;
    new_env();
    quiet_core(0);
    region(42'h3d1_0000, 8, 1, lines);
    start();
    cfg_init();
    warm(0, lines, 1);

    // Measure the cycles from the SC's address release to its result
    lrsc_at_age(lines[0], 20, 0, sc_done, lr_cycle, answer_cycle);
    if (sc_done == null) begin
      finish_run();
      return;
    end
    latency = int'(sc_done.done_cycle - lr_cycle) - 20;
    sfl_tb_log::info($sformatf("sc window: SC result %0d cycles after its address release", latency));
    if (latency >= WINDOW - WINDOW_EDGE - 2) begin
      sfl_tb_log::error($sformatf("sc window: an SC takes %0d cycles, too long to aim at the window end", latency));
      finish_run();
      return;
    end

    // Aim each SC at one age from 58 to 65, then after a snoop at one age from 59 to 63. A failing SC does not
    // read the L1, so its latency is measured again in the first snoop round.
    for (int round = 0; round < 14; round++) begin
      bit snoop = round >= 8;
      int unsigned target = snoop ? 59 + (round - 9) : 58 + round;
      logic [41:0] line = lines[round % 8];
      int unsigned age;
      bit in_edge;
      if (round == 8) target = 40 + latency;
      lrsc_at_age(line, target - latency, snoop, sc_done, lr_cycle, answer_cycle);
      if (sc_done == null || !sc_done.done) continue;
      age = int'(sc_done.done_cycle - lr_cycle);
      in_edge = age >= WINDOW - WINDOW_EDGE && age < WINDOW;
      sfl_tb_log::info($sformatf("sc window: round %0d, SC at age %0d%s returns %0d%s", round, age,
                                 in_edge ? " (last cycles of the window)" : "", sc_done.seen,
                                 snoop ? $sformatf(", snoop answered in cycle %0d", answer_cycle) : ""));

      // Check the outcome: valid reservation succeeds, one given up to a served snoop fails
      if (snoop && (answer_cycle == 0 || answer_cycle >= sc_done.done_cycle))
        sfl_tb_log::error($sformatf("sc window: round %0d, the snoop was not answered before the SC in cycle %0d",
                                    round, sc_done.done_cycle));
      else if (sc_done.seen != (snoop ? 64'd1 : 64'd0))
        sfl_tb_log::error($sformatf("sc window: round %0d, SC at age %0d returns %0d, expected %0d", round, age,
                                    sc_done.seen, snoop ? 1 : 0));
      if (in_edge) edge_outcomes[snoop]++;
      if (round == 8) begin
        latency = age - 40;
        sfl_tb_log::info($sformatf("sc window: a failing SC returns %0d cycles after its address release", latency));
      end
    end

    sfl_tb_log::info($sformatf("sc window: %0d SCs succeeded and %0d failed in the last %0d cycles of the window",
                               edge_outcomes[0], edge_outcomes[1], WINDOW_EDGE));
    if (edge_outcomes[0] == 0 || edge_outcomes[1] == 0)
      sfl_tb_log::error("sc window: an SC must both succeed and fail in the last cycles of the window");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Mode switch behind a waiting SC
  // -------------------------------------------------------------------------

  // Start a mode switch while an SC waits at the SQ head, snoop a line whose ReadUnique is open while the
  // apply is pending, and let younger committed stores fill the store buffer before the acknowledge
  task switch_sc_snoop_sb_full();
    logic [41:0] atomic_line = 42'h3d4_0000;
    logic [41:0] own[$];
    int unsigned snooped = 0;
    new_env();
    env.cores[0].keep_retired = 1;
    start();
    cfg_init();
    own.push_back(atomic_line);
    warm_lines(0, own, 1);
    for (int round = 0; round < 4; round++) begin
      sfl_tb_list_stimulus list = new();
      logic [63:0] atomic_addr = {16'h0, atomic_line, 3'(round), 3'b000};
      logic [41:0] older_base = 42'h3d5_0000 + 42'(round * 64);
      logic [41:0] younger_base = 42'h3d6_0000 + 42'(round * 64);
      int unsigned older_count = 4;
      logic [41:0] snoop_line;
      bit found;
      lsu_cfg_t value = cfg[0].active();
      sfl_tb_op sc_op;
      sfl_tb_op current;
      sfl_tb_op sc_done;
      longint unsigned begin_cycle;
      longint unsigned snoop_cycle;
      bit sc_waiting;

      // Write the new model ahead of the traffic
      value.model = value.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
      write_cfg(0, value);
      env.l2.knobs.latency = 150;

      // Run an LR, stores to missing lines, the SC and more stores behind it
      void'(add_lr(list, atomic_addr, SIZE_D, 0, 0, 0));
      for (int k = 0; k < int'(older_count); k++)
        void'(list.store({16'h0, older_base + 42'(k), 3'(k), 3'b000}, SIZE_D, 0, 0));
      sc_op = add_sc(list, atomic_addr, SIZE_D, sfl_tb_random::word(), 0, 0, 0);
      for (int k = 0; k < 20; k++)
        void'(list.store({16'h0, younger_base + 42'(k), 3'(k), 3'b000}, SIZE_D, 0, 0));
      start_list(0, list);

      // Wait for the SC to be committed and waiting
      begin_cycle = sfl_tb_log::cycle;
      do begin
        tick();
        current = sc_op.dispatched ? live(0, sc_op) : null;
        sc_waiting = current != null && current.sq_committed && !current.done;
      end while (!sc_waiting && !left_core(0, sc_op) && sfl_tb_log::cycle - begin_cycle < 3000);
      if (!sc_waiting) begin
        sfl_tb_log::error($sformatf("round %0d: the SC never waited at the SQ head", round));
        run_idle();
        quiet();
        continue;
      end

      // Start the apply a few cycles later in each round, so that one start finds the SC at the head
      ticks(4 * (round + 1));
      start_apply(0);
      ticks(2);

      // Snoop an older store's line once its ReadUnique is open, while the apply is pending
      found = 0;
      while (!found && env.cfg_apply[0]) begin
        foreach (env.l2.pending[i]) begin
          sfl_tb_l2_txn txn = env.l2.pending[i];
          if (!found && !txn.injected && txn.hart == 0 && txn.state == TXN_WAITING && txn.line >= older_base &&
              txn.line < older_base + 42'(older_count)) begin
            snoop_line = txn.line;
            found = 1;
          end
        end
        if (!found) tick();
      end
      if (!found) begin
        sfl_tb_log::error($sformatf("round %0d: no older store's read was open while the apply was pending", round));
        snoop_line = older_base;
      end
      while (!env.l2.inject(0, snoop_line, SNP_TO_INVALID, "filling") && env.cfg_apply[0]) tick();
      snoop_cycle = sfl_tb_log::cycle;
      if (env.cfg_apply[0]) snooped++;
      sfl_tb_log::info($sformatf("round %0d: SC waiting since cycle %0d, %0d older stores, snoop to line %h in cycle %0d",
                                 round, begin_cycle, older_count, snoop_line, snoop_cycle));
      wait_apply(0, 8000);
      run_idle();
      quiet();

      // Check that the SC performed under the old model before the acknowledge
      sc_done = retired_op(0, sc_op);
      if (sc_done == null) sfl_tb_log::error($sformatf("round %0d: the SC did not complete", round));
      else if (sc_done.done_cycle >= cfg[0].ack_cycle)
        sfl_tb_log::error($sformatf("round %0d: the model switch was acknowledged in cycle %0d, before the older SC returned in cycle %0d",
                                    round, cfg[0].ack_cycle, sc_done.done_cycle));
      else
        sfl_tb_log::info($sformatf("round %0d: SC returned %0d in cycle %0d, switch acknowledged in cycle %0d after %0d cycles",
                                   round, sc_done.seen, sc_done.done_cycle, cfg[0].ack_cycle, cfg[0].last_wait));
    end
    sfl_tb_log::info($sformatf("SC results: %0d succeeded, %0d failed; %0d snoops sent during an apply",
                               env.cores[0].sc_results[0], env.cores[0].sc_results[1], snooped));
    if (snooped == 0) sfl_tb_log::error("no snoop was sent while an apply was pending");
    env.l2.knobs.latency = 30;
    finish_run();
  endtask

endclass
