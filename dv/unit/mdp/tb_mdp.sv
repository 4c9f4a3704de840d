// Store-set predictor unit testbench
module tb_mdp
  import sfl_pkg::*;
  import tb_mdp_pkg::*;
  import tb_unit_pkg::*;
;

  localparam int unsigned LqDepth = 64;
  localparam int unsigned SqDepth = 48;
  localparam longint WatchdogCycles = 400000;
  localparam int unsigned RandomCycles = 150000;
  localparam int unsigned PcPool = 12;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  `include "sfl_unit_clock.svh"

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  lsu_cfg_t                         active_cfg;
  logic          [DISPATCH_W-1:0]   disp_valid;
  dispatch_uop_t [DISPATCH_W-1:0]   disp_uop;
  mdp_dep_t      [DISPATCH_W-1:0]   dep;
  logic                             kill_valid;
  kill_t                            kill;
  sq_event_t                        addr_evt;
  sq_event_t                        drain_evt;
  logic                             train_valid;
  vaddr_t                           train_load_pc;
  vaddr_t                           train_store_pc;

  sfl_mdp u_mdp (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .active_cfg_i    (active_cfg),
    .disp_valid_i    (disp_valid),
    .disp_uop_i      (disp_uop),
    .dep_o           (dep),
    .kill_valid_i    (kill_valid),
    .kill_i          (kill),
    .sq_addr_evt_i   (addr_evt),
    .sq_drain_evt_i  (drain_evt),
    .train_valid_i   (train_valid),
    .train_load_pc_i (train_load_pc),
    .train_store_pc_i(train_store_pc)
  );

  // ---------------------------------------------------------------------------
  // Core and SQ state of the stimulus
  // ---------------------------------------------------------------------------
  typedef struct {
    dispatch_uop_t uop;
    bit            addr_sent;
  } op_t;

  PredictorModel model;
  op_t           ops[$];
  rob_idx_t      next_rob;
  lq_ptr_t       lq_tail;
  sq_ptr_t       sq_tail;
  longint        last_kill = -10;
  vaddr_t        pool[PcPool];

  // Requests from directed code for the next cycle
  cycle_in_t     request;
  bit            random_mode;
  bit            disable_bit;
  mdp_dep_t      seen[DISPATCH_W];

  function automatic lq_ptr_t lq_next(lq_ptr_t p);
    return (p.idx == lq_idx_t'(LqDepth - 1)) ? '{wrap: ~p.wrap, idx: '0} : '{wrap: p.wrap, idx: p.idx + 1'b1};
  endfunction

  function automatic sq_ptr_t sq_next(sq_ptr_t p);
    return (p.idx == sq_idx_t'(SqDepth - 1)) ? '{wrap: ~p.wrap, idx: '0} : '{wrap: p.wrap, idx: p.idx + 1'b1};
  endfunction

  function automatic int unsigned lq_used();
    int unsigned n = 0;
    foreach (ops[i]) if (mop_uses_lq(ops[i].uop.mtype)) n++;
    return n;
  endfunction

  function automatic int unsigned sq_used();
    int unsigned n = 0;
    foreach (ops[i]) if (mop_uses_sq(ops[i].uop.mtype)) n++;
    return n;
  endfunction

  function automatic cycle_in_t empty_in();
    cycle_in_t in;
    for (int k = 0; k < DISPATCH_W; k++) begin
      in.disp_valid[k] = 0;
      in.disp_uop[k] = '0;
    end
    in.kill_valid = 0;
    in.kill = '0;
    in.addr_evt = '0;
    in.drain_evt = '0;
    in.train_valid = 0;
    in.train_load_pc = '0;
    in.train_store_pc = '0;
    in.disable_bit = 0;
    return in;
  endfunction

  // Place a micro-op at the queue tails and the ROB
  function automatic dispatch_uop_t make_uop(mop_type_e mtype, vaddr_t pc);
    dispatch_uop_t uop = '0;
    uop.mtype = mtype;
    uop.pc = pc;
    uop.rob = next_rob;
    uop.lq_ptr = lq_tail;
    uop.sq_ptr = sq_tail;
    next_rob = rob_idx_t'(next_rob + 1'b1);
    if (mop_uses_lq(mtype)) lq_tail = lq_next(lq_tail);
    if (mop_uses_sq(mtype)) sq_tail = sq_next(sq_tail);
    ops.push_back('{uop: uop, addr_sent: 0});
    return uop;
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle: drive, check, update
  // ---------------------------------------------------------------------------
  task automatic step();
    cycle_in_t in;
    mdp_dep_t got[DISPATCH_W];

    @(posedge clk);
    cycle++;
    model.cycle = cycle;
    #1;
    in = request;
    request = empty_in();
    if (random_mode) random_cycle(in);
    in.disable_bit = disable_bit;

    // Drive
    active_cfg = '0;
    active_cfg.mdp_disable = in.disable_bit;
    for (int k = 0; k < DISPATCH_W; k++) begin
      disp_valid[k] = in.disp_valid[k];
      disp_uop[k] = in.disp_uop[k];
    end
    kill_valid = in.kill_valid;
    kill = in.kill;
    addr_evt = in.addr_evt;
    drain_evt = in.drain_evt;
    train_valid = in.train_valid;
    train_load_pc = in.train_load_pc;
    train_store_pc = in.train_store_pc;
    #2;

    for (int k = 0; k < DISPATCH_W; k++) begin
      got[k] = dep[k];
      seen[k] = dep[k];
    end
    model.check(in, got);
    model.update(in);

    // Kill bookkeeping: roll the tails back to the oldest killed op
    if (in.kill_valid) begin
      last_kill = cycle;
      for (int i = 0; i < ops.size(); i++)
        if (covers(1, in.kill, ops[i].uop.rob)) begin
          next_rob = ops[i].uop.rob;
          lq_tail = ops[i].uop.lq_ptr;
          sq_tail = ops[i].uop.sq_ptr;
          while (ops.size() > i) void'(ops.pop_back());
          break;
        end
    end
    if (cycle % 25000 == 0)
      $display("[%0d] progress: %0d deps, %0d trainings, %0d steals, %0d errors", cycle,
               model.stat_deps, model.stat_trainings, model.stat_steals, model.errors);
  endtask

  task automatic steps(int unsigned n);
    repeat (n) step();
  endtask

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  function automatic void random_cycle(ref cycle_in_t in);
    int unsigned n;
    int oldest_sq;

    // Retire the oldest op, presenting the SQ leave event of an SQ entry
    if (ops.size() != 0 && ($urandom_range(99) < 30 || lq_used() > 40 || sq_used() > 30)) begin
      if (mop_uses_sq(ops[0].uop.mtype)) begin
        in.drain_evt.valid = 1;
        in.drain_evt.sq_ptr = ops[0].uop.sq_ptr;
      end
      void'(ops.pop_front());
    end

    // Resolve a store address
    if ($urandom_range(99) < 35) begin
      int choices[$];
      foreach (ops[i])
        if ((ops[i].uop.mtype inside {MOP_STORE, MOP_CBO}) && !ops[i].addr_sent) choices.push_back(i);
      if (choices.size() != 0) begin
        int pick = choices[$urandom_range(choices.size() - 1)];
        ops[pick].addr_sent = 1;
        in.addr_evt.valid = 1;
        in.addr_evt.sq_ptr = ops[pick].uop.sq_ptr;
      end
    end

    // Train on a pair from the pool
    if ($urandom_range(99) < 4) begin
      in.train_valid = 1;
      in.train_load_pc = pool[$urandom_range(PcPool - 1)];
      in.train_store_pc = pool[$urandom_range(PcPool - 1)];
    end

    // Kill from a random op on
    if (ops.size() != 0 && $urandom_range(999) < 15) begin
      in.kill_valid = 1;
      in.kill.rob = ops[$urandom_range(ops.size() - 1)].uop.rob;
      in.kill.inclusive = $urandom_range(1);
      return;
    end

    // Dispatch a group, often a full one so that training must take slots
    if (cycle <= last_kill + 1) return;
    n = ($urandom_range(99) < 30) ? 3 : $urandom_range(3);
    for (int k = 0; k < n; k++) begin
      int unsigned roll = $urandom_range(99);
      mop_type_e mtype = (roll < 50) ? MOP_LOAD : (roll < 85) ? MOP_STORE : (roll < 90) ? MOP_CBO :
                         (roll < 95) ? MOP_FENCE : MOP_AMO;
      if (lq_used() + 3 > LqDepth || sq_used() + 3 > SqDepth) break;
      in.disp_valid[k] = 1;
      in.disp_uop[k] = make_uop(mtype, pool[$urandom_range(PcPool - 1)]);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Directed cases, checked against the specification as well as the model
  // ---------------------------------------------------------------------------
  function automatic void dispatch_pair(vaddr_t store_pc, vaddr_t load_pc, bit same_group,
                                        output dispatch_uop_t store, output dispatch_uop_t load);
    store = make_uop(MOP_STORE, store_pc);
    request.disp_valid[0] = 1;
    request.disp_uop[0] = store;
    if (same_group) begin
      load = make_uop(MOP_LOAD, load_pc);
      request.disp_valid[1] = 1;
      request.disp_uop[1] = load;
    end
  endfunction

  task automatic train(vaddr_t load_pc, vaddr_t store_pc);
    request.train_valid = 1;
    request.train_load_pc = load_pc;
    request.train_store_pc = store_pc;
    step();
    steps(8);
  endtask

  // Dispatch a store and then a load, and report the load's prediction
  task automatic run_pair(vaddr_t store_pc, vaddr_t load_pc, bit same_group, output bit predicted,
                          output bit right_store);
    dispatch_uop_t store, load;
    int slot = same_group ? 1 : 0;
    dispatch_pair(store_pc, load_pc, same_group, store, load);
    step();
    if (!same_group) begin
      load = make_uop(MOP_LOAD, load_pc);
      request.disp_valid[0] = 1;
      request.disp_uop[0] = load;
      step();
    end
    step();
    predicted = seen[slot].valid && seen[slot].lq_idx == load.lq_ptr.idx;
    right_store = predicted && seen[slot].store == store.sq_ptr;
    // Retire both so the next case starts with the queues empty
    request.drain_evt.valid = 1;
    request.drain_evt.sq_ptr = store.sq_ptr;
    ops.delete();
    step();
  endtask

  task automatic expect_true(bit condition, string what);
    model.expect_that(condition, what);
  endtask

  task automatic test_directed();
    bit predicted, right_store;
    vaddr_t load_pc = 64'h8000_1234;
    vaddr_t store_pc = 64'h8000_5678;
    vaddr_t other_pc = 64'h8000_9abc;
    dispatch_uop_t store, load;
    int unsigned e0 = model.errors, c0 = model.checks;

    // Untrained pair: no prediction
    run_pair(store_pc, load_pc, 0, predicted, right_store);
    expect_true(!predicted, "untrained pair has no prediction");

    // Trained pair, in two groups and in one group
    train(load_pc, store_pc);
    run_pair(store_pc, load_pc, 0, predicted, right_store);
    expect_true(right_store, "trained pair, separate groups");
    run_pair(store_pc, load_pc, 1, predicted, right_store);
    expect_true(right_store, "trained pair, one group");

    // A store whose address is known no longer holds the load
    dispatch_pair(store_pc, load_pc, 0, store, load);
    steps(3);
    request.addr_evt.valid = 1;
    request.addr_evt.sq_ptr = store.sq_ptr;
    step();
    load = make_uop(MOP_LOAD, load_pc);
    request.disp_valid[0] = 1;
    request.disp_uop[0] = load;
    step();
    step();
    expect_true(!seen[0].valid, "store address known before the lookup");
    ops.delete();

    // A killed store leaves the LFST, and a new store in its slot is not it
    dispatch_pair(store_pc, load_pc, 0, store, load);
    steps(3);
    request.kill_valid = 1;
    request.kill.rob = store.rob;
    request.kill.inclusive = 1;
    begin
      rob_idx_t keep = store.rob;
      next_rob = keep;
      lq_tail = store.lq_ptr;
      sq_tail = store.sq_ptr;
      ops.delete();
    end
    step();
    steps(2);
    store = make_uop(MOP_STORE, other_pc);
    request.disp_valid[0] = 1;
    request.disp_uop[0] = store;
    step();
    load = make_uop(MOP_LOAD, load_pc);
    request.disp_valid[0] = 1;
    request.disp_uop[0] = load;
    step();
    step();
    expect_true(!seen[0].valid, "killed store no longer predicted");
    ops.delete();

    // Merge: a second store joins, the load keeps the smaller set
    train(load_pc, other_pc);
    run_pair(other_pc, load_pc, 1, predicted, right_store);
    expect_true(right_store, "second store merged into the set");
    run_pair(store_pc, load_pc, 1, predicted, right_store);
    expect_true(right_store, "first store still in the set");

    // Disable empties the tables and stops training
    disable_bit = 1;
    steps(2);
    run_pair(store_pc, load_pc, 1, predicted, right_store);
    expect_true(!predicted, "no prediction while disabled");
    train(load_pc, store_pc);
    disable_bit = 0;
    steps(2);
    run_pair(store_pc, load_pc, 1, predicted, right_store);
    expect_true(!predicted, "enabled predictor starts empty");

    // Training under full dispatch takes slots 1 and 2 after the wait limit
    request.train_valid = 1;
    request.train_load_pc = load_pc;
    request.train_store_pc = store_pc;
    step();
    repeat (8) begin
      for (int k = 0; k < DISPATCH_W; k++) begin
        request.disp_valid[k] = 1;
        request.disp_uop[k] = make_uop(MOP_LOAD, other_pc + 64'(4 * k));
      end
      step();
    end
    ops.delete();
    run_pair(store_pc, load_pc, 1, predicted, right_store);
    expect_true(right_store, "training finished under full dispatch");
    expect_true(model.stat_steals != 0, "training took dispatch slots");

    // Periodic clear
    while (model.clear_count != 0) step();
    run_pair(store_pc, load_pc, 1, predicted, right_store);
    expect_true(!predicted, "cleared by the periodic clear");

    model.report("directed cases", e0, c0);
  endtask

  task automatic do_reset();
    @(posedge clk);
    #1;
    rst_n = 0;
    active_cfg = '0;
    disp_valid = '0;
    disp_uop = '0;
    kill_valid = 0;
    kill = '0;
    addr_evt = '0;
    drain_evt = '0;
    train_valid = 0;
    train_load_pc = '0;
    train_store_pc = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    model.reset();
    ops.delete();
    next_rob = '0;
    lq_tail = '0;
    sq_tail = '0;
    request = empty_in();
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned e0;
    int unsigned c0;
    seed = take_seed();
    model = new(MDP_CLEAR_PERIOD);
    model.seed = seed;
    $display("tb_mdp: seed %0d, clear period %0d", seed, MDP_CLEAR_PERIOD);

    // PCs that share SSIT rows and entries as well as distinct ones
    for (int i = 0; i < PcPool; i++) pool[i] = 64'h8000_0000 + 64'(4 * $urandom_range(4095));
    pool[1] = pool[0] + 64'h2;
    pool[2] = pool[0] ^ (64'h5 << 1) ^ (64'h5 << 11);
    pool[3] = pool[0] + 64'h10;

    random_mode = 0;
    disable_bit = 0;
    do_reset();
    test_directed();

    // Random traffic with training, kills, disable periods and two clears
    do_reset();
    e0 = model.errors;
    c0 = model.checks;
    random_mode = 1;
    for (int i = 0; i < RandomCycles; i++) begin
      if ($urandom_range(9999) == 0) disable_bit = ~disable_bit;
      step();
    end
    random_mode = 0;
    $display("[%0d] random run: %0d deps (%0d from the same group), %0d trainings, %0d second writes, %0d steals, %0d lookups of a row being written, %0d clears",
             cycle, model.stat_deps, model.stat_group_deps, model.stat_trainings,
             model.stat_two_writes, model.stat_steals, model.stat_lookup_during_write,
             model.stat_clears);
    if (model.stat_steals == 0 || model.stat_lookup_during_write == 0 || model.stat_group_deps == 0 ||
        model.stat_clears == 0)
      model.error("random coverage", "steals, lookups during writes, group deps and clears", "a count of zero");
    model.report("random run", e0, c0);

    model.summary();
    $finish;
  end

endmodule
