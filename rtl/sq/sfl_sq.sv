// Store queue
module sfl_sq
  import sfl_pkg::*;
  import sfl_sq_pkg::*;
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
  localparam int unsigned SumW = SQ_IDX_W + 1;
  localparam int unsigned StepW = $clog2(DISPATCH_W + 1);
  localparam int unsigned LocalIdxW = (SQ_DEPTH > 1) ? $clog2(SQ_DEPTH) : 1;
  localparam sq_idx_t LastIdx = sq_idx_t'(SQ_DEPTH - 1);
  localparam logic [SQ_LIMIT_W-1:0] FullCount = SQ_LIMIT_W'(SQ_DEPTH);

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;
  typedef logic [StepW-1:0] step_t;
  typedef logic [LocalIdxW-1:0] local_idx_t;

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

  // Entry views for the searches
  entry_vec_t                              entry_wrap;
  entry_vec_t                              entry_forwardable;
  entry_vec_t                              entry_line_op;
  entry_vec_t                              part0_live;
  entry_vec_t                              part1_live;
  entry_vec_t                              data_valid;

  // Allocate at dispatch
  logic        [DISPATCH_W-1:0]            alloc_valid;
  sq_ptr_t     [DISPATCH_W-1:0]            alloc_expected;
  step_t                                   alloc_count;

  always_comb begin
    alloc_count = '0;
    for (int s = 0; s < DISPATCH_W; s++) begin
      alloc_valid[s]    = disp_valid_i[s] && mop_uses_sq(disp_uop_i[s].mtype);
      alloc_expected[s] = ptr_add(tail_q, alloc_count);
      alloc_count       = alloc_count + step_t'(alloc_valid[s]);
    end
  end

  // Roll back on kill
  entry_vec_t killed;
  logic       kill_any;
  sq_ptr_t    kill_tail;

  assign commit_d = ptr_add(commit_q, step_t'(commit_count_i));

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

  // Pick kills, replays, address events and load holders, oldest first
  entry_vec_t replay_pick;
  logic       replay_found;
  sq_idx_t    replay_idx;
  logic       replay_half;
  entry_vec_t addr_evt_first;
  entry_vec_t addr_evt_pick;
  logic       addr_evt_found;
  local_idx_t addr_evt_local;
  entry_vec_t holder_first;
  logic       holder_found;
  local_idx_t holder_local;

  sfl_sq_pick #(
    .SQ_DEPTH(SQ_DEPTH)
  ) u_pick (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ctrl_i          (ctrl_q),
    .info_i          (info_q),
    .head_i          (head_q),
    .commit_next_i   (commit_d),
    .kill_valid_i    (kill_valid_i),
    .kill_i          (kill_i),
    .st_write_i      (st_write),
    .tso_i           (active_cfg_i.model == MODEL_TSO),
    .killed_o        (killed),
    .kill_any_o      (kill_any),
    .kill_tail_o     (kill_tail),
    .replay_pick_o   (replay_pick),
    .replay_found_o  (replay_found),
    .replay_idx_o    (replay_idx),
    .replay_half_o   (replay_half),
    .addr_evt_first_o(addr_evt_first),
    .addr_evt_pick_o (addr_evt_pick),
    .addr_evt_found_o(addr_evt_found),
    .addr_evt_local_o(addr_evt_local),
    .holder_first_o  (holder_first),
    .holder_found_o  (holder_found),
    .holder_local_o  (holder_local)
  );

  // Move committed entries to the SB from the head copy
  entry_vec_t head_sel;
  logic       head_last;
  logic       move_fire;
  logic       atomic_free;
  logic       head_leave;

  sfl_sq_head #(
    .SQ_DEPTH(SQ_DEPTH)
  ) u_head (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .head_i          (head_q),
    .commit_i        (commit_q),
    .count_i         (count_q),
    .ctrl_i          (ctrl_q),
    .ctrl_next_i     (ctrl_d),
    .info_i          (info_q),
    .cause_i         (cause_q),
    .va_i            (va_q),
    .pa0_i           (pa0_q),
    .pa1_i           (pa1_q),
    .mask0_i         (mask0_q),
    .mask1_i         (mask1_q),
    .data_i          (data_q),
    .alloc_valid_i   (alloc_valid),
    .disp_uop_i      (disp_uop_i),
    .st_live_i       (st_live),
    .st_half_i       (st_half),
    .st_idx_i        (st_idx),
    .st_va_i         (st_e3.req.va),
    .e3_i            (e3_i),
    .atomic_live_i   (atomic_live),
    .atomic_cause_i  (atomic_cause),
    .wr_valid_i      (wr_valid),
    .wr_idx_i        (wr_idx),
    .wr_half_i       (wr_half),
    .wr_pa_i         (wr_pa),
    .wr_mask_i       (wr_mask),
    .std_fire_i      (std_fire),
    .std_i           (std_i),
    .sb_empty_i      (sb_empty_i),
    .sb_write_valid_o(sb_write_valid_o),
    .sb_write_ready_i(sb_write_ready_i),
    .sb_write_o      (sb_write_o),
    .amo_head_valid_o(amo_head_valid_o),
    .amo_head_o      (amo_head_o),
    .amo_head_done_i (amo_head_done_i),
    .head_sel_o      (head_sel),
    .head_last_o     (head_last),
    .move_fire_o     (move_fire),
    .atomic_free_o   (atomic_free),
    .head_leave_o    (head_leave)
  );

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
      if (atomic_free && head_sel[i]) begin
        entry = '0;
      end

      // Free the entry or mark part 0 moved
      if (move_fire && head_sel[i]) begin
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

  assign data_evt_o = data_evt_q;
  assign addr_evt_o = addr_evt_q;
  assign drain_evt_o = drain_evt_q;
  assign replay_valid_o = replay_valid_q;
  assign replay_o = replay_q;
  assign st_done_valid_o = st_done_valid_q;
  assign st_done_o = st_done_q;
  assign sq_count_o = count_q;
  assign commit_empty_o = (commit_q == head_q);

  // Name the oldest entry that holds younger loads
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

`endif

  `SFL_ASSERT_INIT(a_depth_range, (SQ_DEPTH >= 2) && (SQ_DEPTH <= SQ_DEPTH_MAX))
  `SFL_ASSERT_INIT(a_lq_depth_range, LQ_DEPTH <= LQ_DEPTH_MAX)
  `SFL_ASSERT(a_alloc_at_tail, alloc_at_tail)
  `SFL_ASSERT(a_alloc_fits,
              (disp_valid_i != '0) |-> (SQ_LIMIT_W'(alloc_count) <= FullCount - count_q))
  `SFL_ASSERT(a_no_alloc_in_kill, kill_valid_i |-> (alloc_valid == '0))
  `SFL_ASSERT(a_commit_within_tail, uncommitted_ok)
  `SFL_ASSERT(a_pointers_in_range,
              (head_q.idx <= LastIdx) && (tail_q.idx <= LastIdx) && (commit_q.idx <= LastIdx))
  `SFL_ASSERT(a_count_in_range, count_q <= FullCount)
  `SFL_ASSERT(a_count_matches_pointers, count_q == ptr_distance(head_q, tail_q))
  `SFL_ASSERT(a_commit_behind_tail, ptr_distance(head_q, commit_q) <= count_q)
  `SFL_ASSERT(a_std_live_entry, std_fire |-> (ctrl_q[std_i.sq_idx].valid || (alloc_valid != '0)))
  `SFL_ASSERT(a_std_ready_after_reset, $past(rst_ni) |-> std_ready_o)
  `SFL_ASSERT(a_store_pass_once,
              (st_e3.req.valid && st_live) |-> !ctrl_q[st_idx].addr_valid[st_half])
  `SFL_ASSERT(a_kill_suffix, kill_any |-> (ptr_distance(head_q, kill_tail) + SQ_LIMIT_W'($countones
                             (killed)) == count_q))
  `SFL_ASSERT_KNOWN(a_control_known, {sb_write_valid_o, replay_valid_o, st_done_valid_o, count_q})

endmodule
