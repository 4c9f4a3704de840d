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
  logic [2*LANES*LANE_W-1:0] doubled;

  assign doubled = {data_i, data_i} << (shift_i * LANE_W);
  assign data_o  = doubled[2*LANES*LANE_W-1:LANES*LANE_W];

  // Checks
  `SFL_ASSERT_INIT(a_lanes_power_of_two, (LANES & (LANES - 1)) == 0)

endmodule
