// Atomics under load pressure on their data macro

class sfl_tb_pressure_tests extends sfl_tb_tests;
  localparam int unsigned BUDGET = 40;
  localparam int unsigned LEAD_LOADS = 16;
  localparam int unsigned STREAM_LOADS = 56;
  localparam int unsigned ROUND_LIMIT = 3000;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_pressure();
    case (name)
      "amo_load_pressure": amo_load_pressure();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // Queue the loads of one round to a word in the atomic word's macro. Loads after the atomic
  // op get growing address delays, so the stream reaches the load pipes across the op's perform.
  function void add_stream(sfl_tb_list_stimulus list, logic [63:0] word, int unsigned count, bit paired,
                           int unsigned lead);
    for (int i = 0; i < int'(count); i++) void'(list.load(word, SIZE_D, int'(lead) + (paired ? i / 2 : i)));
  endfunction

  task amo_load_pressure();
    logic [41:0] lines[$];
    int unsigned rounds = 0;
    int unsigned snooped = 0;
    int unsigned crossed = 0;
    int unsigned worst_wait = 0;
    int unsigned worst_hold = 0;
    string worst_case = "none";
    bit ok;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.full_width = 1;
    env.cores[0].knobs.commit_idle_pct = 0;
    env.cores[0].knobs.rob_gap_max = 0;
    region(42'h2d1_0000, 4, 1, lines);
    start();

    // Run in RVWMO, where an AMO without aq holds no younger load
    env.configure(0, REG_MODEL, CFG_DATA_W'(MODEL_RVWMO), ok);
    if (!ok) sfl_tb_log::error("pressure: RVWMO could not be applied");

    // Each AMO in both sizes, then LR and SC pairs of both sizes
    for (int kind = 0; kind < 22; kind++) begin
      sfl_tb_list_stimulus list = new();
      sfl_tb_op atomic;
      logic [41:0] line = lines[kind % 4];
      logic [2:0] word_index = 3'($urandom());
      logic [63:0] base = {16'h0, line, 6'h0};
      logic [63:0] target = base + 64'(word_index * 8);
      logic [41:0] other_line = lines[(kind + 1) % 4];
      logic [63:0] neighbour = {16'h0, other_line, 6'h0} + 64'(word_index * 8);
      bit conditional = kind >= 18;
      mem_size_e size = kind % 2 == 0 ? SIZE_D : SIZE_W;
      bit paired = (kind + int'(seed)) % 2 == 0;
      int unsigned lead = (kind + int'(seed)) % 4 * 3;
      int unsigned offset = (kind * 5 + int'(seed) * 3) % 14;
      l2_snp_op_e snoop_op = (kind + int'(seed) / 2) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
      string what;
      int unsigned waits_seen;
      longint unsigned began;
      longint unsigned presented = 0;
      int unsigned wait_cycles = 0;
      bit timed = 0;

      // Own the line in M, with a .W op on either half of its doubleword. The
      // stream reads the same word of another line of the empty cache's way 0,
      // which lies in the same data macro at another row.
      warm_line(0, other_line);
      warm_line(0, line);
      if (size == SIZE_W && $urandom_range(1)) target += 4;

      // Lead loads, the atomic op, then the stream that it must write through
      add_stream(list, neighbour, LEAD_LOADS, 1, 0);
      if (conditional) begin
        void'(add_lr(list, target, size, 0, 0, 0));
        atomic = add_sc(list, target, size, sfl_tb_random::word(), 0, 0, 0);
        what = $sformatf("LR/SC.%s", size == SIZE_D ? "D" : "W");
      end else begin
        atomic = add_amo(list, amo_op_e'(kind / 2), target, size, sfl_tb_random::word(), 0, 0, 0);
        what = $sformatf("%s.%s", amo_op_e'(kind / 2), size == SIZE_D ? "D" : "W");
      end
      add_stream(list, neighbour, STREAM_LOADS, paired, lead);
      sfl_tb_log::info($sformatf("pressure: %s at %h, loads of %h %s from %0d cycles after dispatch, snoop %s %0d cycles after commit",
                                 what, target, neighbour, paired ? "two a cycle" : "one a cycle", lead,
                                 snoop_op.name(), offset));
      start_list(0, list);
      waits_seen = env.l2.waits.size();
      began = sfl_tb_log::cycle;

      // Send the snoop once the op has been committed
      while (!atomic.done && !(atomic.sq_committed && sfl_tb_log::cycle >= atomic.sq_commit_cycle + offset)) begin
        env.step();
        if (env.stopped) return;
        if (sfl_tb_log::cycle - began > ROUND_LIMIT) begin
          env.watchdog($sformatf("pressure: %s at %h was not committed within %0d cycles", what, target,
                                 ROUND_LIMIT));
          return;
        end
      end
      if (!atomic.done) begin
        while (!env.l2.inject(0, line, snoop_op, "atomic under pressure")) begin
          env.step();
          if (env.stopped) return;
        end
        presented = sfl_tb_log::cycle;
      end

      // Keep stepping until the op's result and every load have returned
      while (!env.cores[0].idle()) begin
        env.step();
        if (env.stopped) return;
        if (sfl_tb_log::cycle - began > ROUND_LIMIT) begin
          env.watchdog($sformatf("pressure: %s at %h gave no result within %0d cycles (%0d loads left)", what,
                                 target, ROUND_LIMIT, env.cores[0].stream.size()));
          return;
        end
      end
      while (presented != 0 && !env.l2.quiet() && sfl_tb_log::cycle - began < ROUND_LIMIT) env.step();

      // Take the answer time of the round snoop
      for (int i = waits_seen; i < env.l2.waits.size(); i++) begin
        sfl_tb_snoop_wait_t item = env.l2.waits[i];
        if (presented == 0 || item.hart != 0 || item.line != line || item.presented < presented) continue;
        wait_cycles = item.wait_cycles;
        timed = 1;
        break;
      end
      if (presented != 0 && !timed)
        sfl_tb_log::error($sformatf("pressure: %s: snoop of line %h presented in cycle %0d was not answered",
                                    what, line, presented));

      // Check the result, the answer bound and the hold of the op
      if (!atomic.done)
        sfl_tb_log::error($sformatf("pressure: %s at %h returned no result", what, target));
      if (timed) begin
        snooped++;
        if (presented < atomic.done_cycle && presented + wait_cycles > atomic.done_cycle) crossed++;
        if (wait_cycles > BUDGET)
          sfl_tb_log::error($sformatf("pressure: %s: %s of line %h answered after %0d cycles, bound %0d", what,
                                      snoop_op.name(), line, wait_cycles, BUDGET));
        if (wait_cycles > worst_wait) begin
          worst_wait = wait_cycles;
          worst_case = $sformatf("%s of %s at %h, %0d cycles after commit", snoop_op.name(), what, target, offset);
        end
      end
      if (atomic.done && atomic.sq_committed && int'(atomic.done_cycle - atomic.sq_commit_cycle) > int'(worst_hold))
        worst_hold = int'(atomic.done_cycle - atomic.sq_commit_cycle);
      sfl_tb_log::info($sformatf("pressure: %s result %0d cycles after commit, snoop answered after %0d cycles",
                                 what, atomic.done_cycle - atomic.sq_commit_cycle, wait_cycles));
      rounds++;
    end

    // Report the worst answer
    $display("MEASURE snoop answer to an atomic line under load pressure: worst %0d cycles (bound %0d) over %0d snoops in %0d rounds, %s",
             worst_wait, BUDGET, snooped, rounds, worst_case);
    sfl_tb_log::info($sformatf("pressure: longest commit to result %0d cycles, %0d snoops presented before a result and answered after it",
                               worst_hold, crossed));
    if (snooped < rounds / 2)
      sfl_tb_log::error($sformatf("pressure: only %0d snoops answered in %0d rounds", snooped, rounds));
    finish_run();
  endtask
endclass
