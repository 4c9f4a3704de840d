  // -------------------------------------------------------------------------
  // Atomics, cache-block operations and prefetches
  // -------------------------------------------------------------------------

  function sfl_tb_op add_amo(sfl_tb_list_stimulus list, amo_op_e amo_op, logic [63:0] va, mem_size_e size,
                             logic [63:0] data, bit aq = 0, bit rl = 0, int delay = -1);
    sfl_tb_op op = list.add(MOP_AMO, va, size, data, delay, delay);
    op.amo_op = amo_op;
    op.aq = aq;
    op.rl = rl;
    return op;
  endfunction

  function sfl_tb_op add_lr(sfl_tb_list_stimulus list, logic [63:0] va, mem_size_e size, bit aq = 0, bit rl = 0,
                            int delay = -1);
    sfl_tb_op op = list.add(MOP_LR, va, size, '0, delay, -1);
    op.aq = aq;
    op.rl = rl;
    return op;
  endfunction

  function sfl_tb_op add_sc(sfl_tb_list_stimulus list, logic [63:0] va, mem_size_e size, logic [63:0] data,
                            bit aq = 0, bit rl = 0, int delay = -1);
    sfl_tb_op op = list.add(MOP_SC, va, size, data, delay, delay);
    op.aq = aq;
    op.rl = rl;
    return op;
  endfunction

  function sfl_tb_op add_cbo(sfl_tb_list_stimulus list, cbo_op_e cbo_op, logic [63:0] va, int delay = -1);
    sfl_tb_op op = list.add(MOP_CBO, va, SIZE_D, '0, delay, -1);
    op.cbo_op = cbo_op;
    return op;
  endfunction

  function sfl_tb_op add_prefetch(sfl_tb_list_stimulus list, logic [63:0] va, bit write, int delay = -1);
    sfl_tb_op op = list.add(MOP_PREFETCH, va, SIZE_D, '0, delay, -1);
    op.prefetch_write = write;
    return op;
  endfunction

  function sfl_tb_op add_fence(sfl_tb_list_stimulus list, fence_set_t pred, fence_set_t succ);
    sfl_tb_op op = list.add(MOP_FENCE, '0, SIZE_D, '0);
    op.fence_pred = pred;
    op.fence_succ = succ;
    return op;
  endfunction

  task warm_line(int h, logic [41:0] line);
    logic [41:0] one[$];
    one.push_back(line);
    warm(h, one, 1);
  endtask

  task set_model(int h, mem_model_e model);
    bit ok;
    // The behavioral LSU has no register port and orders every load anyway
    if (ideal) return;
    env.configure(h, REG_MODEL, CFG_DATA_W'(model), ok);
    if (env.cores[h].reservation != RES_NONE) env.cores[h].reservation = RES_GONE;
    if (!ok) sfl_tb_log::error($sformatf("hart %0d: memory model %s could not be applied", h, model.name()));
    else sfl_tb_log::info($sformatf("hart %0d: memory model %s applied in cycle %0d", h, model.name(),
                                    sfl_tb_log::cycle));
  endtask

  // Every AMO with older stores and younger overlapping loads, in both models
  task amo_ops();
    logic [41:0] lines[$];
    new_env();
    region(42'h270_0000, 16, 1, lines);
    start();
    warm(0, lines, 1);
    for (int pass = 0; pass < 2; pass++) begin
      set_model(0, pass == 0 ? MODEL_RVWMO : MODEL_TSO);
      for (int round = 0; round < 72; round++) begin
        sfl_tb_list_stimulus list = new();
        amo_op_e amo_op = amo_op_e'(round % 9);
        mem_size_e size = round % 18 < 9 ? SIZE_D : SIZE_W;
        logic [63:0] word = {16'h0, lines[round % 16], 6'h0} + 64'($urandom_range(7) * 8);
        logic [63:0] va = size == SIZE_W ? word + 64'($urandom_range(1) * 4) : word;
        logic [63:0] operand = sfl_tb_random::word();
        // Small operands of both signs make MIN and MAX pick either side
        if (round % 3 == 0) operand = 64'($signed(16'($urandom())));
        void'(list.store(word, SIZE_D, $urandom_range(4), $urandom_range(4)));
        void'(add_amo(list, amo_op, va, size, operand, round % 4 == 1, round % 4 == 2 || round % 4 == 3));
        void'(list.load(word, SIZE_D, 0));
        void'(list.load(va, size, 2));
        void'(list.store(va, size, 0, 0));
        void'(list.load(va, size, 1));
        run_stimulus(0, list);
      end
      sfl_tb_log::info($sformatf("amo: pass %0d done, %0d AMO results", pass, env.cores[0].amo_results));
    end
    finish_run();
  endtask

  // LR/SC outcomes and every event that clears a reservation
  task amo_lrsc();
    logic [41:0] lines[$];
    logic [41:0] set_lines[$];
    int unsigned max_hold = 0;
    new_env();
    quiet_core(0);
    region(42'h271_0000, 8, 1, lines);
    region(42'h272_0005, 12, 128, set_lines);
    start();
    warm(0, lines, 1);
    for (int round = 0; round < 40; round++) begin
      sfl_tb_list_stimulus list = new();
      int kind = round % 10;
      mem_size_e size = round % 20 < 10 ? SIZE_D : SIZE_W;
      logic [63:0] x = {16'h0, lines[round % 8], 6'h0} + 64'(($urandom_range(7)) * 8);
      logic [63:0] y = {16'h0, lines[(round + 3) % 8], 6'h0};
      sfl_tb_op lr_op;
      sfl_tb_op sc_op;
      case (kind)
        // Plain success, and SC without a reservation
        0: begin
          lr_op = add_lr(list, x, size);
          sc_op = add_sc(list, x, size, sfl_tb_random::word());
        end
        1: sc_op = add_sc(list, x, size, sfl_tb_random::word());
        // Another address, and a second LR that moves the reservation
        2: begin
          lr_op = add_lr(list, x, size);
          sc_op = add_sc(list, y, size, sfl_tb_random::word());
        end
        3: begin
          lr_op = add_lr(list, x, size);
          void'(add_lr(list, y, size));
          sc_op = add_sc(list, x, size, sfl_tb_random::word());
        end
        // CBO.FLUSH and CBO.CLEAN of the reserved line
        4: begin
          lr_op = add_lr(list, x, size);
          void'(add_cbo(list, CBO_FLUSH, x));
          sc_op = add_sc(list, x, size, sfl_tb_random::word());
        end
        5: begin
          lr_op = add_lr(list, x, size);
          void'(add_cbo(list, CBO_CLEAN, x));
          sc_op = add_sc(list, x, size, sfl_tb_random::word());
        end
        // Loads that thrash the reserved line's set
        6: begin
          logic [63:0] z = {16'h0, set_lines[0][41:7], 7'h05, 6'h0};
          lr_op = add_lr(list, z, size);
          foreach (set_lines[i]) void'(list.load({16'h0, set_lines[i] + 42'(128), 6'h0}, SIZE_D, 0));
          sc_op = add_sc(list, z, size, sfl_tb_random::word());
        end
        // aq and rl on both, with an own store between them
        7: begin
          lr_op = add_lr(list, x, size, 1, 0);
          void'(list.store(x, size, 0, 0));
          sc_op = add_sc(list, x, size, sfl_tb_random::word(), 0, 1);
        end
        // Misaligned LR and SC
        8: begin
          lr_op = add_lr(list, x + 64'(size == SIZE_D ? 4 : 2), size);
          sc_op = add_sc(list, x + 64'(size == SIZE_D ? 2 : 1), size, sfl_tb_random::word());
        end
        default: begin
          lr_op = add_lr(list, x, size, 1, 1);
          void'(list.load(y, SIZE_D, 0));
          sc_op = add_sc(list, x, size, sfl_tb_random::word(), 1, 1);
        end
      endcase
      void'(list.load({x[63:3], 3'b000}, SIZE_D, 0));
      run_stimulus(0, list);
    end

    // A snoop during the window is held, one after the window is not
    for (int round = 0; round < 12; round++) begin
      sfl_tb_list_stimulus list = new();
      logic [41:0] line = lines[round % 8];
      logic [63:0] x = {16'h0, line, 6'h0};
      bit late = round % 2 == 1;
      int unsigned answers_before;
      longint unsigned presented;
      sfl_tb_op lr_op;
      sfl_tb_op sc_op;
      warm_line(0, line);
      lr_op = add_lr(list, x, SIZE_D);
      sc_op = add_sc(list, x, SIZE_D, sfl_tb_random::word(), 0, 0, hold);
      sc_op.data_delay = 0;
      start_list(0, list);
      presented = sfl_tb_log::cycle;
      while (!lr_op.done && sfl_tb_log::cycle - presented < 2000) env.step();
      repeat (late ? 84 : 2) env.step();
      answers_before = env.l2.answers.size();
      while (!env.l2.inject(0, line, SNP_TO_INVALID, "reservation")) env.step();
      presented = sfl_tb_log::cycle;
      release_op(0, sc_op, sfl_tb_log::cycle + (late ? 1 : 4));
      while (env.l2.answers.size() == answers_before && sfl_tb_log::cycle - presented < 100) env.step();
      if (env.l2.answers.size() != answers_before) begin
        int unsigned waited = int'(env.l2.answers[$].cycle - presented);
        if (waited > max_hold) max_hold = waited;
        sfl_tb_log::info($sformatf("lrsc: snoop %s the window answered after %0d cycles", late ? "after" : "inside",
                                   waited));
      end
      env.run_until_idle();
    end
    sfl_tb_log::info($sformatf("lrsc: SC succeeded %0d times, failed %0d times; longest snoop answer %0d cycles",
                               env.cores[0].sc_results[0], env.cores[0].sc_results[1], max_hold));
    if (env.cores[0].sc_results[0] == 0 || env.cores[0].sc_results[1] == 0)
      sfl_tb_log::error("lrsc: SC must both succeed and fail in this test");
    finish_run();
  endtask

  // A snoop to the line of an AMO or SC in each cycle from its commit to its result
  task amo_snoop_lock();
    logic [41:0] lines[$];
    int unsigned crossed = 0;
    int unsigned snooped = 0;
    new_env();
    quiet_core(0);
    region(42'h277_0000, 4, 1, lines);
    start();
    for (int round = 0; round < 64; round++) begin
      sfl_tb_list_stimulus list = new();
      logic [41:0] line = lines[round % 4];
      logic [63:0] va = {16'h0, line, 3'(round / 4), 3'b000};
      int unsigned offset = round % 16;
      bit conditional = round % 4 == 3;
      l2_snp_op_e snoop_op = round % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
      int unsigned answers_before;
      longint unsigned presented;
      longint unsigned began;
      sfl_tb_op op;

      // Own the line in M, then run the op on one of its words
      warm_line(0, line);
      if (conditional) begin
        void'(add_lr(list, va, SIZE_D));
        op = add_sc(list, va, SIZE_D, sfl_tb_random::word());
      end else begin
        op = add_amo(list, amo_op_e'(round % 9), va, round % 8 < 4 ? SIZE_D : SIZE_W, sfl_tb_random::word());
      end
      start_list(0, list);

      // Inject the snoop a set number of cycles after the op's commit
      began = sfl_tb_log::cycle;
      while (!op.sq_committed && sfl_tb_log::cycle - began < 2000) env.step();
      if (!op.sq_committed) begin
        sfl_tb_log::error($sformatf("amo lock: round %0d, %s was not committed", round, op.describe()));
        break;
      end
      repeat (offset) env.step();
      answers_before = env.l2.answers.size();
      while (!env.l2.inject(0, line, snoop_op, "atomic line")) env.step();
      presented = sfl_tb_log::cycle;
      env.run_until_idle();
      while (env.l2.answers.size() == answers_before && sfl_tb_log::cycle - presented < 200) env.step();

      // Count the snoops that arrived before the result and were answered after it
      if (env.l2.answers.size() == answers_before) begin
        sfl_tb_log::error($sformatf("amo lock: round %0d, snoop to line %h not answered", round, line));
        continue;
      end
      snooped++;
      if (op.done && presented < op.done_cycle && env.l2.answers[$].cycle > op.done_cycle) crossed++;
    end
    sfl_tb_log::info($sformatf("amo lock: %0d snoops, %0d presented before the op's result and answered after it",
                               snooped, crossed));
    if (crossed == 0) sfl_tb_log::error("amo lock: no snoop met an AMO or SC while it held its line");
    finish_run();
  endtask

  // CBO.CLEAN, CBO.FLUSH, CBO.INVAL and CBO.ZERO, checked at the L2 port and by later loads
  task amo_cbo();
    logic [41:0] lines[$];
    new_env();
    quiet_core(0);
    region(42'h273_0000, 16, 1, lines);
    start();
    foreach (lines[i]) begin
      sfl_tb_list_stimulus list = new();
      cbo_op_e cbo_op = cbo_op_e'(i % 4);
      logic [63:0] base = {16'h0, lines[i], 6'h0};
      int unsigned writebacks_before;
      int unsigned reads_before;
      warm_line(0, lines[i]);
      env.wait_quiet(20, 2000);
      writebacks_before = env.l2.requests.exists(L2_WRITEBACK) ? env.l2.requests[L2_WRITEBACK] : 0;
      if (cbo_op == CBO_INVAL) void'(add_cbo(list, CBO_CLEAN, base));
      void'(add_cbo(list, cbo_op, base + 64'($urandom_range(7) * 8)));
      run_stimulus(0, list);
      env.wait_quiet(20, 2000);
      reads_before = env.l2.reads_of_line.exists(lines[i]) ? env.l2.reads_of_line[lines[i]] : 0;
      list = new();
      for (int w = 0; w < 8; w++) void'(list.load(base + 64'(w * 8), SIZE_D, 0));
      run_stimulus(0, list);
      env.wait_quiet(20, 2000);
      if (!ideal && cbo_op inside {CBO_CLEAN, CBO_FLUSH} &&
          (env.l2.requests.exists(L2_WRITEBACK) ? env.l2.requests[L2_WRITEBACK] : 0) == writebacks_before)
        sfl_tb_log::error($sformatf("cbo: %s of dirty line %h sent no WriteBack", cbo_op.name(), lines[i]));
      if (!ideal && cbo_op inside {CBO_FLUSH, CBO_INVAL} &&
          (env.l2.reads_of_line.exists(lines[i]) ? env.l2.reads_of_line[lines[i]] : 0) == reads_before)
        sfl_tb_log::error($sformatf("cbo: line %h still hit after %s", lines[i], cbo_op.name()));
      if (cbo_op == CBO_CLEAN)
        sfl_tb_log::info($sformatf("cbo: line %h %s CBO.CLEAN", lines[i],
                                   (env.l2.reads_of_line.exists(lines[i]) ? env.l2.reads_of_line[lines[i]] : 0) ==
                                   reads_before ? "stayed in the cache after" : "was dropped by"));
    end

    // CBOs mixed with stores and loads to the same lines
    begin
      sfl_tb_list_stimulus list = new();
      for (int k = 0; k < 200; k++) begin
        logic [63:0] va = {16'h0, lines[$urandom_range(15)], 6'h0} + 64'($urandom_range(7) * 8);
        case ($urandom_range(5))
          0: void'(add_cbo(list, cbo_op_e'($urandom_range(1)), va));
          1: void'(add_cbo(list, CBO_ZERO, va));
          2, 3: void'(list.store(va, mem_size_e'($urandom_range(3))));
          default: void'(list.load(va, SIZE_D));
        endcase
      end
      env.cores[0].knobs.issue_delay_max = 4;
      run_stimulus(0, list);
    end
    sfl_tb_log::info($sformatf("cbo: %0d CBOs committed", env.cores[0].cbos_done));
    finish_run();
  endtask

  // Prefetches return zero without a fault, also to forbidden addresses and with every MSHR busy
  task amo_prefetch();
    sfl_tb_walker walker;
    int unsigned issued = 0;
    int unsigned busy_reads = 0;
    logic [41:0] cold = 42'h274_0000;
    int unsigned reads_before;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    walker.map(64'h28_0000_0000, 44'he_0000, 1, pte_flags(1, 1), SATP_SV39);
    walker.map(64'h28_0020_0000, 44'he_0200, 1, pte_flags(1, 0), SATP_SV39);
    start();

    // Load once from each superpage so that the prefetches hit the DTLB
    begin
      sfl_tb_list_stimulus list = new();
      void'(list.load(64'h28_0000_0000, SIZE_D, 0));
      void'(list.load(64'h28_0020_0000, SIZE_D, 0));
      run_stimulus(0, list);
    end
    for (int round = 0; round < 4; round++) begin
      sfl_tb_list_stimulus list = new();
      for (int k = 0; k < 16; k++)
        void'(add_prefetch(list, 64'h28_0000_0000 + 64'(round * 16 + k) * 64'h1000, k % 2 == 1, 0));
      issued += 19;
      // Unmapped, read-only for a write prefetch, non-canonical
      void'(add_prefetch(list, 64'h29_0000_0000, 0, 0));
      void'(add_prefetch(list, 64'h28_0020_0000 + 64'(round * 64), 1, 0));
      void'(add_prefetch(list, 64'hdead_0000_0000_0000, 0, 0));
      run_stimulus(0, list);
    end
    env.wait_quiet(50, 5000);
    reads_before = 0;
    foreach (env.l2.requests[op]) if (op inside {L2_READ_SHARED, L2_READ_UNIQUE}) reads_before += env.l2.requests[op];
    sfl_tb_log::info($sformatf("prefetch: %0d prefetches done, %0d L2 reads", env.cores[0].prefetches_done,
                               reads_before));
    if (reads_before == 0 && !ideal) sfl_tb_log::error("prefetch: no prefetch reached the L2");

    // Twelve misses hold every MSHR while prefetches arrive
    begin
      sfl_tb_list_stimulus list = new();
      env.l2.knobs.latency = 120;
      for (int k = 0; k < 12; k++) void'(list.load(64'h28_0010_0000 + 64'(k * 64), SIZE_D, 0));
      for (int k = 0; k < 8; k++) void'(add_prefetch(list, 64'h28_0018_0000 + 64'(k * 64), k % 2 == 1, 0));
      issued += 8;
      env.cores[0].knobs.full_width = 1;
      run_stimulus(0, list);
      for (int k = 0; k < 8; k++)
        if (env.l2.reads_of_line.exists(42'((64'h28_0018_0000 + 64'(k * 64)) >> 6))) busy_reads++;
      sfl_tb_log::info($sformatf("prefetch: %0d of 8 prefetches behind twelve misses reached the L2", busy_reads));
    end
    if (env.cores[0].prefetches_done != issued)
      sfl_tb_log::error($sformatf("prefetch: %0d prefetches written back, expected %0d", env.cores[0].prefetches_done,
                                  issued));
    finish_run();
  endtask

  // Random loads, stores, AMOs, LR/SC, CBOs and prefetches with kills and snoops, in both models
  task amo_random();
    logic [41:0] lines[$];
    new_env();
    region(42'h275_0000, 24, 1, lines);
    region(42'h275_0000 + 42'd128, 6, 128, lines);
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = 3;
    env.cores[0].knobs.kill_pct = 2;
    env.cores[0].knobs.sc_strict = 0;
    start();
    for (int pass = 0; pass < 2; pass++) begin
      sfl_tb_list_stimulus list = new();
      set_model(0, pass == 0 ? MODEL_RVWMO : MODEL_TSO);
      for (int k = 0; k < 2500; k++) begin
        logic [63:0] word = {16'h0, lines[$urandom_range(lines.size() - 1)], 3'($urandom()), 3'b000};
        mem_size_e size = mem_size_e'($urandom_range(2, 3));
        logic [63:0] va = size == SIZE_W ? word + 64'($urandom_range(1) * 4) : word;
        int pick = $urandom_range(99);
        if (pick < 35) void'(list.load(va - 64'($urandom_range(1)), mem_size_e'($urandom_range(3))));
        else if (pick < 60) void'(list.store(va, mem_size_e'($urandom_range(3))));
        else if (pick < 72)
          void'(add_amo(list, amo_op_e'($urandom_range(8)), va, size, sfl_tb_random::word(), $urandom_range(1),
                        $urandom_range(1)));
        else if (pick < 84) begin
          void'(add_lr(list, va, size, $urandom_range(1), 0));
          if ($urandom_range(1)) void'(list.load(word + 64'h40, SIZE_D));
          void'(add_sc(list, $urandom_range(5) == 0 ? word + 64'h40 : va, size, sfl_tb_random::word(), 0,
                       $urandom_range(1)));
        end
        else if (pick < 88) void'(add_cbo(list, cbo_op_e'($urandom_range(1)), va));
        else if (pick < 90) void'(add_cbo(list, CBO_ZERO, va));
        else if (pick < 95) void'(add_prefetch(list, va, $urandom_range(1)));
        else void'(add_fence(list, '{i: 1'b0, o: 1'b0, r: $urandom_range(1), w: 1'b1},
                             '{i: 1'b0, o: 1'b0, r: 1'b1, w: $urandom_range(1)}));
      end
      run_stimulus(0, list);
      sfl_tb_log::info($sformatf("amo random: pass %0d, %0d AMO results, SC %0d succeeded and %0d failed, %0d CBOs",
                                 pass, env.cores[0].amo_results, env.cores[0].sc_results[0],
                                 env.cores[0].sc_results[1], env.cores[0].cbos_done));
    end
    finish_run();
  endtask

  // A way is disabled between LR and SC; the reservation ends with its line
  task dr12_lrsc_way_disable();
    logic [41:0] lines[$];
    bit ok;
    new_env();
    quiet_core(0);
    region(42'h276_0000, 8, 1, lines);
    start();
    for (int round = 0; round < 8; round++) begin
      sfl_tb_list_stimulus list = new();
      logic [63:0] x = {16'h0, lines[round], 6'h0};
      sfl_tb_op sc_op;
      int unsigned released_before = env.l2.requests.exists(L2_WRITEBACK) ? env.l2.requests[L2_WRITEBACK] : 0;
      warm_line(0, lines[round]);
      void'(add_lr(list, x, SIZE_D));
      run_stimulus(0, list);

      // Keep either only way 0 or every way but 0, so that over two rounds the line leaves
      env.configure(0, REG_WAY_ENABLE, round % 2 == 0 ? 32'h01 : 32'hfe, ok);
      if (!ok) sfl_tb_log::error($sformatf("dr12 round %0d: way mask not applied", round));
      list = new();
      sc_op = add_sc(list, x, SIZE_D, sfl_tb_random::word());
      void'(list.load(x, SIZE_D));
      run_stimulus(0, list);
      env.configure(0, REG_WAY_ENABLE, 32'hff, ok);
      sfl_tb_log::info($sformatf("dr12 round %0d: SC returned %0d, reservation %s%s", round, live(0, sc_op) == null ?
                                 sc_op.seen : live(0, sc_op).seen, env.cores[0].reservation.name(),
                                 env.cores[0].reservation_why));
    end
    sfl_tb_log::info($sformatf("dr12: SC succeeded %0d times, failed %0d times", env.cores[0].sc_results[0],
                               env.cores[0].sc_results[1]));
    if (env.cores[0].sc_results[1] == 0) sfl_tb_log::error("dr12: no way disable took a reserved line");
    finish_run();
  endtask

  // Two harts: LR, SC.aqrl and a load of the other word; then stores, FENCE W,R and loads
  task sr4_sc_aq_sb();
    int unsigned outcomes[string];
    fence_set_t w_only = '{i: 1'b0, o: 1'b0, r: 1'b0, w: 1'b1};
    fence_set_t r_only = '{i: 1'b0, o: 1'b0, r: 1'b1, w: 1'b0};
    int rounds = 300;
    sfl_tb_list_stimulus lists[2];
    sfl_tb_op loads[2][$];
    sfl_tb_op scs[2][$];
    new_env(1);
    if (env.num_harts < 2) begin
      $display("TEST FAILED: sr4_sc_aq_sb needs the four-hart build");
      $finish;
    end
    for (int h = 2; h < env.num_harts; h++) env.active[h] = 0;
    foreach (lists[h]) begin
      lists[h] = new();
      quiet_core(h);
      env.cores[h].knobs.sc_strict = 0;
      env.cores[h].knobs.issue_delay_max = 3;
    end

    // Fresh zeroed words for every round: x on one line, y on another
    for (int round = 0; round < rounds; round++) begin
      logic [41:0] x_line = 42'h280_0000 + 42'(round * 2);
      logic [41:0] y_line = x_line + 1;
      logic [63:0] x = {16'h0, x_line, 6'h0};
      logic [63:0] y = {16'h0, y_line, 6'h0};
      bit fence_round = round >= rounds / 2;
      foreach (lists[h]) begin
        logic [63:0] own = h == 0 ? x : y;
        logic [63:0] other = h == 0 ? y : x;
        sfl_tb_op first;
        env.refmodel.mark_unknown(h, x_line);
        env.refmodel.mark_unknown(h, y_line);
        if (!fence_round) begin
          first = add_lr(lists[h], own, SIZE_D, 0, 0, 0);
          scs[h].push_back(add_sc(lists[h], own, SIZE_D, 64'h1, 1, 1, 0));
        end else begin
          first = lists[h].add(MOP_STORE, own, SIZE_D, 64'h1, 0, 0);
          void'(add_fence(lists[h], w_only, r_only));
        end
        first.dispatch_at = 20 + 250 * round;
        loads[h].push_back(lists[h].load(other, SIZE_D, 0));
      end
      env.l2_memory.write_bytes(x[47:0], 8, '0);
      env.l2_memory.write_bytes(y[47:0], 8, '0);
      env.initial_image.write_bytes(x[47:0], 8, '0);
      env.initial_image.write_bytes(y[47:0], 8, '0);
    end
    foreach (lists[h]) env.cores[h].stimulus = lists[h];
    start();
    env.run_until_idle();
    env.wait_quiet(50, 20000);

    // Both loads reading 0 is forbidden: with both SCs succeeding, and after FENCE W,R
    for (int round = 0; round < rounds; round++) begin
      bit fence_round = round >= rounds / 2;
      logic [63:0] seen[2];
      bit sc_ok[2];
      string key;
      foreach (seen[h]) begin
        sfl_tb_op done_load = retired_op(h, loads[h][round]);
        seen[h] = done_load == null ? 64'hx : done_load.seen;
        sc_ok[h] = 1;
        if (!fence_round) begin
          sfl_tb_op done_sc = retired_op(h, scs[h][round]);
          sc_ok[h] = done_sc != null && done_sc.seen == 0;
        end
      end
      key = $sformatf("%s: SC %0d%0d, loads %0d%0d", fence_round ? "fence" : "lr/sc", sc_ok[0], sc_ok[1],
                      seen[0] != 0, seen[1] != 0);
      outcomes[key]++;
      if (sc_ok[0] && sc_ok[1] && seen[0] == 0 && seen[1] == 0)
        sfl_tb_log::error($sformatf("sr4 round %0d (%s): both loads returned 0%s", round,
                                    fence_round ? "stores, FENCE W,R" : "LR, SC.aqrl", fence_round ? "" :
                                    " with both SCs succeeding"));
    end
    foreach (outcomes[o]) sfl_tb_log::info($sformatf("sr4: %s: %0d rounds", o, outcomes[o]));
    finish_run();
  endtask

  // Four harts share counters on AMOADD and LR/SC and two locks, one taken by LR/SC and one by AMOSWAP
  task mh_atomics();
    sfl_tb_atomic_program programs[$];
    logic [41:0] line = 42'h290_0000;
    logic [47:0] counter[sfl_tb_atomic_kind_e];
    logic [47:0] lock[sfl_tb_atomic_kind_e];
    logic [63:0] initial_value[sfl_tb_atomic_kind_e];
    int unsigned rounds = 60;
    sfl_tb_memory memory;
    void'($value$plusargs("ATOMIC_ROUNDS=%d", rounds));
    new_env(1);
    if (env.num_harts < 4) begin
      $display("TEST FAILED: mh_atomics needs the four-hart build");
      $finish;
    end
    env.refmodel.shared_words = 1;
    env.l2.knobs.snoop_pct = 2;

    // Place every counter and lock on a line of its own
    for (int k = 0; k <= int'(ATOMIC_SWAP_LOCK); k++) begin
      sfl_tb_atomic_kind_e kind = sfl_tb_atomic_kind_e'(k);
      counter[kind] = {line + 42'(2 * k), 6'h8};
      lock[kind] = {line + 42'(2 * k + 1), 6'h10};
      initial_value[kind] = {16'h0c00 + 16'(k), 48'h0};
      if (kind == ATOMIC_ADD_W) initial_value[kind] = {32'h0c00_5eed, 32'h0};
      env.l2.line_pool.push_back(line + 42'(2 * k));
      env.l2.line_pool.push_back(line + 42'(2 * k + 1));
    end
    foreach (env.cores[h]) begin
      sfl_tb_atomic_program hart_program = new(h, rounds);
      hart_program.counter = counter;
      hart_program.lock = lock;
      programs.push_back(hart_program);
      env.cores[h].knobs.kill_pct = 1;
      env.cores[h].knobs.kill_discard_pct = 0;
      env.cores[h].knobs.sc_strict = 0;
    end
    start();

    // Write the start values after reset, when every memory image exists
    foreach (counter[kind]) begin
      if (ideal) sfl_tb_ideal_image::memory.write_bytes(counter[kind], 8, initial_value[kind]);
      if (ideal) sfl_tb_ideal_image::memory.write_bytes(lock[kind], 8, '0);
      env.l2_memory.write_bytes(counter[kind], 8, initial_value[kind]);
      env.l2_memory.write_bytes(lock[kind], 8, '0);
      env.initial_image.write_bytes(counter[kind], 8, initial_value[kind]);
      env.initial_image.write_bytes(lock[kind], 8, '0);
    end
    sfl_tb_log::info($sformatf("atomics: four harts, %0d rounds each", rounds));
    foreach (env.cores[h]) begin
      env.cores[h].stimulus = programs[h];
      env.cores[h].stimulus_done = 0;
    end
    env.run_until_idle();
    env.drain_and_compare();

    // Every increment of every hart must be in its field at the end
    memory = ideal ? sfl_tb_ideal_image::memory : env.l2_memory;
    foreach (counter[kind]) begin
      logic [63:0] final_value = memory.read_bytes(counter[kind], 8);
      string text = "";
      if (kind inside {ATOMIC_LRSC_LOCK, ATOMIC_SWAP_LOCK} && memory.read_bytes(lock[kind], 8) >> 63 != 0)
        sfl_tb_log::error($sformatf("atomics: lock of %s is still held at the end", kind.name()));
      foreach (programs[h]) begin
        int unsigned width = kind == ATOMIC_ADD_W ? 8 : 12;
        int unsigned seen = int'((final_value >> (width * h)) & ((64'(1) << width) - 1));
        int unsigned wanted = programs[h].done_count[kind];
        text = {text, $sformatf(" hart %0d %0d/%0d", h, seen, programs[h].attempts[kind])};
        if (seen != wanted)
          sfl_tb_log::error($sformatf("atomics: %s at %h holds %0d increments of hart %0d, expected %0d (final %h)",
                                      kind.name(), counter[kind], seen, h, wanted, final_value));
      end
      if ((final_value >> 48) != (initial_value[kind] >> 48))
        sfl_tb_log::error($sformatf("atomics: %s at %h carried into its tag (final %h)", kind.name(), counter[kind],
                                    final_value));
      sfl_tb_log::info($sformatf("atomics: %s increments per hart (done/attempts):%s", kind.name(), text));
    end
    env.finish();
  endtask
