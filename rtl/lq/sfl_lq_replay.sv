// Load queue replay select
module sfl_lq_replay
  import sfl_pkg::*;
  import sfl_lq_pkg::*;
#(
  parameter int unsigned N = 64
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic         [         N-1:0]        req_i,
  input  logic         [         N-1:0][N-1:0] older_i,
  input  lq_view_t     [         N-1:0]        entry_i,
  input  sq_idx_t      [         N-1:0]        sq_idx_i,
  input  vaddr_t       [         N-1:0]        va_i,
  output logic         [         N-1:0]        select_o,
  output logic         [LOAD_PIPES-1:0]        replay_valid_o,
  output pipe_replay_t [LOAD_PIPES-1:0]        replay_o
);

  `include "sfl_assert.svh"

  logic         [LOAD_PIPES-1:0][N-1:0] grant;
  logic         [LOAD_PIPES-1:0][N-1:0] pick_req;
  logic         [LOAD_PIPES-1:0]        pick_any;
  pipe_replay_t [LOAD_PIPES-1:0]        replay_d;
  logic         [LOAD_PIPES-1:0]        replay_valid_q;
  pipe_replay_t [LOAD_PIPES-1:0]        replay_q;

  // Pick oldest first, pipe 0 before pipe 1
  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_pick
    if (p == 0) begin : g_first
      assign pick_req[p] = req_i;
    end else begin : g_next
      assign pick_req[p] = pick_req[p-1] & ~grant[p-1];
    end

    sfl_oldest_pick #(
      .N(N)
    ) u_pick (
      .req_i        (pick_req[p]),
      .older_i      (older_i),
      .grant_o      (grant[p]),
      .grant_valid_o(pick_any[p])
    );
  end

  always_comb begin
    select_o = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      select_o = select_o | grant[p];
    end
  end

  // Build the payloads
  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      replay_d[p] = '0;
      for (int i = 0; i < N; i++) begin
        if (grant[p][i]) begin
          replay_d[p].lq_idx    = lq_idx_t'(i);
          replay_d[p].sq_idx    = sq_idx_i[i];
          replay_d[p].half      = entry_i[i].half;
          replay_d[p].va        = va_i[i];
          replay_d[p].bus_error = entry_i[i].bus_error;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_valid_q <= '0;
      replay_q       <= '0;
    end else begin
      replay_valid_q <= pick_any;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (pick_any[p]) begin
          replay_q[p] <= replay_d[p];
        end
      end
    end
  end

  assign replay_valid_o = replay_valid_q;
  assign replay_o       = replay_q;

  // Checks
  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_checks
    `SFL_ASSERT_ONEHOT0(a_grant_onehot0, grant[p])
    `SFL_ASSERT(a_grant_requested, (grant[p] & ~req_i) == '0)
    if (p > 0) begin : g_order
      `SFL_ASSERT(a_grant_in_order, pick_any[p] |-> pick_any[p-1])
      `SFL_ASSERT(a_grant_distinct, (grant[p] & grant[p-1]) == '0)
    end
  end
  `SFL_ASSERT_KNOWN(a_replay_valid_known, replay_valid_q)

endmodule
