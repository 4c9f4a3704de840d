// Round-robin arbiter
module sfl_rr_arb #(
  parameter int unsigned N = 4
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic [N-1:0] req_i,
  input  logic         advance_i,
  output logic [N-1:0] grant_o,
  output logic         grant_valid_o
);

  `include "sfl_assert.svh"

  // Priority mask: bit i set when requester i is at or after the priority pointer
  logic [N-1:0] priority_mask_q;
  logic [N-1:0] priority_mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;

  assign masked_req = req_i & priority_mask_q;

  // Pick lowest requester at or above the pointer, else lowest overall
  always_comb begin
    masked_grant = '0;
    plain_grant  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (masked_req[i]) begin
        masked_grant = '0;
        masked_grant[i] = 1'b1;
      end
      if (req_i[i]) begin
        plain_grant = '0;
        plain_grant[i] = 1'b1;
      end
    end
  end

  assign grant_o       = (masked_req != '0) ? masked_grant : plain_grant;
  assign grant_valid_o = (req_i != '0);

  // Rotate past the taken grant
  always_comb begin
    priority_mask_d = priority_mask_q;
    if (advance_i && grant_valid_o) begin
      priority_mask_d[0] = 1'b0;
      for (int i = 1; i < N; i++) begin
        priority_mask_d[i] = priority_mask_d[i-1] || grant_o[i-1];
      end
      if (grant_o[N-1]) begin
        priority_mask_d = '1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '1;
    end else begin
      priority_mask_q <= priority_mask_d;
    end
  end

  // Checks
  `SFL_ASSERT_INIT(a_n_nonzero, N > 0)
  `SFL_ASSERT_ONEHOT0(a_grant_onehot0, grant_o)
  `SFL_ASSERT(a_grant_only_requesters, (grant_o & ~req_i) == '0)
  `SFL_ASSERT(a_grant_when_requested, grant_valid_o == (grant_o != '0))
  `SFL_ASSERT(a_advance_needs_grant, advance_i |-> grant_valid_o)
  `SFL_ASSERT(a_mask_nonzero, priority_mask_q != '0)
  `SFL_ASSERT(a_mask_contiguous,
              ((priority_mask_q + (priority_mask_q & -priority_mask_q)) & priority_mask_q) == '0)
  `SFL_ASSERT(a_taken_loses_priority, advance_i && grant_valid_o && ($countones(req_i)
                                      > 1) |=> !(req_i == $past(req_i)) || (grant_o != $past
                                      (grant_o)))
  `SFL_ASSERT_KNOWN(a_grant_known, grant_o)

endmodule
