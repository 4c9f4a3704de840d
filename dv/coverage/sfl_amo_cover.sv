// Atomics cover points
`include "sfl_assert.svh"

/* verilator lint_off UNUSEDSIGNAL */
module sfl_amo_cover
  import sfl_pkg::*;
(
  input logic      clk_i,
  input logic      rst_ni,
  input logic      head_valid_i,
  input amo_head_t head_i,
  input logic      amo_done_valid_o,
  input amo_done_t amo_done_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned Edge = 4;
  localparam int unsigned AgeW = $clog2(RESV_WINDOW + Edge + 2);

  logic            lr_done;
  logic            sc_done;
  logic            window_q;
  logic [AgeW-1:0] age_q;

  assign lr_done = amo_done_valid_o && head_valid_i && (head_i.mtype == MOP_LR) &&
                   !amo_done_o.fault.valid;
  assign sc_done = amo_done_valid_o && head_valid_i && (head_i.mtype == MOP_SC) &&
                   !amo_done_o.fault.valid;

  // Count the cycles since the last LR result, which opens the window at age 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= 1'b0;
      age_q    <= '0;
    end else if (lr_done) begin
      window_q <= 1'b1;
      age_q    <= AgeW'(1);
    end else if (window_q && (32'(age_q) <= RESV_WINDOW + Edge)) begin
      age_q <= age_q + AgeW'(1);
    end
  end

  // Find an SC in the last cycles of the window and just after it
  logic sc_window_last;
  logic sc_window_closed;

  assign sc_window_last   = sc_done && window_q && !lr_done &&
                            (32'(age_q) >= RESV_WINDOW - Edge) && (32'(age_q) < RESV_WINDOW);
  assign sc_window_closed = sc_done && window_q && !lr_done &&
                            (32'(age_q) >= RESV_WINDOW) && (32'(age_q) < RESV_WINDOW + Edge);

  `SFL_COVER(c_sc_in_last_window_cycles, sc_window_last)
  `SFL_COVER(c_sc_succeeds_in_last_window_cycles, sc_window_last && amo_done_o.data == '0)
  `SFL_COVER(c_sc_just_after_window, sc_window_closed)

endmodule

bind sfl_amo sfl_amo_cover u_amo_cover (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .head_valid_i    (head_valid_i),
  .head_i          (head_i),
  .amo_done_valid_o(amo_done_valid_o),
  .amo_done_o      (amo_done_o)
);
