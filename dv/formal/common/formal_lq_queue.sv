// LQ queue environment for the formal harnesses
module formal_lq_queue
  import sfl_pkg::*;
#(
  parameter int unsigned N = 8
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  logic [$clog2(N+1)-1:0]                alloc_count_i,
  input  logic [$clog2(N+1)-1:0]                retire_count_i,
  output logic [  $clog2(N)-1:0]                head_o,
  output logic [$clog2(N+1)-1:0]                count_o,
  output logic [          N-1:0][        N-1:0] older_o,
  output logic [          N-1:0][$clog2(N)-1:0] position_o,
  output logic [          N-1:0]                live_o
);

  localparam int unsigned CountW = $clog2(N + 1);
  localparam int unsigned IndexW = $clog2(N);

  // Allocate at the tail and retire at the head, as the LQ does
  logic [IndexW-1:0] head_q;
  logic [IndexW-1:0] head_d;
  logic [CountW-1:0] count_q;

  always_comb begin
    if (32'(head_q) + 32'(retire_count_i) >= N) begin
      head_d = IndexW'(32'(head_q) + 32'(retire_count_i) - N);
    end else begin
      head_d = IndexW'(32'(head_q) + 32'(retire_count_i));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_d;
      count_q <= count_q + alloc_count_i - retire_count_i;
    end
  end

  assign head_o  = head_q;
  assign count_o = count_q;

  // Age matrix of the LQ
  sfl_lq_age #(
    .N(N)
  ) u_age (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .head_idx_i(lq_idx_t'(head_q)),
    .older_o   (older_o)
  );

  // Position of each entry counted from the head
  for (genvar e = 0; e < N; e++) begin : g_entry
    assign position_o[e] = (IndexW'(e) >= head_q) ? IndexW'(IndexW'(e) - head_q) :
        IndexW'(32'(e) + N - 32'(head_q));
    assign live_o[e] = (CountW'(position_o[e]) < count_q);
  end

`ifdef FORMAL
  // Start in reset and keep the queue within its depth
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) retire_count_i <= count_q);
  assume property (@(posedge clk_i) 32'(alloc_count_i) + 32'(count_q) <= N);
`else
  // Keep the queue within its depth
  m_retire_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni) retire_count_i <= count_q);
  m_alloc_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni) 32'(alloc_count_i) + 32'(count_q) <= N);
`endif

endmodule
