// Load queue ordering-violation select
module sfl_lq_viol
  import sfl_pkg::*;
  import sfl_lq_pkg::*;
#(
  parameter int unsigned N = 64
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic     [         N-1:0]        cand_i,
  input  lq_view_t [         N-1:0]        entry_i,
  input  logic     [         N-1:0][N-1:0] older_i,
  input  logic     [LOAD_PIPES-1:0]        e4_cand_i,
  input  lq_ptr_t  [LOAD_PIPES-1:0]        e4_ptr_i,
  input  rob_idx_t [LOAD_PIPES-1:0]        e4_rob_i,
  input  logic                             kill_valid_i,
  input  kill_t                            kill_i,
  input  logic     [         N-1:0]        train_i,
  input  vaddr_t   [         N-1:0]        pc_i,
  input  sq_idx_t                          train_sq_idx_i,
  output logic                             violation_valid_o,
  output rob_idx_t                         violation_rob_o,
  output logic                             mdp_train_valid_o,
  output vaddr_t                           mdp_train_pc_o,
  output sq_idx_t                          mdp_train_sq_idx_o
);

  `include "sfl_assert.svh"

  logic     [N-1:0] cand_grant;
  logic             cand_any;
  lq_ptr_t          cand_ptr;
  rob_idx_t         cand_rob;
  logic     [N-1:0] train_grant;
  logic             train_any;
  vaddr_t           train_pc;

  logic             held_valid_q;
  logic             held_valid_d;
  lq_ptr_t          held_ptr_q;
  lq_ptr_t          held_ptr_d;
  rob_idx_t         held_rob_q;
  rob_idx_t         held_rob_d;
  logic             train_valid_q;
  vaddr_t           train_pc_q;
  sq_idx_t          train_sq_idx_q;

  // Oldest entry candidate
  sfl_oldest_pick #(
    .N(N)
  ) u_cand_pick (
    .req_i        (cand_i),
    .older_i      (older_i),
    .grant_o      (cand_grant),
    .grant_valid_o(cand_any)
  );

  always_comb begin
    cand_ptr = '0;
    cand_rob = '0;
    for (int i = 0; i < N; i++) begin
      if (cand_grant[i]) begin
        cand_ptr = cand_ptr | entry_i[i].ptr;
        cand_rob = cand_rob | entry_i[i].rob;
      end
    end
  end

  // Keep the held violation unless a kill covers it, then let older ones in.
  // The E4 candidates arrive late in the cycle, so they are merged last.
  always_comb begin
    held_valid_d = held_valid_q && !kill_covers(kill_valid_i, kill_i, held_rob_q);
    held_ptr_d   = held_ptr_q;
    held_rob_d   = held_rob_q;
    if (cand_any && (!held_valid_d || lq_ptr_older(cand_ptr, held_ptr_d))) begin
      held_valid_d = 1'b1;
      held_ptr_d   = cand_ptr;
      held_rob_d   = cand_rob;
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (e4_cand_i[p] && (!held_valid_d || lq_ptr_older(e4_ptr_i[p], held_ptr_d))) begin
        held_valid_d = 1'b1;
        held_ptr_d   = e4_ptr_i[p];
        held_rob_d   = e4_rob_i[p];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_ptr_q   <= '0;
      held_rob_q   <= '0;
    end else begin
      held_valid_q <= held_valid_d;
      held_ptr_q   <= held_ptr_d;
      held_rob_q   <= held_rob_d;
    end
  end

  assign violation_valid_o = held_valid_q;
  assign violation_rob_o   = held_rob_q;

  // Predictor training on the oldest load that a store address hit
  sfl_oldest_pick #(
    .N(N)
  ) u_train_pick (
    .req_i        (train_i),
    .older_i      (older_i),
    .grant_o      (train_grant),
    .grant_valid_o(train_any)
  );

  always_comb begin
    train_pc = '0;
    for (int i = 0; i < N; i++) begin
      if (train_grant[i]) begin
        train_pc = train_pc | pc_i[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_valid_q  <= 1'b0;
      train_pc_q     <= '0;
      train_sq_idx_q <= '0;
    end else begin
      train_valid_q <= train_any;
      if (train_any) begin
        train_pc_q     <= train_pc;
        train_sq_idx_q <= train_sq_idx_i;
      end
    end
  end

  assign mdp_train_valid_o  = train_valid_q;
  assign mdp_train_pc_o     = train_pc_q;
  assign mdp_train_sq_idx_o = train_sq_idx_q;

  // Checks
  `SFL_ASSERT_ONEHOT0(a_cand_onehot0, cand_grant)
  `SFL_ASSERT_ONEHOT0(a_train_onehot0, train_grant)
  `SFL_ASSERT(a_cand_live, cand_any |-> ((cand_grant & cand_i) != '0))
  `SFL_ASSERT(a_held_known, !$isunknown({held_valid_q, held_ptr_q, held_rob_q}))
  `SFL_ASSERT(a_new_only_older,
              held_valid_q && held_valid_d && (held_ptr_d != held_ptr_q) && !kill_covers(
              kill_valid_i, kill_i, held_rob_q) |-> lq_ptr_older(held_ptr_d, held_ptr_q))

endmodule
