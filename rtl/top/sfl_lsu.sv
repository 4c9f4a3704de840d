// Sawfish-LSU top level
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

  localparam int unsigned ADDR_PIPES = LOAD_PIPES + 1;

  // Configuration and dispatch
  lsu_cfg_t                            active_cfg;
  logic                                dispatch_stop;
  logic          [DISPATCH_W-1:0]      disp_valid;
  dispatch_uop_t [DISPATCH_W-1:0]      disp_uop;
  logic          [LQ_LIMIT_W-1:0]      lq_count;
  logic          [SQ_LIMIT_W-1:0]      sq_count;
  logic          [MSHR_LIMIT_W-1:0]    mshr_busy_count;

  // Address pipes
  lq_idx_t       [LOAD_PIPES-1:0]      lq_info_idx;
  queue_info_t   [LOAD_PIPES-1:0]      lq_info;
  sq_idx_t                             sq_info_idx;
  queue_info_t                         sq_info;
  logic          [LOAD_PIPES-1:0]      lq_replay_valid;
  pipe_replay_t  [LOAD_PIPES-1:0]      lq_replay;
  logic                                sq_replay_valid;
  pipe_replay_t                        sq_replay;
  logic          [LOAD_PIPES-1:0]      tag_rd_valid;
  logic          [LOAD_PIPES-1:0][TAG_ROW_W-1:0] tag_rd_index;
  pipe_e2_t      [ADDR_PIPES-1:0]      pipe_e2;
  pipe_e3_t      [ADDR_PIPES-1:0]      pipe_e3;

  // Load completion
  ld_result_t    [LOAD_PIPES-1:0]      ld_result;
  fwd_result_t   [LOAD_PIPES-1:0]      sq_fwd;
  fwd_result_t   [LOAD_PIPES-1:0]      sb_fwd;
  xdata_t        [LOAD_PIPES-1:0]      split_data;
  logic          [LOAD_PIPES-1:0]      prefetch_write;

  // Queue events
  sq_event_t                           sq_data_evt;
  sq_event_t                           sq_addr_evt;
  sq_event_t                           sq_drain_evt;
  sq_event_t                           sq_order_block;
  sb_event_t                           sb_release_evt;
  walk_event_t                         walk_done;
  mshr_event_t                         fill_done;
  logic                                fill_error;
  logic                                mshr_free;
  line_event_t   [LOAD_PIPES-1:0]      line_lost;
  logic                                sq_commit_empty;
  logic                                sb_empty;

  // SQ to SB
  logic                                sb_write_valid;
  logic                                sb_write_ready;
  sb_write_t                           sb_write;

  // SB drain and ownership
  drain_write_t                        drain;
  logic          [BANKS-1:0]           drain_accept;
  logic                                drain_wait;
  line_event_t                         sb_busy_line;
  line_event_t                         amo_busy_line;
  logic                                amo_lock;
  logic                                own_miss_valid;
  miss_req_t                           own_miss_req;
  miss_rsp_t                           own_miss_rsp;

  // Misses
  logic          [LOAD_PIPES-1:0]      miss_valid;
  miss_req_t     [LOAD_PIPES-1:0]      miss_req;
  miss_rsp_t     [LOAD_PIPES-1:0]      miss_rsp;
  logic                                amo_miss_valid;
  miss_req_t                           amo_miss_req;
  miss_rsp_t                           amo_miss_rsp;

  // Fills and victims
  logic                                fill_wr_valid;
  fill_write_t                         fill_wr;
  logic                                install_valid;
  line_install_t                       install;
  set_idx_t                            victim_set;
  set_idx_t                            mshr_busy_set;
  way_mask_t                           mshr_busy_ways;
  logic          [RELEASE_CREDIT_W-1:0] release_credit;
  logic                                 release_space;
  logic          [RELEASE_CREDIT_W-1:0] flush_pending;
  way_mask_t                           victim_exclude;
  way_t                                victim_way;
  logic                                victim_found;
  line_event_t   [BANKS-1:0]           line_write;
  logic                                cbo_evict_valid;

  // Coherence port
  logic          [COH_CLIENTS-1:0]     coh_req_valid;
  logic          [COH_CLIENTS-1:0]     coh_req_ready;
  coh_req_t      [COH_CLIENTS-1:0]     coh_req;
  logic                                snoop_urgent;
  line_event_t   [SNOOP_MAX-1:0]       snoop_wait;
  line_event_t   [SNOOP_MAX-1:0]       snoop_stop;
  line_event_t   [WRITE_KINDS-1:0]     writing;
  logic                                coh_rsp_valid;
  coh_rsp_t                            coh_rsp;

  // Atomics at the SQ head and their word writes
  logic                                amo_head_valid;
  amo_head_t                           amo_head;
  logic                                amo_head_done;
  sq_event_t                           amo_free;
  logic                                amo_wr_ready;
  drain_word_t                         amo_wr;

  // CBO hand-off from the SB head
  logic                                sb_cbo_valid;
  cbo_req_t                            sb_cbo;
  logic                                amo_cbo_done;

  // Predictor
  mdp_dep_t      [DISPATCH_W-1:0]      mdp_dep;
  logic                                mdp_train_valid;
  vaddr_t                              mdp_train_load_pc;
  sq_idx_t                             mdp_train_sq_idx;
  vaddr_t                              mdp_train_store_pc;

  sfl_cfg #(
    .LQ_DEPTH  (LQ_DEPTH),
    .SQ_DEPTH  (SQ_DEPTH),
    .MSHR_COUNT(MSHR_COUNT),
    .NUM_WAYS  (NUM_WAYS)
  ) u_cfg (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_req_valid_i  (cfg_req_valid_i),
    .cfg_req_ready_o  (cfg_req_ready_o),
    .cfg_req_i        (cfg_req_i),
    .cfg_rsp_valid_o  (cfg_rsp_valid_o),
    .cfg_rsp_rdata_o  (cfg_rsp_rdata_o),
    .apply_req_i      (cfg_apply_req_i),
    .apply_ack_o      (cfg_apply_ack_o),
    .apply_status_o   (cfg_apply_status_o),
    .active_cfg_o     (active_cfg),
    .dispatch_stop_o  (dispatch_stop),
    .lq_count_i       (lq_count),
    .sq_count_i       (sq_count),
    .sb_empty_i       (sb_empty),
    .mshr_busy_count_i(mshr_busy_count),
    .flush_req_valid_o(coh_req_valid[COH_CLIENT_FLUSH]),
    .flush_req_ready_i(coh_req_ready[COH_CLIENT_FLUSH]),
    .flush_req_o      (coh_req[COH_CLIENT_FLUSH]),
    .coh_rsp_valid_i  (coh_rsp_valid),
    .coh_rsp_i        (coh_rsp),
    .release_credit_i (release_credit),
    .amo_req_valid_i  (coh_req_valid[COH_CLIENT_AMO]),
    .flush_pending_o  (flush_pending)
  );

  sfl_agu #(
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH)
  ) u_agu (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .active_cfg_i     (active_cfg),
    .dispatch_stop_i  (dispatch_stop),
    .dispatch_valid_i (dispatch_valid_i),
    .dispatch_uop_i   (dispatch_uop_i),
    .dispatch_ready_o (dispatch_ready_o),
    .disp_valid_o     (disp_valid),
    .disp_uop_o       (disp_uop),
    .lq_count_i       (lq_count),
    .sq_count_i       (sq_count),
    .kill_valid_i     (kill_valid_i),
    .kill_i           (kill_i),
    .ld_issue_valid_i (ld_issue_valid_i),
    .ld_issue_ready_o (ld_issue_ready_o),
    .ld_issue_i       (ld_issue_i),
    .st_issue_valid_i (st_issue_valid_i),
    .st_issue_ready_o (st_issue_ready_o),
    .st_issue_i       (st_issue_i),
    .lq_replay_valid_i(lq_replay_valid),
    .lq_replay_i      (lq_replay),
    .sq_replay_valid_i(sq_replay_valid),
    .sq_replay_i      (sq_replay),
    .lq_info_idx_o    (lq_info_idx),
    .lq_info_i        (lq_info),
    .sq_info_idx_o    (sq_info_idx),
    .sq_info_i        (sq_info),
    .tag_rd_valid_o   (tag_rd_valid),
    .tag_rd_index_o   (tag_rd_index),
    .e2_o             (pipe_e2)
  );

  sfl_dtlb u_dtlb (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .xlate_cfg_i      (xlate_cfg_i),
    .pmp_cfg_i        (pmp_cfg_i),
    .pmp_addr_i       (pmp_addr_i),
    .pma_i            (pma_i),
    .sfence_valid_i   (sfence_valid_i),
    .sfence_ready_o   (sfence_ready_o),
    .sfence_i         (sfence_i),
    .sq_commit_empty_i(sq_commit_empty),
    .sb_empty_i       (sb_empty),
    .rob_head_i       (rob_head_i),
    .kill_valid_i     (kill_valid_i),
    .kill_i           (kill_i),
    .e2_i             (pipe_e2),
    .e3_o             (pipe_e3),
    .walk_req_valid_o (walk_req_valid_o),
    .walk_req_ready_i (walk_req_ready_i),
    .walk_req_o       (walk_req_o),
    .walk_fill_valid_i(walk_fill_valid_i),
    .walk_fill_ready_o(walk_fill_ready_o),
    .walk_fill_i      (walk_fill_i),
    .walk_done_o      (walk_done)
  );

  // Tell the LQ which atomic the atomics unit frees in this cycle
  assign amo_free = '{valid: amo_head_done, sq_ptr: amo_head.sq_ptr};

  sfl_lq #(
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH)
  ) u_lq (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .active_cfg_i      (active_cfg),
    .disp_valid_i      (disp_valid),
    .disp_uop_i        (disp_uop),
    .mdp_dep_i         (mdp_dep),
    .lq_count_o        (lq_count),
    .info_idx_i        (lq_info_idx),
    .info_o            (lq_info),
    .replay_valid_o    (lq_replay_valid),
    .replay_o          (lq_replay),
    .e2_i              (pipe_e2),
    .e3_i              (pipe_e3),
    .ld_result_i       (ld_result),
    .split_data_o      (split_data),
    .prefetch_write_o  (prefetch_write),
    .line_lost_i       (line_lost),
    .fill_done_i       (fill_done),
    .fill_error_i      (fill_error),
    .mshr_free_i       (mshr_free),
    .sq_data_evt_i     (sq_data_evt),
    .sq_addr_evt_i     (sq_addr_evt),
    .sq_drain_evt_i    (sq_drain_evt),
    .amo_free_i        (amo_free),
    .sq_order_block_i  (sq_order_block),
    .sb_release_evt_i  (sb_release_evt),
    .walk_done_i       (walk_done),
    .retire_ptr_i      (ld_retire_ptr_i),
    .kill_valid_i      (kill_valid_i),
    .kill_i            (kill_i),
    .violation_valid_o (replay_valid_o),
    .violation_rob_o   (replay_rob_o),
    .mdp_train_valid_o (mdp_train_valid),
    .mdp_train_pc_o    (mdp_train_load_pc),
    .mdp_train_sq_idx_o(mdp_train_sq_idx)
  );

  sfl_sq #(
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH)
  ) u_sq (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .active_cfg_i     (active_cfg),
    .disp_valid_i     (disp_valid),
    .disp_uop_i       (disp_uop),
    .sq_count_o       (sq_count),
    .info_idx_i       (sq_info_idx),
    .info_o           (sq_info),
    .replay_valid_o   (sq_replay_valid),
    .replay_o         (sq_replay),
    .e2_i             (pipe_e2),
    .e3_i             (pipe_e3),
    .fwd_o            (sq_fwd),
    .std_valid_i      (std_valid_i),
    .std_ready_o      (std_ready_o),
    .std_i            (std_i),
    .st_done_valid_o  (st_done_valid_o),
    .st_done_o        (st_done_o),
    .commit_count_i   (st_commit_count_i),
    .kill_valid_i     (kill_valid_i),
    .kill_i           (kill_i),
    .walk_done_i      (walk_done),
    .data_evt_o       (sq_data_evt),
    .addr_evt_o       (sq_addr_evt),
    .drain_evt_o      (sq_drain_evt),
    .order_block_o    (sq_order_block),
    .commit_empty_o   (sq_commit_empty),
    .sb_empty_i       (sb_empty),
    .sb_write_valid_o (sb_write_valid),
    .sb_write_ready_i (sb_write_ready),
    .sb_write_o       (sb_write),
    .amo_head_valid_o (amo_head_valid),
    .amo_head_o       (amo_head),
    .amo_head_done_i  (amo_head_done),
    .pc_read_idx_i    (mdp_train_sq_idx),
    .pc_read_o        (mdp_train_store_pc)
  );

  // Hurry the drain while an apply, the flush engine or the SQ head waits for it
  assign drain_wait = dispatch_stop || coh_req_valid[COH_CLIENT_FLUSH]
                      || (!sq_commit_empty && !sb_write_valid);

  sfl_sb u_sb (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .active_cfg_i       (active_cfg),
    .write_valid_i      (sb_write_valid),
    .write_ready_o      (sb_write_ready),
    .write_i            (sb_write),
    .e2_i               (pipe_e2),
    .e3_i               (pipe_e3),
    .fwd_o              (sb_fwd),
    .own_req_valid_o    (coh_req_valid[COH_CLIENT_SB]),
    .own_req_ready_i    (coh_req_ready[COH_CLIENT_SB]),
    .own_req_o          (coh_req[COH_CLIENT_SB]),
    .coh_rsp_valid_i    (coh_rsp_valid),
    .coh_rsp_i          (coh_rsp),
    .own_miss_valid_o   (own_miss_valid),
    .own_miss_req_o     (own_miss_req),
    .own_miss_rsp_i     (own_miss_rsp),
    .fill_done_i        (fill_done),
    .fill_error_i       (fill_error),
    .line_lost_i        (line_lost),
    .drain_wait_i       (drain_wait),
    .drain_o            (drain),
    .drain_accept_i     (drain_accept),
    .cbo_valid_o        (sb_cbo_valid),
    .cbo_o              (sb_cbo),
    .cbo_done_i         (amo_cbo_done),
    .release_evt_o      (sb_release_evt),
    .busy_line_o        (sb_busy_line),
    .empty_o            (sb_empty)
  );

  sfl_dcache #(
    .NUM_WAYS(NUM_WAYS)
  ) u_dcache (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .active_cfg_i    (active_cfg),
    .kill_valid_i    (kill_valid_i),
    .kill_i          (kill_i),
    .tag_rd_valid_i  (tag_rd_valid),
    .tag_rd_index_i  (tag_rd_index),
    .e3_i            (pipe_e3),
    .sq_fwd_i        (sq_fwd),
    .sb_fwd_i        (sb_fwd),
    .split_data_i    (split_data),
    .prefetch_write_i(prefetch_write),
    .miss_valid_o    (miss_valid),
    .miss_req_o      (miss_req),
    .miss_rsp_i      (miss_rsp),
    .ld_result_o     (ld_result),
    .ld_wb_valid_o   (ld_wb_valid_o),
    .ld_wb_o         (ld_wb_o),
    .drain_i         (drain),
    .drain_accept_o  (drain_accept),
    .amo_wr_i        (amo_wr),
    .amo_wr_ready_o  (amo_wr_ready),
    .fill_wr_valid_i (fill_wr_valid),
    .fill_wr_i       (fill_wr),
    .install_valid_i (install_valid),
    .install_i       (install),
    .victim_set_i    (victim_set),
    .victim_exclude_i(victim_exclude),
    .victim_way_o    (victim_way),
    .victim_found_o  (victim_found),
    .sb_busy_line_i  (sb_busy_line),
    .amo_busy_line_i (amo_busy_line),
    .amo_lock_i      (amo_lock),
    .coh_req_valid_i (coh_req_valid),
    .coh_req_ready_o (coh_req_ready),
    .coh_req_i       (coh_req),
    .snoop_urgent_i  (snoop_urgent),
    .snoop_wait_i    (snoop_wait),
    .snoop_stop_i    (snoop_stop),
    .writing_o       (writing),
    .coh_rsp_valid_o (coh_rsp_valid),
    .coh_rsp_o       (coh_rsp),
    .line_lost_o     (line_lost),
    .line_write_o    (line_write),
    .mshr_busy_set_o (mshr_busy_set),
    .mshr_busy_ways_i(mshr_busy_ways)
  );

  sfl_mshr #(
    .MSHR_COUNT(MSHR_COUNT),
    .NUM_WAYS  (NUM_WAYS)
  ) u_mshr (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .active_cfg_i      (active_cfg),
    .miss_valid_i      (miss_valid),
    .miss_req_i        (miss_req),
    .miss_rsp_o        (miss_rsp),
    .own_miss_valid_i  (own_miss_valid),
    .own_miss_req_i    (own_miss_req),
    .own_miss_rsp_o    (own_miss_rsp),
    .amo_miss_valid_i  (amo_miss_valid),
    .amo_miss_req_i    (amo_miss_req),
    .amo_miss_rsp_o    (amo_miss_rsp),
    .victim_set_o      (victim_set),
    .victim_exclude_o  (victim_exclude),
    .victim_way_i      (victim_way),
    .victim_found_i    (victim_found),
    .line_write_i      (line_write),
    .snoop_req_valid_o (coh_req_valid[COH_CLIENT_SNOOP]),
    .snoop_req_ready_i (coh_req_ready[COH_CLIENT_SNOOP]),
    .snoop_req_o       (coh_req[COH_CLIENT_SNOOP]),
    .snoop_urgent_o    (snoop_urgent),
    .snoop_wait_o      (snoop_wait),
    .snoop_stop_o      (snoop_stop),
    .writing_i         (writing),
    .victim_req_valid_o(coh_req_valid[COH_CLIENT_VICTIM]),
    .victim_req_ready_i(coh_req_ready[COH_CLIENT_VICTIM]),
    .victim_req_o      (coh_req[COH_CLIENT_VICTIM]),
    .coh_rsp_valid_i   (coh_rsp_valid),
    .coh_rsp_i         (coh_rsp),
    .fill_wr_valid_o   (fill_wr_valid),
    .fill_wr_o         (fill_wr),
    .install_valid_o   (install_valid),
    .install_o         (install),
    .fill_done_o       (fill_done),
    .fill_error_o      (fill_error),
    .mshr_free_o       (mshr_free),
    .busy_count_o      (mshr_busy_count),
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
    .bus_err_valid_o   (bus_err_valid_o),
    .bus_err_line_o    (bus_err_line_o),
    .busy_set_i        (mshr_busy_set),
    .busy_ways_o       (mshr_busy_ways),
    .flush_pending_i   (flush_pending),
    .cbo_evict_valid_i (cbo_evict_valid),
    .release_credit_o  (release_credit),
    .release_space_o   (release_space),
    .amo_lock_i        (amo_lock)
  );

  // Let the MSHRs see a CBO eviction that waits for the coherence port
  assign cbo_evict_valid = coh_req_valid[COH_CLIENT_AMO] && (coh_req[COH_CLIENT_AMO].op == COH_EVICT);

  sfl_amo u_amo (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .active_cfg_i    (active_cfg),
    .kill_valid_i    (kill_valid_i),
    .kill_i          (kill_i),
    .head_valid_i    (amo_head_valid),
    .head_i          (amo_head),
    .head_done_o     (amo_head_done),
    .sb_empty_i      (sb_empty),
    .amo_done_valid_o(amo_done_valid_o),
    .amo_done_o      (amo_done_o),
    .coh_req_valid_o (coh_req_valid[COH_CLIENT_AMO]),
    .coh_req_ready_i (coh_req_ready[COH_CLIENT_AMO]),
    .coh_req_o       (coh_req[COH_CLIENT_AMO]),
    .coh_rsp_valid_i (coh_rsp_valid),
    .coh_rsp_i       (coh_rsp),
    .release_space_i (release_space),
    .miss_valid_o    (amo_miss_valid),
    .miss_req_o      (amo_miss_req),
    .miss_rsp_i      (amo_miss_rsp),
    .fill_done_i     (fill_done),
    .fill_error_i    (fill_error),
    .line_lost_i     (line_lost),
    .word_wr_ready_i (amo_wr_ready),
    .word_wr_o       (amo_wr),
    .cbo_valid_i     (sb_cbo_valid),
    .cbo_i           (sb_cbo),
    .cbo_done_o      (amo_cbo_done),
    .busy_line_o     (amo_busy_line),
    .lock_o          (amo_lock)
  );

  sfl_mdp u_mdp (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .active_cfg_i    (active_cfg),
    .disp_valid_i    (disp_valid),
    .disp_uop_i      (disp_uop),
    .dep_o           (mdp_dep),
    .kill_valid_i    (kill_valid_i),
    .kill_i          (kill_i),
    .sq_addr_evt_i   (sq_addr_evt),
    .sq_drain_evt_i  (sq_drain_evt),
    .train_valid_i   (mdp_train_valid),
    .train_load_pc_i (mdp_train_load_pc),
    .train_store_pc_i(mdp_train_store_pc)
  );

endmodule
