// Load queue age matrix
module sfl_lq_age
  import sfl_pkg::*;
#(
  parameter int unsigned N = 64
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  lq_idx_t                head_idx_i,
  output logic    [N-1:0][N-1:0] older_o
);

  `include "sfl_assert.svh"

  // Entries are allocated in queue order, so the age of every pair follows
  // from which side of the head each entry sits on. Keep that as a
  // registered thermometer instead of N * N state bits.
  logic [N-1:0] past_head_q;
  logic [N-1:0] past_head_d;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      past_head_d[i] = (LQ_IDX_W'(i) >= head_idx_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_head_q <= '1;
    end else begin
      past_head_q <= past_head_d;
    end
  end

  // Row j, column i: entry j is older than entry i
  for (genvar j = 0; j < N; j++) begin : g_row
    for (genvar i = 0; i < N; i++) begin : g_column
      if (j < i) begin : g_below
        assign older_o[j][i] = past_head_q[j] || !past_head_q[i];
      end else if (j > i) begin : g_above
        assign older_o[j][i] = past_head_q[j] && !past_head_q[i];
      end else begin : g_self
        assign older_o[j][i] = 1'b0;
      end
    end
  end

  // Checks
  `SFL_ASSERT_INIT(a_depth_range, (N >= 2) && (N <= LQ_DEPTH_MAX))
  `SFL_ASSERT(a_head_in_range, 32'(head_idx_i) < N)
  `SFL_ASSERT(a_thermometer, ((past_head_q + (past_head_q & -past_head_q)) & past_head_q) == '0)

endmodule
