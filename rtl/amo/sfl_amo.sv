// Atomics, reservations and cache-block operations
module sfl_amo
  import sfl_pkg::*;
(
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  lsu_cfg_t                          active_cfg_i,
  input  logic                              kill_valid_i,
  input  kill_t                             kill_i,
  input  pipe_e3_t    [LOAD_PIPES:0]        e3_i,
  output logic                              amo_done_valid_o,
  output amo_done_t                         amo_done_o,
  output logic                              coh_req_valid_o,
  input  logic                              coh_req_ready_i,
  output coh_req_t                          coh_req_o,
  input  logic                              coh_rsp_valid_i,
  input  coh_rsp_t                          coh_rsp_i,
  output logic                              miss_valid_o,
  output miss_req_t                         miss_req_o,
  input  miss_rsp_t                         miss_rsp_i,
  input  mshr_event_t                       fill_done_i,
  input  line_event_t [LOAD_PIPES-1:0]      line_lost_i,
  input  logic                              cbo_valid_i,
  input  cbo_req_t                          cbo_i,
  output logic                              cbo_done_o,
  output line_event_t                       busy_line_o
);

  // Atomics are not built yet, so every request port stays idle
  assign amo_done_valid_o = 1'b0;
  assign amo_done_o       = '0;
  assign coh_req_valid_o  = 1'b0;
  assign coh_req_o        = '0;
  assign miss_valid_o     = 1'b0;
  assign miss_req_o       = '0;
  assign busy_line_o      = '0;
  assign cbo_done_o       = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, active_cfg_i, kill_valid_i, kill_i, e3_i,
                           coh_req_ready_i, coh_rsp_valid_i, coh_rsp_i, miss_rsp_i,
                           fill_done_i, line_lost_i, cbo_valid_i, cbo_i};

endmodule
