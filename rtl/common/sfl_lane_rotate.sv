// Rotate lanes toward the high end
module sfl_lane_rotate #(
  parameter  int unsigned LANES  = 8,
  parameter  int unsigned LANE_W = 8,
  localparam int unsigned ShiftW = (LANES > 1) ? $clog2(LANES) : 1
) (
  input  logic [LANES*LANE_W-1:0] data_i,
  input  logic [      ShiftW-1:0] shift_i,
  output logic [LANES*LANE_W-1:0] data_o
);

  `include "sfl_assert.svh"

  // Move lane i to lane i plus the shift
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      data_o[lane*LANE_W+:LANE_W] = data_i[((lane+LANES-int'(shift_i))%LANES)*LANE_W+:LANE_W];
    end
  end

  // Checks
  `SFL_ASSERT_INIT(a_lanes_power_of_two, (LANES & (LANES - 1)) == 0)

endmodule
