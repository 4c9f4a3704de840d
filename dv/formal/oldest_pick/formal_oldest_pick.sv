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

  // Allocate at the tail and retire at the head, as the LQ does
  logic [IndexW-1:0] head_q;
  logic [CountW-1:0] count_q;
  logic [IndexW-1:0] head_next;

  always_comb begin
    head_next = head_q;
    if (32'(head_q) + 32'(retire_count_i) >= N) begin
      head_next = IndexW'(32'(head_q) + 32'(retire_count_i) - N);
    end else begin
      head_next = IndexW'(32'(head_q) + 32'(retire_count_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_next;
      count_q <= count_q + alloc_count_i - retire_count_i;
    end
  end

  // Age matrix and picker under test
  logic [N-1:0][N-1:0] older;
  logic [N-1:0]        grant;
  logic                grant_valid;

  sfl_lq_age #(
    .N(N)
  ) u_age (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .head_idx_i(lq_idx_t'(head_q)),
    .older_o   (older)
  );

  sfl_oldest_pick #(
    .N(N)
  ) u_pick (
    .req_i        (req_i),
    .older_i      (older),
    .grant_o      (grant),
    .grant_valid_o(grant_valid)
  );

  // Position of each entry counted from the head
  logic [N-1:0][IndexW-1:0] position;
  logic [N-1:0]             live;

  for (genvar e = 0; e < N; e++) begin : g_entry
    assign position[e] = (IndexW'(e) >= head_q) ? IndexW'(IndexW'(e) - head_q)
                                                : IndexW'(32'(e) + N - 32'(head_q));
    assign live[e] = (CountW'(position[e]) < count_q);
  end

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
  // Start in reset, keep the queue within its depth and request only live entries
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) retire_count_i <= count_q);
  assume property (@(posedge clk_i) 32'(alloc_count_i) + 32'(count_q) <= N);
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
  // Keep the queue within its depth and request only live entries
  m_retire_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni) retire_count_i <= count_q);
  m_alloc_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni) 32'(alloc_count_i) + 32'(count_q) <= N);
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
