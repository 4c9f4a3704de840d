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

  // Grant a requester that no other requester is older than
  always_comb begin
    for (int i = 0; i < N; i++) begin
      grant_o[i] = req_i[i];
      for (int j = 0; j < N; j++) begin
        if ((j != i) && req_i[j] && older_i[j][i]) begin
          grant_o[i] = 1'b0;
        end
      end
    end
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
