// Load queue ordering checks
module sfl_lq_order
  import sfl_pkg::*;
  import sfl_lq_pkg::*;
#(
  parameter int unsigned N = 64
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  mem_model_e                          model_i,
  input  pipe_e2_t    [  LOAD_PIPES:0]        e2_i,
  input  pipe_e3_t    [  LOAD_PIPES:0]        e3_i,
  input  ld_result_t  [LOAD_PIPES-1:0]        ld_result_i,
  input  line_event_t [LOAD_PIPES-1:0]        line_lost_i,
  input  lq_view_t    [         N-1:0]        entry_i,
  input  logic        [         N-1:0][N-1:0] older_i,
  input  logic        [         N-1:0]        live_i,
  input  vaddr_t      [         N-1:0]        pc_i,
  input  logic                                kill_valid_i,
  input  kill_t                               kill_i,
  output logic                                violation_valid_o,
  output rob_idx_t                            violation_rob_o,
  output lq_ptr_t                             violation_ptr_o,
  output logic                                mdp_train_valid_o,
  output vaddr_t                              mdp_train_pc_o,
  output sq_idx_t                             mdp_train_sq_idx_o
);

  `include "sfl_assert.svh"

  localparam int unsigned STORE_PIPE = LOAD_PIPES;
  localparam int unsigned ST_SOURCES = LOAD_PIPES + 1;
  localparam int unsigned ST_SOURCE_STORE = 0;
  localparam int unsigned LOST_SOURCES = LOAD_PIPES;

  // CAMs
  lq_target_t [ PIPE_STAGES-1:0][ LOAD_PIPES-1:0]                 target;
  logic       [  ST_SOURCES-1:0]                                  st_valid;
  logic       [  ST_SOURCES-1:0]                                  st_owns_entry;
  logic       [  ST_SOURCES-1:0]                                  st_line;
  pipe_e3_t   [  ST_SOURCES-1:0]                                  st_source;
  logic       [  ST_SOURCES-1:0][          N-1:0]                 st_entry_hit;
  logic       [  ST_SOURCES-1:0][PIPE_STAGES-1:0][LOAD_PIPES-1:0] st_target_hit;
  logic       [LOST_SOURCES-1:0][          N-1:0]                 lost_entry_replay;
  logic       [LOST_SOURCES-1:0][PIPE_STAGES-1:0][LOAD_PIPES-1:0] lost_target_replay;
  logic       [ PIPE_STAGES-1:0][ LOAD_PIPES-1:0]                 target_flag;

  // In-flight mirrors, one stage behind the shared pipe registers
  logic       [  LOAD_PIPES-1:0]                                  e3_flag_q;
  logic       [  LOAD_PIPES-1:0]                                  e4_flag_q;
  logic       [  LOAD_PIPES-1:0]                                  e4_op_q;
  logic       [  LOAD_PIPES-1:0]                                  e4_load_q;
  lq_ptr_t    [  LOAD_PIPES-1:0]                                  e4_ptr_q;
  rob_idx_t   [  LOAD_PIPES-1:0]                                  e4_rob_q;

  // Violations
  logic       [           N-1:0]                                  viol_cand;
  logic       [  LOAD_PIPES-1:0]                                  e4_cand;
  logic       [           N-1:0]                                  train_req;
  logic                                                           store_live;
  logic       [           N-1:0]                                  live;

  // Entries neither killed nor retiring in this cycle
  assign live = live_i;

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
      .entry_i         (entry_i),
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
      .model_i        (model_i),
      .entry_i        (entry_i),
      .older_i        (older_i),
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
    .entry_i           (entry_i),
    .older_i           (older_i),
    .e4_cand_i         (e4_cand),
    .e4_ptr_i          (e4_ptr_q),
    .e4_rob_i          (e4_rob_q),
    .kill_valid_i      (kill_valid_i),
    .kill_i            (kill_i),
    .train_i           (train_req),
    .pc_i              (pc_i),
    .train_sq_idx_i    (e3_i[STORE_PIPE].req.sq_ptr.idx),
    .violation_valid_o (violation_valid_o),
    .violation_rob_o   (violation_rob_o),
    .violation_ptr_o   (violation_ptr_o),
    .mdp_train_valid_o (mdp_train_valid_o),
    .mdp_train_pc_o    (mdp_train_pc_o),
    .mdp_train_sq_idx_o(mdp_train_sq_idx_o)
  );


  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_pipe_checks
    `SFL_ASSERT(a_result_tracks_e3,
                ld_result_i[p].valid |-> e4_op_q[p] && (ld_result_i[p].lq_idx == e4_ptr_q[p].idx))
  end

endmodule
