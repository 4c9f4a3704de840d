// Load queue
module sfl_lq
  import sfl_pkg::*;
  import sfl_lq_pkg::*;
#(
  parameter int unsigned LQ_DEPTH = 64,
  parameter int unsigned SQ_DEPTH = 48
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  lsu_cfg_t                       active_cfg_i,
  input  logic          [DISPATCH_W-1:0] disp_valid_i,
  input  dispatch_uop_t [DISPATCH_W-1:0] disp_uop_i,
  input  mdp_dep_t      [DISPATCH_W-1:0] mdp_dep_i,
  output logic          [LQ_LIMIT_W-1:0] lq_count_o,
  input  lq_idx_t       [LOAD_PIPES-1:0] info_idx_i,
  output queue_info_t   [LOAD_PIPES-1:0] info_o,
  output logic          [LOAD_PIPES-1:0] replay_valid_o,
  output pipe_replay_t  [LOAD_PIPES-1:0] replay_o,
  input  pipe_e2_t      [  LOAD_PIPES:0] e2_i,
  input  pipe_e3_t      [  LOAD_PIPES:0] e3_i,
  input  ld_result_t    [LOAD_PIPES-1:0] ld_result_i,
  output xdata_t        [LOAD_PIPES-1:0] split_data_o,
  output logic          [LOAD_PIPES-1:0] prefetch_write_o,
  input  line_event_t   [LOAD_PIPES-1:0] line_lost_i,
  input  mshr_event_t                    fill_done_i,
  input  logic                           fill_error_i,
  input  logic                           mshr_free_i,
  input  sq_event_t                      sq_data_evt_i,
  input  sq_event_t                      sq_addr_evt_i,
  input  sq_event_t                      sq_drain_evt_i,
  input  sq_event_t                      amo_free_i,
  input  sq_event_t                      sq_order_block_i,
  input  sb_event_t                      sb_release_evt_i,
  input  walk_event_t                    walk_done_i,
  input  lq_ptr_t                        retire_ptr_i,
  input  logic                           kill_valid_i,
  input  kill_t                          kill_i,
  output logic                           violation_valid_o,
  output rob_idx_t                       violation_rob_o,
  output logic                           mdp_train_valid_o,
  output vaddr_t                         mdp_train_pc_o,
  output sq_idx_t                        mdp_train_sq_idx_o
);

  `include "sfl_assert.svh"

  localparam int unsigned N = LQ_DEPTH;
  localparam sq_idx_t SqLastIdx = sq_idx_t'(SQ_DEPTH - 1);

  function automatic sq_ptr_t sq_ptr_next(sq_ptr_t ptr);
    sq_ptr_t next;
    if (ptr.idx == SqLastIdx) begin
      next = '{wrap: !ptr.wrap, idx: '0};
    end else begin
      next = '{wrap: ptr.wrap, idx: ptr.idx + sq_idx_t'(1)};
    end
    return next;
  endfunction

  // Queue pointers
  lq_ptr_t                                tail_q;
  logic          [LQ_LIMIT_W-1:0]         count_q;
  sq_ptr_t                                sq_head_q;

  // Entries
  lq_view_t      [         N-1:0]         view;
  queue_info_t   [         N-1:0]         entry_info;
  vaddr_t        [         N-1:0]         entry_va;
  vaddr_t        [         N-1:0]         entry_pc;
  xdata_t        [         N-1:0]         entry_split_data;
  logic          [         N-1:0]         entry_prefetch_write;
  logic          [         N-1:0][N-1:0]  older;
  logic          [         N-1:0]         entry_valid;
  logic          [         N-1:0]         killed;
  logic          [         N-1:0]         freed;
  logic          [         N-1:0]         live;

  // Allocation
  logic          [DISPATCH_W-1:0]         disp_alloc;
  lq_ptr_t       [DISPATCH_W-1:0]         alloc_ptr;
  lq_ptr_t                                alloc_tail;
  logic          [         N-1:0]         entry_alloc;
  dispatch_uop_t [         N-1:0]         entry_alloc_uop;
  logic          [         N-1:0]         entry_alloc_wrap;
  logic          [         N-1:0]         entry_dep_set;
  sq_ptr_t       [         N-1:0]         entry_dep_store;
  logic          [LOAD_PIPES-1:0]         info_dep_new;

  // Pipe traffic per entry
  logic          [         N-1:0]         entry_issue;
  vaddr_t        [         N-1:0]         entry_issue_va;
  logic          [         N-1:0]         entry_issue_split;
  logic          [         N-1:0]         entry_result;
  ld_result_t    [         N-1:0]         entry_result_data;
  lq_wake_t                               wake;

  // Replay select
  logic          [         N-1:0]         replay_req;
  sq_idx_t       [         N-1:0]         replay_sq_idx;
  logic          [         N-1:0]         entry_select;

  // Violation output
  lq_ptr_t                                violation_ptr;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  // Gather wake events
  assign wake = '{
          sq_data: sq_data_evt_i,
          sq_drain: sq_drain_evt_i,
          sb_release: sb_release_evt_i,
          walk_done: walk_done_i,
          fill_done: fill_done_i,
          mshr_free: mshr_free_i,
          sq_head: sq_head_q
      };

  sfl_lq_route #(
    .N(N)
  ) u_route (
    .tail_i             (tail_q),
    .disp_valid_i       (disp_valid_i),
    .disp_uop_i         (disp_uop_i),
    .mdp_dep_i          (mdp_dep_i),
    .killed_i           (killed),
    .e2_i               (e2_i),
    .ld_result_i        (ld_result_i),
    .disp_alloc_o       (disp_alloc),
    .alloc_ptr_o        (alloc_ptr),
    .alloc_tail_o       (alloc_tail),
    .entry_alloc_o      (entry_alloc),
    .entry_alloc_uop_o  (entry_alloc_uop),
    .entry_alloc_wrap_o (entry_alloc_wrap),
    .entry_dep_set_o    (entry_dep_set),
    .entry_dep_store_o  (entry_dep_store),
    .entry_issue_o      (entry_issue),
    .entry_issue_va_o   (entry_issue_va),
    .entry_issue_split_o(entry_issue_split),
    .entry_result_o     (entry_result),
    .entry_result_data_o(entry_result_data)
  );

  for (genvar i = 0; i < N; i++) begin : g_entry
    sfl_lq_entry #(
      .INDEX(i)
    ) u_entry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .alloc_i            (entry_alloc[i]),
      .alloc_uop_i        (entry_alloc_uop[i]),
      .alloc_wrap_i       (entry_alloc_wrap[i]),
      .dep_set_i          (entry_dep_set[i]),
      .dep_store_i        (entry_dep_store[i]),
      .alloc_fwd_disable_i(active_cfg_i.fwd_disable),
      .kill_i             (killed[i]),
      .free_i             (freed[i]),
      .issue_i            (entry_issue[i]),
      .issue_va_i         (entry_issue_va[i]),
      .issue_split_i      (entry_issue_split[i]),
      .result_valid_i     (entry_result[i]),
      .result_i           (entry_result_data[i]),
      .select_i           (entry_select[i]),
      .wake_i             (wake),
      .amo_free_i         (amo_free_i),
      .fill_error_i       (fill_error_i),
      .sq_addr_evt_i      (sq_addr_evt_i),
      .order_block_i      (sq_order_block_i),
      .view_o             (view[i]),
      .info_o             (entry_info[i]),
      .va_o               (entry_va[i]),
      .pc_o               (entry_pc[i]),
      .split_data_o       (entry_split_data[i]),
      .prefetch_write_o   (entry_prefetch_write[i])
    );
  end

  // ---------------------------------------------------------------------------
  // Pointers, kill and retire
  // ---------------------------------------------------------------------------

  sfl_lq_retire #(
    .N(N)
  ) u_retire (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .entry_i      (view),
    .kill_valid_i (kill_valid_i),
    .kill_i       (kill_i),
    .retire_ptr_i (retire_ptr_i),
    .alloc_tail_i (alloc_tail),
    .older_o      (older),
    .entry_valid_o(entry_valid),
    .killed_o     (killed),
    .freed_o      (freed),
    .live_o       (live),
    .tail_o       (tail_q),
    .count_o      (count_q)
  );

  // Follow the SQ head from the drain events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sq_head_q <= '0;
    end else if (sq_drain_evt_i.valid) begin
      sq_head_q <= sq_ptr_next(sq_drain_evt_i.sq_ptr);
    end
  end

  assign lq_count_o = count_q;

  // Configuration fields used elsewhere
  logic unused_cfg;
  assign unused_cfg = ^{
    active_cfg_i.mdp_disable,
    active_cfg_i.lq_limit,
    active_cfg_i.sq_limit,
    active_cfg_i.mshr_limit,
    active_cfg_i.way_enable
  };

  // ---------------------------------------------------------------------------
  // Info port and split data
  // ---------------------------------------------------------------------------

  // A load issued the cycle after its dispatch sees the prediction arriving now
  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      info_dep_new[p] = 1'b0;
      for (int k = 0; k < DISPATCH_W; k++) begin
        if (mdp_dep_i[k].valid && (mdp_dep_i[k].lq_idx == info_idx_i[p])) begin
          info_dep_new[p] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      info_o[p]           = '0;
      split_data_o[p]     = '0;
      prefetch_write_o[p] = 1'b0;
      for (int i = 0; i < N; i++) begin
        if (info_idx_i[p] == lq_idx_t'(i)) begin
          info_o[p] = entry_info[i];
          info_o[p].order_wait = entry_info[i].order_wait || info_dep_new[p];
        end
        if (e3_i[p].req.lq_ptr.idx == lq_idx_t'(i)) begin
          split_data_o[p] = entry_split_data[i];
          prefetch_write_o[p] = entry_prefetch_write[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Replay select
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < N; i++) begin
      replay_req[i] = view[i].ready && !killed[i];
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      replay_sq_idx[i] = entry_info[i].sq_ptr.idx;
    end
  end

  sfl_lq_replay #(
    .N(N)
  ) u_replay (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (replay_req),
    .older_i       (older),
    .entry_i       (view),
    .sq_idx_i      (replay_sq_idx),
    .va_i          (entry_va),
    .select_o      (entry_select),
    .replay_valid_o(replay_valid_o),
    .replay_o      (replay_o)
  );

  // ---------------------------------------------------------------------------
  // Ordering checks
  // ---------------------------------------------------------------------------

  sfl_lq_order #(
    .N(N)
  ) u_order (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .model_i           (active_cfg_i.model),
    .e2_i              (e2_i),
    .e3_i              (e3_i),
    .ld_result_i       (ld_result_i),
    .line_lost_i       (line_lost_i),
    .entry_i           (view),
    .older_i           (older),
    .live_i            (live),
    .pc_i              (entry_pc),
    .kill_valid_i      (kill_valid_i),
    .kill_i            (kill_i),
    .violation_valid_o (violation_valid_o),
    .violation_rob_o   (violation_rob_o),
    .violation_ptr_o   (violation_ptr),
    .mdp_train_valid_o (mdp_train_valid_o),
    .mdp_train_pc_o    (mdp_train_pc_o),
    .mdp_train_sq_idx_o(mdp_train_sq_idx_o)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [LOAD_PIPES-1:0] replay_entry_valid;
  logic [LQ_LIMIT_W-1:0] alloc_count;
  logic results_same_entry;
  logic violation_unretired;

  always_comb begin
    replay_entry_valid = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      for (int i = 0; i < N; i++) begin
        if (replay_valid_o[p] && (replay_o[p].lq_idx == lq_idx_t'(i))) begin
          replay_entry_valid[p] = view[i].valid;
        end
      end
    end
    results_same_entry = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      for (int q = p + 1; q < LOAD_PIPES; q++) begin
        if (ld_result_i[p].valid && ld_result_i[q].valid &&
            (ld_result_i[p].lq_idx == ld_result_i[q].lq_idx)) begin
          results_same_entry = 1'b1;
        end
      end
    end
    violation_unretired = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (violation_ptr.idx == lq_idx_t'(i)) begin
        violation_unretired = entry_valid[i] && !freed[i] && (view[i].ptr == violation_ptr) &&
            (view[i].rob == violation_rob_o);
      end
    end
    alloc_count = '0;
    for (int k = 0; k < DISPATCH_W; k++) begin
      alloc_count = alloc_count + LQ_LIMIT_W'(disp_alloc[k]);
    end
  end

  for (genvar k = 0; k < DISPATCH_W; k++) begin : g_alloc_checks
    `SFL_ASSERT(a_alloc_at_tail, disp_alloc[k] |-> (disp_uop_i[k].lq_ptr == alloc_ptr[k]))
  end

  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_pipe_checks
    `SFL_ASSERT(a_replay_live_entry, replay_valid_o[p] |-> replay_entry_valid[p])
  end

  `SFL_ASSERT_INIT(a_depth_range, (N >= 2) && (N <= LQ_DEPTH_MAX))
  `SFL_ASSERT_INIT(a_sq_depth_range, (SQ_DEPTH >= 2) && (SQ_DEPTH <= SQ_DEPTH_MAX))
  `SFL_ASSERT(a_alloc_fits, (32'(count_q) + 32'(alloc_count)) <= N)
  `SFL_ASSERT(a_no_alloc_in_kill, kill_valid_i |-> (disp_alloc == '0))
  `SFL_ASSERT(a_select_ready, (entry_select & ~replay_req) == '0)
  `SFL_ASSERT(a_results_distinct, !results_same_entry)
  `SFL_ASSERT_KNOWN(a_count_known, count_q)
  `SFL_ASSERT_KNOWN(a_replay_valid_known, replay_valid_o)
  `SFL_ASSERT_KNOWN(a_violation_known, violation_valid_o)
  `SFL_ASSERT(a_replay_unretired, violation_valid_o |-> violation_unretired)
`endif

endmodule
