// LQ age order and oldest-pick proof
module formal_oldest_pick
  import sfl_pkg::*;
#(
  parameter int unsigned N = 4
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic [$clog2(N+1)-1:0] alloc_count_i,
  input logic [$clog2(N+1)-1:0] retire_count_i,
  input logic [          N-1:0] req_i
);

  localparam int unsigned CountW = $clog2(N + 1);
  localparam int unsigned IndexW = $clog2(N);

  // Queue pointers and age matrix
  logic [IndexW-1:0]             head_q;
  logic [CountW-1:0]             count_q;
  logic [     N-1:0][     N-1:0] older;
  logic [     N-1:0][IndexW-1:0] position;
  logic [     N-1:0]             live;

  formal_lq_queue #(
    .N(N)
  ) u_queue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_count_i (alloc_count_i),
    .retire_count_i(retire_count_i),
    .head_o        (head_q),
    .count_o       (count_q),
    .older_o       (older),
    .position_o    (position),
    .live_o        (live)
  );

  // Picker under test
  logic [N-1:0] grant;
  logic         grant_valid;

  sfl_oldest_pick #(
    .N(N)
  ) u_pick (
    .req_i        (req_i),
    .older_i      (older),
    .grant_o      (grant),
    .grant_valid_o(grant_valid)
  );

  // Oldest live requester, scanned from the head
  logic [N-1:0] expected_grant;

  always_comb begin
    expected_grant = '0;
    for (int unsigned k = 0; k < N; k++) begin
      int unsigned entry;
      entry = (32'(head_q) + k >= N) ? 32'(head_q) + k - N : 32'(head_q) + k;
      if (req_i[entry] && expected_grant == '0) begin
        expected_grant[entry] = 1'b1;
      end
    end
  end

  // Order checks over every pair and triple
  logic live_order_ok;
  logic total_order_ok;
  logic transitive_ok;

  always_comb begin
    live_order_ok  = 1'b1;
    total_order_ok = 1'b1;
    transitive_ok  = 1'b1;
    for (int unsigned a = 0; a < N; a++) begin
      for (int unsigned b = 0; b < N; b++) begin
        if (a != b) begin
          if (live[a] && live[b] && older[a][b] != (position[a] < position[b])) begin
            live_order_ok = 1'b0;
          end
          if (older[a][b] == older[b][a]) begin
            total_order_ok = 1'b0;
          end
          for (int unsigned c = 0; c < N; c++) begin
            if (c != a && c != b && older[a][b] && older[b][c] && !older[a][c]) begin
              transitive_ok = 1'b0;
            end
          end
        end
      end
    end
  end

`ifdef FORMAL
  // Request only live entries
  assume property (@(posedge clk_i) (req_i & ~live) == '0);

  // Check the order and the pick
  assert property (@(posedge clk_i) !rst_ni || live_order_ok);
  assert property (@(posedge clk_i) !rst_ni || total_order_ok);
  assert property (@(posedge clk_i) !rst_ni || transitive_ok);
  assert property (@(posedge clk_i) !rst_ni || grant == expected_grant);
  assert property (@(posedge clk_i) !rst_ni || grant_valid == (req_i != '0));

  // Reach a pick across the wrap in a full queue
  cover property (@(posedge clk_i) rst_ni && 32'(count_q) == N && 32'(head_q) == N - 1 &&
                                   req_i[0] && req_i[N-1] && grant[N-1]);
`else
  // Request only live entries
  m_request_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (req_i & ~live) == '0);

  // Check the order and the pick
  for (genvar a = 0; a < N; a++) begin : g_older
    for (genvar b = 0; b < N; b++) begin : g_younger
      if (a != b) begin : g_pair
        a_live_order :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
          live[a] && live[b] |-> older[a][b] == (position[a] < position[b]));
        a_antisymmetric :
        assert property (@(posedge clk_i) disable iff (!rst_ni) older[a][b] != older[b][a]);
      end
    end
  end
  a_transitive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) transitive_ok);
  a_pick_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant == expected_grant);
  a_pick_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid == (req_i != '0));
`endif

endmodule
