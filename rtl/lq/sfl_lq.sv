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
  localparam int unsigned STORE_PIPE = LOAD_PIPES;
  localparam int unsigned ST_SOURCES = LOAD_PIPES + 1;
  localparam int unsigned ST_SOURCE_STORE = 0;
  localparam int unsigned LOST_SOURCES = LOAD_PIPES;
  localparam lq_idx_t LastIdx = lq_idx_t'(N - 1);
  localparam sq_idx_t SqLastIdx = sq_idx_t'(SQ_DEPTH - 1);

  function automatic lq_ptr_t lq_ptr_next(lq_ptr_t ptr);
    lq_ptr_t next;
    if (ptr.idx == LastIdx) begin
      next = '{wrap: !ptr.wrap, idx: '0};
    end else begin
      next = '{wrap: ptr.wrap, idx: ptr.idx + lq_idx_t'(1)};
    end
    return next;
  endfunction

  function automatic sq_ptr_t sq_ptr_next(sq_ptr_t ptr);
    sq_ptr_t next;
    if (ptr.idx == SqLastIdx) begin
      next = '{wrap: !ptr.wrap, idx: '0};
    end else begin
      next = '{wrap: ptr.wrap, idx: ptr.idx + sq_idx_t'(1)};
    end
    return next;
  endfunction

  function automatic logic [LQ_LIMIT_W-1:0] lq_occupancy(lq_ptr_t head, lq_ptr_t tail);
    logic [LQ_LIMIT_W-1:0] count;
    if (head.wrap == tail.wrap) begin
      count = LQ_LIMIT_W'(tail.idx) - LQ_LIMIT_W'(head.idx);
    end else begin
      count = LQ_LIMIT_W'(N) - LQ_LIMIT_W'(head.idx) + LQ_LIMIT_W'(tail.idx);
    end
    return count;
  endfunction

  // Queue pointers
  lq_ptr_t                                                           head_q;
  lq_ptr_t                                                           head_d;
  lq_ptr_t                                                           tail_q;
  lq_ptr_t                                                           tail_d;
  logic          [  LQ_LIMIT_W-1:0]                                  count_q;
  logic          [  LQ_LIMIT_W-1:0]                                  count_d;
  sq_ptr_t                                                           sq_head_q;

  // Entries
  lq_view_t      [           N-1:0]                                  view;
  queue_info_t   [           N-1:0]                                  entry_info;
  vaddr_t        [           N-1:0]                                  entry_va;
  vaddr_t        [           N-1:0]                                  entry_pc;
  xdata_t        [           N-1:0]                                  entry_split_data;
  logic          [           N-1:0]                                  entry_prefetch_write;
  logic          [           N-1:0][          N-1:0]                 older;
  logic          [           N-1:0]                                  entry_valid;
  logic          [           N-1:0]                                  killed;
  logic          [           N-1:0]                                  freed;
  logic          [           N-1:0]                                  live;
  logic          [           N-1:0]                                  kill_boundary;
  lq_ptr_t                                                           kill_tail;

  // Allocation
  logic          [  DISPATCH_W-1:0]                                  disp_alloc;
  lq_ptr_t       [  DISPATCH_W-1:0]                                  alloc_ptr;
  lq_ptr_t                                                           alloc_tail;
  logic          [           N-1:0]                                  entry_alloc;
  dispatch_uop_t [           N-1:0]                                  entry_alloc_uop;
  logic          [           N-1:0]                                  entry_alloc_wrap;
  logic          [           N-1:0]                                  entry_dep_set;
  sq_ptr_t       [           N-1:0]                                  entry_dep_store;
  logic          [  LOAD_PIPES-1:0]                                  info_dep_new;

  // Pipe traffic per entry
  logic          [           N-1:0]                                  entry_issue;
  vaddr_t        [           N-1:0]                                  entry_issue_va;
  logic          [           N-1:0]                                  entry_issue_split;
  logic          [           N-1:0]                                  entry_result;
  ld_result_t    [           N-1:0]                                  entry_result_data;
  lq_wake_t                                                          wake;

  // Replay select
  logic          [           N-1:0]                                  replay_req;
  sq_idx_t       [           N-1:0]                                  replay_sq_idx;
  logic          [           N-1:0]                                  entry_select;

  // CAMs
  lq_target_t    [ PIPE_STAGES-1:0][ LOAD_PIPES-1:0]                 target;
  logic          [  ST_SOURCES-1:0]                                  st_valid;
  logic          [  ST_SOURCES-1:0]                                  st_owns_entry;
  logic          [  ST_SOURCES-1:0]                                  st_line;
  pipe_e3_t      [  ST_SOURCES-1:0]                                  st_source;
  logic          [  ST_SOURCES-1:0][          N-1:0]                 st_entry_hit;
  logic          [  ST_SOURCES-1:0][PIPE_STAGES-1:0][LOAD_PIPES-1:0] st_target_hit;
  logic          [LOST_SOURCES-1:0][          N-1:0]                 lost_entry_replay;
  logic          [LOST_SOURCES-1:0][PIPE_STAGES-1:0][LOAD_PIPES-1:0] lost_target_replay;
  logic          [ PIPE_STAGES-1:0][ LOAD_PIPES-1:0]                 target_flag;

  // In-flight mirrors, one stage behind the shared pipe registers
  logic          [  LOAD_PIPES-1:0]                                  e3_flag_q;
  logic          [  LOAD_PIPES-1:0]                                  e4_flag_q;
  logic          [  LOAD_PIPES-1:0]                                  e4_op_q;
  logic          [  LOAD_PIPES-1:0]                                  e4_load_q;
  lq_ptr_t       [  LOAD_PIPES-1:0]                                  e4_ptr_q;
  rob_idx_t      [  LOAD_PIPES-1:0]                                  e4_rob_q;

  // Violations
  logic          [           N-1:0]                                  viol_cand;
  logic          [  LOAD_PIPES-1:0]                                  e4_cand;
  logic          [           N-1:0]                                  train_req;
  logic                                                              store_live;
  lq_ptr_t                                                           violation_ptr;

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

  // Place each LQ slot of the dispatch group at the tail
  always_comb begin
    alloc_tail = tail_q;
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
          entry_dep_set[i]   = !killed[i];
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
          entry_result[i]      = !killed[i];
          entry_result_data[i] = ld_result_i[p];
        end
      end
    end
  end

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

  sfl_lq_age #(
    .N(N)
  ) u_age (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .head_idx_i(head_d.idx),
    .older_o   (older)
  );

  // Mark killed and retired entries
  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_valid[i] = view[i].valid;
      killed[i]      = view[i].valid && kill_covers(kill_valid_i, kill_i, view[i].rob);
      freed[i]       = view[i].valid && lq_ptr_older(view[i].ptr, retire_ptr_i);
    end
  end

  assign live = entry_valid & ~killed & ~freed;

  // The oldest killed entry becomes the tail
  always_comb begin
    kill_tail = tail_q;
    for (int i = 0; i < N; i++) begin
      kill_boundary[i] = killed[i] &&
          ((lq_idx_t'(i) == head_q.idx) || !killed[(i == 0) ? (N - 1) : (i - 1)]);
      if (kill_boundary[i]) begin
        kill_tail = view[i].ptr;
      end
    end
  end

  assign head_d  = retire_ptr_i;
  assign tail_d  = (killed != '0) ? kill_tail : alloc_tail;
  assign count_d = lq_occupancy(head_d, tail_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q    <= '0;
      tail_q    <= '0;
      count_q   <= '0;
      sq_head_q <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
      if (sq_drain_evt_i.valid) begin
        sq_head_q <= sq_ptr_next(sq_drain_evt_i.sq_ptr);
      end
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
  // CAM targets in the load pipes
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      target[STAGE_E2][p] = '{
          valid: e2_i[p].valid && (e2_i[p].mtype == MOP_LOAD),
          ptr: e2_i[p].lq_ptr,
          addr: e2_i[p].va[PA_W-1:0],
          mask: e2_i[p].mask,
          forwarded: 1'b0,
          fwd_sq_ptr: '0
      };
      target[STAGE_E3][p] = '{
          valid:
          e3_i[p].req.valid
          && (
          e3_i[p].req.mtype == MOP_LOAD
          ) && !
          e3_i[p].tlb_miss
          && !
          e3_i[p].fault.valid,
          ptr: e3_i[p].req.lq_ptr,
          addr: e3_i[p].pa,
          mask: e3_i[p].req.mask,
          forwarded: 1'b0,
          fwd_sq_ptr: '0
      };
      target[STAGE_E4][p] = '{
          valid: ld_result_i[p].valid && e4_load_q[p],
          ptr: e4_ptr_q[p],
          addr: ld_result_i[p].pa,
          mask: ld_result_i[p].mask,
          forwarded: ld_result_i[p].forwarded,
          fwd_sq_ptr: ld_result_i[p].fwd_sq_ptr
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Store-address CAM: the store pipe, and AMO and SC addresses on the load pipes
  // ---------------------------------------------------------------------------

  always_comb begin
    st_source[ST_SOURCE_STORE] = e3_i[STORE_PIPE];
    st_owns_entry[ST_SOURCE_STORE] = 1'b0;
    st_line[ST_SOURCE_STORE] = (e3_i[STORE_PIPE].req.mtype == MOP_CBO);
    st_valid[ST_SOURCE_STORE]      = e3_i[STORE_PIPE].req.valid &&
        (e3_i[STORE_PIPE].req.mtype inside {MOP_STORE, MOP_CBO});
    for (int p = 0; p < LOAD_PIPES; p++) begin
      st_source[ST_SOURCE_STORE+1+p] = e3_i[p];
      st_owns_entry[ST_SOURCE_STORE+1+p] = 1'b1;
      st_line[ST_SOURCE_STORE+1+p] = 1'b0;
      st_valid[ST_SOURCE_STORE+1+p]      = e3_i[p].req.valid &&
          (e3_i[p].req.mtype inside {MOP_AMO, MOP_SC});
    end
    for (int s = 0; s < ST_SOURCES; s++) begin
      st_valid[s] = st_valid[s] && !st_source[s].tlb_miss && !st_source[s].fault.valid;
    end
  end

  for (genvar s = 0; s < ST_SOURCES; s++) begin : g_st_cam
    sfl_lq_st_cam #(
      .N(N)
    ) u_st_cam (
      .src_valid_i     (st_valid[s]),
      .src_owns_entry_i(st_owns_entry[s]),
      .src_line_i      (st_line[s]),
      .src_lq_ptr_i    (st_source[s].req.lq_ptr),
      .src_sq_ptr_i    (st_source[s].req.sq_ptr),
      .src_word_i      (st_source[s].pa[PA_W-1:WORD_OFF_W]),
      .src_mask_i      (st_source[s].req.mask),
      .entry_i         (view),
      .target_i        (target),
      .entry_hit_o     (st_entry_hit[s]),
      .target_hit_o    (st_target_hit[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Line-lost CAM: snoop invalidations and evictions
  // ---------------------------------------------------------------------------

  for (genvar e = 0; e < LOST_SOURCES; e++) begin : g_lost_cam
    sfl_lq_lost_cam #(
      .N(N)
    ) u_lost_cam (
      .event_i        (line_lost_i[e]),
      .model_i        (active_cfg_i.model),
      .entry_i        (view),
      .older_i        (older),
      .target_i       (target),
      .entry_replay_o (lost_entry_replay[e]),
      .target_replay_o(lost_target_replay[e])
    );
  end

  // ---------------------------------------------------------------------------
  // Violation candidates
  // ---------------------------------------------------------------------------

  // A load in E2 or E3 that a CAM hits is flagged, and becomes a violation
  // only if it reports LD_DONE in E4. A load that waits will run again after
  // the store address or the line state is visible to its search.
  always_comb begin
    target_flag = '0;
    for (int s = 0; s < ST_SOURCES; s++) begin
      target_flag = target_flag | st_target_hit[s];
    end
    for (int e = 0; e < LOST_SOURCES; e++) begin
      target_flag = target_flag | lost_target_replay[e];
    end
  end

  always_comb begin
    viol_cand = '0;
    for (int s = 0; s < ST_SOURCES; s++) begin
      viol_cand = viol_cand | st_entry_hit[s];
    end
    for (int e = 0; e < LOST_SOURCES; e++) begin
      viol_cand = viol_cand | lost_entry_replay[e];
    end
    viol_cand = viol_cand & live;
  end

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      e4_cand[p] = ld_result_i[p].valid && (ld_result_i[p].outcome == LD_DONE) &&
          e4_load_q[p] && (e4_flag_q[p] || target_flag[STAGE_E4][p]) &&
          !kill_covers(kill_valid_i, kill_i, e4_rob_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_flag_q <= '0;
      e4_flag_q <= '0;
      e4_op_q   <= '0;
      e4_load_q <= '0;
      e4_ptr_q  <= '0;
      e4_rob_q  <= '0;
    end else begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        e3_flag_q[p] <= target_flag[STAGE_E2][p];
        e4_flag_q[p] <= e3_flag_q[p] || target_flag[STAGE_E3][p];
        e4_op_q[p]   <= e3_i[p].req.valid;
        e4_load_q[p] <= target[STAGE_E3][p].valid;
        e4_ptr_q[p]  <= e3_i[p].req.lq_ptr;
        e4_rob_q[p]  <= e3_i[p].req.rob;
      end
    end
  end

  // Train the predictor on store-pipe hits with a known physical address
  assign store_live = st_valid[ST_SOURCE_STORE] && !kill_covers(
      kill_valid_i, kill_i, e3_i[STORE_PIPE].req.rob
  );

  always_comb begin
    train_req = st_entry_hit[ST_SOURCE_STORE];
    for (int p = 0; p < LOAD_PIPES; p++) begin
      for (int i = 0; i < N; i++) begin
        if (st_target_hit[ST_SOURCE_STORE][STAGE_E3][p] &&
            (target[STAGE_E3][p].ptr.idx == lq_idx_t'(i))) begin
          train_req[i] = 1'b1;
        end
        if (st_target_hit[ST_SOURCE_STORE][STAGE_E4][p] &&
            (target[STAGE_E4][p].ptr.idx == lq_idx_t'(i))) begin
          train_req[i] = 1'b1;
        end
      end
    end
    train_req = train_req & live & {N{store_live}};
  end

  sfl_lq_viol #(
    .N(N)
  ) u_viol (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .cand_i            (viol_cand),
    .entry_i           (view),
    .older_i           (older),
    .e4_cand_i         (e4_cand),
    .e4_ptr_i          (e4_ptr_q),
    .e4_rob_i          (e4_rob_q),
    .kill_valid_i      (kill_valid_i),
    .kill_i            (kill_i),
    .train_i           (train_req),
    .pc_i              (entry_pc),
    .train_sq_idx_i    (e3_i[STORE_PIPE].req.sq_ptr.idx),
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
  logic [N-1:0] in_range;
  logic [LOAD_PIPES-1:0] replay_entry_valid;
  logic [LQ_LIMIT_W-1:0] alloc_count;
  logic results_same_entry;
  logic violation_unretired;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      if (head_q.wrap == tail_q.wrap) begin
        in_range[i] = (lq_idx_t'(i) >= head_q.idx) && (lq_idx_t'(i) < tail_q.idx);
      end else begin
        in_range[i] = (lq_idx_t'(i) >= head_q.idx) || (lq_idx_t'(i) < tail_q.idx);
      end
    end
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
    `SFL_ASSERT(a_result_tracks_e3,
                ld_result_i[p].valid |-> e4_op_q[p] && (ld_result_i[p].lq_idx == e4_ptr_q[p].idx))
    `SFL_ASSERT(a_replay_live_entry, replay_valid_o[p] |-> replay_entry_valid[p])
  end

  `SFL_ASSERT_INIT(a_depth_range, (N >= 2) && (N <= LQ_DEPTH_MAX))
  `SFL_ASSERT_INIT(a_sq_depth_range, (SQ_DEPTH >= 2) && (SQ_DEPTH <= SQ_DEPTH_MAX))
  `SFL_ASSERT(a_valid_matches_pointers, entry_valid == in_range)
  `SFL_ASSERT(a_count_matches_entries, 32'(count_q) == $countones(entry_valid))
  `SFL_ASSERT(a_alloc_fits, (32'(count_q) + 32'(alloc_count)) <= N)
  `SFL_ASSERT(a_no_alloc_in_kill, kill_valid_i |-> (disp_alloc == '0))
  `SFL_ASSERT(a_retire_not_past_tail, !lq_ptr_older(tail_q, retire_ptr_i))
  `SFL_ASSERT(a_retire_forward, !lq_ptr_older(retire_ptr_i, head_q))
  `SFL_ASSERT(a_retire_not_killed, (killed & freed) == '0)
  `SFL_ASSERT_ONEHOT0(a_kill_boundary_onehot0, kill_boundary)
  `SFL_ASSERT(a_select_ready, (entry_select & ~replay_req) == '0)
  `SFL_ASSERT(a_results_distinct, !results_same_entry)
  `SFL_ASSERT_KNOWN(a_count_known, count_q)
  `SFL_ASSERT_KNOWN(a_replay_valid_known, replay_valid_o)
  `SFL_ASSERT_KNOWN(a_violation_known, violation_valid_o)
  `SFL_ASSERT(a_replay_unretired, violation_valid_o |-> violation_unretired)
`endif

endmodule
