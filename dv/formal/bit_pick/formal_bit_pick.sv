// One-hot picks and encode proof
module formal_bit_pick #(
  parameter int unsigned N = 12
) (
  input logic                 clk_i,
  input logic                 rst_ni,
  input logic [        N-1:0] vec_i,
  input logic [$clog2(N)-1:0] start_i
);

  localparam int unsigned IndexW = $clog2(N);

  logic [     N-1:0] low;
  logic [     N-1:0] high;
  logic [     N-1:0] from;
  logic              low_found;
  logic              high_found;
  logic              from_found;
  logic [IndexW-1:0] from_index;

  sfl_bit_pick #(
    .N      (N),
    .HIGHEST(1'b0)
  ) u_low (
    .vec_i   (vec_i),
    .onehot_o(low),
    .found_o (low_found)
  );

  sfl_bit_pick #(
    .N      (N),
    .HIGHEST(1'b1)
  ) u_high (
    .vec_i   (vec_i),
    .onehot_o(high),
    .found_o (high_found)
  );

  sfl_bit_pick_from #(
    .N(N)
  ) u_from (
    .vec_i   (vec_i),
    .start_i (start_i),
    .onehot_o(from),
    .found_o (from_found)
  );

  sfl_onehot_encode #(
    .N(N)
  ) u_encode (
    .onehot_i(from),
    .index_o (from_index)
  );

  // Expected picks, one bit at a time
  logic [     N-1:0] expected_low;
  logic [     N-1:0] expected_high;
  logic [     N-1:0] expected_from;
  logic [IndexW-1:0] expected_index;

  always_comb begin
    expected_low   = '0;
    expected_high  = '0;
    expected_from  = '0;
    expected_index = '0;
    for (int k = N - 1; k >= 0; k--) begin
      if (vec_i[k]) expected_low = N'(1) << k;
    end
    for (int k = 0; k < N; k++) begin
      if (vec_i[k]) expected_high = N'(1) << k;
    end
    for (int k = 2 * N - 1; k >= 0; k--) begin
      if (k >= int'(start_i) && vec_i[k%N]) begin
        expected_from  = N'(1) << (k % N);
        expected_index = IndexW'(k % N);
      end
    end
  end

  logic picks_ok;

  assign picks_ok = (low == expected_low) && (high == expected_high) && (from == expected_from) &&
                    (low_found == (vec_i != '0)) && (high_found == (vec_i != '0)) &&
                    (from_found == (vec_i != '0)) && (!from_found || from_index == expected_index);

`ifdef FORMAL
  assume property (@(posedge clk_i) 32'(start_i) < N);

  // Check every pick and the encode
  assert property (@(posedge clk_i) !rst_ni || picks_ok);
  assert property (@(posedge clk_i) !rst_ni || ((from & (from - 1'b1)) == '0));
`else
  m_start_inside :
  assume property (@(posedge clk_i) disable iff (!rst_ni) 32'(start_i) < N);

  // Check every pick and the encode
  a_picks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) picks_ok);
  a_from_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(from));
`endif

endmodule
