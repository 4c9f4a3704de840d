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
  output lq_ptr_t                          violation_ptr_o,
  output logic                             mdp_train_valid_o,
  output vaddr_t                           mdp_train_pc_o,
  output sq_idx_t                          mdp_train_sq_idx_o
);

  `include "sfl_assert.svh"

  logic     [         N-1:0] cand_q;
  logic     [LOAD_PIPES-1:0] e4_cand_q;
  lq_ptr_t  [LOAD_PIPES-1:0] e4_ptr_q;
  rob_idx_t [LOAD_PIPES-1:0] e4_rob_q;
  logic     [         N-1:0] cand_grant;
  logic                      cand_any;
  lq_ptr_t                   cand_ptr;
  rob_idx_t                  cand_rob;

  logic                      held_valid_q;
  lq_ptr_t                   held_ptr_q;
  rob_idx_t                  held_rob_q;
  logic                      out_valid;
  lq_ptr_t                   out_ptr;
  rob_idx_t                  out_rob;

  logic     [         N-1:0] train_q;
  sq_idx_t                   train_sq_idx_q;
  logic     [         N-1:0] train_grant;
  logic                      train_any;
  vaddr_t                    train_pc;

  // Register the CAM results, so the oldest pick starts from flops. The
  // entries stay put for the cycle, because a live entry is never reallocated
  // in the cycle after it was live.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_q    <= '0;
      e4_cand_q <= '0;
      e4_ptr_q  <= '0;
      e4_rob_q  <= '0;
    end else begin
      cand_q    <= cand_i;
      e4_cand_q <= e4_cand_i;
      e4_ptr_q  <= e4_ptr_i;
      e4_rob_q  <= e4_rob_i;
    end
  end

  // Pick the oldest registered candidate
  sfl_oldest_pick #(
    .N(N)
  ) u_cand_pick (
    .req_i        (cand_q),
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

  // Present the oldest of the held violation and the new candidates. Every
  // candidate was live when its CAM hit, so nothing here was killed before.
  always_comb begin
    out_valid = held_valid_q;
    out_ptr   = held_ptr_q;
    out_rob   = held_rob_q;
    if (cand_any && (!out_valid || lq_ptr_older(cand_ptr, out_ptr))) begin
      out_valid = 1'b1;
      out_ptr   = cand_ptr;
      out_rob   = cand_rob;
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (e4_cand_q[p] && (!out_valid || lq_ptr_older(e4_ptr_q[p], out_ptr))) begin
        out_valid = 1'b1;
        out_ptr   = e4_ptr_q[p];
        out_rob   = e4_rob_q[p];
      end
    end
  end

  assign violation_valid_o = out_valid;
  assign violation_rob_o   = out_rob;
  assign violation_ptr_o   = out_ptr;

  // Hold it until a kill covers it. A kill that covers the oldest covers the rest.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
      held_ptr_q   <= '0;
      held_rob_q   <= '0;
    end else begin
      held_valid_q <= out_valid && !kill_covers(kill_valid_i, kill_i, out_rob);
      held_ptr_q   <= out_ptr;
      held_rob_q   <= out_rob;
    end
  end

  // Train the predictor on the oldest load that a store address hit, picked
  // from the registered hits in the cycle the violation is presented
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_q        <= '0;
      train_sq_idx_q <= '0;
    end else begin
      train_q        <= train_i;
      train_sq_idx_q <= train_sq_idx_i;
    end
  end

  sfl_oldest_pick #(
    .N(N)
  ) u_train_pick (
    .req_i        (train_q),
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

  assign mdp_train_valid_o  = train_any;
  assign mdp_train_pc_o     = train_pc;
  assign mdp_train_sq_idx_o = train_sq_idx_q;

  // Checks
  `SFL_ASSERT_ONEHOT0(a_cand_onehot0, cand_grant)
  `SFL_ASSERT_ONEHOT0(a_train_onehot0, train_grant)
  `SFL_ASSERT(a_cand_live, cand_any |-> ((cand_grant & cand_q) != '0))
  `SFL_ASSERT(a_held_known, !$isunknown({held_valid_q, held_ptr_q, held_rob_q}))
  `SFL_ASSERT(a_out_only_older,
              held_valid_q && (out_ptr != held_ptr_q) |-> lq_ptr_older(out_ptr, held_ptr_q))

endmodule
