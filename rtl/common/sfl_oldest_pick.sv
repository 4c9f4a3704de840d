// Oldest-first picker over an age matrix
module sfl_oldest_pick #(
  parameter int unsigned N = 4
) (
  input  logic [N-1:0]        req_i,
  input  logic [N-1:0][N-1:0] older_i,
  output logic [N-1:0]        grant_o,
  output logic                grant_valid_o
);

  `include "sfl_assert.svh"

  // Grant a requester that no other requester is older than. Generate loops
  // keep the N * N terms out of the procedural unroll limit of the Yosys
  // slang frontend, which a 64-entry picker exceeds.
  for (genvar i = 0; i < N; i++) begin : g_grant
    logic [N-1:0] older_requester;
    for (genvar j = 0; j < N; j++) begin : g_other
      if (j == i) begin : g_self
        assign older_requester[j] = 1'b0;
      end else begin : g_pair
        assign older_requester[j] = req_i[j] && older_i[j][i];
      end
    end
    assign grant_o[i] = req_i[i] && (older_requester == '0);
  end

  assign grant_valid_o = (grant_o != '0);

  // Checks
`ifndef SYNTHESIS
  // The age matrix is the caller's to check, because its inputs are not
  // reset at time zero. These checks hold whenever every pair of
  // requesters has exactly one order.
  logic ordered;

  always_comb begin
    ordered = 1'b1;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (req_i[i] && req_i[j] && (older_i[i][j] == older_i[j][i])) begin
          ordered = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (!$isunknown({req_i, older_i, grant_o})) begin
      a_grant_only_requesters :
      assert final ((grant_o & ~req_i) == '0)
      else $error("assertion %m failed: grant without request");
      a_grant_onehot0 :
      assert final (!ordered || $onehot0(grant_o))
      else $error("assertion %m failed: more than one oldest entry");
    end
  end
`endif

endmodule
