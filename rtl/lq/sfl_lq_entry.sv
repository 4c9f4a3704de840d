// Load queue entry
module sfl_lq_entry
  import sfl_pkg::*;
  import sfl_lq_pkg::*;
#(
  parameter int unsigned INDEX = 0
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          alloc_i,
  input  dispatch_uop_t alloc_uop_i,
  input  logic          alloc_wrap_i,
  input  logic          dep_set_i,
  input  sq_ptr_t       dep_store_i,
  input  logic          alloc_fwd_disable_i,
  input  logic          kill_i,
  input  logic          free_i,
  input  logic          issue_i,
  input  vaddr_t        issue_va_i,
  input  logic          issue_split_i,
  input  logic          result_valid_i,
  input  ld_result_t    result_i,
  input  logic          select_i,
  input  lq_wake_t      wake_i,
  input  sq_event_t     amo_free_i,
  input  logic          fill_error_i,
  input  sq_event_t     sq_addr_evt_i,
  input  sq_event_t     order_block_i,
  output lq_view_t      view_o,
  output queue_info_t   info_o,
  output vaddr_t        va_o,
  output vaddr_t        pc_o,
  output xdata_t        split_data_o,
  output logic          prefetch_write_o
);

  `include "sfl_assert.svh"

  localparam lq_idx_t EntryIdx = lq_idx_t'(INDEX);

  // Control state
  logic                      valid_q;
  logic                      valid_d;
  logic                      done_q;
  logic                      done_d;
  logic                      ready_q;
  logic                      ready_d;
  logic                      waiting_q;
  logic                      waiting_d;
  logic                      split_q;
  logic                      split_d;
  logic                      half_q;
  logic                      half_d;
  logic                      bus_error_q;
  logic                      bus_error_d;
  logic                      wrap_q;
  logic                      dep_valid_q;
  logic                      dep_valid_d;
  sq_ptr_t                   dep_store_q;
  lq_wait_t                  wait_q;
  lq_wait_t                  wait_d;
  lq_part_t   [LQ_PARTS-1:0] part_q;
  lq_part_t   [LQ_PARTS-1:0] part_d;
  logic       [LQ_PARTS-1:0] addr_valid_q;
  logic       [LQ_PARTS-1:0] performed_q;
  logic       [LQ_PARTS-1:0] forwarded_q;
  sq_ptr_t    [LQ_PARTS-1:0] fwd_sq_ptr_q;
  word_addr_t [LQ_PARTS-1:0] word_q;
  byte_mask_t [LQ_PARTS-1:0] mask_q;

  // Dispatch fields
  rob_idx_t                  rob_q;
  mop_type_e                 mtype_q;
  mem_size_e                 size_q;
  logic                      is_unsigned_q;
  logic                      aq_q;
  logic                      rl_q;
  amo_op_e                   amo_op_q;
  logic                      prefetch_write_q;
  sq_ptr_t                   sq_ptr_q;
  logic                      fwd_disable_q;

  // Payload, guarded by valid_q
  vaddr_t                    pc_q;
  vaddr_t                    va_q;
  xdata_t                    split_data_q;

  logic                      amo_class;
  logic                      amo_left;
  logic                      is_load;
  logic                      block_older;
  logic                      dep_resolved;
  logic                      dep_new;
  logic                      order_wait;
  lq_wait_t                  result_wait;
  logic                      result_woken;
  logic                      result_has_addr;
  logic                      result_fill_error;
  logic                      sleep_woken;
  logic                      sleep_fill_error;

  assign amo_class = mtype_q inside {MOP_AMO, MOP_LR, MOP_SC};
  assign is_load   = (mtype_q == MOP_LOAD);

  // An SQ entry has left once it drains now or the head has passed it. An
  // atomic counts as left in the cycle its result is reported, a cycle ahead
  // of its drain event, because the core may retire younger loads from the
  // next cycle and a violation raised now is presented only then.
  function automatic logic store_left(sq_ptr_t store);
    return (wake_i.sq_drain.valid && (wake_i.sq_drain.sq_ptr == store)) ||
        (amo_free_i.valid && (amo_free_i.sq_ptr == store)) ||
        sq_ptr_older(store, wake_i.sq_head);
  endfunction

  // A predicted store stops holding once its address is written or it has left the SQ
  function automatic logic store_resolved(sq_ptr_t store);
    return (sq_addr_evt_i.valid && (sq_addr_evt_i.sq_ptr == store)) || store_left(store);
  endfunction

  // An atomic has performed once it has left the store queue
  assign amo_left = store_left(sq_ptr_q);

  // Order hold from the SQ fence marker and the predicted store
  assign block_older = order_block_i.valid && sq_ptr_older(order_block_i.sq_ptr, sq_ptr_q);
  assign dep_resolved = store_resolved(dep_store_q);
  assign dep_new = dep_set_i && sq_ptr_older(dep_store_i, sq_ptr_q) && !store_resolved(dep_store_i);
  assign order_wait = block_older || (dep_valid_q && !dep_resolved);

  // Wake checks for a sleeping part and for a wait reported now
  assign result_wait = '{
          reason: result_i.outcome,
          mshr_id: result_i.mshr_id,
          sq_ptr: result_i.sq_ptr,
          sb_idx: result_i.sb_idx,
          walk_id: result_i.walk_id
      };
  assign result_woken = wait_woken(result_wait, order_wait, wake_i);
  assign result_fill_error = (result_i.outcome == LD_WAIT_FILL) && fill_error_i &&
      wake_i.fill_done.valid && (wake_i.fill_done.mshr_id == result_i.mshr_id);
  assign result_has_addr = !(result_i.outcome inside {LD_WAIT_WALK, LD_FAULT});
  assign sleep_woken = waiting_q && wait_woken(wait_q, order_wait, wake_i);
  assign sleep_fill_error = (wait_q.reason == LD_WAIT_FILL) && fill_error_i &&
      wake_i.fill_done.valid && (wake_i.fill_done.mshr_id == wait_q.mshr_id);

  // Next state
  always_comb begin
    valid_d     = valid_q;
    done_d      = done_q;
    ready_d     = ready_q;
    waiting_d   = waiting_q;
    split_d     = split_q;
    half_d      = half_q;
    bus_error_d = bus_error_q;
    dep_valid_d = (dep_valid_q && !dep_resolved) || dep_new;
    wait_d      = wait_q;
    part_d      = part_q;

    // Split flag from part 0 in E2
    if (issue_i) begin
      split_d = issue_split_i;
    end

    // Outcome from E4
    if (result_valid_i) begin
      if (result_has_addr) begin
        part_d[result_i.half].addr_valid = 1'b1;
        part_d[result_i.half].word       = result_i.pa[PA_W-1:WORD_OFF_W];
        part_d[result_i.half].mask       = result_i.mask;
      end
      unique case (result_i.outcome)
        LD_DONE: begin
          if (is_load) begin
            part_d[result_i.half].performed  = 1'b1;
            part_d[result_i.half].forwarded  = result_i.forwarded;
            part_d[result_i.half].fwd_sq_ptr = result_i.fwd_sq_ptr;
          end
          if (!result_i.half && split_q) begin
            half_d  = 1'b1;
            ready_d = 1'b1;
          end else begin
            done_d = 1'b1;
          end
        end
        LD_FAULT: begin
          done_d = 1'b1;
          for (int p = 0; p < LQ_PARTS; p++) begin
            part_d[p].performed = 1'b0;
          end
        end
        LD_REPLAY: begin
          ready_d = 1'b1;
        end
        default: begin
          wait_d = result_wait;
          if (result_woken) begin
            ready_d     = 1'b1;
            bus_error_d = bus_error_q || result_fill_error;
          end else begin
            waiting_d = 1'b1;
          end
        end
      endcase
    end

    // Event for a sleeping part
    if (sleep_woken) begin
      waiting_d   = 1'b0;
      ready_d     = 1'b1;
      bus_error_d = bus_error_q || sleep_fill_error;
    end

    // Taken by the replay select
    if (select_i) begin
      ready_d = 1'b0;
    end

    // Release
    if (kill_i || free_i) begin
      valid_d = 1'b0;
    end

    // Allocation
    if (alloc_i) begin
      valid_d     = 1'b1;
      done_d      = 1'b0;
      ready_d     = 1'b0;
      waiting_d   = 1'b0;
      split_d     = 1'b0;
      half_d      = 1'b0;
      bus_error_d = 1'b0;
      dep_valid_d = 1'b0;
      for (int p = 0; p < LQ_PARTS; p++) begin
        part_d[p].addr_valid = 1'b0;
        part_d[p].performed  = 1'b0;
        part_d[p].forwarded  = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= 1'b0;
      done_q       <= 1'b0;
      ready_q      <= 1'b0;
      waiting_q    <= 1'b0;
      split_q      <= 1'b0;
      half_q       <= 1'b0;
      bus_error_q  <= 1'b0;
      dep_valid_q  <= 1'b0;
      wait_q       <= '{reason: LD_DONE, default: '0};
      addr_valid_q <= '0;
      performed_q  <= '0;
      forwarded_q  <= '0;
      fwd_sq_ptr_q <= '0;
    end else begin
      valid_q     <= valid_d;
      done_q      <= done_d;
      ready_q     <= ready_d;
      waiting_q   <= waiting_d;
      split_q     <= split_d;
      half_q      <= half_d;
      bus_error_q <= bus_error_d;
      dep_valid_q <= dep_valid_d;
      wait_q      <= wait_d;
      for (int p = 0; p < LQ_PARTS; p++) begin
        addr_valid_q[p] <= part_d[p].addr_valid;
        performed_q[p]  <= part_d[p].performed;
        forwarded_q[p]  <= part_d[p].forwarded;
        fwd_sq_ptr_q[p] <= part_d[p].fwd_sq_ptr;
      end
    end
  end

  // Part addresses, guarded by addr_valid
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < LQ_PARTS; p++) begin
      word_q[p] <= part_d[p].word;
      mask_q[p] <= part_d[p].mask;
    end
  end

  always_comb begin
    for (int p = 0; p < LQ_PARTS; p++) begin
      part_q[p] = '{
          addr_valid: addr_valid_q[p],
          performed: performed_q[p],
          word: word_q[p],
          mask: mask_q[p],
          forwarded: forwarded_q[p],
          fwd_sq_ptr: fwd_sq_ptr_q[p]
      };
    end
  end

  // Dispatch fields
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wrap_q           <= 1'b0;
      rob_q            <= '0;
      mtype_q          <= MOP_LOAD;
      size_q           <= SIZE_B;
      is_unsigned_q    <= 1'b0;
      aq_q             <= 1'b0;
      rl_q             <= 1'b0;
      amo_op_q         <= AMO_SWAP;
      prefetch_write_q <= 1'b0;
      sq_ptr_q         <= '0;
      fwd_disable_q    <= 1'b0;
    end else if (alloc_i) begin
      wrap_q           <= alloc_wrap_i;
      rob_q            <= alloc_uop_i.rob;
      mtype_q          <= alloc_uop_i.mtype;
      size_q           <= alloc_uop_i.size;
      is_unsigned_q    <= alloc_uop_i.is_unsigned;
      aq_q             <= alloc_uop_i.aq;
      rl_q             <= alloc_uop_i.rl;
      amo_op_q         <= alloc_uop_i.amo_op;
      prefetch_write_q <= alloc_uop_i.prefetch_write;
      sq_ptr_q         <= alloc_uop_i.sq_ptr;
      fwd_disable_q    <= alloc_fwd_disable_i;
    end
  end

  // Predicted store, written the cycle after dispatch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dep_store_q <= '0;
    end else if (dep_new) begin
      dep_store_q <= dep_store_i;
    end
  end

  // Payload
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      pc_q <= alloc_uop_i.pc;
    end
    if (issue_i) begin
      va_q <= issue_va_i;
    end
    if (result_valid_i && (result_i.outcome == LD_DONE) && !result_i.half) begin
      split_data_q <= result_i.data;
    end
  end

  assign prefetch_write_o = prefetch_write_q;

  // Views
  always_comb begin
    view_o.valid       = valid_q;
    view_o.done        = valid_q && done_q;
    view_o.ready       = valid_q && ready_q;
    view_o.waiting     = valid_q && waiting_q;
    view_o.unperformed = valid_q && !(done_q && (!amo_class || amo_left));
    view_o.split       = split_q;
    view_o.half        = half_q;
    view_o.bus_error   = bus_error_q;
    view_o.ptr         = '{wrap: wrap_q, idx: EntryIdx};
    view_o.rob         = rob_q;
    view_o.part        = part_q;
    for (int p = 0; p < LQ_PARTS; p++) begin
      view_o.part[p].performed = valid_q && part_q[p].performed;
    end
  end

  assign info_o = '{
          rob: rob_q,
          mtype: mtype_q,
          size: size_q,
          is_unsigned: is_unsigned_q,
          aq: aq_q,
          rl: rl_q,
          amo_op: amo_op_q,
          cbo_op: CBO_CLEAN,
          lq_ptr: '{wrap: wrap_q, idx: EntryIdx},
          sq_ptr: sq_ptr_q,
          order_wait: order_wait,
          fwd_disable: fwd_disable_q
      };

  // Fields the entry takes from elsewhere: the pointer from the tail, the rest unused here
  logic unused_fields;
  assign unused_fields = ^{alloc_uop_i.lq_ptr, alloc_uop_i.cbo_op,
                           alloc_uop_i.fence_pred, alloc_uop_i.fence_succ, result_i.valid,
                           result_i.lq_idx};

  assign va_o = va_q;
  assign pc_o = pc_q;
  assign split_data_o = split_data_q;

  // Checks
  `SFL_ASSERT(a_alloc_free_entry, alloc_i |-> !valid_q || free_i)
  `SFL_ASSERT(a_result_in_flight, result_valid_i |-> valid_q && !ready_q && !waiting_q && !done_q)
  `SFL_ASSERT(a_result_half, result_valid_i |-> (result_i.half == half_q))
  `SFL_ASSERT(a_select_ready, select_i |-> valid_q && ready_q)
  `SFL_ASSERT(a_state_onehot0, valid_q |-> $onehot0({done_q, ready_q, waiting_q}))
  `SFL_ASSERT(a_issue_in_flight, issue_i |-> valid_q && !done_q && !waiting_q)
  `SFL_ASSERT(a_release_valid, (kill_i || free_i) |-> valid_q)
  `SFL_ASSERT(a_dep_after_alloc, dep_set_i |-> valid_q && !alloc_i && is_load)
  `SFL_ASSERT(a_dep_older, dep_set_i |-> sq_ptr_older(dep_store_i, sq_ptr_q))

endmodule
