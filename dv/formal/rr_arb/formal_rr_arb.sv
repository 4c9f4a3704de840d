// Round-robin fairness proof
module formal_rr_arb #(
  parameter int unsigned N = 4
) (
  input logic         clk_i,
  input logic         rst_ni,
  input logic [N-1:0] req_i,
  input logic         advance_i
);

  localparam int unsigned WaitW = $clog2(N + 1);

  logic [N-1:0] grant;
  logic         grant_valid;

  sfl_rr_arb #(
    .N(N)
  ) u_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_i),
    .advance_i    (advance_i),
    .grant_o      (grant),
    .grant_valid_o(grant_valid)
  );

  // Count grants taken by other ports while each port waits
  logic [N-1:0][WaitW-1:0] waited_q;
  logic [N-1:0]            served;
  logic [N-1:0]            overdue;
  logic                    grant_onehot0;

  assign grant_onehot0 = ((grant & (grant - 1'b1)) == '0);

  for (genvar p = 0; p < N; p++) begin : g_port
    assign served[p]  = !req_i[p] || grant[p];
    assign overdue[p] = req_i[p] && (32'(waited_q[p]) == N - 1) && !grant[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q[p] <= '0;
      end else if (!req_i[p] || (advance_i && grant[p])) begin
        waited_q[p] <= '0;
      end else if (advance_i && grant_valid) begin
        waited_q[p] <= waited_q[p] + 1'b1;
      end
    end
  end

`ifdef FORMAL
  // Start in reset, and take only offered grants
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !advance_i || grant_valid);

  // Check the grant and the wait bound
  assert property (@(posedge clk_i) !rst_ni || grant_onehot0);
  assert property (@(posedge clk_i) !rst_ni || (grant & ~req_i) == '0);
  assert property (@(posedge clk_i) !rst_ni || grant_valid == (req_i != '0));
  assert property (@(posedge clk_i) !rst_ni || grant_valid == (grant != '0));
  assert property (@(posedge clk_i) !rst_ni || overdue == '0);

  // Reach a grant after the longest wait
  cover property (@(posedge clk_i) rst_ni && advance_i && grant[0] && 32'(waited_q[0]) == N - 1);
`else
  // Take only offered grants
  m_advance_granted :
  assume property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> grant_valid);

  // Check the grant and the wait bound
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~req_i) == '0);
  a_grant_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid == (req_i != '0));
  a_grant_valid_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid == (grant != '0));
  for (genvar p = 0; p < N; p++) begin : g_bound
    a_served_in_turn :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      req_i[p] && waited_q[p] == WaitW'(N - 1) |-> grant[p]);
  end
`endif

endmodule
