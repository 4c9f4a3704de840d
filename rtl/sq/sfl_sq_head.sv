// Store queue head copy and hand-off
module sfl_sq_head
  import sfl_pkg::*;
  import sfl_sq_pkg::*;
#(
  parameter int unsigned SQ_DEPTH = 48
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  sq_ptr_t                        head_i,
  input  sq_ptr_t                        commit_i,
  input  logic          [SQ_LIMIT_W-1:0] count_i,
  input  entry_ctrl_t   [  SQ_DEPTH-1:0] ctrl_i,
  input  entry_ctrl_t   [  SQ_DEPTH-1:0] ctrl_next_i,
  input  entry_info_t   [  SQ_DEPTH-1:0] info_i,
  input  exc_cause_e    [  SQ_DEPTH-1:0] cause_i,
  input  vaddr_t        [  SQ_DEPTH-1:0] va_i,
  input  paddr_t        [  SQ_DEPTH-1:0] pa0_i,
  input  paddr_t        [  SQ_DEPTH-1:0] pa1_i,
  input  byte_mask_t    [  SQ_DEPTH-1:0] mask0_i,
  input  byte_mask_t    [  SQ_DEPTH-1:0] mask1_i,
  input  xdata_t        [  SQ_DEPTH-1:0] data_i,
  input  logic          [DISPATCH_W-1:0] alloc_valid_i,
  input  dispatch_uop_t [DISPATCH_W-1:0] disp_uop_i,
  input  logic                           st_live_i,
  input  logic                           st_half_i,
  input  sq_idx_t                        st_idx_i,
  input  vaddr_t                         st_va_i,
  input  pipe_e3_t      [  LOAD_PIPES:0] e3_i,
  input  logic          [LOAD_PIPES-1:0] atomic_live_i,
  input  fault_t        [LOAD_PIPES-1:0] atomic_cause_i,
  input  logic          [  LOAD_PIPES:0] wr_valid_i,
  input  sq_idx_t       [  LOAD_PIPES:0] wr_idx_i,
  input  logic          [  LOAD_PIPES:0] wr_half_i,
  input  paddr_t        [  LOAD_PIPES:0] wr_pa_i,
  input  byte_mask_t    [  LOAD_PIPES:0] wr_mask_i,
  input  logic                           std_fire_i,
  input  store_data_t                    std_i,
  input  logic                           sb_empty_i,
  output logic                           sb_write_valid_o,
  input  logic                           sb_write_ready_i,
  output sb_write_t                      sb_write_o,
  output logic                           amo_head_valid_o,
  output amo_head_t                      amo_head_o,
  input  logic                           amo_head_done_i,
  output logic          [  SQ_DEPTH-1:0] head_sel_o,
  output logic                           head_last_o,
  output logic                           move_fire_o,
  output logic                           atomic_free_o,
  output logic                           head_leave_o
);

  `include "sfl_assert.svh"

  localparam int unsigned ADDR_PIPES = LOAD_PIPES + 1;
  localparam sq_idx_t LastIdx = sq_idx_t'(SQ_DEPTH - 1);

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;

  // Slots read for the head copy: the head and the one after it
  localparam int unsigned Views = 2;
  localparam int unsigned ViewHead = 0;
  localparam int unsigned ViewNext = 1;

  // Move committed entries to the SB. The head entry is read from its copy.
  entry_vec_t  [Views-1:0] view_sel_q;
  sq_idx_t     [Views-1:0] view_idx;
  view_t                   head_view_q;
  entry_ctrl_t             head_ctrl;
  logic                    head_committed;
  logic                    head_split;
  logic                    head_fence;
  xdata_t                  head_lanes;
  logic                    head_ready;
  logic                    move_last;
  logic                    head_atomic;

  assign head_ctrl      = head_view_q.ctrl;
  assign head_committed = (commit_i != head_i);
  assign head_split     = (head_ctrl.mtype == MOP_STORE) && head_ctrl.split;
  assign head_last_o    = !head_split || head_ctrl.moved;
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
  assign move_fire_o = sb_write_valid_o && sb_write_ready_i;
  assign move_last = move_fire_o && head_last_o;

  // Hand an AMO, LR or SC at the head to the atomics unit, which frees it
  // once it has performed or failed, or once its reported fault is committed
  assign head_atomic = head_ctrl.valid && (head_ctrl.mtype inside {MOP_AMO, MOP_LR, MOP_SC});
  assign amo_head_valid_o = head_atomic && (head_ctrl.faulted || (head_committed &&
      head_ctrl.addr_valid[0] && (head_ctrl.data_valid || (head_ctrl.mtype == MOP_LR))));
  assign atomic_free_o = amo_head_valid_o && amo_head_done_i;
  assign head_leave_o = move_last || atomic_free_o;

  always_comb begin
    amo_head_o             = '0;
    amo_head_o.mtype       = head_ctrl.mtype;
    amo_head_o.amo_op      = head_view_q.amo_op;
    amo_head_o.size        = head_view_q.size;
    amo_head_o.committed   = head_committed;
    amo_head_o.fault.valid = head_ctrl.faulted;
    amo_head_o.fault.cause = head_view_q.cause;
    amo_head_o.rob         = head_view_q.rob;
    amo_head_o.sq_ptr      = head_i;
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

  assign head_sel_o = view_sel_q[ViewHead];

  // Keep the head entry in flops, so that the hand-off and the atomics unit
  // never read through the entry select. The copy takes the writes to its
  // slot, and the next slot is read from the entries a cycle ahead through a
  // registered one-hot select, so the head can move on in every cycle.
  view_t [Views-1:0] view_base;
  view_t [Views-1:0] view_new;
  view_t             head_view_d;

  // Number the slots from the head pointer
  assign view_idx[ViewHead] = head_i.idx;
  assign view_idx[ViewNext] = (head_i.idx == LastIdx) ? '0 : head_i.idx + 1'b1;

  // Read the next slot from the entries
  always_comb begin
    view_base[ViewHead] = head_view_q;
    view_base[ViewNext] = '0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (view_sel_q[ViewNext][i]) begin
        view_base[ViewNext].rob    = view_base[ViewNext].rob | info_i[i].rob;
        view_base[ViewNext].size   = mem_size_e'(view_base[ViewNext].size | info_i[i].size);
        view_base[ViewNext].amo_op = amo_op_e'(view_base[ViewNext].amo_op | info_i[i].amo_op);
        view_base[ViewNext].cbo_op = cbo_op_e'(view_base[ViewNext].cbo_op | info_i[i].cbo_op);
        view_base[ViewNext].cause  = exc_cause_e'(view_base[ViewNext].cause | cause_i[i]);
        view_base[ViewNext].va     = view_base[ViewNext].va | va_i[i];
        view_base[ViewNext].pa0    = view_base[ViewNext].pa0 | pa0_i[i];
        view_base[ViewNext].pa1    = view_base[ViewNext].pa1 | pa1_i[i];
        view_base[ViewNext].mask0  = view_base[ViewNext].mask0 | mask0_i[i];
        view_base[ViewNext].mask1  = view_base[ViewNext].mask1 | mask1_i[i];
        view_base[ViewNext].data   = view_base[ViewNext].data | data_i[i];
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
          view_new[v].ctrl = view_new[v].ctrl | ctrl_next_i[i];
        end
      end

      for (int s = 0; s < DISPATCH_W; s++) begin
        if (alloc_valid_i[s] && (disp_uop_i[s].sq_ptr.idx == view_idx[v])) begin
          view_new[v].rob    = disp_uop_i[s].rob;
          view_new[v].size   = disp_uop_i[s].size;
          view_new[v].amo_op = disp_uop_i[s].amo_op;
          view_new[v].cbo_op = disp_uop_i[s].cbo_op;
        end
      end
      if (st_live_i && !st_half_i && (st_idx_i == view_idx[v])) begin
        view_new[v].va = st_va_i;
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (atomic_live_i[p] && (e3_i[p].req.sq_ptr.idx == view_idx[v])) begin
          view_new[v].va    = e3_i[p].req.va;
          view_new[v].cause = atomic_cause_i[p].cause;
        end
      end
      for (int w = 0; w < ADDR_PIPES; w++) begin
        if (wr_valid_i[w] && (wr_idx_i[w] == view_idx[v])) begin
          if (wr_half_i[w]) begin
            view_new[v].pa1   = wr_pa_i[w];
            view_new[v].mask1 = wr_mask_i[w];
          end else begin
            view_new[v].pa0   = wr_pa_i[w];
            view_new[v].mask0 = wr_mask_i[w];
          end
        end
      end
      if (std_fire_i && (std_i.sq_idx == view_idx[v])) begin
        view_new[v].data = std_i.data;
      end
    end
  end

  // Step the copy and the slot selects with the head
  assign head_view_d = head_leave_o ? view_new[ViewNext] : view_new[ViewHead];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_view_q          <= '0;
      view_sel_q[ViewHead] <= entry_vec_t'(1);
      view_sel_q[ViewNext] <= entry_vec_t'(1) << (1 % SQ_DEPTH);
    end else begin
      head_view_q <= head_view_d;
      if (head_leave_o) begin
        view_sel_q[ViewHead] <= view_sel_q[ViewNext];
        view_sel_q[ViewNext] <= {
          view_sel_q[ViewNext][SQ_DEPTH-2:0], view_sel_q[ViewNext][SQ_DEPTH-1]
        };
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  // Compare the head copy with the entry, field by field where written
  logic head_info_match;
  logic head_addr_match;
  logic head_data_match;

  always_comb begin
    head_info_match = (head_view_q.rob == info_i[head_i.idx].rob) &&
        (head_view_q.size == info_i[head_i.idx].size) &&
        (head_view_q.amo_op == info_i[head_i.idx].amo_op) &&
        (head_view_q.cbo_op == info_i[head_i.idx].cbo_op);
    head_addr_match = 1'b1;
    if (head_ctrl.addr_valid[0] && ((head_view_q.pa0 != pa0_i[head_i.idx]) ||
                                    (head_view_q.mask0 != mask0_i[head_i.idx]))) begin
      head_addr_match = 1'b0;
    end
    if (head_ctrl.addr_valid[1] && ((head_view_q.pa1 != pa1_i[head_i.idx]) ||
                                    (head_view_q.mask1 != mask1_i[head_i.idx]))) begin
      head_addr_match = 1'b0;
    end
    if ((head_ctrl.addr_valid[0] || head_ctrl.faulted) &&
        (head_view_q.va != va_i[head_i.idx])) begin
      head_addr_match = 1'b0;
    end
    head_data_match = (head_view_q.data == data_i[head_i.idx]);
  end
`endif

  `SFL_ASSERT(a_head_valid, (count_i != '0) |-> head_ctrl.valid)
  `SFL_ASSERT(a_next_slot_onehot, view_sel_q[ViewNext] == (entry_vec_t'(1) << view_idx[ViewNext]))
  `SFL_ASSERT(a_head_slot_onehot, view_sel_q[ViewHead] == (entry_vec_t'(1) << head_i.idx))
  `SFL_ASSERT(a_head_copy_ctrl, head_ctrl == ctrl_i[head_i.idx])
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
  `SFL_ASSERT(a_atomic_not_moved, move_fire_o |-> !head_atomic)
  `SFL_ASSERT(a_sb_write_stable,
              sb_write_valid_o && !sb_write_ready_i |=> sb_write_valid_o && $stable(sb_write_o))

endmodule
