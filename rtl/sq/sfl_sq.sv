// Store queue
module sfl_sq
  import sfl_pkg::*;
#(
  parameter int unsigned LQ_DEPTH = 64,
  parameter int unsigned SQ_DEPTH = 48
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  lsu_cfg_t                       active_cfg_i,
  input  logic          [DISPATCH_W-1:0] disp_valid_i,
  input  dispatch_uop_t [DISPATCH_W-1:0] disp_uop_i,
  output logic          [SQ_LIMIT_W-1:0] sq_count_o,
  input  sq_idx_t                        info_idx_i,
  output queue_info_t                    info_o,
  output logic                           replay_valid_o,
  output pipe_replay_t                   replay_o,
  input  pipe_e2_t      [  LOAD_PIPES:0] e2_i,
  input  pipe_e3_t      [  LOAD_PIPES:0] e3_i,
  output fwd_result_t   [LOAD_PIPES-1:0] fwd_o,
  input  logic                           std_valid_i,
  output logic                           std_ready_o,
  input  store_data_t                    std_i,
  output logic                           st_done_valid_o,
  output store_done_t                    st_done_o,
  input  logic          [           1:0] commit_count_i,
  input  logic                           kill_valid_i,
  input  kill_t                          kill_i,
  input  walk_event_t                    walk_done_i,
  output sq_event_t                      data_evt_o,
  output sq_event_t                      addr_evt_o,
  output sq_event_t                      drain_evt_o,
  output sq_event_t                      order_block_o,
  output logic                           commit_empty_o,
  input  logic                           sb_empty_i,
  output logic                           sb_write_valid_o,
  input  logic                           sb_write_ready_i,
  output sb_write_t                      sb_write_o,
  output logic                           amo_head_valid_o,
  output amo_head_t                      amo_head_o,
  input  logic                           amo_head_done_i,
  input  sq_idx_t                        pc_read_idx_i,
  output vaddr_t                         pc_read_o
);

  `include "sfl_assert.svh"

  localparam int unsigned STORE_PIPE = LOAD_PIPES;
  localparam int unsigned ADDR_PIPES = LOAD_PIPES + 1;
  localparam int unsigned PARTS = 2;
  localparam int unsigned SumW = SQ_IDX_W + 1;
  localparam int unsigned StepW = $clog2(DISPATCH_W + 1);
  localparam int unsigned LocalIdxW = (SQ_DEPTH > 1) ? $clog2(SQ_DEPTH) : 1;
  localparam sq_idx_t LastIdx = sq_idx_t'(SQ_DEPTH - 1);
  localparam logic [SQ_LIMIT_W-1:0] FullCount = SQ_LIMIT_W'(SQ_DEPTH);

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;
  typedef logic [StepW-1:0] step_t;
  typedef logic [LocalIdxW-1:0] local_idx_t;

  // Per-entry control state, reset
  typedef struct packed {
    logic             valid;
    logic             wrap;
    mop_type_e        mtype;
    logic             aq;
    logic             split;
    logic [PARTS-1:0] addr_valid;
    logic             moved;       // part 0 of a split store is in the SB
    logic             data_valid;
    logic [PARTS-1:0] walk_wait;
    logic [PARTS-1:0] replay;
    logic             done;        // st_done reported
    logic             faulted;
    logic             addr_evt;    // address event still to present
    logic             no_data;     // CBO.CLEAN, CBO.FLUSH or CBO.INVAL
  } entry_ctrl_t;

  // Per-entry payload written at dispatch, guarded by valid
  typedef struct packed {
    rob_idx_t  rob;
    mem_size_e size;
    logic      is_unsigned;
    logic      rl;
    amo_op_e   amo_op;
    cbo_op_e   cbo_op;
    lq_ptr_t   lq_ptr;
    vaddr_t    pc;
  } entry_info_t;

  // Fields of an entry that the hand-off and the atomics unit read
  typedef struct packed {
    entry_ctrl_t ctrl;
    rob_idx_t    rob;
    mem_size_e   size;
    amo_op_e     amo_op;
    cbo_op_e     cbo_op;
    exc_cause_e  cause;
    vaddr_t      va;
    paddr_t      pa0;
    paddr_t      pa1;
    byte_mask_t  mask0;
    byte_mask_t  mask1;
    xdata_t      data;
  } view_t;

  // Slots read for the head copy: the head and the one after it
  localparam int unsigned Views = 2;
  localparam int unsigned ViewHead = 0;
  localparam int unsigned ViewNext = 1;

  // Step a pointer, wrapping at the depth
  function automatic sq_ptr_t ptr_add(sq_ptr_t ptr, step_t step);
    logic    [SumW-1:0] sum;
    sq_ptr_t            result;
    sum = SumW'(ptr.idx) + SumW'(step);
    if (sum >= SumW'(SQ_DEPTH)) begin
      result.idx  = sq_idx_t'(sum - SumW'(SQ_DEPTH));
      result.wrap = ~ptr.wrap;
    end else begin
      result.idx  = sq_idx_t'(sum);
      result.wrap = ptr.wrap;
    end
    return result;
  endfunction

  function automatic logic [SQ_LIMIT_W-1:0] ptr_distance(sq_ptr_t from, sq_ptr_t to);
    if (from.wrap == to.wrap) begin
      return SQ_LIMIT_W'(to.idx) - SQ_LIMIT_W'(from.idx);
    end
    return FullCount - SQ_LIMIT_W'(from.idx) + SQ_LIMIT_W'(to.idx);
  endfunction

  function automatic logic kill_covers(logic valid, kill_t kill, rob_idx_t rob);
    return valid && (rob_older(kill.rob, rob) || (kill.inclusive && (rob == kill.rob)));
  endfunction

  function automatic logic wrap_of(entry_vec_t onehot, entry_vec_t wraps);
    return (onehot & wraps) != '0;
  endfunction

  // Hold entry and pointer state
  entry_ctrl_t [  SQ_DEPTH-1:0]            ctrl_q;
  entry_ctrl_t [  SQ_DEPTH-1:0]            ctrl_d;
  entry_info_t [  SQ_DEPTH-1:0]            info_q;
  vaddr_t      [  SQ_DEPTH-1:0]            va_q;
  paddr_t      [  SQ_DEPTH-1:0]            pa0_q;
  paddr_t      [  SQ_DEPTH-1:0]            pa1_q;
  byte_mask_t  [  SQ_DEPTH-1:0]            mask0_q;
  byte_mask_t  [  SQ_DEPTH-1:0]            mask1_q;
  walk_id_t    [  SQ_DEPTH-1:0][PARTS-1:0] walk_id_q;
  xdata_t      [  SQ_DEPTH-1:0]            data_q;
  exc_cause_e  [  SQ_DEPTH-1:0]            cause_q;

  sq_ptr_t                                 head_q;
  sq_ptr_t                                 head_d;
  sq_ptr_t                                 tail_q;
  sq_ptr_t                                 tail_d;
  sq_ptr_t                                 commit_q;
  sq_ptr_t                                 commit_d;
  logic        [SQ_LIMIT_W-1:0]            count_q;
  logic        [SQ_LIMIT_W-1:0]            count_d;
  logic                                    ready_q;
  local_idx_t                              head_local;

  assign head_local = local_idx_t'(head_q.idx);

  // Entry views for the searches
  entry_vec_t                  entry_wrap;
  entry_vec_t                  entry_forwardable;
  entry_vec_t                  entry_line_op;
  entry_vec_t                  part0_live;
  entry_vec_t                  part1_live;
  entry_vec_t                  data_valid;

  // Allocate at dispatch
  logic       [DISPATCH_W-1:0] alloc_valid;
  sq_ptr_t    [DISPATCH_W-1:0] alloc_expected;
  step_t                       alloc_count;

  always_comb begin
    alloc_count = '0;
    for (int s = 0; s < DISPATCH_W; s++) begin
      alloc_valid[s]    = disp_valid_i[s] && mop_uses_sq(disp_uop_i[s].mtype);
      alloc_expected[s] = ptr_add(tail_q, alloc_count);
      alloc_count       = alloc_count + step_t'(alloc_valid[s]);
    end
  end

  // Roll back on kill
  entry_vec_t committed;
  entry_vec_t killed;
  logic       kill_any;
  sq_ptr_t    kill_tail;
  entry_vec_t kill_first;
  local_idx_t kill_local;

  assign commit_d = ptr_add(commit_q, step_t'(commit_count_i));

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      committed[i] = sq_ptr_older('{wrap: ctrl_q[i].wrap, idx: sq_idx_t'(i)}, commit_d);
      killed[i] = ctrl_q[i].valid && !committed[i] &&
          kill_covers(kill_valid_i, kill_i, info_q[i].rob);
    end
  end

  // Find the oldest killed entry, the new tail
  sfl_bit_pick_from #(
    .N(SQ_DEPTH)
  ) u_kill_pick (
    .vec_i   (killed),
    .start_i (head_local),
    .onehot_o(kill_first),
    .found_o (kill_any)
  );

  sfl_onehot_encode #(
    .N(SQ_DEPTH)
  ) u_kill_encode (
    .onehot_i(kill_first),
    .index_o (kill_local)
  );

  always_comb begin
    kill_tail.idx  = sq_idx_t'(kill_local);
    kill_tail.wrap = (kill_tail.idx >= head_q.idx) ? head_q.wrap : ~head_q.wrap;
  end

  // Take the store pipe result in E3
  pipe_e3_t st_e3;
  sq_idx_t  st_idx;
  logic     st_half;
  logic     st_live;
  fault_t   st_fault_code;
  logic     st_fault;
  logic     st_miss;
  logic     st_walk_now;
  logic     st_write;
  logic     st_split;
  logic     st_finish;

  assign st_e3 = e3_i[STORE_PIPE];
  assign st_idx = st_e3.req.sq_ptr.idx;
  assign st_half = st_e3.req.half;
  assign st_live = st_e3.req.valid && (st_idx <= LastIdx) && ctrl_q[st_idx].valid &&
      !ctrl_q[st_idx].done && !kill_covers(
      kill_valid_i, kill_i, st_e3.req.rob
  );
  assign st_fault_code = st_e3.fault.valid ? st_e3.fault : st_e3.req.fault;
  assign st_fault = st_live && st_fault_code.valid;
  assign st_miss = st_live && !st_fault_code.valid && st_e3.tlb_miss;
  assign st_walk_now = st_miss && walk_done_i.valid && (walk_done_i.walk_id == st_e3.walk_id);
  assign st_write = st_live && !st_fault_code.valid && !st_e3.tlb_miss;
  assign st_split = st_e3.req.split && (ctrl_q[st_idx].mtype != MOP_CBO);
  assign st_finish = st_fault || (st_write && (st_half || !st_split));

  // Take AMO, LR and SC addresses from the load pipes
  logic    [ADDR_PIPES-1:0] wr_valid;
  logic    [ADDR_PIPES-1:0] wr_fwd_valid;
  sq_idx_t [ADDR_PIPES-1:0] wr_idx;
  logic    [ADDR_PIPES-1:0] wr_half;
  paddr_t  [ADDR_PIPES-1:0] wr_pa;
  byte_mask_t [ADDR_PIPES-1:0] wr_mask;
  logic    [ADDR_PIPES-1:0] wr_line_op;
  logic    [LOAD_PIPES-1:0] atomic_live;
  logic    [LOAD_PIPES-1:0] atomic_fault;
  fault_t  [LOAD_PIPES-1:0] atomic_cause;

  // Record the fault of an AMO, LR or SC for the atomics unit to report
  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      atomic_live[p] = e3_i[p].req.valid &&
          (e3_i[p].req.mtype inside {MOP_AMO, MOP_LR, MOP_SC}) &&
          (e3_i[p].req.sq_ptr.idx <= LastIdx) && ctrl_q[e3_i[p].req.sq_ptr.idx].valid &&
          !kill_covers(kill_valid_i, kill_i, e3_i[p].req.rob);
      if (e3_i[p].req.fault.valid) begin
        atomic_cause[p] = e3_i[p].req.fault;
      end else if (e3_i[p].fault.valid) begin
        atomic_cause[p] = e3_i[p].fault;
      end else begin
        atomic_cause[p].valid = !e3_i[p].tlb_miss && !e3_i[p].cacheable;
        atomic_cause[p].cause = (e3_i[p].req.mtype == MOP_LR) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      end
      atomic_fault[p] = atomic_live[p] && atomic_cause[p].valid;
    end
  end

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      wr_idx[p] = e3_i[p].req.sq_ptr.idx;
      wr_half[p] = 1'b0;
      wr_pa[p] = e3_i[p].pa;
      wr_mask[p] = e3_i[p].req.mask;
      wr_valid[p] = e3_i[p].req.valid &&
          (e3_i[p].req.mtype inside {MOP_AMO, MOP_LR, MOP_SC}) && (wr_idx[p] <= LastIdx) &&
          ctrl_q[wr_idx[p]].valid && !e3_i[p].tlb_miss && !atomic_cause[p].valid &&
          !kill_covers(kill_valid_i, kill_i, e3_i[p].req.rob);
      wr_line_op[p] = 1'b0;
    end
    wr_valid[STORE_PIPE]   = st_write;
    wr_idx[STORE_PIPE]     = st_idx;
    wr_half[STORE_PIPE]    = st_half;
    wr_pa[STORE_PIPE]      = st_e3.pa;
    wr_mask[STORE_PIPE]    = st_e3.req.mask;
    wr_line_op[STORE_PIPE] = (ctrl_q[st_idx].mtype == MOP_CBO);
  end

  // Leave line operations that carry no data out of the forwarding search,
  // because a younger load of their line is free to read it before or after
  always_comb begin
    wr_fwd_valid = wr_valid;
    if (ctrl_q[st_idx].no_data) begin
      wr_fwd_valid[STORE_PIPE] = 1'b0;
    end
  end

  // Accept store data
  logic std_fire;

  assign std_ready_o = ready_q;
  assign std_fire    = std_valid_i && ready_q && (std_i.sq_idx <= LastIdx);

  // Pick a part to replay, oldest first
  entry_vec_t replay_request;
  entry_vec_t replay_pick;
  logic       replay_found;
  local_idx_t replay_local;
  sq_idx_t    replay_idx;
  logic       replay_half;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      replay_request[i] = (ctrl_q[i].replay != '0) && !killed[i];
    end
  end

  sfl_bit_pick_from #(
    .N(SQ_DEPTH)
  ) u_replay_pick (
    .vec_i   (replay_request),
    .start_i (head_local),
    .onehot_o(replay_pick),
    .found_o (replay_found)
  );

  sfl_onehot_encode #(
    .N(SQ_DEPTH)
  ) u_replay_encode (
    .onehot_i(replay_pick),
    .index_o (replay_local)
  );

  assign replay_idx  = sq_idx_t'(replay_local);
  assign replay_half = !ctrl_q[replay_idx].replay[0];

  // Pick a delayed AMO, LR or SC address event when the store pipe is idle
  entry_vec_t addr_evt_request;
  entry_vec_t addr_evt_first;
  entry_vec_t addr_evt_pick;
  logic       addr_evt_found;
  local_idx_t addr_evt_local;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      addr_evt_request[i] = ctrl_q[i].addr_evt && !killed[i];
    end
  end

  sfl_bit_pick_from #(
    .N(SQ_DEPTH)
  ) u_addr_evt_pick (
    .vec_i   (addr_evt_request),
    .start_i (head_local),
    .onehot_o(addr_evt_first),
    .found_o (addr_evt_found)
  );

  sfl_onehot_encode #(
    .N(SQ_DEPTH)
  ) u_addr_evt_encode (
    .onehot_i(addr_evt_first),
    .index_o (addr_evt_local)
  );

  assign addr_evt_pick = st_write ? '0 : addr_evt_first;

  // Move committed entries to the SB. The head entry is read from its copy.
  entry_vec_t  [Views-1:0] view_sel_q;
  sq_idx_t     [Views-1:0] view_idx_q;
  view_t                   head_view_q;
  entry_ctrl_t             head_ctrl;
  logic                    head_committed;
  logic                    head_split;
  logic                    head_last;
  logic                    head_fence;
  xdata_t                  head_lanes;
  logic                    head_ready;
  logic                    move_fire;
  logic                    move_last;
  logic                    head_atomic;
  logic                    atomic_free;
  logic                    head_leave;

  assign head_ctrl      = head_view_q.ctrl;
  assign head_committed = (commit_q != head_q);
  assign head_split     = (head_ctrl.mtype == MOP_STORE) && head_ctrl.split;
  assign head_last      = !head_split || head_ctrl.moved;
  assign head_fence     = head_ctrl.mtype inside {MOP_FENCE, MOP_FENCE_TSO};

  // Hold AMO, LR and SC at the head for the AMO unit
  always_comb begin
    unique case (head_ctrl.mtype)
      MOP_STORE: begin
        head_ready = head_ctrl.data_valid && head_ctrl.addr_valid[0] &&
            (!head_ctrl.split || head_ctrl.addr_valid[1]);
      end
      MOP_CBO: head_ready = head_ctrl.addr_valid[0];
      MOP_FENCE, MOP_FENCE_TSO: head_ready = sb_empty_i;
      default: head_ready = 1'b0;
    endcase
  end

  assign sb_write_valid_o = head_ctrl.valid && head_committed && head_ready;
  assign move_fire = sb_write_valid_o && sb_write_ready_i;
  assign move_last = move_fire && head_last;

  // Hand an AMO, LR or SC at the head to the atomics unit, which frees it
  // once it has performed or failed, or once its reported fault is committed
  assign head_atomic = head_ctrl.valid && (head_ctrl.mtype inside {MOP_AMO, MOP_LR, MOP_SC});
  assign amo_head_valid_o = head_atomic && (head_ctrl.faulted || (head_committed &&
      head_ctrl.addr_valid[0] && (head_ctrl.data_valid || (head_ctrl.mtype == MOP_LR))));
  assign atomic_free = amo_head_valid_o && amo_head_done_i;
  assign head_leave = move_last || atomic_free;

  always_comb begin
    amo_head_o             = '0;
    amo_head_o.mtype       = head_ctrl.mtype;
    amo_head_o.amo_op      = head_view_q.amo_op;
    amo_head_o.size        = head_view_q.size;
    amo_head_o.committed   = head_committed;
    amo_head_o.fault.valid = head_ctrl.faulted;
    amo_head_o.fault.cause = head_view_q.cause;
    amo_head_o.rob         = head_view_q.rob;
    amo_head_o.sq_ptr      = head_q;
    amo_head_o.pa          = head_view_q.pa0;
    amo_head_o.va          = head_view_q.va;
    amo_head_o.data        = head_view_q.data;
  end

  // Move the store data to its byte lanes in the word
  sfl_lane_rotate #(
    .LANES (WORD_BYTES),
    .LANE_W(8)
  ) u_head_lanes (
    .data_i (head_view_q.data),
    .shift_i(head_view_q.pa0[WORD_OFF_W-1:0]),
    .data_o (head_lanes)
  );

  always_comb begin
    sb_write_o             = '0;
    sb_write_o.mtype       = head_ctrl.mtype;
    sb_write_o.cbo_op      = head_view_q.cbo_op;
    sb_write_o.epoch_close = head_fence || head_ctrl.no_data;
    sb_write_o.data        = head_lanes;
    if (head_split && head_ctrl.moved) begin
      sb_write_o.pa   = {head_view_q.pa1[PA_W-1:WORD_OFF_W], WORD_OFF_W'(0)};
      sb_write_o.mask = head_view_q.mask1;
    end else if (!head_fence) begin
      sb_write_o.pa   = {head_view_q.pa0[PA_W-1:WORD_OFF_W], WORD_OFF_W'(0)};
      sb_write_o.mask = head_view_q.mask0;
    end
  end

  // Update entries
  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      entry_ctrl_t entry;
      entry = ctrl_q[i];

      // Wake parts whose walk finished
      for (int h = 0; h < PARTS; h++) begin
        if (entry.walk_wait[h] && walk_done_i.valid &&
            (walk_done_i.walk_id == walk_id_q[i][h])) begin
          entry.walk_wait[h] = 1'b0;
          entry.replay[h]    = 1'b1;
        end
      end

      // Clear the replay and address event sent now
      if (replay_pick[i]) begin
        entry.replay[replay_half] = 1'b0;
      end
      if (addr_evt_pick[i]) begin
        entry.addr_evt = 1'b0;
      end

      // Record the store pipe outcome
      if (st_live && (st_idx == sq_idx_t'(i))) begin
        if (st_fault) begin
          entry.faulted = 1'b1;
        end else if (st_miss && st_walk_now) begin
          entry.replay[st_half] = 1'b1;
        end else if (st_miss) begin
          entry.walk_wait[st_half] = 1'b1;
        end else begin
          entry.addr_valid[st_half] = 1'b1;
          if (!st_half) begin
            entry.split     = st_split;
            entry.replay[1] = st_split;
          end
        end
        if (st_finish) begin
          entry.done = 1'b1;
        end
      end

      // Record an AMO, LR or SC address
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (wr_valid[p] && (wr_idx[p] == sq_idx_t'(i))) begin
          entry.addr_valid[0] = 1'b1;
          entry.addr_evt      = 1'b1;
        end
      end

      // Record an AMO, LR or SC fault
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (atomic_fault[p] && (e3_i[p].req.sq_ptr.idx == sq_idx_t'(i))) begin
          entry.faulted = 1'b1;
        end
      end

      // Free an atomic that has finished
      if (atomic_free && view_sel_q[ViewHead][i]) begin
        entry = '0;
      end

      // Free the entry or mark part 0 moved
      if (move_fire && view_sel_q[ViewHead][i]) begin
        if (head_last) begin
          entry = '0;
        end else begin
          entry.moved = 1'b1;
        end
      end

      // Allocate
      for (int s = 0; s < DISPATCH_W; s++) begin
        if (alloc_valid[s] && (disp_uop_i[s].sq_ptr.idx == sq_idx_t'(i))) begin
          entry         = '0;
          entry.valid   = 1'b1;
          entry.wrap    = disp_uop_i[s].sq_ptr.wrap;
          entry.mtype   = disp_uop_i[s].mtype;
          entry.aq      = disp_uop_i[s].aq;
          entry.no_data = (disp_uop_i[s].mtype == MOP_CBO) && (disp_uop_i[s].cbo_op != CBO_ZERO);
        end
      end

      // Mark data, also for an entry allocated now
      if (std_fire && (std_i.sq_idx == sq_idx_t'(i)) && entry.valid) begin
        entry.data_valid = 1'b1;
      end

      if (killed[i]) begin
        entry = '0;
      end
      ctrl_d[i] = entry;
    end
  end

  // Advance pointers
  always_comb begin
    head_d  = head_leave ? ptr_add(head_q, step_t'(1)) : head_q;
    tail_d  = kill_any ? kill_tail : ptr_add(tail_q, alloc_count);
    count_d = ptr_distance(head_d, tail_d);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q   <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      commit_q <= '0;
      count_q  <= '0;
      ready_q  <= 1'b0;
    end else begin
      ctrl_q   <= ctrl_d;
      head_q   <= head_d;
      tail_q   <= tail_d;
      commit_q <= commit_d;
      count_q  <= count_d;
      ready_q  <= 1'b1;
    end
  end

  // Write payload
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      for (int s = 0; s < DISPATCH_W; s++) begin
        if (alloc_valid[s] && (disp_uop_i[s].sq_ptr.idx == sq_idx_t'(i))) begin
          info_q[i] <= '{
              rob: disp_uop_i[s].rob,
              size: disp_uop_i[s].size,
              is_unsigned: disp_uop_i[s].is_unsigned,
              rl: disp_uop_i[s].rl,
              amo_op: disp_uop_i[s].amo_op,
              cbo_op: disp_uop_i[s].cbo_op,
              lq_ptr: disp_uop_i[s].lq_ptr,
              pc: disp_uop_i[s].pc
          };
        end
      end
      if (st_live && (st_idx == sq_idx_t'(i))) begin
        if (!st_half) begin
          va_q[i] <= st_e3.req.va;
        end
        if (st_miss) begin
          walk_id_q[i][st_half] <= st_e3.walk_id;
        end
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (atomic_live[p] && (e3_i[p].req.sq_ptr.idx == sq_idx_t'(i))) begin
          va_q[i]    <= e3_i[p].req.va;
          cause_q[i] <= atomic_cause[p].cause;
        end
      end
      for (int w = 0; w < ADDR_PIPES; w++) begin
        if (wr_valid[w] && (wr_idx[w] == sq_idx_t'(i))) begin
          if (wr_half[w]) begin
            pa1_q[i]   <= wr_pa[w];
            mask1_q[i] <= wr_mask[w];
          end else begin
            pa0_q[i]   <= wr_pa[w];
            mask0_q[i] <= wr_mask[w];
          end
        end
      end
      if (std_fire && (std_i.sq_idx == sq_idx_t'(i))) begin
        data_q[i] <= std_i.data;
      end
    end
  end

  // Keep the head entry in flops, so that the hand-off and the atomics unit
  // never read through the entry select. The copy takes the writes to its
  // slot, and the next slot is read from the entries a cycle ahead through a
  // registered one-hot select, so the head can move on in every cycle.
  view_t [Views-1:0] view_base;
  view_t [Views-1:0] view_new;
  view_t             head_view_d;

  // Read the next slot from the entries
  always_comb begin
    view_base[ViewHead] = head_view_q;
    view_base[ViewNext] = '0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (view_sel_q[ViewNext][i]) begin
        view_base[ViewNext].rob    = view_base[ViewNext].rob | info_q[i].rob;
        view_base[ViewNext].size   = mem_size_e'(view_base[ViewNext].size | info_q[i].size);
        view_base[ViewNext].amo_op = amo_op_e'(view_base[ViewNext].amo_op | info_q[i].amo_op);
        view_base[ViewNext].cbo_op = cbo_op_e'(view_base[ViewNext].cbo_op | info_q[i].cbo_op);
        view_base[ViewNext].cause  = exc_cause_e'(view_base[ViewNext].cause | cause_q[i]);
        view_base[ViewNext].va     = view_base[ViewNext].va | va_q[i];
        view_base[ViewNext].pa0    = view_base[ViewNext].pa0 | pa0_q[i];
        view_base[ViewNext].pa1    = view_base[ViewNext].pa1 | pa1_q[i];
        view_base[ViewNext].mask0  = view_base[ViewNext].mask0 | mask0_q[i];
        view_base[ViewNext].mask1  = view_base[ViewNext].mask1 | mask1_q[i];
        view_base[ViewNext].data   = view_base[ViewNext].data | data_q[i];
      end
    end
  end

  // Apply this cycle's writes to each slot, in the order of the entry writes
  always_comb begin
    for (int v = 0; v < Views; v++) begin
      view_new[v] = view_base[v];

      view_new[v].ctrl = '0;
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (view_sel_q[v][i]) begin
          view_new[v].ctrl = view_new[v].ctrl | ctrl_d[i];
        end
      end

      for (int s = 0; s < DISPATCH_W; s++) begin
        if (alloc_valid[s] && (disp_uop_i[s].sq_ptr.idx == view_idx_q[v])) begin
          view_new[v].rob    = disp_uop_i[s].rob;
          view_new[v].size   = disp_uop_i[s].size;
          view_new[v].amo_op = disp_uop_i[s].amo_op;
          view_new[v].cbo_op = disp_uop_i[s].cbo_op;
        end
      end
      if (st_live && !st_half && (st_idx == view_idx_q[v])) begin
        view_new[v].va = st_e3.req.va;
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (atomic_live[p] && (e3_i[p].req.sq_ptr.idx == view_idx_q[v])) begin
          view_new[v].va    = e3_i[p].req.va;
          view_new[v].cause = atomic_cause[p].cause;
        end
      end
      for (int w = 0; w < ADDR_PIPES; w++) begin
        if (wr_valid[w] && (wr_idx[w] == view_idx_q[v])) begin
          if (wr_half[w]) begin
            view_new[v].pa1   = wr_pa[w];
            view_new[v].mask1 = wr_mask[w];
          end else begin
            view_new[v].pa0   = wr_pa[w];
            view_new[v].mask0 = wr_mask[w];
          end
        end
      end
      if (std_fire && (std_i.sq_idx == view_idx_q[v])) begin
        view_new[v].data = std_i.data;
      end
    end
  end

  // Step the copy and the slot selects with the head
  assign head_view_d = head_leave ? view_new[ViewNext] : view_new[ViewHead];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_view_q          <= '0;
      view_sel_q[ViewHead] <= entry_vec_t'(1);
      view_sel_q[ViewNext] <= entry_vec_t'(1) << (1 % SQ_DEPTH);
      view_idx_q[ViewHead] <= '0;
      view_idx_q[ViewNext] <= sq_idx_t'(1 % SQ_DEPTH);
    end else begin
      head_view_q <= head_view_d;
      if (head_leave) begin
        view_sel_q[ViewHead] <= view_sel_q[ViewNext];
        view_sel_q[ViewNext] <= {
          view_sel_q[ViewNext][SQ_DEPTH-2:0], view_sel_q[ViewNext][SQ_DEPTH-1]
        };
        view_idx_q[ViewHead] <= view_idx_q[ViewNext];
        view_idx_q[ViewNext] <= (view_idx_q[ViewNext] == LastIdx) ? '0 : view_idx_q[ViewNext] + 1'b1;
      end
    end
  end

  // Register events and results
  sq_event_t    data_evt_q;
  sq_event_t    addr_evt_q;
  sq_event_t    drain_evt_q;
  logic         replay_valid_q;
  pipe_replay_t replay_q;
  logic         st_done_valid_q;
  store_done_t  st_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_evt_q      <= '0;
      addr_evt_q      <= '0;
      drain_evt_q     <= '0;
      replay_valid_q  <= 1'b0;
      replay_q        <= '0;
      st_done_valid_q <= 1'b0;
      st_done_q       <= '0;
    end else begin
      data_evt_q.valid  <= std_fire && ctrl_d[std_i.sq_idx].valid;
      data_evt_q.sq_ptr <= '{wrap: ctrl_d[std_i.sq_idx].wrap, idx: std_i.sq_idx};

      if (st_write) begin
        addr_evt_q.valid  <= 1'b1;
        addr_evt_q.sq_ptr <= '{wrap: ctrl_q[st_idx].wrap, idx: st_idx};
      end else begin
        addr_evt_q.valid <= addr_evt_found;
        addr_evt_q.sq_ptr <= '{
            wrap: wrap_of(addr_evt_first, entry_wrap),
            idx: sq_idx_t'(addr_evt_local)
        };
      end

      drain_evt_q.valid <= head_leave;
      drain_evt_q.sq_ptr <= head_q;

      replay_valid_q <= replay_found;
      replay_q <= '{
          lq_idx: '0,
          sq_idx: replay_idx,
          half: replay_half,
          va: va_q[replay_idx],
          bus_error: 1'b0
      };

      st_done_valid_q <= st_finish;
      st_done_q <= '{
          rob: st_e3.req.rob,
          fault: st_fault ? st_fault_code : '0,
          tval: st_e3.req.va
      };
    end
  end

  assign data_evt_o      = data_evt_q;
  assign addr_evt_o      = addr_evt_q;
  assign drain_evt_o     = drain_evt_q;
  assign replay_valid_o  = replay_valid_q;
  assign replay_o        = replay_q;
  assign st_done_valid_o = st_done_valid_q;
  assign st_done_o       = st_done_q;
  assign sq_count_o      = count_q;
  assign commit_empty_o  = (commit_q == head_q);

  // Name the oldest entry that holds younger loads
  entry_vec_t holder;
  entry_vec_t holder_first;
  logic       holder_found;
  local_idx_t holder_local;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      unique case (ctrl_q[i].mtype)
        MOP_FENCE, MOP_FENCE_TSO: holder[i] = ctrl_q[i].valid;
        MOP_AMO: holder[i] = ctrl_q[i].valid && (ctrl_q[i].aq || (active_cfg_i.model == MODEL_TSO));
        // An LR reads its line only at the head, so every younger load waits
        MOP_LR: holder[i] = ctrl_q[i].valid;
        MOP_SC: holder[i] = ctrl_q[i].valid && ctrl_q[i].aq;
        default: holder[i] = 1'b0;
      endcase
    end
  end

  sfl_bit_pick_from #(
    .N(SQ_DEPTH)
  ) u_holder_pick (
    .vec_i   (holder),
    .start_i (head_local),
    .onehot_o(holder_first),
    .found_o (holder_found)
  );

  sfl_onehot_encode #(
    .N(SQ_DEPTH)
  ) u_holder_encode (
    .onehot_i(holder_first),
    .index_o (holder_local)
  );

  assign order_block_o.valid = holder_found;
  assign order_block_o.sq_ptr = '{
          wrap: wrap_of(holder_first, entry_wrap),
          idx: sq_idx_t'(holder_local)
      };

  // Read info and PC
  sq_idx_t info_idx;

  assign info_idx = (info_idx_i <= LastIdx) ? info_idx_i : '0;

  always_comb begin
    info_o             = '0;
    info_o.rob         = info_q[info_idx].rob;
    info_o.mtype       = ctrl_q[info_idx].mtype;
    info_o.size        = info_q[info_idx].size;
    info_o.is_unsigned = info_q[info_idx].is_unsigned;
    info_o.aq          = ctrl_q[info_idx].aq;
    info_o.rl          = info_q[info_idx].rl;
    info_o.amo_op      = info_q[info_idx].amo_op;
    info_o.cbo_op      = info_q[info_idx].cbo_op;
    info_o.lq_ptr      = info_q[info_idx].lq_ptr;
    info_o.sq_ptr      = '{wrap: ctrl_q[info_idx].wrap, idx: info_idx};
    info_o.order_wait  = 1'b0;
    info_o.fwd_disable = active_cfg_i.fwd_disable;
  end

  assign pc_read_o = (pc_read_idx_i <= LastIdx) ? info_q[pc_read_idx_i].pc : '0;

  // Search for forwarding, one per load pipe
  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      logic source;
      source = ctrl_q[i].valid && !ctrl_q[i].no_data &&
          (ctrl_q[i].mtype inside {MOP_STORE, MOP_AMO, MOP_SC, MOP_CBO});
      entry_wrap[i] = ctrl_q[i].wrap;
      entry_forwardable[i] = (ctrl_q[i].mtype == MOP_STORE) && !ctrl_q[i].split;
      entry_line_op[i] = (ctrl_q[i].mtype == MOP_CBO);
      part0_live[i] = source && ctrl_q[i].addr_valid[0] && !ctrl_q[i].moved;
      part1_live[i] = source && ctrl_q[i].addr_valid[1];
      data_valid[i] = ctrl_q[i].data_valid;
    end
  end

  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_fwd
    sfl_sq_fwd #(
      .SQ_DEPTH   (SQ_DEPTH),
      .WRITE_PORTS(ADDR_PIPES)
    ) u_fwd (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .e2_i               (e2_i[p]),
      .e3_i               (e3_i[p]),
      .entry_wrap_i       (entry_wrap),
      .entry_forwardable_i(entry_forwardable),
      .entry_line_op_i    (entry_line_op),
      .part0_live_i       (part0_live),
      .part1_live_i       (part1_live),
      .part0_pa_i         (pa0_q),
      .part1_pa_i         (pa1_q),
      .part0_mask_i       (mask0_q),
      .part1_mask_i       (mask1_q),
      .data_valid_i       (data_valid),
      .data_i             (data_q),
      .wr_valid_i         (wr_fwd_valid),
      .wr_idx_i           (wr_idx),
      .wr_half_i          (wr_half),
      .wr_pa_i            (wr_pa),
      .wr_mask_i          (wr_mask),
      .wr_line_op_i       (wr_line_op),
      .fwd_o              (fwd_o[p])
    );
  end

  // Sink unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{active_cfg_i.mdp_disable, active_cfg_i.lq_limit,
                           active_cfg_i.sq_limit, active_cfg_i.mshr_limit,
                           active_cfg_i.way_enable, e2_i[STORE_PIPE], st_e3.cacheable};

  // Checks
`ifndef SYNTHESIS
  logic alloc_at_tail;
  logic uncommitted_ok;

  always_comb begin
    alloc_at_tail = 1'b1;
    for (int s = 0; s < DISPATCH_W; s++) begin
      if (alloc_valid[s] && (disp_uop_i[s].sq_ptr != alloc_expected[s])) begin
        alloc_at_tail = 1'b0;
      end
    end
  end

  assign uncommitted_ok = (SQ_LIMIT_W'(commit_count_i) <= ptr_distance(commit_q, tail_q));

  // Compare the head copy with the entry, field by field where written
  logic head_info_match;
  logic head_addr_match;
  logic head_data_match;

  always_comb begin
    head_info_match = (head_view_q.rob == info_q[head_q.idx].rob) &&
        (head_view_q.size == info_q[head_q.idx].size) &&
        (head_view_q.amo_op == info_q[head_q.idx].amo_op) &&
        (head_view_q.cbo_op == info_q[head_q.idx].cbo_op);
    head_addr_match = 1'b1;
    if (head_ctrl.addr_valid[0] && ((head_view_q.pa0 != pa0_q[head_q.idx]) ||
                                    (head_view_q.mask0 != mask0_q[head_q.idx]))) begin
      head_addr_match = 1'b0;
    end
    if (head_ctrl.addr_valid[1] && ((head_view_q.pa1 != pa1_q[head_q.idx]) ||
                                    (head_view_q.mask1 != mask1_q[head_q.idx]))) begin
      head_addr_match = 1'b0;
    end
    if ((head_ctrl.addr_valid[0] || head_ctrl.faulted) &&
        (head_view_q.va != va_q[head_q.idx])) begin
      head_addr_match = 1'b0;
    end
    head_data_match = (head_view_q.data == data_q[head_q.idx]);
  end
`endif

  `SFL_ASSERT_INIT(a_depth_range, (SQ_DEPTH >= 2) && (SQ_DEPTH <= SQ_DEPTH_MAX))
  `SFL_ASSERT_INIT(a_lq_depth_range, LQ_DEPTH <= LQ_DEPTH_MAX)
  `SFL_ASSERT(a_alloc_at_tail, alloc_at_tail)
  `SFL_ASSERT(a_alloc_fits,
              (disp_valid_i != '0) |-> (SQ_LIMIT_W'(alloc_count) <= FullCount - count_q))
  `SFL_ASSERT(a_no_alloc_in_kill, kill_valid_i |-> (alloc_valid == '0))
  `SFL_ASSERT(a_commit_within_tail, uncommitted_ok)
  `SFL_ASSERT(a_commit_not_killed, (killed & committed) == '0)
  `SFL_ASSERT(a_pointers_in_range,
              (head_q.idx <= LastIdx) && (tail_q.idx <= LastIdx) && (commit_q.idx <= LastIdx))
  `SFL_ASSERT(a_count_in_range, count_q <= FullCount)
  `SFL_ASSERT(a_count_matches_pointers, count_q == ptr_distance(head_q, tail_q))
  `SFL_ASSERT(a_commit_behind_tail, ptr_distance(head_q, commit_q) <= count_q)
  `SFL_ASSERT(a_head_valid, (count_q != '0) |-> head_ctrl.valid)
  `SFL_ASSERT(a_head_slot, view_idx_q[ViewHead] == head_q.idx)
  `SFL_ASSERT(a_head_slot_onehot, view_sel_q[ViewHead] == (entry_vec_t'(1) << head_q.idx))
  `SFL_ASSERT(a_head_copy_ctrl, head_ctrl == ctrl_q[head_q.idx])
  // The payload checks are left out of the hand-off proof, whose own checks
  // compare every store handed off with the store the core issued
`ifndef FORMAL
  `SFL_ASSERT(a_head_copy_info, head_ctrl.valid |-> head_info_match)
  `SFL_ASSERT(a_head_copy_addr, head_ctrl.valid |-> head_addr_match)
  `SFL_ASSERT(a_head_copy_data, (head_ctrl.valid && head_ctrl.data_valid) |-> head_data_match)
`endif
  `SFL_ASSERT(a_committed_head_no_fault,
              (head_committed && head_ctrl.valid && !head_atomic) |-> !head_ctrl.faulted)
  `SFL_ASSERT(a_atomic_free_at_head, amo_head_done_i |-> amo_head_valid_o)
  `SFL_ASSERT(a_atomic_not_moved, move_fire |-> !head_atomic)
  `SFL_ASSERT(a_std_live_entry, std_fire |-> (ctrl_q[std_i.sq_idx].valid || (alloc_valid != '0)))
  `SFL_ASSERT(a_std_ready_after_reset, $past(rst_ni) |-> std_ready_o)
  `SFL_ASSERT(a_sb_write_stable,
              sb_write_valid_o && !sb_write_ready_i |=> sb_write_valid_o && $stable(sb_write_o))
  `SFL_ASSERT(a_store_pass_once,
              (st_e3.req.valid && st_live) |-> !ctrl_q[st_idx].addr_valid[st_half])
  `SFL_ASSERT_ONEHOT0(a_replay_onehot, replay_pick)
  `SFL_ASSERT_ONEHOT0(a_addr_evt_onehot, addr_evt_pick)
  `SFL_ASSERT_ONEHOT0(a_holder_onehot, holder_first)
  `SFL_ASSERT_ONEHOT0(a_kill_onehot, kill_first)
  `SFL_ASSERT(a_kill_suffix, kill_any |-> (ptr_distance(head_q, kill_tail) + SQ_LIMIT_W'($countones
                             (killed)) == count_q))
  `SFL_ASSERT_KNOWN(a_control_known, {sb_write_valid_o, replay_valid_o, st_done_valid_o, count_q})

endmodule
