// Load queue unit testbench
module tb_lq
  import sfl_pkg::*;
  import tb_lq_pkg::*;
  import tb_unit_pkg::*;
#(
  parameter int unsigned LQ_DEPTH = 64
);

  localparam int unsigned SQ_DEPTH = 48;
  localparam longint WatchdogCycles = 300000;
  localparam int unsigned RandomRuns = 4;
  localparam int unsigned RandomCycles = 12000;
  localparam int unsigned DrainLimit = 8000;
  localparam vaddr_t Base = 64'h0000_0000_8000_0000;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  `include "sfl_unit_clock.svh"

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  lsu_cfg_t                                active_cfg;
  logic          [DISPATCH_W-1:0]          disp_valid;
  dispatch_uop_t [DISPATCH_W-1:0]          disp_uop;
  mdp_dep_t      [DISPATCH_W-1:0]          mdp_dep;
  logic          [LQ_LIMIT_W-1:0]          lq_count;
  lq_idx_t       [LOAD_PIPES-1:0]          info_idx;
  queue_info_t   [LOAD_PIPES-1:0]          info;
  logic          [LOAD_PIPES-1:0]          replay_valid;
  pipe_replay_t  [LOAD_PIPES-1:0]          replay;
  pipe_e2_t      [LOAD_PIPES:0]            e2;
  pipe_e3_t      [LOAD_PIPES:0]            e3;
  ld_result_t    [LOAD_PIPES-1:0]          ld_result;
  xdata_t        [LOAD_PIPES-1:0]          split_data;
  line_event_t   [LOAD_PIPES-1:0]          line_lost;
  mshr_event_t                             fill_done;
  logic                                    fill_error;
  logic                                    mshr_free;
  sq_event_t                               sq_data_evt;
  sq_event_t                               sq_addr_evt;
  sq_event_t                               sq_drain_evt;
  sq_event_t                               amo_free;
  sq_event_t                               sq_order_block;
  sb_event_t                               sb_release_evt;
  walk_event_t                             walk_done;
  lq_ptr_t                                 retire_ptr;
  logic                                    kill_valid;
  kill_t                                   kill;
  logic                                    violation_valid;
  rob_idx_t                                violation_rob;
  logic                                    mdp_train_valid;
  vaddr_t                                  mdp_train_pc;
  sq_idx_t                                 mdp_train_sq_idx;

  // Tie off the atomics unit, because no case here performs an atomic
  assign amo_free = '0;

  sfl_lq #(
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH)
  ) u_lq (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .active_cfg_i      (active_cfg),
    .disp_valid_i      (disp_valid),
    .disp_uop_i        (disp_uop),
    .mdp_dep_i         (mdp_dep),
    .lq_count_o        (lq_count),
    .info_idx_i        (info_idx),
    .info_o            (info),
    .replay_valid_o    (replay_valid),
    .replay_o          (replay),
    .e2_i              (e2),
    .e3_i              (e3),
    .ld_result_i       (ld_result),
    .split_data_o      (split_data),
    .line_lost_i       (line_lost),
    .fill_done_i       (fill_done),
    .fill_error_i      (fill_error),
    .mshr_free_i       (mshr_free),
    .sq_data_evt_i     (sq_data_evt),
    .sq_addr_evt_i     (sq_addr_evt),
    .sq_drain_evt_i    (sq_drain_evt),
    .amo_free_i        (amo_free),
    .sq_order_block_i  (sq_order_block),
    .sb_release_evt_i  (sb_release_evt),
    .walk_done_i       (walk_done),
    .retire_ptr_i      (retire_ptr),
    .kill_valid_i      (kill_valid),
    .kill_i            (kill),
    .violation_valid_o (violation_valid),
    .violation_rob_o   (violation_rob),
    .mdp_train_valid_o (mdp_train_valid),
    .mdp_train_pc_o    (mdp_train_pc),
    .mdp_train_sq_idx_o(mdp_train_sq_idx)
  );

  // ---------------------------------------------------------------------------
  // Core model state
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned   id;
    bit            is_load;
    dispatch_uop_t uop;
    vaddr_t        va;
    bit            issued;
    bit            store_done;
    longint        store_e3_cycle;
    longint        dispatch_cycle;
    longint        hold_until;
    longint        fence_release;
    bit            dep_valid;
    sq_ptr_t       dep_store;
  } core_op_t;

  typedef struct {
    bit          valid;
    int unsigned id;
    rob_idx_t    rob;
    lq_ptr_t     lq_ptr;
    sq_ptr_t     sq_ptr;
    vaddr_t      va;
    byte_mask_t  mask;
    mem_size_e   size;
  } store_stage_t;

  typedef struct {
    int unsigned id;
    bit          half;
    ld_outcome_e outcome;
    int unsigned tag;
    bit          forwarded;
    sq_ptr_t     fwd_sq_ptr;
  } plan_t;

  typedef enum int {
    EV_FILL,
    EV_FILL_ERROR,
    EV_MSHR_FREE,
    EV_SQ_DATA,
    EV_SQ_DRAIN,
    EV_SB_RELEASE,
    EV_WALK,
    EV_LOST0,
    EV_LOST1,
    EV_SQ_ADDR
  } event_kind_e;

  typedef struct {
    longint          at;
    event_kind_e     kind;
    longint unsigned tag;
  } scheduled_t;

  typedef struct {
    longint      at;
    int unsigned pipe;
    int unsigned lq_idx;
    bit          half;
    bit          bus_error;
  } replay_seen_t;

  LoadQueueModel model;

  core_op_t      rob_list[$];
  core_op_t      disp_list[$];
  int unsigned   issue_queue[LOAD_PIPES][$];
  int unsigned   store_queue[$];
  plan_t         plans[$];
  scheduled_t    schedule[$];
  replay_seen_t  replay_log[$];

  stage_op_t     pipe_e1[LOAD_PIPES];
  stage_op_t     pipe_e2[LOAD_PIPES];
  stage_op_t     pipe_e3[LOAD_PIPES];
  stage_op_t     pipe_e4[LOAD_PIPES];
  store_stage_t  st_e1;
  store_stage_t  st_e2;
  store_stage_t  st_e3;
  store_stage_t  st_e4;

  int unsigned   next_id = 1;
  int unsigned   next_pass = 1;
  rob_idx_t      next_rob;
  lq_ptr_t       lq_tail;
  sq_ptr_t       sq_tail;
  lq_ptr_t       retire_ptr_q;
  longint        last_kill_cycle = -10;
  longint        no_dispatch_until = 0;

  // Stimulus controls
  bit            random_mode;
  bit            draining;
  bit            auto_retire;
  int unsigned   retire_target_id;
  bit            kill_req;
  kill_t         kill_req_value;
  sq_event_t     order_block_level;
  mem_model_e    mode;
  bit            fwd_disable_cfg;
  longint        violation_kill_at = -1;

  bit            dep_next_dispatch;
  sq_ptr_t       dep_store_ptr;
  mdp_dep_t      dep_pending[DISPATCH_W];
  sq_ptr_t       drain_queue[$];

  // Observations of the current cycle for directed checks
  bit            seen_violation_valid;
  rob_idx_t      seen_violation_rob;
  bit            seen_train_valid;
  vaddr_t        seen_train_pc;
  sq_idx_t       seen_train_sq_idx;

  vaddr_t        train_pcs[$];
  sq_idx_t       train_sq_idxs[$];

  longint        trace_from = -1;
  longint        trace_to = -1;

  // ---------------------------------------------------------------------------
  // Small helpers
  // ---------------------------------------------------------------------------
  function automatic lq_ptr_t lq_next(lq_ptr_t p);
    lq_ptr_t n = p;
    if (p.idx == lq_idx_t'(LQ_DEPTH - 1)) begin
      n.idx = '0;
      n.wrap = ~p.wrap;
    end else n.idx = p.idx + 1'b1;
    return n;
  endfunction

  function automatic sq_ptr_t sq_next(sq_ptr_t p);
    sq_ptr_t n = p;
    if (p.idx == sq_idx_t'(SQ_DEPTH - 1)) begin
      n.idx = '0;
      n.wrap = ~p.wrap;
    end else n.idx = p.idx + 1'b1;
    return n;
  endfunction

  function automatic store_stage_t no_store();
    store_stage_t st;
    st.valid = 0;
    st.id = 0;
    st.rob = '0;
    st.lq_ptr = '0;
    st.sq_ptr = '0;
    st.va = '0;
    st.mask = '0;
    st.size = SIZE_B;
    return st;
  endfunction

  function automatic int unsigned size_of(mem_size_e size);
    return 1 << size;
  endfunction

  function automatic bit is_split(vaddr_t va, mem_size_e size);
    return int'(va[2:0]) + size_of(size) > WORD_BYTES;
  endfunction

  function automatic byte_mask_t part_mask(vaddr_t va, mem_size_e size, bit half);
    logic [15:0] full = ((16'(1) << size_of(size)) - 16'(1)) << va[2:0];
    return half ? full[15:8] : full[7:0];
  endfunction

  function automatic vaddr_t part_va(vaddr_t va, bit half);
    return half ? {va[VA_W-1:3] + 1'b1, 3'b000} : va;
  endfunction

  function automatic int rob_pos(int unsigned id);
    foreach (rob_list[i]) if (rob_list[i].id == id) return i;
    return -1;
  endfunction

  function automatic int op_lq_idx(int unsigned id);
    int i = rob_pos(id);
    if (i < 0) return -1;
    return rob_list[i].uop.lq_ptr.idx;
  endfunction

  function automatic rob_idx_t op_rob(int unsigned id);
    int i = rob_pos(id);
    if (i < 0) return '0;
    return rob_list[i].uop.rob;
  endfunction

  function automatic int core_id_of_entry(int unsigned e);
    foreach (rob_list[i])
      if (rob_list[i].is_load && rob_list[i].uop.lq_ptr.idx == e) return rob_list[i].id;
    return 0;
  endfunction

  function automatic xdata_t data_of(vaddr_t va, int unsigned salt);
    return {va[31:0] ^ 32'h5a5a_0000 ^ salt, ~va[31:0] + salt};
  endfunction

  function automatic bit covered(kill_t k, rob_idx_t rob);
    return rob_older(k.rob, rob) || (rob == k.rob && k.inclusive);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus helpers for directed cases
  // ---------------------------------------------------------------------------
  function automatic int unsigned new_op(mop_type_e mtype, vaddr_t va, mem_size_e size,
                                         bit is_unsigned = 0);
    core_op_t op;
    op = '{default: 0};
    op.id = next_id++;
    op.is_load = mop_uses_lq(mtype);
    op.uop = '0;
    op.uop.mtype = mtype;
    op.uop.size = size;
    op.uop.is_unsigned = is_unsigned;
    op.uop.pc = 64'h1000 + 4 * op.id;
    op.va = va;
    op.fence_release = -1;
    disp_list.push_back(op);
    return op.id;
  endfunction

  function automatic void plan(int unsigned id, bit half, ld_outcome_e outcome, int unsigned tag = 0,
                               bit forwarded = 0, sq_ptr_t fwd_sq_ptr = '0);
    plan_t p;
    p.id = id;
    p.half = half;
    p.outcome = outcome;
    p.tag = tag;
    p.forwarded = forwarded;
    p.fwd_sq_ptr = fwd_sq_ptr;
    plans.push_back(p);
  endfunction

  function automatic void sched(longint at, event_kind_e kind, longint unsigned tag = 0);
    scheduled_t s;
    s.at = at;
    s.kind = kind;
    s.tag = tag;
    schedule.push_back(s);
  endfunction

  task automatic dispatch_all();
    int unsigned guard = 0;
    while (disp_list.size() != 0 && guard++ < 50) step();
    if (disp_list.size() != 0) model.error("dispatch", "all queued ops dispatched", "dispatch stuck");
  endtask

  task automatic issue_load(int unsigned id, int unsigned pipe, output longint e1_cycle);
    int unsigned guard = 0;
    e1_cycle = -1;
    issue_queue[pipe].push_back(id);
    while (guard++ < 40) begin
      int i;
      step();
      i = rob_pos(id);
      if (i >= 0 && rob_list[i].issued) begin
        e1_cycle = cycle;
        return;
      end
    end
    model.error($sformatf("issue load %0d", id), "issued", "never entered E1");
  endtask

  task automatic issue_store(int unsigned id, output longint e1_cycle);
    int unsigned guard = 0;
    e1_cycle = -1;
    store_queue.push_back(id);
    while (guard++ < 40) begin
      int i;
      step();
      i = rob_pos(id);
      if (i >= 0 && rob_list[i].issued) begin
        e1_cycle = cycle;
        return;
      end
    end
    model.error($sformatf("issue store %0d", id), "issued", "never entered the store pipe");
  endtask

  // Issue a load, let every part finish with LD_DONE and wait until the LQ has it performed
  task automatic run_to_done(int unsigned id, int unsigned pipe);
    longint t;
    int unsigned guard = 0;
    issue_load(id, pipe, t);
    while (guard++ < 60) begin
      int e = op_lq_idx(id);
      if (e < 0 || model.done(e)) return;
      step();
    end
    model.error($sformatf("load %0d", id), "performed within 60 cycles", "still pending");
  endtask

  task automatic retire_all();
    int unsigned guard = 0;
    auto_retire = 1;
    foreach (rob_list[i])
      if (!rob_list[i].issued) begin
        if (rob_list[i].is_load) issue_queue[i % 2].push_back(rob_list[i].id);
        else if (rob_list[i].uop.mtype == MOP_STORE) store_queue.push_back(rob_list[i].id);
      end
    while ((rob_list.size() != 0 || disp_list.size() != 0) && guard++ < 200) begin
      // Act as the core on a violation left from the case, so the next case starts clean
      if (seen_violation_valid) begin
        kill_req = 1;
        kill_req_value.rob = seen_violation_rob;
        kill_req_value.inclusive = 1;
      end
      step();
    end
    auto_retire = 0;
    if (rob_list.size() != 0)
      model.error("retire", "every op retired", $sformatf("%0d ops left", rob_list.size()));
    steps(2);
  endtask

  task automatic kill_now(rob_idx_t rob, bit inclusive);
    kill_req = 1;
    kill_req_value.rob = rob;
    kill_req_value.inclusive = inclusive;
    step();
  endtask

  // Step until a replay of the entry appears; returns its cycle or -1
  task automatic wait_replay(int unsigned id, int unsigned limit, output longint at, output bit half,
                             output bit bus_error);
    int e = op_lq_idx(id);
    at = -1;
    half = 0;
    bus_error = 0;
    repeat (limit) begin
      step();
      foreach (replay_log[i])
        if (replay_log[i].at == cycle && replay_log[i].lq_idx == e) begin
          at = cycle;
          half = replay_log[i].half;
          bus_error = replay_log[i].bus_error;
          return;
        end
    end
  endtask

  task automatic expect_replay(int unsigned id, int unsigned limit, string what,
                               bit want_half = 0, bit want_bus_error = 0);
    longint at;
    bit half, bus_error;
    wait_replay(id, limit, at, half, bus_error);
    model.expect_true(at >= 0, what, $sformatf("replay of load %0d within %0d cycles", id, limit),
                      "none");
    if (at >= 0) begin
      model.expect_true(half == want_half, what, $sformatf("half %0d", want_half),
                        $sformatf("half %0d", half));
      model.expect_true(bus_error == want_bus_error, what, $sformatf("bus_error %0d", want_bus_error),
                        $sformatf("bus_error %0d", bus_error));
    end
  endtask

  task automatic expect_no_replay(int unsigned id, int unsigned cycles_to_watch, string what);
    longint at;
    bit half, bus_error;
    wait_replay(id, cycles_to_watch, at, half, bus_error);
    model.expect_true(at < 0, what, $sformatf("no replay of load %0d", id),
                      $sformatf("replay in cycle %0d", at));
  endtask

  task automatic expect_violation(int unsigned id, int unsigned limit, string what);
    rob_idx_t rob = op_rob(id);
    repeat (limit) begin
      step();
      if (seen_violation_valid && seen_violation_rob == rob) begin
        model.checks++;
        return;
      end
    end
    model.error(what, $sformatf("violation naming rob %0d within %0d cycles", rob, limit),
                seen_violation_valid ? $sformatf("rob %0d", seen_violation_rob) : "no violation");
  endtask

  task automatic expect_no_violation(int unsigned cycles_to_watch, string what);
    repeat (cycles_to_watch) begin
      step();
      model.expect_true(!seen_violation_valid, what, "no violation",
                        $sformatf("rob %0d", seen_violation_rob));
    end
  endtask

  task automatic report(string name, int unsigned errors_before, int unsigned checks_before);
    model.report(name, errors_before, checks_before);
  endtask

  // ---------------------------------------------------------------------------
  // Outcome of a pass, fixed when it enters E3
  // ---------------------------------------------------------------------------
  function automatic ld_result_t decide(stage_op_t op);
    ld_result_t r = '0;
    int found = -1;
    int unsigned roll;
    r.valid = 1'b1;
    r.lq_idx = lq_idx_t'(op.lq_idx);
    r.half = op.half;
    r.pa = paddr_t'(op.va);
    r.mask = op.mask;
    r.data = data_of(op.va, op.pass);
    r.outcome = LD_DONE;
    if (op.bus_error) begin
      r.outcome = LD_FAULT;
      return r;
    end
    foreach (plans[i])
      if (plans[i].id == op.core_id && plans[i].half == op.half) begin
        found = i;
        break;
      end
    if (found >= 0) begin
      plan_t p = plans[found];
      plans.delete(found);
      r.outcome = p.outcome;
      r.forwarded = p.forwarded;
      r.fwd_sq_ptr = p.fwd_sq_ptr;
      case (p.outcome)
        LD_WAIT_FILL: r.mshr_id = mshr_id_t'(p.tag);
        LD_WAIT_SQ_DATA, LD_WAIT_SQ_DRAIN: r.sq_ptr = sq_ptr_t'(p.tag);
        LD_WAIT_SB_DRAIN: r.sb_idx = sb_idx_t'(p.tag);
        LD_WAIT_WALK: r.walk_id = walk_id_t'(p.tag);
        default: ;
      endcase
      return r;
    end
    if (op.pay.order_wait) begin
      r.outcome = LD_WAIT_ORDER;
      return r;
    end
    if (!random_mode) return r;

    roll = $urandom_range(99);
    if (draining) roll = (roll < 85) ? 0 : roll;
    if (roll < 45) begin
      r.outcome = LD_DONE;
      if ($urandom_range(4) == 0) begin
        int pos = rob_pos(op.core_id);
        int choices[$];
        for (int i = 0; i < pos; i++)
          if (rob_list[i].uop.mtype == MOP_STORE && rob_list[i].store_done) choices.push_back(i);
        if (choices.size() != 0) begin
          r.forwarded = 1'b1;
          r.fwd_sq_ptr = rob_list[choices[$urandom_range(choices.size() - 1)]].uop.sq_ptr;
        end
      end
    end else if (roll < 53) r.outcome = LD_REPLAY;
    else if (roll < 65) begin
      r.outcome = LD_WAIT_FILL;
      r.mshr_id = mshr_id_t'($urandom_range(MSHR_COUNT_MAX - 1));
    end else if (roll < 70) r.outcome = LD_WAIT_MSHR_FREE;
    else if (roll < 83) begin
      sq_ptr_t ptr;
      if (random_older_sq(op.core_id, ptr)) begin
        r.outcome = (roll < 77) ? LD_WAIT_SQ_DATA : LD_WAIT_SQ_DRAIN;
        r.sq_ptr = ptr;
      end else r.outcome = LD_REPLAY;
    end else if (roll < 89) begin
      r.outcome = LD_WAIT_SB_DRAIN;
      r.sb_idx = sb_idx_t'($urandom_range(SB_DEPTH - 1));
    end else if (roll < 94) begin
      r.outcome = LD_WAIT_WALK;
      r.walk_id = walk_id_t'($urandom_range(WALK_SLOTS - 1));
    end else if (roll < 96) r.outcome = LD_FAULT;
    else r.outcome = LD_DONE;
    return r;
  endfunction

  // A load waits only on a store that is older than it and still in flight
  function automatic bit random_older_sq(int unsigned id, output sq_ptr_t ptr);
    int pos = rob_pos(id);
    int choices[$];
    ptr = '0;
    for (int i = 0; i < pos; i++) if (rob_list[i].uop.mtype == MOP_STORE) choices.push_back(i);
    if (choices.size() == 0) return 0;
    ptr = rob_list[choices[$urandom_range(choices.size() - 1)]].uop.sq_ptr;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Random stimulus
  // ---------------------------------------------------------------------------
  function automatic vaddr_t random_address(mem_size_e size, bit allow_split);
    int unsigned line = $urandom_range(4);
    int unsigned offset;
    if (allow_split) offset = $urandom_range(LINE_BYTES - 1);
    else offset = ($urandom_range(LINE_BYTES - 1) >> size) << size;
    return Base + 64'(line * LINE_BYTES + offset);
  endfunction

  function automatic int unsigned stores_in_flight();
    int unsigned n = 0;
    foreach (rob_list[i]) if (!rob_list[i].is_load) n++;
    foreach (disp_list[i]) if (!disp_list[i].is_load) n++;
    return n;
  endfunction

  function automatic void random_dispatch_ops();
    int unsigned n = $urandom_range(3);
    if (draining || disp_list.size() > 6) return;
    for (int i = 0; i < n; i++) begin
      int unsigned roll = $urandom_range(99);
      mem_size_e size = mem_size_e'($urandom_range(3));
      if (roll < 62) void'(new_op(MOP_LOAD, random_address(size, 1), size, $urandom_range(1)));
      else if (roll < 96) void'(new_op(MOP_STORE, random_address(size, 0), size));
      else void'(new_op(MOP_FENCE, '0, SIZE_D));
    end
  endfunction

  function automatic void random_issue(bit replay_busy[LOAD_PIPES]);
    int loads[$];
    int stores[$];
    foreach (rob_list[i]) begin
      if (rob_list[i].issued || rob_list[i].dispatch_cycle >= cycle) continue;
      if (rob_list[i].is_load) begin
        bit queued = 0;
        for (int p = 0; p < LOAD_PIPES; p++)
          foreach (issue_queue[p][j]) if (issue_queue[p][j] == rob_list[i].id) queued = 1;
        if (!queued) loads.push_back(i);
      end else if (rob_list[i].uop.mtype == MOP_STORE && rob_list[i].hold_until <= cycle) begin
        bit queued = 0;
        foreach (store_queue[j]) if (store_queue[j] == rob_list[i].id) queued = 1;
        if (!queued) stores.push_back(i);
      end
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      int pick;
      if (replay_busy[p] || issue_queue[p].size() != 0 || loads.size() == 0) continue;
      if ($urandom_range(99) >= 60) continue;
      pick = $urandom_range(loads.size() - 1);
      issue_queue[p].push_back(rob_list[loads[pick]].id);
      loads.delete(pick);
    end
    if (stores.size() != 0 && store_queue.size() == 0 && $urandom_range(99) < 45)
      store_queue.push_back(rob_list[stores[$urandom_range(stores.size() - 1)]].id);
  endfunction

  function automatic void random_events();
    int unsigned tags[$];
    if ($urandom_range(99) < 25) begin
      model.waited_tags(LD_WAIT_FILL, tags);
      sched(cycle, ($urandom_range(9) == 0) ? EV_FILL_ERROR : EV_FILL,
            (tags.size() != 0 && $urandom_range(9) < 7) ? tags[$urandom_range(tags.size() - 1)]
                                                        : $urandom_range(MSHR_COUNT_MAX - 1));
    end
    if ($urandom_range(99) < 15) sched(cycle, EV_MSHR_FREE);
    if ($urandom_range(99) < 20) begin
      model.waited_tags(LD_WAIT_SQ_DATA, tags);
      if (tags.size() != 0) sched(cycle, EV_SQ_DATA, tags[$urandom_range(tags.size() - 1)]);
    end
    // Committed SQ entries leave one a cycle in program order, as the SQ presents them
    if (drain_queue.size() != 0 && $urandom_range(99) < 40)
      sched(cycle, EV_SQ_DRAIN, drain_queue.pop_front());
    if ($urandom_range(99) < 20) begin
      model.waited_tags(LD_WAIT_SB_DRAIN, tags);
      sched(cycle, EV_SB_RELEASE, (tags.size() != 0) ? tags[$urandom_range(tags.size() - 1)]
                                                     : $urandom_range(SB_DEPTH - 1));
    end
    if ($urandom_range(99) < 20) begin
      model.waited_tags(LD_WAIT_WALK, tags);
      sched(cycle, EV_WALK, (tags.size() != 0) ? tags[$urandom_range(tags.size() - 1)]
                                               : $urandom_range(WALK_SLOTS - 1));
    end
    if (!draining) begin
      if ($urandom_range(99) < 4) sched(cycle, EV_LOST0, (Base >> LINE_OFF_W) + $urandom_range(5));
      if ($urandom_range(99) < 2) sched(cycle, EV_LOST1, (Base >> LINE_OFF_W) + $urandom_range(5));
    end
  endfunction

  // A load may retire once performed, when no violation could still name it
  function automatic bit retirable(int i);
    int e;
    if (!rob_list[i].is_load) begin
      if (rob_list[i].uop.mtype == MOP_FENCE)
        return rob_list[i].fence_release >= 0 && rob_list[i].fence_release <= cycle;
      return rob_list[i].store_done && rob_list[i].store_e3_cycle <= cycle - 2;
    end
    e = rob_list[i].uop.lq_ptr.idx;
    if (!rob_list[i].issued || !model.entry[e].alloc || !model.done(e) || model.faulted(e)) return 0;
    if (seen_violation_valid && seen_violation_rob == rob_list[i].uop.rob) return 0;
    foreach (model.candidates[j])
      if (model.candidates[j].lq_idx == e &&
          (model.candidates[j].must || model.candidates[j].deadline > cycle - 3))
        return 0;
    foreach (model.watches[j]) if (model.watches[j].lq_idx == e) return 0;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------
  // One clock cycle: drive, sample, check, update
  // ---------------------------------------------------------------------------
  `include "sfl_unit_engine.svh"

  task automatic engine_cycle();
    cycle_in_t    in;
    cycle_out_t   out;
    bit           replay_busy[LOAD_PIPES];
    pipe_replay_t replay_sample[LOAD_PIPES];
    bit           replay_valid_sample[LOAD_PIPES];
    int           retired_n;
    mdp_dep_t     next_dep[DISPATCH_W];
    kill_t        kill_value;
    bit           kill_this;

    @(posedge clk);
    cycle++;
    model.cycle = cycle;
    #1;

    // Registered outputs decide E1
    for (int p = 0; p < LOAD_PIPES; p++) begin
      replay_valid_sample[p] = replay_valid[p];
      replay_sample[p] = replay[p];
      replay_busy[p] = replay_valid[p];
    end
    seen_violation_valid = violation_valid;
    seen_violation_rob = violation_rob;

    in = empty_cycle_in();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      stage_op_t op;
      op = empty_stage();
      if (replay_valid_sample[p]) begin
        int unsigned e = replay_sample[p].lq_idx;
        replay_seen_t rs;
        rs.at = cycle;
        rs.pipe = p;
        rs.lq_idx = e;
        rs.half = replay_sample[p].half;
        rs.bus_error = replay_sample[p].bus_error;
        replay_log.push_back(rs);
        if (e < LQ_DEPTH && model.entry[e].alloc && !(p == 1 && replay_valid_sample[0] &&
                                                      replay_sample[0].lq_idx == e)) begin
          op.valid = 1;
          op.pass = next_pass++;
          op.lq_idx = e;
          op.core_id = core_id_of_entry(e);
          op.half = replay_sample[p].half;
          op.split = model.entry[e].split;
          op.replay = 1;
          op.bus_error = replay_sample[p].bus_error;
          op.rob = model.entry[e].uop.rob;
          op.orig_va = replay_sample[p].va;
          op.va = part_va(replay_sample[p].va, op.half);
          op.mask = op.split ? part_mask(replay_sample[p].va, model.entry[e].uop.size, op.half)
                             : part_mask(replay_sample[p].va, model.entry[e].uop.size, 0);
        end
      end else begin
        while (issue_queue[p].size() != 0 &&
               (rob_pos(issue_queue[p][0]) < 0 || rob_list[rob_pos(issue_queue[p][0])].issued))
          void'(issue_queue[p].pop_front());
        if (issue_queue[p].size() != 0) begin
          int i = rob_pos(issue_queue[p][0]);
          if (!rob_list[i].issued && rob_list[i].dispatch_cycle < cycle &&
              !(p == 1 && pipe_e1[0].valid && pipe_e1[0].core_id == rob_list[i].id)) begin
            void'(issue_queue[p].pop_front());
            rob_list[i].issued = 1;
            op.valid = 1;
            op.pass = next_pass++;
            op.lq_idx = rob_list[i].uop.lq_ptr.idx;
            op.core_id = rob_list[i].id;
            op.half = 0;
            op.split = is_split(rob_list[i].va, rob_list[i].uop.size);
            op.replay = 0;
            op.rob = rob_list[i].uop.rob;
            op.orig_va = rob_list[i].va;
            op.va = rob_list[i].va;
            op.mask = part_mask(rob_list[i].va, rob_list[i].uop.size, 0);
          end
        end
      end
      pipe_e1[p] = op;
      in.e1[p] = op;
    end

    // Random traffic of this cycle
    if (random_mode) begin
      random_dispatch_ops();
      random_issue(replay_busy);
      random_events();
    end

    // Store pipe E1
    st_e1 = no_store();
    while (store_queue.size() != 0 &&
           (rob_pos(store_queue[0]) < 0 || rob_list[rob_pos(store_queue[0])].issued))
      void'(store_queue.pop_front());
    if (store_queue.size() != 0) begin
      int i = rob_pos(store_queue.pop_front());
      rob_list[i].issued = 1;
      st_e1.valid = 1;
      st_e1.id = rob_list[i].id;
      st_e1.rob = rob_list[i].uop.rob;
      st_e1.lq_ptr = rob_list[i].uop.lq_ptr;
      st_e1.sq_ptr = rob_list[i].uop.sq_ptr;
      st_e1.va = rob_list[i].va;
      st_e1.size = rob_list[i].uop.size;
      st_e1.mask = part_mask(rob_list[i].va, rob_list[i].uop.size, 0);
    end

    // Retire in order
    retired_n = 0;
    while (rob_list.size() != 0 && retired_n < 3) begin
      bit go = auto_retire || (random_mode && $urandom_range(99) < 70);
      if (retire_target_id != 0 && rob_list[0].id <= retire_target_id) go = 1;
      if (!go || !retirable(0)) break;
      if (random_mode && mop_uses_sq(rob_list[0].uop.mtype)) drain_queue.push_back(rob_list[0].uop.sq_ptr);
      void'(rob_list.pop_front());
      retired_n++;
    end
    if (retire_target_id != 0 && (rob_list.size() == 0 || rob_list[0].id > retire_target_id))
      retire_target_id = 0;
    retire_ptr_q = lq_tail;
    foreach (rob_list[i])
      if (rob_list[i].is_load) begin
        retire_ptr_q = rob_list[i].uop.lq_ptr;
        break;
      end

    // Fences release the order block some time after they reach the head
    if (rob_list.size() != 0 && rob_list[0].uop.mtype == MOP_FENCE && rob_list[0].fence_release < 0)
      rob_list[0].fence_release = cycle + $urandom_range(2, 12);
    if (random_mode) begin
      order_block_level = '0;
      foreach (rob_list[i])
        if (rob_list[i].uop.mtype == MOP_FENCE) begin
          order_block_level.valid = 1;
          order_block_level.sq_ptr = rob_list[i].uop.sq_ptr;
          break;
        end
    end

    // Kill: requested, after a violation, after a fault at the head, or random
    kill_this = 0;
    kill_value = '0;
    if (kill_req) begin
      kill_this = 1;
      kill_value = kill_req_value;
      kill_req = 0;
    end else if (random_mode) begin
      if (seen_violation_valid && violation_kill_at < 0) violation_kill_at = cycle + $urandom_range(5);
      if (violation_kill_at >= 0 && cycle >= violation_kill_at) begin
        violation_kill_at = -1;
        if (seen_violation_valid) begin
          kill_this = 1;
          kill_value.rob = seen_violation_rob;
          kill_value.inclusive = 1;
        end
      end else if (rob_list.size() != 0 && rob_list[0].is_load &&
                   model.entry[rob_list[0].uop.lq_ptr.idx].alloc &&
                   model.faulted(rob_list[0].uop.lq_ptr.idx)) begin
        kill_this = 1;
        kill_value.rob = rob_list[0].uop.rob;
        kill_value.inclusive = 1;
      end else if (!draining && rob_list.size() != 0 && $urandom_range(999) < 6) begin
        kill_this = 1;
        kill_value.rob = rob_list[$urandom_range(rob_list.size() - 1)].uop.rob;
        kill_value.inclusive = $urandom_range(1);
      end
    end

    // Predictions of the previous cycle's dispatch arrive now, as the predictor gives them
    for (int k = 0; k < DISPATCH_W; k++) begin
      in.mdp_dep[k] = dep_pending[k];
      next_dep[k] = '0;
    end

    // Dispatch up to three ops when both queues have room
    if (!kill_this && cycle > last_kill_cycle + 1 && cycle >= no_dispatch_until) begin
      int unsigned lq_free = LQ_DEPTH - model.count();
      int unsigned sq_free = SQ_DEPTH - (stores_in_flight() - disp_list_stores());
      int slot = 0;
      while (slot < DISPATCH_W && disp_list.size() != 0) begin
        core_op_t op = disp_list[0];
        bit uses_lq = mop_uses_lq(op.uop.mtype);
        bit uses_sq = mop_uses_sq(op.uop.mtype);
        if ((uses_lq && lq_free == 0) || (uses_sq && sq_free == 0)) break;
        void'(disp_list.pop_front());
        op.uop.rob = next_rob;
        op.uop.lq_ptr = lq_tail;
        op.uop.sq_ptr = sq_tail;
        op.dispatch_cycle = cycle;
        next_rob = rob_idx_t'(next_rob + 1'b1);
        if (uses_lq) begin
          lq_tail = lq_next(lq_tail);
          lq_free--;
        end
        if (uses_sq) begin
          sq_tail = sq_next(sq_tail);
          sq_free--;
        end
        in.disp_valid[slot] = 1;
        in.disp_uop[slot] = op.uop;
        if (dep_next_dispatch && uses_lq) begin
          next_dep[slot].valid = 1;
          next_dep[slot].lq_idx = op.uop.lq_ptr.idx;
          next_dep[slot].store = dep_store_ptr;
          dep_next_dispatch = 0;
        end
        if (random_mode && uses_lq && $urandom_range(99) < 5) begin
          // Predicted dependence on an older store whose address is not issued yet
          for (int i = rob_list.size() - 1; i >= 0; i--)
            if (rob_list[i].uop.mtype == MOP_STORE && !rob_list[i].issued) begin
              bit queued = 0;
              foreach (store_queue[j]) if (store_queue[j] == rob_list[i].id) queued = 1;
              if (queued) break;
              next_dep[slot].valid = 1;
              next_dep[slot].lq_idx = op.uop.lq_ptr.idx;
              next_dep[slot].store = rob_list[i].uop.sq_ptr;
              rob_list[i].hold_until = cycle + 3;
              break;
            end
        end
        rob_list.push_back(op);
        slot++;
      end
    end

    // Events of this cycle
    for (int i = schedule.size() - 1; i >= 0; i--) begin
      if (schedule[i].at != cycle) begin
        if (schedule[i].at < cycle) schedule.delete(i);
        continue;
      end
      case (schedule[i].kind)
        EV_FILL, EV_FILL_ERROR: begin
          in.fill_done.valid = 1;
          in.fill_done.mshr_id = mshr_id_t'(schedule[i].tag);
          in.fill_error = schedule[i].kind == EV_FILL_ERROR;
        end
        EV_MSHR_FREE: in.mshr_free = 1;
        EV_SQ_DATA: begin
          in.sq_data.valid = 1;
          in.sq_data.sq_ptr = sq_ptr_t'(schedule[i].tag);
        end
        EV_SQ_DRAIN: begin
          in.sq_drain.valid = 1;
          in.sq_drain.sq_ptr = sq_ptr_t'(schedule[i].tag);
        end
        EV_SB_RELEASE: begin
          in.sb_release.valid = 1;
          in.sb_release.sb_idx = sb_idx_t'(schedule[i].tag);
        end
        EV_WALK: begin
          in.walk_done.valid = 1;
          in.walk_done.walk_id = walk_id_t'(schedule[i].tag);
        end
        EV_LOST0: begin
          in.line_lost[0].valid = 1;
          in.line_lost[0].line = line_addr_t'(schedule[i].tag);
        end
        EV_LOST1: begin
          in.line_lost[1].valid = 1;
          in.line_lost[1].line = line_addr_t'(schedule[i].tag);
        end
        EV_SQ_ADDR: begin
          in.sq_addr.valid = 1;
          in.sq_addr.sq_ptr = sq_ptr_t'(schedule[i].tag);
        end
        default: ;
      endcase
      schedule.delete(i);
    end
    if (st_e4.valid) begin
      in.sq_addr.valid = 1;
      in.sq_addr.sq_ptr = st_e4.sq_ptr;
    end

    // Remaining cycle inputs
    for (int p = 0; p < LOAD_PIPES; p++) begin
      in.e2[p] = pipe_e2[p];
      in.e3[p] = pipe_e3[p];
      in.e4[p] = pipe_e4[p];
    end
    in.store_valid = st_e3.valid;
    in.store_lq_ptr = st_e3.lq_ptr;
    in.store_sq_ptr = st_e3.sq_ptr;
    in.store_pa = paddr_t'(st_e3.va);
    in.store_mask = st_e3.mask;
    in.order_block = order_block_level;
    in.retire_ptr = retire_ptr_q;
    in.kill_valid = kill_this;
    in.kill = kill_value;
    in.fwd_disable = fwd_disable_cfg;
    in.model = mode;

    // Drive the ports
    active_cfg = '0;
    active_cfg.model = mode;
    active_cfg.fwd_disable = fwd_disable_cfg;
    active_cfg.lq_limit = LQ_LIMIT_W'(LQ_DEPTH);
    active_cfg.sq_limit = SQ_LIMIT_W'(SQ_DEPTH);
    active_cfg.mshr_limit = MSHR_LIMIT_W'(MSHR_COUNT_MAX);
    active_cfg.way_enable = '1;
    for (int i = 0; i < DISPATCH_W; i++) begin
      disp_valid[i] = in.disp_valid[i];
      disp_uop[i] = in.disp_uop[i];
      mdp_dep[i] = in.mdp_dep[i];
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (pipe_e1[p].valid) begin
        info_idx[p] = lq_idx_t'(pipe_e1[p].lq_idx);
        out.info_used[p] = 1;
      end else begin
        int unsigned pick = $urandom_range(LQ_DEPTH - 1);
        info_idx[p] = lq_idx_t'(pick);
        out.info_used[p] = model.entry[pick].alloc;
      end
      out.info_idx[p] = info_idx[p];
      e2[p] = pipe_e2[p].valid ? pipe_e2[p].pay : '0;
      e3[p] = '0;
      if (pipe_e3[p].valid) begin
        e3[p].req = pipe_e3[p].pay;
        e3[p].pa = paddr_t'(pipe_e3[p].va);
        e3[p].tlb_miss = pipe_e3[p].result.outcome == LD_WAIT_WALK;
        e3[p].walk_id = pipe_e3[p].result.walk_id;
        e3[p].cacheable = 1;
        e3[p].fault = pipe_e3[p].pay.fault;
      end
      ld_result[p] = pipe_e4[p].valid ? pipe_e4[p].result : '0;
      line_lost[p] = in.line_lost[p];
    end
    e2[LOAD_PIPES] = '0;
    if (st_e2.valid) begin
      e2[LOAD_PIPES].valid = 1;
      e2[LOAD_PIPES].rob = st_e2.rob;
      e2[LOAD_PIPES].mtype = MOP_STORE;
      e2[LOAD_PIPES].size = st_e2.size;
      e2[LOAD_PIPES].lq_ptr = st_e2.lq_ptr;
      e2[LOAD_PIPES].sq_ptr = st_e2.sq_ptr;
      e2[LOAD_PIPES].va = st_e2.va;
      e2[LOAD_PIPES].mask = st_e2.mask;
    end
    e3[LOAD_PIPES] = '0;
    if (st_e3.valid) begin
      e3[LOAD_PIPES].req.valid = 1;
      e3[LOAD_PIPES].req.rob = st_e3.rob;
      e3[LOAD_PIPES].req.mtype = MOP_STORE;
      e3[LOAD_PIPES].req.size = st_e3.size;
      e3[LOAD_PIPES].req.lq_ptr = st_e3.lq_ptr;
      e3[LOAD_PIPES].req.sq_ptr = st_e3.sq_ptr;
      e3[LOAD_PIPES].req.va = st_e3.va;
      e3[LOAD_PIPES].req.mask = st_e3.mask;
      e3[LOAD_PIPES].pa = paddr_t'(st_e3.va);
      e3[LOAD_PIPES].cacheable = 1;
    end
    fill_done = in.fill_done;
    fill_error = in.fill_error;
    mshr_free = in.mshr_free;
    sq_data_evt = in.sq_data;
    sq_addr_evt = in.sq_addr;
    sq_drain_evt = in.sq_drain;
    sq_order_block = in.order_block;
    sb_release_evt = in.sb_release;
    walk_done = in.walk_done;
    retire_ptr = in.retire_ptr;
    kill_valid = in.kill_valid;
    kill = in.kill;

    // Combinational outputs settle
    #2;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      out.replay_valid[p] = replay_valid[p];
      out.replay[p] = replay[p];
      if (replay_valid[p] != replay_valid_sample[p] || (replay_valid[p] && replay[p] != replay_sample[p]))
        out.replay_changed = 1;
      out.info[p] = info[p];
      out.split_data[p] = split_data[p];
    end
    out.violation_valid = violation_valid;
    out.violation_rob = violation_rob;
    out.train_valid = mdp_train_valid;
    out.train_pc = mdp_train_pc;
    out.train_sq_idx = mdp_train_sq_idx;
    out.count = lq_count;
    seen_train_valid = mdp_train_valid;
    seen_train_pc = mdp_train_pc;
    seen_train_sq_idx = mdp_train_sq_idx;
    if (mdp_train_valid) begin
      train_pcs.push_back(mdp_train_pc);
      train_sq_idxs.push_back(mdp_train_sq_idx);
    end
    if ($isunknown(replay_valid) || $isunknown(violation_valid) || $isunknown(lq_count))
      model.error("outputs", "known values", "X on replay_valid_o, violation_valid_o or lq_count_o");

    if (trace_from >= 0 && cycle >= trace_from && cycle <= trace_to) begin
      string line = $sformatf("[%0d] trace:", cycle);
      for (int i = 0; i < DISPATCH_W; i++)
        if (in.disp_valid[i])
          line = {line, $sformatf(" disp %s rob %0d lq %0d sq %0d;", in.disp_uop[i].mtype.name(),
                                  in.disp_uop[i].rob, in.disp_uop[i].lq_ptr, in.disp_uop[i].sq_ptr)};
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (out.replay_valid[p])
          line = {line, $sformatf(" replay%0d e%0d h%0d be%0d;", p, out.replay[p].lq_idx,
                                  out.replay[p].half, out.replay[p].bus_error)};
        if (in.e1[p].valid && !in.e1[p].replay) line = {line, $sformatf(" issue%0d e%0d;", p, in.e1[p].lq_idx)};
        if (in.e4[p].valid)
          line = {line, $sformatf(" e4_%0d e%0d h%0d %s pa %h m %b;", p, in.e4[p].lq_idx, in.e4[p].half,
                                  in.e4[p].result.outcome.name(), in.e4[p].result.pa, in.e4[p].result.mask)};
        if (in.line_lost[p].valid) line = {line, $sformatf(" lost%0d %h;", p, in.line_lost[p].line)};
      end
      if (in.store_valid)
        line = {line, $sformatf(" store_e3 lq %0d sq %0d pa %h m %b;", in.store_lq_ptr, in.store_sq_ptr,
                                in.store_pa, in.store_mask)};
      if (in.kill_valid) line = {line, $sformatf(" kill rob %0d incl %0d;", in.kill.rob, in.kill.inclusive)};
      if (out.violation_valid) line = {line, $sformatf(" viol rob %0d;", out.violation_rob)};
      line = {line, $sformatf(" retire %0d count %0d", in.retire_ptr, out.count)};
      $display("%s", line);
    end

    for (int k = 0; k < DISPATCH_W; k++) dep_pending[k] = next_dep[k];

    // Check, then update the model
    model.check(in, out);
    model.update(in);
    model.check_violation_name(in, out);
    model.record_outputs(out);

    // Core bookkeeping for a kill
    if (kill_this) begin
      int oldest = -1;
      last_kill_cycle = cycle;
      foreach (rob_list[i])
        if (covered(kill_value, rob_list[i].uop.rob)) begin
          oldest = i;
          break;
        end
      if (oldest >= 0) begin
        next_rob = rob_list[oldest].uop.rob;
        lq_tail = rob_list[oldest].uop.lq_ptr;
        sq_tail = rob_list[oldest].uop.sq_ptr;
        while (rob_list.size() > oldest) void'(rob_list.pop_back());
      end
      for (int p = 0; p < LOAD_PIPES; p++)
        for (int j = issue_queue[p].size() - 1; j >= 0; j--)
          if (rob_pos(issue_queue[p][j]) < 0) issue_queue[p].delete(j);
    end

    // Store completion
    if (st_e3.valid) begin
      int i = rob_pos(st_e3.id);
      if (i >= 0) begin
        rob_list[i].store_done = 1;
        rob_list[i].store_e3_cycle = cycle;
      end
    end

    // Advance the pipes; a kill drops covered ops from every stage
    for (int p = 0; p < LOAD_PIPES; p++) begin
      pipe_e4[p] = pipe_e3[p];
      pipe_e3[p] = pipe_e2[p];
      if (pipe_e3[p].valid) pipe_e3[p].result = decide(pipe_e3[p]);
      pipe_e2[p] = pipe_e1[p];
      if (pipe_e2[p].valid) begin
        pipe_e2_t pay = '0;
        pay.valid = 1;
        pay.replay = pipe_e1[p].replay;
        pay.rob = out.info[p].rob;
        pay.mtype = out.info[p].mtype;
        pay.size = out.info[p].size;
        pay.is_unsigned = out.info[p].is_unsigned;
        pay.amo_op = out.info[p].amo_op;
        pay.lq_ptr = out.info[p].lq_ptr;
        pay.sq_ptr = out.info[p].sq_ptr;
        pay.split = pipe_e1[p].split;
        pay.half = pipe_e1[p].half;
        pay.va = pipe_e1[p].va;
        pay.mask = pipe_e1[p].mask;
        pay.order_wait = out.info[p].order_wait;
        pay.fwd_disable = out.info[p].fwd_disable;
        if (pipe_e1[p].bus_error) begin
          pay.fault.valid = 1;
          pay.fault.cause = EXC_LOAD_ACCESS;
        end
        pipe_e2[p].pay = pay;
      end
      if (kill_this) begin
        if (pipe_e4[p].valid && covered(kill_value, pipe_e4[p].rob)) pipe_e4[p].valid = 0;
        if (pipe_e3[p].valid && covered(kill_value, pipe_e3[p].rob)) pipe_e3[p].valid = 0;
        if (pipe_e2[p].valid && covered(kill_value, pipe_e2[p].rob)) pipe_e2[p].valid = 0;
      end
      pipe_e1[p] = empty_stage();
    end
    st_e4 = st_e3;
    st_e3 = st_e2;
    st_e2 = st_e1;
    if (kill_this) begin
      if (st_e3.valid && covered(kill_value, st_e3.rob)) st_e3.valid = 0;
      if (st_e2.valid && covered(kill_value, st_e2.rob)) st_e2.valid = 0;
    end

    while (replay_log.size() > 64) void'(replay_log.pop_front());
    if (cycle % 5000 == 0)
      $display("[%0d] progress: %0d ops in flight, %0d replays, %0d errors", cycle, rob_list.size(),
               model.stat_replays, model.errors);
  endtask

  function automatic int unsigned disp_list_stores();
    int unsigned n = 0;
    foreach (disp_list[i]) if (!disp_list[i].is_load) n++;
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset, also in the middle of traffic
  // ---------------------------------------------------------------------------
  task automatic drive_idle();
    active_cfg = '0;
    active_cfg.model = mode;
    disp_valid = '0;
    disp_uop = '0;
    mdp_dep = '0;
    info_idx = '0;
    e2 = '0;
    e3 = '0;
    ld_result = '0;
    line_lost = '0;
    fill_done = '0;
    fill_error = 0;
    mshr_free = 0;
    sq_data_evt = '0;
    sq_addr_evt = '0;
    sq_drain_evt = '0;
    sq_order_block = '0;
    sb_release_evt = '0;
    walk_done = '0;
    retire_ptr = '0;
    kill_valid = 0;
    kill = '0;
  endtask

  task automatic do_reset(int unsigned cycles_low);
    @(posedge clk);
    #1;
    rst_n = 0;
    drive_idle();
    repeat (cycles_low) begin
      @(posedge clk);
      cycle++;
      #2;
      model.cycle = cycle;
      model.expect_true(replay_valid == '0 && !violation_valid, "outputs in reset",
                        "no replay and no violation", $sformatf("replay_valid %b violation %0d",
                                                                replay_valid, violation_valid));
    end
    rob_list.delete();
    disp_list.delete();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      issue_queue[p].delete();
      pipe_e1[p] = empty_stage();
      pipe_e2[p] = empty_stage();
      pipe_e3[p] = empty_stage();
      pipe_e4[p] = empty_stage();
    end
    store_queue.delete();
    drain_queue.delete();
    foreach (dep_pending[k]) dep_pending[k] = '0;
    plans.delete();
    schedule.delete();
    replay_log.delete();
    st_e1 = no_store();
    st_e2 = no_store();
    st_e3 = no_store();
    st_e4 = no_store();
    next_rob = '0;
    lq_tail = '0;
    sq_tail = '0;
    retire_ptr_q = '0;
    order_block_level = '0;
    kill_req = 0;
    retire_target_id = 0;
    violation_kill_at = -1;
    model.reset();
    @(posedge clk);
    #1;
    rst_n = 1;
    cycle++;
    model.cycle = cycle;
    no_dispatch_until = cycle + 2;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic test_reset_state();
    int unsigned e0 = model.errors, c0 = model.checks;
    steps(6);
    model.expect_true(lq_count == 0, "lq_count_o after reset", "0", $sformatf("%0d", lq_count));
    report("reset state", e0, c0);
  endtask

  task automatic test_dispatch_info();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned ids[$];
    fwd_disable_cfg = 0;
    ids.push_back(new_op(MOP_LOAD, Base + 'h10, SIZE_W, 1));
    ids.push_back(new_op(MOP_STORE, Base + 'h20, SIZE_D));
    ids.push_back(new_op(MOP_LOAD, Base + 'h31, SIZE_B, 0));
    dispatch_all();
    fwd_disable_cfg = 1;
    ids.push_back(new_op(MOP_LOAD, Base + 'h42, SIZE_H, 0));
    ids.push_back(new_op(MOP_FENCE, '0, SIZE_D));
    ids.push_back(new_op(MOP_LOAD, Base + 'h48, SIZE_D, 0));
    dispatch_all();
    fwd_disable_cfg = 0;
    steps(2);
    model.expect_true(lq_count == 4, "lq_count_o after dispatch", "4", $sformatf("%0d", lq_count));

    // The info port is compared by the model on every read
    foreach (ids[i]) if (mop_uses_lq(rob_list[rob_pos(ids[i])].uop.mtype)) run_to_done(ids[i], i % 2);
    store_queue.push_back(ids[1]);
    rob_list[rob_pos(ids[4])].fence_release = cycle;
    retire_all();
    model.expect_true(lq_count == 0, "lq_count_o after retire", "0", $sformatf("%0d", lq_count));
    report("dispatch, info and retire", e0, c0);
  endtask

  // Each wake event: later event, same-cycle event, wrong tag, event one cycle early
  task automatic test_wake_table();
    int unsigned e0 = model.errors, c0 = model.checks;
    ld_outcome_e reasons[6] = '{LD_WAIT_FILL, LD_WAIT_MSHR_FREE, LD_WAIT_SQ_DATA, LD_WAIT_SQ_DRAIN,
                                 LD_WAIT_SB_DRAIN, LD_WAIT_WALK};
    event_kind_e kinds[6] = '{EV_FILL, EV_MSHR_FREE, EV_SQ_DATA, EV_SQ_DRAIN, EV_SB_RELEASE, EV_WALK};
    int unsigned tags[6] = '{5, 0, 7, 9, 11, 2};
    int unsigned wrong[6] = '{6, 0, 8, 8, 12, 3};
    foreach (reasons[r]) begin
      for (int variant = 0; variant < 4; variant++) begin
        int unsigned id;
        longint t;
        if (variant == 2 && reasons[r] == LD_WAIT_MSHR_FREE) continue;
        // An early or other drain event may wake the load because the SQ leaves in order
        if (variant >= 2 && reasons[r] == LD_WAIT_SQ_DRAIN) continue;
        id = new_op(MOP_LOAD, Base + 64'(8 * r), SIZE_D);
        dispatch_all();
        plan(id, 0, reasons[r], tags[r]);
        issue_load(id, variant % 2, t);
        case (variant)
          0: sched(t + 5, kinds[r], tags[r]);
          1: sched(t + 3, kinds[r], tags[r]);
          2: sched(t + 3, kinds[r], wrong[r]);
          default: sched(t + 2, kinds[r], tags[r]);
        endcase
        if (variant >= 2) begin
          expect_no_replay(id, 10, $sformatf("%s variant %0d", reasons[r].name(), variant));
          sched(cycle + 1, kinds[r], tags[r]);
        end
        expect_replay(id, 8, $sformatf("%s variant %0d wake", reasons[r].name(), variant));
        steps(6);
        retire_all();
      end
    end

    // LD_REPLAY needs no event
    begin
      int unsigned id = new_op(MOP_LOAD, Base + 'h80, SIZE_W);
      longint t;
      dispatch_all();
      plan(id, 0, LD_REPLAY);
      issue_load(id, 0, t);
      expect_replay(id, 8, "LD_REPLAY");
      steps(6);
      retire_all();
    end
    report("wake table", e0, c0);
  endtask

  // Many sleepers woken at once come back oldest first, two a cycle
  task automatic test_replay_order();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned ids[$];
    int unsigned order[$];
    longint t, wake_at;
    for (int i = 0; i < 7; i++) ids.push_back(new_op(MOP_LOAD, Base + 64'(8 * i), SIZE_D));
    dispatch_all();
    for (int i = 6; i >= 0; i--) begin
      plan(ids[i], 0, LD_WAIT_FILL, 3);
      issue_load(ids[i], i % 2, t);
    end
    steps(5);
    wake_at = cycle + 1;
    sched(wake_at, EV_FILL, 3);
    repeat (10) begin
      step();
      foreach (replay_log[j])
        if (replay_log[j].at == cycle) begin
          order.push_back(replay_log[j].lq_idx);
          model.expect_true(cycle > wake_at, "replay after wake", "not in the event cycle",
                            $sformatf("cycle %0d", cycle));
        end
    end
    model.expect_true(order.size() == 7, "replay count", "7", $sformatf("%0d", order.size()));
    for (int i = 0; i + 1 < order.size(); i += 2)
      if (i + 2 < order.size()) begin
        int unsigned a = order[i], b = order[i+1], c = order[i+2];
        model.expect_true(lq_ptr_older(model.entry[a].uop.lq_ptr, model.entry[c].uop.lq_ptr) &&
                          lq_ptr_older(model.entry[b].uop.lq_ptr, model.entry[c].uop.lq_ptr),
                          "replay order", "oldest first", $sformatf("entries %0d %0d before %0d", a, b, c));
      end
    steps(8);
    retire_all();
    report("replay order", e0, c0);
  endtask

  task automatic test_split();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned a, b;
    longint t;
    a = new_op(MOP_LOAD, Base + 'h15, SIZE_D);
    b = new_op(MOP_LOAD, Base + 'h3e, SIZE_W);
    dispatch_all();

    // Part 1 is replayed after part 0
    issue_load(a, 0, t);
    expect_replay(a, 8, "split part 1 replay", 1, 0);
    steps(6);

    // Part 0 waits first, then part 1 waits too
    plan(b, 0, LD_WAIT_FILL, 4);
    plan(b, 1, LD_WAIT_SB_DRAIN, 6);
    issue_load(b, 1, t);
    sched(t + 6, EV_FILL, 4);
    expect_replay(b, 10, "split part 0 replay after fill", 0, 0);
    begin
      int unsigned guard = 0;
      while (model.entry[op_lq_idx(b)].part[1].state != PART_WAIT && guard++ < 20) step();
    end
    steps(2);
    sched(cycle + 1, EV_SB_RELEASE, 6);
    expect_replay(b, 10, "split part 1 wait and replay", 1, 0);
    steps(6);
    model.expect_true(model.done(op_lq_idx(a)) && model.done(op_lq_idx(b)), "split loads", "performed",
                      "pending");
    retire_all();
    report("split loads", e0, c0);
  endtask

  task automatic test_store_cam();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned s, l, s0, s1, s2, old_load;
    longint t, ts;

    // Younger performed overlapping load is named and trains the predictor
    s = new_op(MOP_STORE, Base + 'h100, SIZE_W);
    l = new_op(MOP_LOAD, Base + 'h102, SIZE_H);
    dispatch_all();
    run_to_done(l, 0);
    train_pcs.delete();
    train_sq_idxs.delete();
    issue_store(s, ts);
    expect_violation(l, 6, "store CAM younger performed load");
    steps(2);
    begin
      bit trained = 0;
      foreach (train_pcs[i])
        if (train_pcs[i] == rob_list[rob_pos(l)].uop.pc &&
            train_sq_idxs[i] == rob_list[rob_pos(s)].uop.sq_ptr.idx)
          trained = 1;
      model.expect_true(trained, "mdp_train", "load pc and store sq_idx",
                        $sformatf("%0d pulses", train_pcs.size()));
    end
    kill_now(op_rob(l), 1);
    steps(1);
    model.expect_true(!seen_violation_valid, "violation after kill", "cleared", "still valid");
    retire_all();

    // Older load, other bytes and other word: no violation
    old_load = new_op(MOP_LOAD, Base + 'h100, SIZE_D);
    s = new_op(MOP_STORE, Base + 'h100, SIZE_W);
    l = new_op(MOP_LOAD, Base + 'h104, SIZE_W);
    s0 = new_op(MOP_LOAD, Base + 'h108, SIZE_D);
    dispatch_all();
    run_to_done(old_load, 0);
    run_to_done(l, 1);
    run_to_done(s0, 0);
    issue_store(s, ts);
    expect_no_violation(8, "store CAM older or non-overlapping load");
    retire_all();

    // Issue gap sweep: load E1 minus store E1 from -3 to 2, so the load is
    // performed, in E4, E3 or E2 when the store is in E3, or issued after it
    for (int gap = -3; gap <= 2; gap++) begin
      s = new_op(MOP_STORE, Base + 'h140, SIZE_D);
      l = new_op(MOP_LOAD, Base + 'h144, SIZE_W);
      dispatch_all();
      steps(2);
      if (gap == 2) plan(l, 0, LD_DONE, 0, 1, rob_list[rob_pos(s)].uop.sq_ptr);
      if (gap < 0) begin
        issue_queue[0].push_back(l);
        step();
        if (-gap > 1) steps(-gap - 1);
        store_queue.push_back(s);
        step();
      end else begin
        store_queue.push_back(s);
        if (gap == 0) issue_queue[0].push_back(l);
        step();
        if (gap > 1) steps(gap - 1);
        if (gap > 0) begin
          issue_queue[1].push_back(l);
          step();
        end
      end
      if (gap <= 1) begin
        expect_violation(l, 10, $sformatf("store CAM issue gap %0d", gap));
        steps(2);
        kill_now(op_rob(l), 1);
        steps(2);
      end else expect_no_violation(10, "load issued after the store address, forwarded");
      retire_all();
    end

    // Split load: part 0 forwarded from a younger store is excluded, part 1 is not
    s0 = new_op(MOP_STORE, Base + 'h184, SIZE_W);
    s1 = new_op(MOP_STORE, Base + 'h188, SIZE_W);
    s2 = new_op(MOP_STORE, Base + 'h184, SIZE_W);
    l = new_op(MOP_LOAD, Base + 'h184, SIZE_D);
    dispatch_all();
    issue_store(s2, ts);
    steps(3);
    plan(l, 0, LD_DONE, 0, 1, rob_list[rob_pos(s2)].uop.sq_ptr);
    plan(l, 1, LD_DONE);
    run_to_done(l, 0);
    issue_store(s0, ts);
    expect_no_violation(8, "split part 0 forwarded from a younger store");
    issue_store(s1, ts);
    expect_violation(l, 8, "split part 1 read the cache");
    steps(2);
    kill_now(op_rob(l), 1);
    steps(2);
    retire_all();

    // Forwarded from an older store: a store between them still hits
    s0 = new_op(MOP_STORE, Base + 'h1c0, SIZE_D);
    s1 = new_op(MOP_STORE, Base + 'h1c0, SIZE_W);
    l = new_op(MOP_LOAD, Base + 'h1c0, SIZE_W);
    dispatch_all();
    issue_store(s0, ts);
    steps(3);
    plan(l, 0, LD_DONE, 0, 1, rob_list[rob_pos(s0)].uop.sq_ptr);
    run_to_done(l, 1);
    issue_store(s1, ts);
    expect_violation(l, 8, "forwarded from a store older than the resolving one");
    steps(2);
    kill_now(op_rob(l), 1);
    steps(2);
    retire_all();
    report("store-address CAM", e0, c0);
  endtask

  task automatic test_violation_hold();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned s_a, s_b, s_c, l1, l2, l3;
    longint ts;
    s_a = new_op(MOP_STORE, Base + 'h208, SIZE_D);
    s_b = new_op(MOP_STORE, Base + 'h210, SIZE_D);
    s_c = new_op(MOP_STORE, Base + 'h200, SIZE_D);
    l1 = new_op(MOP_LOAD, Base + 'h200, SIZE_D);
    l2 = new_op(MOP_LOAD, Base + 'h208, SIZE_D);
    l3 = new_op(MOP_LOAD, Base + 'h210, SIZE_D);
    dispatch_all();
    run_to_done(l1, 0);
    run_to_done(l2, 1);
    run_to_done(l3, 0);
    issue_store(s_a, ts);
    expect_violation(l2, 6, "violation names l2");
    repeat (10) begin
      step();
      model.expect_true(seen_violation_valid && seen_violation_rob == op_rob(l2), "violation held",
                        $sformatf("rob %0d", op_rob(l2)),
                        seen_violation_valid ? $sformatf("rob %0d", seen_violation_rob) : "none");
    end
    issue_store(s_b, ts);
    repeat (6) begin
      step();
      model.expect_true(seen_violation_valid && seen_violation_rob == op_rob(l2),
                        "younger violation does not replace", $sformatf("rob %0d", op_rob(l2)),
                        seen_violation_valid ? $sformatf("rob %0d", seen_violation_rob) : "none");
    end
    kill_now(op_rob(l2), 0);
    steps(3);
    model.expect_true(seen_violation_valid && seen_violation_rob == op_rob(l2),
                      "kill that does not cover the named load", $sformatf("rob %0d", op_rob(l2)),
                      seen_violation_valid ? $sformatf("rob %0d", seen_violation_rob) : "none");
    issue_store(s_c, ts);
    expect_violation(l1, 6, "older violation replaces");
    steps(4);
    kill_now(op_rob(l1), 1);
    step();
    model.expect_true(!seen_violation_valid, "violation after covering kill", "cleared",
                      $sformatf("rob %0d", seen_violation_rob));
    retire_all();
    report("violation hold", e0, c0);
  endtask

  task automatic test_line_lost(mem_model_e which);
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned l0, l1, l2;
    longint t;
    line_addr_t line_x = line_addr_t'((Base + 'h240) >> LINE_OFF_W);
    line_addr_t line_y = line_addr_t'((Base + 'h280) >> LINE_OFF_W);
    mode = which;
    steps(2);

    // Older load unperformed on the same line
    l0 = new_op(MOP_LOAD, Base + 'h248, SIZE_D);
    l1 = new_op(MOP_LOAD, Base + 'h240, SIZE_D);
    dispatch_all();
    plan(l0, 0, LD_WAIT_FILL, 1);
    issue_load(l0, 0, t);
    run_to_done(l1, 1);
    sched(cycle + 1, EV_LOST0, line_x);
    expect_violation(l1, 6, $sformatf("%s older unperformed same line", which.name()));
    steps(2);
    kill_now(op_rob(l1), 1);
    sched(cycle + 1, EV_FILL, 1);
    steps(8);
    retire_all();

    // Older load unperformed on another line
    l0 = new_op(MOP_LOAD, Base + 'h280, SIZE_D);
    l1 = new_op(MOP_LOAD, Base + 'h240, SIZE_D);
    dispatch_all();
    plan(l0, 0, LD_WAIT_FILL, 2);
    issue_load(l0, 0, t);
    run_to_done(l1, 1);
    sched(cycle + 1, EV_LOST1, line_x);
    if (which == MODEL_TSO) begin
      expect_violation(l1, 6, "TSO older unperformed other line");
      steps(2);
      kill_now(op_rob(l1), 1);
    end else expect_no_violation(8, "RVWMO older unperformed other line");
    sched(cycle + 1, EV_FILL, 2);
    steps(8);
    retire_all();

    // Older load without an address
    l0 = new_op(MOP_LOAD, Base + 'h2c0, SIZE_D);
    l1 = new_op(MOP_LOAD, Base + 'h240, SIZE_D);
    dispatch_all();
    run_to_done(l1, 1);
    sched(cycle + 1, EV_LOST0, line_x);
    expect_violation(l1, 6, $sformatf("%s older load without address", which.name()));
    steps(2);
    kill_now(op_rob(l1), 1);
    run_to_done(l0, 0);
    retire_all();

    // Every older load performed
    l0 = new_op(MOP_LOAD, Base + 'h280, SIZE_D);
    l1 = new_op(MOP_LOAD, Base + 'h240, SIZE_D);
    dispatch_all();
    run_to_done(l0, 0);
    run_to_done(l1, 1);
    sched(cycle + 1, EV_LOST0, line_x);
    expect_no_violation(8, $sformatf("%s all older performed", which.name()));
    retire_all();

    // The load retires in the cycle of the event
    l0 = new_op(MOP_LOAD, Base + 'h280, SIZE_D);
    l1 = new_op(MOP_LOAD, Base + 'h240, SIZE_D);
    l2 = new_op(MOP_LOAD, Base + 'h2c8, SIZE_D);
    dispatch_all();
    run_to_done(l0, 0);
    run_to_done(l1, 1);
    plan(l2, 0, LD_WAIT_FILL, 7);
    issue_load(l2, 0, t);
    steps(4);
    retire_target_id = l1;
    sched(cycle + 1, EV_LOST0, line_x);
    expect_no_violation(8, $sformatf("%s load retiring in the event cycle", which.name()));
    model.expect_true(rob_pos(l1) < 0, "retire with line_lost", "l1 retired", "l1 still in flight");
    sched(cycle + 1, EV_FILL, 7);
    steps(6);
    retire_all();

    // Younger load in E2, E3 or E4 when the event arrives, older load unperformed
    for (int stage = 2; stage <= 4; stage++) begin
      l0 = new_op(MOP_LOAD, Base + 'h248, SIZE_D);
      l1 = new_op(MOP_LOAD, Base + 'h240, SIZE_D);
      dispatch_all();
      plan(l0, 0, LD_WAIT_FILL, 8);
      issue_load(l0, 0, t);
      issue_load(l1, 1, t);
      sched(t + stage - 1, EV_LOST1, line_x);
      expect_violation(l1, 8, $sformatf("%s load in E%0d at line_lost", which.name(), stage));
      steps(2);
      kill_now(op_rob(l1), 1);
      sched(cycle + 1, EV_FILL, 8);
      steps(8);
      retire_all();
    end
    report($sformatf("line_lost %s", which.name()), e0, c0);
  endtask

  task automatic test_kill();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned ids[$];
    longint t;
    for (int i = 0; i < 6; i++) ids.push_back(new_op(MOP_LOAD, Base + 64'(8 * i), SIZE_D));
    dispatch_all();
    plan(ids[3], 0, LD_WAIT_FILL, 9);
    plan(ids[4], 0, LD_WAIT_FILL, 9);
    issue_load(ids[3], 0, t);
    issue_load(ids[4], 1, t);
    run_to_done(ids[0], 0);
    steps(3);
    kill_now(op_rob(ids[2]), 1);
    step();
    model.expect_true(lq_count == 2, "lq_count_o after kill", "2", $sformatf("%0d", lq_count));
    sched(cycle + 1, EV_FILL, 9);
    steps(6);

    // Refill the killed slots and run them
    ids.delete();
    for (int i = 0; i < 4; i++) ids.push_back(new_op(MOP_LOAD, Base + 64'(8 * i + 'h40), SIZE_W));
    dispatch_all();
    steps(2);
    model.expect_true(lq_count == 6, "lq_count_o after redispatch", "6", $sformatf("%0d", lq_count));

    // Kill in the cycle of an E4 result of the killed load
    plan(ids[3], 0, LD_WAIT_FILL, 10);
    issue_load(ids[3], 0, t);
    steps(2);
    kill_now(op_rob(ids[3]), 1);
    sched(cycle + 1, EV_FILL, 10);
    steps(6);
    foreach (rob_list[i]) if (rob_list[i].is_load && !rob_list[i].issued) run_to_done(rob_list[i].id, 1);
    retire_all();
    report("kill and lq_count", e0, c0);
  endtask

  task automatic test_order_wait();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned older_load, fence, younger_load;
    longint t;
    older_load = new_op(MOP_LOAD, Base + 'h300, SIZE_D);
    fence = new_op(MOP_FENCE, '0, SIZE_D);
    younger_load = new_op(MOP_LOAD, Base + 'h308, SIZE_D);
    dispatch_all();
    order_block_level.valid = 1;
    order_block_level.sq_ptr = rob_list[rob_pos(fence)].uop.sq_ptr;
    steps(4);
    run_to_done(older_load, 0);
    issue_load(younger_load, 1, t);
    steps(4);
    model.expect_true(model.entry[op_lq_idx(younger_load)].part[0].state == PART_WAIT &&
                      model.entry[op_lq_idx(younger_load)].part[0].reason == LD_WAIT_ORDER,
                      "order_wait in the E2 payload", "LD_WAIT_ORDER", "other outcome");
    expect_no_replay(younger_load, 8, "held by sq_order_block");
    order_block_level = '0;
    expect_replay(younger_load, 6, "released by sq_order_block");
    steps(6);
    rob_list[rob_pos(fence)].fence_release = cycle;
    retire_all();

    // Release in the cycle the wait is reported
    fence = new_op(MOP_FENCE, '0, SIZE_D);
    younger_load = new_op(MOP_LOAD, Base + 'h310, SIZE_D);
    dispatch_all();
    order_block_level.valid = 1;
    order_block_level.sq_ptr = rob_list[rob_pos(fence)].uop.sq_ptr;
    steps(4);
    issue_load(younger_load, 0, t);
    steps(2);
    order_block_level = '0;
    expect_replay(younger_load, 6, "block released in the wait cycle");
    steps(6);
    rob_list[rob_pos(fence)].fence_release = cycle;
    retire_all();

    report("order_wait and sq_order_block", e0, c0);
  endtask

  task automatic test_dependence();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned store, dependent;
    longint t, ts;
    store = new_op(MOP_STORE, Base + 'h318, SIZE_D);
    dispatch_all();
    dependent = new_op(MOP_LOAD, Base + 'h320, SIZE_D);
    // The dependence rides on mdp_dep_i in the cycle after dispatch
    dep_next_dispatch = 1;
    dep_store_ptr = rob_list[rob_pos(store)].uop.sq_ptr;
    dispatch_all();
    steps(3);
    issue_load(dependent, 0, t);
    steps(4);
    expect_no_replay(dependent, 6, "dependence without store address");
    issue_store(store, ts);
    expect_replay(dependent, 10, "dependence released by sq_addr_evt");
    steps(6);
    retire_all();
    report("predicted dependence", e0, c0);
  endtask

  // A wait on store data also ends when the SQ head passes the store: a store
  // leaves the SQ only after its data arrived, so its data event came earlier
  task automatic test_data_wait_head();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned store, load;
    longint t;
    do_reset(2);
    store = new_op(MOP_STORE, Base + 'h340, SIZE_D);
    load = new_op(MOP_LOAD, Base + 'h340, SIZE_D);
    dispatch_all();
    plan(load, 0, LD_WAIT_SQ_DATA, rob_list[rob_pos(store)].uop.sq_ptr);
    issue_load(load, 0, t);
    steps(5);
    model.expect_true(model.entry[op_lq_idx(load)].part[0].state == PART_WAIT,
                      "data wait", "LD_WAIT_SQ_DATA sleeping", "other state");
    sched(cycle + 1, EV_SQ_DRAIN, rob_list[rob_pos(store)].uop.sq_ptr);
    expect_replay(load, 6, "data wait ended by the store leaving the SQ");
    steps(6);
    retire_all();
    report("data wait and the SQ head", e0, c0);
  endtask

  // A prediction stays on its store when a kill frees younger SQ slots and new
  // stores reuse them, including one that resolves its address first
  task automatic test_dependence_kill_reuse();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned store, dependent, younger, reuse;
    longint t, ts;
    do_reset(2);
    store = new_op(MOP_STORE, Base + 'h360, SIZE_D);
    dispatch_all();
    dependent = new_op(MOP_LOAD, Base + 'h368, SIZE_D);
    younger = new_op(MOP_STORE, Base + 'h370, SIZE_D);
    dep_next_dispatch = 1;
    dep_store_ptr = rob_list[rob_pos(store)].uop.sq_ptr;
    dispatch_all();
    steps(2);
    kill_now(op_rob(dependent), 0);
    steps(2);
    reuse = new_op(MOP_STORE, Base + 'h378, SIZE_D);
    dispatch_all();
    model.expect_true(rob_list[rob_pos(reuse)].uop.sq_ptr.idx == dep_store_ptr.idx + 1'b1,
                      "SQ slot reuse", "the killed store's slot", "another slot");
    issue_store(reuse, ts);
    steps(3);
    issue_load(dependent, 0, t);
    steps(4);
    expect_no_replay(dependent, 6, "dependence kept after the slot reuse");
    issue_store(store, ts);
    expect_replay(dependent, 10, "dependence released by its own store");
    steps(6);
    retire_all();
    report("predicted dependence across a kill", e0, c0);
  endtask

  // TSO: the line of a performed load is lost two cycles before to two cycles
  // after its retirement, while the one older load performs in the cycle
  // before the retirement
  task automatic test_tso_retire_race();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t line_y = line_addr_t'((Base + 'h3c0) >> LINE_OFF_W);
    mode = MODEL_TSO;
    for (int offset = -2; offset <= 2; offset++) begin
      int unsigned older_load, load;
      longint t, retire_at;
      do_reset(2);
      older_load = new_op(MOP_LOAD, Base + 'h380, SIZE_D);
      load = new_op(MOP_LOAD, Base + 'h3c0, SIZE_D);
      dispatch_all();
      run_to_done(load, 1);
      steps(2);
      issue_load(older_load, 0, t);
      retire_at = t + 4;
      retire_target_id = load;
      sched(retire_at + offset, EV_LOST0, line_y);
      if (offset < 0) begin
        expect_violation(load, 8, $sformatf("line lost at retire %0d, older load pending", offset));
        model.expect_true(rob_pos(load) >= 0, $sformatf("retire with the line lost at %0d", offset),
                          "the named load kept", "retired");
        kill_now(op_rob(load), 1);
      end else begin
        while (cycle < retire_at) step();
        model.expect_true(rob_pos(load) < 0, $sformatf("retire with the line lost at %0d", offset),
                          $sformatf("both loads retired in cycle %0d", retire_at), "load still in flight");
        expect_no_violation(8, $sformatf("line lost at retire offset %0d", offset));
      end
      retire_target_id = 0;
      retire_all();
    end
    mode = MODEL_RVWMO;
    report("TSO line lost around retirement", e0, c0);
  endtask

  task automatic test_bus_error();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned a, b, c;
    longint t;
    a = new_op(MOP_LOAD, Base + 'h340, SIZE_D);
    b = new_op(MOP_LOAD, Base + 'h348, SIZE_D);
    c = new_op(MOP_LOAD, Base + 'h380, SIZE_D);
    dispatch_all();
    plan(a, 0, LD_WAIT_FILL, 2);
    plan(b, 0, LD_WAIT_FILL, 2);
    plan(c, 0, LD_WAIT_FILL, 5);
    issue_load(a, 0, t);
    issue_load(b, 1, t);
    issue_load(c, 0, t);
    steps(5);
    sched(cycle + 1, EV_FILL_ERROR, 2);
    expect_replay(a, 6, "bus error replay a", 0, 1);
    expect_no_replay(c, 6, "other MSHR not woken by the error");
    sched(cycle + 1, EV_FILL, 5);
    expect_replay(c, 6, "fill without error", 0, 0);
    steps(6);
    model.expect_true(model.faulted(op_lq_idx(a)) && model.faulted(op_lq_idx(b)), "bus error loads",
                      "both completed with a fault", "not faulted");
    model.expect_true(!model.faulted(op_lq_idx(c)), "load c", "no fault", "faulted");
    kill_now(op_rob(a), 1);
    steps(3);
    report("bus error replay", e0, c0);
  endtask

  // ---------------------------------------------------------------------------
  // Random run with the reference model
  // ---------------------------------------------------------------------------
  task automatic test_random(int unsigned run, int unsigned run_seed, bit drain_at_end);
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned guard = 0;
    model.reseed(run_seed);
    mode = (run % 2 == 0) ? MODEL_RVWMO : MODEL_TSO;
    random_mode = 1;
    draining = 0;
    repeat (RandomCycles) begin
      step();
      if ($urandom_range(2999) == 0) fwd_disable_cfg = ~fwd_disable_cfg;
    end
    if (drain_at_end) begin
      draining = 1;
      disp_list.delete();
      while ((rob_list.size() != 0 || model.count() != 0) && guard++ < DrainLimit) step();
      model.expect_true(rob_list.size() == 0 && model.count() == 0, "random drain",
                        "every load retired", $sformatf("%0d ops, %0d entries left", rob_list.size(),
                                                        model.count()));
      steps(4);
      model.expect_true(lq_count == 0, "lq_count_o after drain", "0", $sformatf("%0d", lq_count));
    end
    random_mode = 0;
    draining = 0;
    $display("[%0d] random run %0d (seed %0d, %s): %0d replays, %0d required violations, %0d same-cycle wakes, %0d line_lost, %0d store CAMs",
             cycle, run, run_seed, mode.name(), model.stat_replays, model.stat_violations_must,
             model.stat_same_cycle_wakes, model.stat_lost_events, model.stat_store_cams);
    report($sformatf("random run %0d seed %0d", run, run_seed), e0, c0);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    seed = take_seed();
    if ($value$plusargs("trace_from=%d", trace_from)) trace_to = trace_from + 300;
    model = new(LQ_DEPTH);
    model.seed = seed;
    mode = MODEL_RVWMO;
    fwd_disable_cfg = 0;
    auto_retire = 0;
    random_mode = 0;
    $display("tb_lq: LQ_DEPTH %0d, seed %0d", LQ_DEPTH, seed);
    drive_idle();
    do_reset(4);

    test_reset_state();
    test_dispatch_info();
    test_wake_table();
    test_replay_order();
    test_split();
    test_store_cam();
    test_violation_hold();
    test_line_lost(MODEL_TSO);
    test_line_lost(MODEL_RVWMO);
    test_kill();
    test_order_wait();
    test_dependence();
    test_bus_error();
    test_data_wait_head();
    test_dependence_kill_reuse();
    test_tso_retire_race();

    // Random runs on fixed seeds; every run but the last ends in a reset under traffic
    for (int run = 0; run < RandomRuns; run++) begin
      do_reset(3);
      test_random(run, seed * 1000 + run, run == RandomRuns - 1);
    end

    model.summary();
    $finish;
  end

endmodule
