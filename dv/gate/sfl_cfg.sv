// Gate-level configuration controller
module sfl_cfg
  import sfl_pkg::*;
#(
  parameter int unsigned LQ_DEPTH   = 64,
  parameter int unsigned SQ_DEPTH   = 48,
  parameter int unsigned MSHR_COUNT = 12,
  parameter int unsigned NUM_WAYS   = 8
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  logic                                 cfg_req_valid_i,
  output logic                                 cfg_req_ready_o,
  input  cfg_req_t                             cfg_req_i,
  output logic                                 cfg_rsp_valid_o,
  output logic          [      CFG_DATA_W-1:0] cfg_rsp_rdata_o,
  input  logic                                 apply_req_i,
  output logic                                 apply_ack_o,
  output apply_status_e                        apply_status_o,
  output lsu_cfg_t                             active_cfg_o,
  output logic                                 dispatch_stop_o,
  input  logic          [      LQ_LIMIT_W-1:0] lq_count_i,
  input  logic          [      SQ_LIMIT_W-1:0] sq_count_i,
  input  logic                                 sb_empty_i,
  input  logic          [    MSHR_LIMIT_W-1:0] mshr_busy_count_i,
  output logic                                 flush_req_valid_o,
  input  logic                                 flush_req_ready_i,
  output coh_req_t                             flush_req_o,
  input  logic                                 coh_rsp_valid_i,
  input  coh_rsp_t                             coh_rsp_i,
  input  logic          [RELEASE_CREDIT_W-1:0] release_credit_i,
  input  logic                                 amo_req_valid_i,
  output logic          [RELEASE_CREDIT_W-1:0] flush_pending_o
);

  // Stop on a build other than the default, because the netlist was
  // synthesized with the default sizes built in
  initial begin
    if (LQ_DEPTH != 64 || SQ_DEPTH != 48 || MSHR_COUNT != 12 || NUM_WAYS != 8) begin
      $fatal(1,
             "gate: the sfl_cfg netlist is the default build, not LQ %0d SQ %0d MSHR %0d ways %0d",
             LQ_DEPTH, SQ_DEPTH, MSHR_COUNT, NUM_WAYS);
    end
  end

  sfl_cfg_netlist u_netlist (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_req_valid_i  (cfg_req_valid_i),
    .cfg_req_ready_o  (cfg_req_ready_o),
    .cfg_req_i        (cfg_req_i),
    .cfg_rsp_valid_o  (cfg_rsp_valid_o),
    .cfg_rsp_rdata_o  (cfg_rsp_rdata_o),
    .apply_req_i      (apply_req_i),
    .apply_ack_o      (apply_ack_o),
    .apply_status_o   (apply_status_o),
    .active_cfg_o     (active_cfg_o),
    .dispatch_stop_o  (dispatch_stop_o),
    .lq_count_i       (lq_count_i),
    .sq_count_i       (sq_count_i),
    .sb_empty_i       (sb_empty_i),
    .mshr_busy_count_i(mshr_busy_count_i),
    .flush_req_valid_o(flush_req_valid_o),
    .flush_req_ready_i(flush_req_ready_i),
    .flush_req_o      (flush_req_o),
    .coh_rsp_valid_i  (coh_rsp_valid_i),
    .coh_rsp_i        (coh_rsp_i),
    .release_credit_i (release_credit_i),
    .amo_req_valid_i  (amo_req_valid_i),
    .flush_pending_o  (flush_pending_o)
  );

endmodule
