// First set bit at or after a start index, wrapping
module sfl_bit_pick_from #(
  parameter  int unsigned N    = 8,
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
  input  logic [   N-1:0] vec_i,
  input  logic [IdxW-1:0] start_i,
  output logic [   N-1:0] onehot_o,
  output logic            found_o
);

  `include "sfl_assert.svh"

  // Split the vector at the start index
  logic [N-1:0] upper;
  logic [N-1:0] upper_pick;
  logic [N-1:0] any_pick;
  logic         upper_found;

  assign upper = vec_i & ({N{1'b1}} << start_i);

  sfl_bit_pick #(
    .N      (N),
    .HIGHEST(1'b0)
  ) u_upper (
    .vec_i   (upper),
    .onehot_o(upper_pick),
    .found_o (upper_found)
  );

  sfl_bit_pick #(
    .N      (N),
    .HIGHEST(1'b0)
  ) u_any (
    .vec_i   (vec_i),
    .onehot_o(any_pick),
    .found_o (found_o)
  );

  assign onehot_o = upper_found ? upper_pick : any_pick;

  // Checks
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({vec_i, start_i})) begin
      a_onehot :
      assert final ($onehot0(onehot_o) && (found_o == (onehot_o != '0)))
      else $error("assertion %m failed: pick is not one set bit");
    end
  end
`endif

endmodule
