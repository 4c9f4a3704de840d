// Load queue cover points
`include "sfl_assert.svh"

/* verilator lint_off UNUSEDSIGNAL */
module sfl_lq_cover
  import sfl_pkg::*;
#(
  parameter int unsigned LQ_DEPTH = 64
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input lsu_cfg_t                       active_cfg_i,
  input logic          [DISPATCH_W-1:0] disp_valid_i,
  input dispatch_uop_t [DISPATCH_W-1:0] disp_uop_i,
  input pipe_e2_t      [  LOAD_PIPES:0] e2_i,
  input pipe_e3_t      [  LOAD_PIPES:0] e3_i,
  input ld_result_t    [LOAD_PIPES-1:0] ld_result_i,
  input line_event_t   [LOAD_PIPES-1:0] line_lost_i,
  input lq_ptr_t                        retire_ptr_i
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned STORE_PIPE = LOAD_PIPES;
  localparam int unsigned Span = 4;
  localparam int unsigned WordW = PA_W - WORD_OFF_W;

  typedef struct packed {
    logic                   valid;
    logic [WordW-1:0]       word;
    byte_mask_t             mask;
    rob_idx_t               rob;
  } access_t;

  function automatic logic overlaps(access_t store, access_t load);
    return store.valid && load.valid && (store.word == load.word) &&
           ((store.mask & load.mask) != '0) && rob_older(store.rob, load.rob);
  endfunction

  function automatic lq_ptr_t ptr_next(lq_ptr_t ptr);
    lq_ptr_t next;
    next = ptr;
    if (32'(ptr.idx) == LQ_DEPTH - 1) begin
      next.wrap = !ptr.wrap;
      next.idx  = '0;
    end else begin
      next.idx = ptr.idx + lq_idx_t'(1);
    end
    return next;
  endfunction

  // Take the store and load addresses of E3
  access_t                  store_now;
  access_t [LOAD_PIPES-1:0] load_now;

  always_comb begin
    store_now.valid = e3_i[STORE_PIPE].req.valid && (e3_i[STORE_PIPE].req.mtype == MOP_STORE) &&
                      !e3_i[STORE_PIPE].tlb_miss;
    store_now.word  = e3_i[STORE_PIPE].pa[PA_W-1:WORD_OFF_W];
    store_now.mask  = e3_i[STORE_PIPE].req.mask;
    store_now.rob   = e3_i[STORE_PIPE].req.rob;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      load_now[p].valid = e3_i[p].req.valid && (e3_i[p].req.mtype == MOP_LOAD) && !e3_i[p].tlb_miss;
      load_now[p].word  = e3_i[p].pa[PA_W-1:WORD_OFF_W];
      load_now[p].mask  = e3_i[p].req.mask;
      load_now[p].rob   = e3_i[p].req.rob;
    end
  end

  // Keep four cycles of each
  access_t [Span:1]                 store_past_q;
  access_t [Span:1][LOAD_PIPES-1:0] load_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_past_q <= '0;
      load_past_q  <= '0;
    end else begin
      store_past_q[1] <= store_now;
      load_past_q[1]  <= load_now;
      for (int k = 2; k <= Span; k++) begin
        store_past_q[k] <= store_past_q[k-1];
        load_past_q[k]  <= load_past_q[k-1];
      end
    end
  end

  // Match an older store against a younger load at each distance
  logic [Span:0] store_before;
  logic [Span:1] store_after;

  always_comb begin
    store_before = '0;
    store_after  = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      store_before[0] |= overlaps(store_now, load_now[p]);
      for (int k = 1; k <= Span; k++) begin
        store_before[k] |= overlaps(store_past_q[k], load_now[p]);
        store_after[k]  |= overlaps(store_now, load_past_q[k][p]);
      end
    end
  end

  `SFL_COVER(c_store_addr_4_before_load, store_before[4])
  `SFL_COVER(c_store_addr_3_before_load, store_before[3])
  `SFL_COVER(c_store_addr_2_before_load, store_before[2])
  `SFL_COVER(c_store_addr_1_before_load, store_before[1])
  `SFL_COVER(c_store_addr_with_load, store_before[0])
  `SFL_COVER(c_store_addr_1_after_load, store_after[1])
  `SFL_COVER(c_store_addr_2_after_load, store_after[2])
  `SFL_COVER(c_store_addr_3_after_load, store_after[3])
  `SFL_COVER(c_store_addr_4_after_load, store_after[4])

  // Record per LQ entry the lines it read and whether its first half forwarded
  line_addr_t [LQ_DEPTH-1:0][1:0] entry_line_q;
  logic       [LQ_DEPTH-1:0][1:0] entry_read_q;
  logic       [LQ_DEPTH-1:0]      entry_forwarded_q;
  logic       [LQ_DEPTH-1:0]      first_forwarded_q;
  lq_ptr_t                        retire_ptr_q;
  logic       [LQ_DEPTH-1:0]      retiring;

  // Mark the entries that the retire pointer passes this cycle
  always_comb begin
    lq_ptr_t ptr;
    retiring = '0;
    ptr = retire_ptr_q;
    for (int n = 0; n < LQ_DEPTH; n++) begin
      if (ptr != retire_ptr_i) begin
        retiring[ptr.idx] = 1'b1;
        ptr = ptr_next(ptr);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_line_q      <= '0;
      entry_read_q      <= '0;
      entry_forwarded_q <= '0;
      first_forwarded_q <= '0;
      retire_ptr_q      <= '0;
    end else begin
      retire_ptr_q <= retire_ptr_i;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (retiring[i]) begin
          entry_read_q[i]      <= '0;
          entry_forwarded_q[i] <= 1'b0;
          first_forwarded_q[i] <= 1'b0;
        end
      end
      for (int d = 0; d < DISPATCH_W; d++) begin
        if (disp_valid_i[d] && mop_uses_lq(disp_uop_i[d].mtype)) begin
          entry_read_q[disp_uop_i[d].lq_ptr.idx]      <= '0;
          entry_forwarded_q[disp_uop_i[d].lq_ptr.idx] <= 1'b0;
          first_forwarded_q[disp_uop_i[d].lq_ptr.idx] <= 1'b0;
        end
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (ld_result_i[p].valid && ld_result_i[p].outcome == LD_DONE) begin
          entry_line_q[ld_result_i[p].lq_idx][ld_result_i[p].half] <=
              ld_result_i[p].pa[PA_W-1:LINE_OFF_W];
          entry_read_q[ld_result_i[p].lq_idx][ld_result_i[p].half] <= !ld_result_i[p].forwarded;
          if (ld_result_i[p].forwarded) begin
            entry_forwarded_q[ld_result_i[p].lq_idx] <= 1'b1;
          end
          if (!ld_result_i[p].half) begin
            first_forwarded_q[ld_result_i[p].lq_idx] <= ld_result_i[p].forwarded;
          end
        end
      end
    end
  end

  // Find an invalidation of a line that a retiring load read
  logic lost_at_retire;

  always_comb begin
    lost_at_retire = 1'b0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      for (int h = 0; h < 2; h++) begin
        for (int p = 0; p < LOAD_PIPES; p++) begin
          if (retiring[i] && entry_read_q[i][h] && line_lost_i[p].valid &&
              (line_lost_i[p].line == entry_line_q[i][h])) begin
            lost_at_retire = 1'b1;
          end
        end
      end
    end
  end

  `SFL_COVER(c_tso_lost_at_retire, active_cfg_i.model == MODEL_TSO && lost_at_retire)

  // Find a second half that takes a page fault after a forwarded first half
  logic second_half_page_fault;

  always_comb begin
    second_half_page_fault = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (e3_i[p].req.valid && (e3_i[p].req.mtype == MOP_LOAD) && e3_i[p].req.split &&
          e3_i[p].req.half && e3_i[p].fault.valid && (e3_i[p].fault.cause == EXC_LOAD_PAGE) &&
          first_forwarded_q[e3_i[p].req.lq_ptr.idx]) begin
        second_half_page_fault = 1'b1;
      end
    end
  end

  `SFL_COVER(c_split_forward_then_page_fault, second_half_page_fault)

  // Find a forwarding disable while a load that took the old setting is live
  logic fwd_disable_q;
  logic fwd_disable_rise;
  logic old_setting_in_pipe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_disable_q <= 1'b0;
    end else begin
      fwd_disable_q <= active_cfg_i.fwd_disable;
    end
  end

  assign fwd_disable_rise = active_cfg_i.fwd_disable && !fwd_disable_q;

  always_comb begin
    old_setting_in_pipe = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if ((e2_i[p].valid && (e2_i[p].mtype == MOP_LOAD) && !e2_i[p].fwd_disable) ||
          (e3_i[p].req.valid && (e3_i[p].req.mtype == MOP_LOAD) && !e3_i[p].req.fwd_disable)) begin
        old_setting_in_pipe = 1'b1;
      end
    end
  end

  `SFL_COVER(c_fwd_disable_with_forwarded_load, fwd_disable_rise && (entry_forwarded_q != '0))
  `SFL_COVER(c_fwd_disable_with_load_in_pipe, fwd_disable_rise && old_setting_in_pipe)

endmodule

bind sfl_lq sfl_lq_cover #(
  .LQ_DEPTH(LQ_DEPTH)
) u_lq_cover (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .active_cfg_i(active_cfg_i),
  .disp_valid_i(disp_valid_i),
  .disp_uop_i  (disp_uop_i),
  .e2_i        (e2_i),
  .e3_i        (e3_i),
  .ld_result_i (ld_result_i),
  .line_lost_i (line_lost_i),
  .retire_ptr_i(retire_ptr_i)
);
