// One-hot to binary index
module sfl_onehot_encode #(
  parameter  int unsigned N    = 8,
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
  input  logic [   N-1:0] onehot_i,
  output logic [IdxW-1:0] index_o
);

  `include "sfl_assert.svh"

  // OR the indices of the set bits
  always_comb begin
    index_o = '0;
    for (int i = 0; i < N; i++) begin
      if (onehot_i[i]) begin
        index_o = index_o | IdxW'(i);
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(onehot_i)) begin
      a_onehot :
      assert final ($onehot0(onehot_i))
      else $error("assertion %m failed: more than one bit set");
    end
  end
`endif

endmodule
