// Lowest or highest set bit
module sfl_bit_pick #(
  parameter int unsigned N       = 8,
  parameter bit          HIGHEST = 1'b0
) (
  input  logic [N-1:0] vec_i,
  output logic [N-1:0] onehot_o,
  output logic         found_o
);

  `include "sfl_assert.svh"

  // Smear the set bits toward the far end with a log-depth OR
  logic [N-1:0] beyond;

  always_comb begin
    beyond = HIGHEST ? (vec_i >> 1) : (vec_i << 1);
    for (int step = 1; step < N; step = step * 2) begin
      beyond = beyond | (HIGHEST ? (beyond >> step) : (beyond << step));
    end
  end

  assign onehot_o = vec_i & ~beyond;
  assign found_o  = vec_i != '0;

  // Checks
  `SFL_ASSERT_INIT(a_width, N >= 1)
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(vec_i)) begin
      a_onehot :
      assert final ($onehot0(onehot_o) && (found_o == (onehot_o != '0)))
      else $error("assertion %m failed: pick is not one set bit");
      a_bit_from_vec :
      assert final ((onehot_o & ~vec_i) == '0)
      else $error("assertion %m failed: picked bit not set");
    end
  end
`endif

endmodule
