// LSU shell around the separately verilated model
module sfl_lsu
  import sfl_pkg::*;
#(
  parameter int unsigned LQ_DEPTH   = 64,
  parameter int unsigned SQ_DEPTH   = 48,
  parameter int unsigned MSHR_COUNT = 12,
  parameter int unsigned NUM_WAYS   = 8
) (
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // Dispatch
  input  logic          [DISPATCH_W-1:0]       dispatch_valid_i,
  input  dispatch_uop_t [DISPATCH_W-1:0]       dispatch_uop_i,
  output logic          [1:0]                  dispatch_ready_o,

  // Issue
  input  logic          [LOAD_PIPES-1:0]       ld_issue_valid_i,
  output logic          [LOAD_PIPES-1:0]       ld_issue_ready_o,
  input  load_issue_t   [LOAD_PIPES-1:0]       ld_issue_i,
  input  logic                                 st_issue_valid_i,
  output logic                                 st_issue_ready_o,
  input  store_issue_t                         st_issue_i,
  input  logic                                 std_valid_i,
  output logic                                 std_ready_o,
  input  store_data_t                          std_i,

  // Commit and kill
  input  logic          [1:0]                  st_commit_count_i,
  input  lq_ptr_t                              ld_retire_ptr_i,
  input  rob_idx_t                             rob_head_i,
  input  logic                                 kill_valid_i,
  input  kill_t                                kill_i,

  // Results
  output logic          [LOAD_PIPES-1:0]       ld_wb_valid_o,
  output load_wb_t      [LOAD_PIPES-1:0]       ld_wb_o,
  output logic                                 st_done_valid_o,
  output store_done_t                          st_done_o,
  output logic                                 amo_done_valid_o,
  output amo_done_t                            amo_done_o,
  output logic                                 replay_valid_o,
  output rob_idx_t                             replay_rob_o,

  // Translation
  input  xlate_cfg_t                           xlate_cfg_i,
  input  pmp_cfg_t      [PMP_ENTRIES-1:0]      pmp_cfg_i,
  input  pmp_addr_t     [PMP_ENTRIES-1:0]      pmp_addr_i,
  input  pma_region_t   [PMA_REGIONS-1:0]      pma_i,
  input  logic                                 sfence_valid_i,
  output logic                                 sfence_ready_o,
  input  sfence_t                              sfence_i,

  // Page-table walker
  output logic                                 walk_req_valid_o,
  input  logic                                 walk_req_ready_i,
  output walk_req_t                            walk_req_o,
  input  logic                                 walk_fill_valid_i,
  output logic                                 walk_fill_ready_o,
  input  walk_fill_t                           walk_fill_i,

  // Coherent L2
  output logic                                 l2_req_valid_o,
  input  logic                                 l2_req_ready_i,
  output l2_req_t                              l2_req_o,
  input  logic                                 l2_rsp_valid_i,
  output logic                                 l2_rsp_ready_o,
  input  l2_rsp_t                              l2_rsp_i,
  input  logic                                 l2_snp_valid_i,
  output logic                                 l2_snp_ready_o,
  input  l2_snp_t                              l2_snp_i,
  output logic                                 l2_snp_rsp_valid_o,
  input  logic                                 l2_snp_rsp_ready_i,
  output l2_snp_rsp_t                          l2_snp_rsp_o,

  // Configuration
  input  logic                                 cfg_req_valid_i,
  output logic                                 cfg_req_ready_o,
  input  cfg_req_t                             cfg_req_i,
  output logic                                 cfg_rsp_valid_o,
  output logic          [CFG_DATA_W-1:0]       cfg_rsp_rdata_o,
  input  logic                                 cfg_apply_req_i,
  output logic                                 cfg_apply_ack_o,
  output apply_status_e                        cfg_apply_status_o,

  // Imprecise errors
  output logic                                 bus_err_valid_o,
  output line_addr_t                           bus_err_line_o
);

  // Take the enum output as a bit, the way the library wrapper declares it
  logic apply_status;

  assign cfg_apply_status_o = apply_status_e'(apply_status);

  // Instantiate the library model
  sfl_lsu_model u_model (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .dispatch_valid_i  (dispatch_valid_i),
    .dispatch_uop_i    (dispatch_uop_i),
    .dispatch_ready_o  (dispatch_ready_o),
    .ld_issue_valid_i  (ld_issue_valid_i),
    .ld_issue_ready_o  (ld_issue_ready_o),
    .ld_issue_i        (ld_issue_i),
    .st_issue_valid_i  (st_issue_valid_i),
    .st_issue_ready_o  (st_issue_ready_o),
    .st_issue_i        (st_issue_i),
    .std_valid_i       (std_valid_i),
    .std_ready_o       (std_ready_o),
    .std_i             (std_i),
    .st_commit_count_i (st_commit_count_i),
    .ld_retire_ptr_i   (ld_retire_ptr_i),
    .rob_head_i        (rob_head_i),
    .kill_valid_i      (kill_valid_i),
    .kill_i            (kill_i),
    .ld_wb_valid_o     (ld_wb_valid_o),
    .ld_wb_o           (ld_wb_o),
    .st_done_valid_o   (st_done_valid_o),
    .st_done_o         (st_done_o),
    .amo_done_valid_o  (amo_done_valid_o),
    .amo_done_o        (amo_done_o),
    .replay_valid_o    (replay_valid_o),
    .replay_rob_o      (replay_rob_o),
    .xlate_cfg_i       (xlate_cfg_i),
    .pmp_cfg_i         (pmp_cfg_i),
    .pmp_addr_i        (pmp_addr_i),
    .pma_i             (pma_i),
    .sfence_valid_i    (sfence_valid_i),
    .sfence_ready_o    (sfence_ready_o),
    .sfence_i          (sfence_i),
    .walk_req_valid_o  (walk_req_valid_o),
    .walk_req_ready_i  (walk_req_ready_i),
    .walk_req_o        (walk_req_o),
    .walk_fill_valid_i (walk_fill_valid_i),
    .walk_fill_ready_o (walk_fill_ready_o),
    .walk_fill_i       (walk_fill_i),
    .l2_req_valid_o    (l2_req_valid_o),
    .l2_req_ready_i    (l2_req_ready_i),
    .l2_req_o          (l2_req_o),
    .l2_rsp_valid_i    (l2_rsp_valid_i),
    .l2_rsp_ready_o    (l2_rsp_ready_o),
    .l2_rsp_i          (l2_rsp_i),
    .l2_snp_valid_i    (l2_snp_valid_i),
    .l2_snp_ready_o    (l2_snp_ready_o),
    .l2_snp_i          (l2_snp_i),
    .l2_snp_rsp_valid_o(l2_snp_rsp_valid_o),
    .l2_snp_rsp_ready_i(l2_snp_rsp_ready_i),
    .l2_snp_rsp_o      (l2_snp_rsp_o),
    .cfg_req_valid_i   (cfg_req_valid_i),
    .cfg_req_ready_o   (cfg_req_ready_o),
    .cfg_req_i         (cfg_req_i),
    .cfg_rsp_valid_o   (cfg_rsp_valid_o),
    .cfg_rsp_rdata_o   (cfg_rsp_rdata_o),
    .cfg_apply_req_i   (cfg_apply_req_i),
    .cfg_apply_ack_o   (cfg_apply_ack_o),
    .cfg_apply_status_o(apply_status),
    .bus_err_valid_o   (bus_err_valid_o),
    .bus_err_line_o    (bus_err_line_o)
  );

endmodule
