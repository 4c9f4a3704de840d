// Load queue entry steering
module sfl_lq_route
  import sfl_pkg::*;
  import sfl_lq_pkg::*;
#(
  parameter int unsigned N = 64
) (
  input  lq_ptr_t                        tail_i,
  input  logic          [DISPATCH_W-1:0] disp_valid_i,
  input  dispatch_uop_t [DISPATCH_W-1:0] disp_uop_i,
  input  mdp_dep_t      [DISPATCH_W-1:0] mdp_dep_i,
  input  logic          [         N-1:0] killed_i,
  input  pipe_e2_t      [  LOAD_PIPES:0] e2_i,
  input  ld_result_t    [LOAD_PIPES-1:0] ld_result_i,
  output logic          [DISPATCH_W-1:0] disp_alloc_o,
  output lq_ptr_t       [DISPATCH_W-1:0] alloc_ptr_o,
  output lq_ptr_t                        alloc_tail_o,
  output logic          [         N-1:0] entry_alloc_o,
  output dispatch_uop_t [         N-1:0] entry_alloc_uop_o,
  output logic          [         N-1:0] entry_alloc_wrap_o,
  output logic          [         N-1:0] entry_dep_set_o,
  output sq_ptr_t       [         N-1:0] entry_dep_store_o,
  output logic          [         N-1:0] entry_issue_o,
  output vaddr_t        [         N-1:0] entry_issue_va_o,
  output logic          [         N-1:0] entry_issue_split_o,
  output logic          [         N-1:0] entry_result_o,
  output ld_result_t    [         N-1:0] entry_result_data_o
);

  localparam lq_idx_t LastIdx = lq_idx_t'(N - 1);

  function automatic lq_ptr_t lq_ptr_next(lq_ptr_t ptr);
    lq_ptr_t next;
    if (ptr.idx == LastIdx) begin
      next = '{wrap: !ptr.wrap, idx: '0};
    end else begin
      next = '{wrap: ptr.wrap, idx: ptr.idx + lq_idx_t'(1)};
    end
    return next;
  endfunction

  logic          [DISPATCH_W-1:0] disp_alloc;
  lq_ptr_t       [DISPATCH_W-1:0] alloc_ptr;
  lq_ptr_t                        alloc_tail;
  logic          [         N-1:0] entry_alloc;
  dispatch_uop_t [         N-1:0] entry_alloc_uop;
  logic          [         N-1:0] entry_alloc_wrap;
  logic          [         N-1:0] entry_dep_set;
  sq_ptr_t       [         N-1:0] entry_dep_store;
  logic          [         N-1:0] entry_issue;
  vaddr_t        [         N-1:0] entry_issue_va;
  logic          [         N-1:0] entry_issue_split;
  logic          [         N-1:0] entry_result;
  ld_result_t    [         N-1:0] entry_result_data;

  // Place each LQ slot of the dispatch group at the tail
  always_comb begin
    alloc_tail = tail_i;
    for (int k = 0; k < DISPATCH_W; k++) begin
      disp_alloc[k] = disp_valid_i[k] && mop_uses_lq(disp_uop_i[k].mtype);
      alloc_ptr[k]  = alloc_tail;
      if (disp_alloc[k]) begin
        alloc_tail = lq_ptr_next(alloc_tail);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_alloc[i]      = 1'b0;
      entry_alloc_uop[i]  = disp_uop_i[0];
      entry_alloc_wrap[i] = 1'b0;
      for (int k = 0; k < DISPATCH_W; k++) begin
        if (disp_alloc[k] && (alloc_ptr[k].idx == lq_idx_t'(i))) begin
          entry_alloc[i] = 1'b1;
          entry_alloc_uop[i] = disp_uop_i[k];
          entry_alloc_wrap[i] = alloc_ptr[k].wrap;
        end
      end
    end
  end

  // Predictions arrive the cycle after dispatch, by LQ index
  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_dep_set[i]   = 1'b0;
      entry_dep_store[i] = mdp_dep_i[0].store;
      for (int k = 0; k < DISPATCH_W; k++) begin
        if (mdp_dep_i[k].valid && (mdp_dep_i[k].lq_idx == lq_idx_t'(i))) begin
          entry_dep_set[i]   = !killed_i[i];
          entry_dep_store[i] = mdp_dep_i[k].store;
        end
      end
    end
  end

  // Part 0 in E2 brings the original address and the split flag
  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_issue[i]       = 1'b0;
      entry_issue_va[i]    = e2_i[0].va;
      entry_issue_split[i] = 1'b0;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (e2_i[p].valid && !e2_i[p].half && (e2_i[p].lq_ptr.idx == lq_idx_t'(i))) begin
          entry_issue[i]       = 1'b1;
          entry_issue_va[i]    = e2_i[p].va;
          entry_issue_split[i] = e2_i[p].split;
        end
      end
    end
  end

  // Route E4 outcomes, dropping those of killed entries
  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_result[i]      = 1'b0;
      entry_result_data[i] = ld_result_i[0];
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (ld_result_i[p].valid && (ld_result_i[p].lq_idx == lq_idx_t'(i))) begin
          entry_result[i]      = !killed_i[i];
          entry_result_data[i] = ld_result_i[p];
        end
      end
    end
  end

  assign disp_alloc_o        = disp_alloc;
  assign alloc_ptr_o         = alloc_ptr;
  assign alloc_tail_o        = alloc_tail;
  assign entry_alloc_o       = entry_alloc;
  assign entry_alloc_uop_o   = entry_alloc_uop;
  assign entry_alloc_wrap_o  = entry_alloc_wrap;
  assign entry_dep_set_o     = entry_dep_set;
  assign entry_dep_store_o   = entry_dep_store;
  assign entry_issue_o       = entry_issue;
  assign entry_issue_va_o    = entry_issue_va;
  assign entry_issue_split_o = entry_issue_split;
  assign entry_result_o      = entry_result;
  assign entry_result_data_o = entry_result_data;

endmodule
