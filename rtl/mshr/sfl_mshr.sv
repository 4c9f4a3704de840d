// Miss status holding registers and L2 port
module sfl_mshr
  import sfl_pkg::*;
#(
  parameter int unsigned MSHR_COUNT = 12,
  parameter int unsigned NUM_WAYS   = 8
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  lsu_cfg_t                         active_cfg_i,
  input  logic          [  LOAD_PIPES-1:0] miss_valid_i,
  input  miss_req_t     [  LOAD_PIPES-1:0] miss_req_i,
  output miss_rsp_t     [  LOAD_PIPES-1:0] miss_rsp_o,
  input  logic                             own_miss_valid_i,
  input  miss_req_t                        own_miss_req_i,
  output miss_rsp_t                        own_miss_rsp_o,
  input  logic                             amo_miss_valid_i,
  input  miss_req_t                        amo_miss_req_i,
  output miss_rsp_t                        amo_miss_rsp_o,
  output set_idx_t                         victim_set_o,
  output way_mask_t                        victim_exclude_o,
  input  way_t                             victim_way_i,
  input  logic                             victim_found_i,
  input  line_event_t   [       BANKS-1:0] line_write_i,
  output logic                             snoop_req_valid_o,
  input  logic                             snoop_req_ready_i,
  output coh_req_t                         snoop_req_o,
  output logic                             snoop_urgent_o,
  output line_event_t   [   SNOOP_MAX-1:0] snoop_wait_o,
  output line_event_t   [   SNOOP_MAX-1:0] snoop_stop_o,
  input  line_event_t   [ WRITE_KINDS-1:0] writing_i,
  output logic                             victim_req_valid_o,
  input  logic                             victim_req_ready_i,
  output coh_req_t                         victim_req_o,
  input  logic                             coh_rsp_valid_i,
  input  coh_rsp_t                         coh_rsp_i,
  output logic                             fill_wr_valid_o,
  output fill_write_t                      fill_wr_o,
  output logic                             install_valid_o,
  output line_install_t                    install_o,
  output mshr_event_t                      fill_done_o,
  output logic                             fill_error_o,
  output logic                             mshr_free_o,
  output logic          [MSHR_LIMIT_W-1:0] busy_count_o,
  output logic                             l2_req_valid_o,
  input  logic                             l2_req_ready_i,
  output l2_req_t                          l2_req_o,
  input  logic                             l2_rsp_valid_i,
  output logic                             l2_rsp_ready_o,
  input  l2_rsp_t                          l2_rsp_i,
  input  logic                             l2_snp_valid_i,
  output logic                             l2_snp_ready_o,
  input  l2_snp_t                          l2_snp_i,
  output logic                             l2_snp_rsp_valid_o,
  input  logic                             l2_snp_rsp_ready_i,
  output l2_snp_rsp_t                      l2_snp_rsp_o,
  output logic                             bus_err_valid_o,
  output line_addr_t                       bus_err_line_o,
  input  set_idx_t                         busy_set_i,
  output way_mask_t                        busy_ways_o,
  input  logic      [RELEASE_CREDIT_W-1:0] flush_pending_i,
  input  logic                             cbo_evict_valid_i,
  output logic      [RELEASE_CREDIT_W-1:0] release_credit_o,
  output logic                             release_space_o,
  input  logic                             amo_lock_i
);

  `include "sfl_assert.svh"

  import sfl_mshr_pkg::*;

  logic                                alive_q;
  logic           [    REQUESTERS-1:0] req_valid;
  miss_req_t      [    REQUESTERS-1:0] req;
  miss_rsp_t      [    REQUESTERS-1:0] rsp;
  mshr_entry_t    [    MSHR_COUNT-1:0] entries;
  logic           [    MSHR_COUNT-1:0] alloc;
  mshr_entry_t    [    MSHR_COUNT-1:0] alloc_entry;
  logic           [    MSHR_COUNT-1:0] merge_load;
  logic           [    MSHR_COUNT-1:0] merge_own;
  logic                                take_valid;
  mshr_id_t                            take_id;
  logic                                way_valid;
  mshr_id_t                            way_id;
  way_t                                way;
  logic                                finish_valid;
  mshr_id_t                            finish_id;
  victim_result_e                      finish_result;
  way_t                                finish_way;
  logic                                victim_release_valid;
  line_addr_t                          victim_release_line;
  logic                                victim_release_writeback;
  line_data_t                          victim_release_data;
  logic                                other_release_valid;
  logic                                release_valid;
  line_addr_t                          release_line;
  logic                                release_writeback;
  line_data_t                          release_data;
  track_idx_t                          release_idx;
  logic                                release_space;
  logic                                victim_space;
  logic                                victim_room;
  logic                                cbo_flight_q;
  logic                                cbo_claim;
  logic                                victim_busy;
  logic           [RELEASE_CREDIT_W-1:0] buffer_free_count;
  logic           [RELEASE_CREDIT_W-1:0] track_free_count;
  logic           [RELEASE_CREDIT_W-1:0] release_free;
  logic                                fill_bus_err_valid;
  line_addr_t                          fill_bus_err_line;
  logic                                ack_error;
  logic                                ack_error_push_ready;
  logic                                ack_error_valid;
  line_addr_t                          ack_error_line;
  logic           [               2:0] ack_error_count;
  logic           [WB_TRACK_DEPTH-1:0] track_valid;
  line_addr_t     [WB_TRACK_DEPTH-1:0] track_line;
  logic           [     SNOOP_MAX-1:0] hold_valid;
  line_addr_t     [     SNOOP_MAX-1:0] hold_line;
  logic                                head_valid;
  l2_req_t                             head;
  wb_idx_t                             head_buffer;
  logic                                head_take;
  logic                                buffer_free_valid;
  wb_idx_t                             buffer_free_idx;
  logic                                send_valid;
  mshr_id_t                            send_id;
  logic                                start_valid;
  mshr_id_t                            start_id;
  logic                                last_valid;
  mshr_id_t                            last_id;
  logic                                install_stage;
  mshr_id_t                            install_id;
  logic                                done_valid;
  mshr_id_t                            done_id;
  logic                                done_clean;
  logic                                ack_valid;
  track_idx_t                          ack_idx;
  logic                                free_event_q;
  logic                                response_holdoff;
  logic                                fill_holdoff;

  // Ports open from the second cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Gather the miss requesters. A request for the line of an MSHR that
  // presents fill_done in this cycle is refused and comes back in the next,
  // because the entry is freed at the end of the cycle and a merge into it
  // would be dropped with it, leaving the requester waiting for a fill_done
  // that has already gone by. The allocator refuses it from the done entry's
  // own line compare.
  logic                  done_line_valid;
  line_addr_t            done_line;
  logic [REQUESTERS-1:0] req_on_done;
  logic [MSHR_COUNT-1:0] done_entry;

  assign done_line_valid = done_valid && entries[done_id].valid;
  assign done_line       = entries[done_id].line;

  always_comb begin
    for (int i = 0; i < MSHR_COUNT; i++) begin
      done_entry[i] = done_valid && (done_id == mshr_id_t'(i));
    end
  end

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      req_valid[p] = miss_valid_i[p];
      req[p]       = miss_req_i[p];
    end
    req_valid[REQ_OWN] = own_miss_valid_i;
    req[REQ_OWN]       = own_miss_req_i;
    req_valid[REQ_AMO] = amo_miss_valid_i;
    req[REQ_AMO]       = amo_miss_req_i;
    for (int r = 0; r < REQUESTERS; r++) begin
      req_on_done[r] = done_line_valid && (req[r].line == done_line);
    end
  end

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      miss_rsp_o[p] = rsp[p];
    end
  end
  assign own_miss_rsp_o = rsp[REQ_OWN];
  assign amo_miss_rsp_o = rsp[REQ_AMO];

  sfl_mshr_alloc #(
    .MSHR_COUNT(MSHR_COUNT)
  ) u_alloc (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .alive_i      (alive_q),
    .limit_i      (active_cfg_i.mshr_limit),
    .req_valid_i  (req_valid),
    .req_i        (req),
    .entries_i    (entries),
    .done_i       (done_entry),
    .track_valid_i(track_valid),
    .track_line_i (track_line),
    .rsp_o        (rsp),
    .alloc_o      (alloc),
    .alloc_entry_o(alloc_entry),
    .merge_load_o (merge_load),
    .merge_own_o  (merge_own)
  );

  sfl_mshr_table #(
    .MSHR_COUNT(MSHR_COUNT)
  ) u_table (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alloc_i        (alloc),
    .alloc_entry_i  (alloc_entry),
    .merge_load_i   (merge_load),
    .merge_own_i    (merge_own),
    .take_valid_i   (take_valid),
    .take_id_i      (take_id),
    .way_valid_i    (way_valid),
    .way_id_i       (way_id),
    .way_i          (way),
    .finish_valid_i (finish_valid),
    .finish_id_i    (finish_id),
    .finish_result_i(finish_result),
    .finish_way_i   (finish_way),
    .send_valid_i   (send_valid),
    .send_id_i      (send_id),
    .start_valid_i  (start_valid),
    .start_id_i     (start_id),
    .last_valid_i   (last_valid),
    .last_id_i      (last_id),
    .install_valid_i(install_stage),
    .install_id_i   (install_id),
    .done_valid_i   (done_valid),
    .done_id_i      (done_id),
    .release_valid_i(release_valid),
    .release_line_i (release_line),
    .release_idx_i  (release_idx),
    .ack_valid_i    (ack_valid),
    .ack_idx_i      (ack_idx),
    .entries_o      (entries),
    .busy_count_o   (busy_count_o)
  );

  sfl_mshr_victim #(
    .MSHR_COUNT(MSHR_COUNT),
    .NUM_WAYS  (NUM_WAYS)
  ) u_victim (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .entries_i          (entries),
    .release_space_i    (victim_room),
    .done_valid_i       (done_valid),
    .done_id_i          (done_id),
    .way_enable_i       (active_cfg_i.way_enable),
    .victim_set_o       (victim_set_o),
    .victim_exclude_o   (victim_exclude_o),
    .busy_set_i         (busy_set_i),
    .busy_ways_o        (busy_ways_o),
    .victim_way_i       (victim_way_i),
    .victim_found_i     (victim_found_i),
    .victim_req_valid_o (victim_req_valid_o),
    .victim_req_ready_i (victim_req_ready_i),
    .victim_req_o       (victim_req_o),
    .coh_rsp_valid_i    (coh_rsp_valid_i),
    .coh_rsp_i          (coh_rsp_i),
    .take_valid_o       (take_valid),
    .take_id_o          (take_id),
    .way_valid_o        (way_valid),
    .way_id_o           (way_id),
    .way_o              (way),
    .finish_valid_o     (finish_valid),
    .finish_id_o        (finish_id),
    .finish_result_o    (finish_result),
    .finish_way_o       (finish_way),
    .busy_o             (victim_busy),
    .release_valid_o    (victim_release_valid),
    .release_line_o     (victim_release_line),
    .release_writeback_o(victim_release_writeback),
    .release_data_o     (victim_release_data)
  );

  // Lines that the flush engine or a CBO drops are released like victims
  assign other_release_valid = coh_rsp_valid_i && coh_rsp_i.released
                               && (coh_rsp_i.client != COH_CLIENT_VICTIM);
  assign release_valid = victim_release_valid || other_release_valid;
  assign release_line = victim_release_valid ? victim_release_line : coh_rsp_i.line;
  assign release_writeback = victim_release_valid ? victim_release_writeback
                                                  : (coh_rsp_i.state == MESI_M);
  assign release_data = victim_release_valid ? victim_release_data : coh_rsp_i.data;

  sfl_mshr_wb u_wb (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .push_valid_i       (release_valid),
    .push_line_i        (release_line),
    .push_writeback_i   (release_writeback),
    .push_data_i        (release_data),
    .push_idx_o         (release_idx),
    .release_space_o    (release_space),
    .buffer_free_count_o(buffer_free_count),
    .track_free_count_o (track_free_count),
    .track_valid_o      (track_valid),
    .track_line_o       (track_line),
    .hold_valid_i       (hold_valid),
    .hold_line_i        (hold_line),
    .head_valid_o       (head_valid),
    .head_o             (head),
    .head_buffer_o      (head_buffer),
    .head_take_i        (head_take),
    .buffer_free_valid_i(buffer_free_valid),
    .buffer_free_idx_i  (buffer_free_idx),
    .ack_valid_i        (ack_valid),
    .ack_idx_i          (ack_idx)
  );

  sfl_mshr_l2_req #(
    .MSHR_COUNT(MSHR_COUNT)
  ) u_l2_req (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .entries_i          (entries),
    .send_valid_o       (send_valid),
    .send_id_o          (send_id),
    .release_valid_i    (head_valid),
    .release_i          (head),
    .release_buffer_i   (head_buffer),
    .release_take_o     (head_take),
    .buffer_free_valid_o(buffer_free_valid),
    .buffer_free_idx_o  (buffer_free_idx),
    .l2_req_valid_o     (l2_req_valid_o),
    .l2_req_ready_i     (l2_req_ready_i),
    .l2_req_o           (l2_req_o)
  );

  // Hold off L2 responses while an atomic op holds its line as well, because
  // its line read and word write wait for every fill beat in their way
  assign fill_holdoff = response_holdoff || amo_lock_i;

  sfl_mshr_fill #(
    .MSHR_COUNT(MSHR_COUNT)
  ) u_fill (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .alive_i        (alive_q),
    .holdoff_i      (fill_holdoff),
    .l2_rsp_valid_i (l2_rsp_valid_i),
    .l2_rsp_ready_o (l2_rsp_ready_o),
    .l2_rsp_i       (l2_rsp_i),
    .entries_i      (entries),
    .owned_valid_i  (finish_valid && (finish_result == VICTIM_OWNED)),
    .owned_id_i     (finish_id),
    .start_valid_o  (start_valid),
    .start_id_o     (start_id),
    .last_valid_o   (last_valid),
    .last_id_o      (last_id),
    .install_stage_o(install_stage),
    .install_id_o   (install_id),
    .done_valid_o   (done_valid),
    .done_id_o      (done_id),
    .ack_valid_o    (ack_valid),
    .ack_idx_o      (ack_idx),
    .fill_wr_valid_o(fill_wr_valid_o),
    .fill_wr_o      (fill_wr_o),
    .install_valid_o(install_valid_o),
    .install_o      (install_o),
    .fill_done_o    (fill_done_o),
    .fill_error_o   (fill_error_o),
    .bus_err_valid_o(fill_bus_err_valid),
    .bus_err_line_o (fill_bus_err_line),
    .done_clean_o   (done_clean),
    .ack_error_o    (ack_error)
  );

  // Report release errors behind fill errors. Both come from the one
  // response channel, so the queue holds at most two.
  sfl_fifo #(
    .T    (line_addr_t),
    .DEPTH(4)
  ) u_ack_errors (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(ack_error),
    .push_ready_o(ack_error_push_ready),
    .push_data_i (track_line[ack_idx]),
    .pop_valid_o (ack_error_valid),
    .pop_ready_i (!fill_bus_err_valid),
    .pop_data_o  (ack_error_line),
    .count_o     (ack_error_count)
  );

  assign bus_err_valid_o = fill_bus_err_valid || ack_error_valid;
  assign bus_err_line_o  = fill_bus_err_valid ? fill_bus_err_line : ack_error_line;

  sfl_mshr_snoop #(
    .MSHR_COUNT(MSHR_COUNT)
  ) u_snoop (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alive_i           (alive_q),
    .l2_snp_valid_i    (l2_snp_valid_i),
    .l2_snp_ready_o    (l2_snp_ready_o),
    .l2_snp_i          (l2_snp_i),
    .l2_snp_rsp_valid_o(l2_snp_rsp_valid_o),
    .l2_snp_rsp_ready_i(l2_snp_rsp_ready_i),
    .l2_snp_rsp_o      (l2_snp_rsp_o),
    .snoop_req_valid_o (snoop_req_valid_o),
    .snoop_req_ready_i (snoop_req_ready_i),
    .snoop_req_o       (snoop_req_o),
    .coh_rsp_valid_i   (coh_rsp_valid_i),
    .coh_rsp_i         (coh_rsp_i),
    .entries_i         (entries),
    .track_valid_i     (track_valid),
    .track_line_i      (track_line),
    .done_clean_i      (done_clean),
    .done_id_i         (done_id),
    .line_write_i      (line_write_i),
    .writing_i         (writing_i),
    .fill_write_i      (fill_wr_valid_o),
    .hold_valid_o      (hold_valid),
    .hold_line_o       (hold_line),
    .wait_line_o       (snoop_wait_o),
    .stop_line_o       (snoop_stop_o),
    .urgent_o          (snoop_urgent_o),
    .response_holdoff_o(response_holdoff)
  );

  // Settings that belong to other units
  logic unused_cfg;
  assign unused_cfg = ^{active_cfg_i.model, active_cfg_i.fwd_disable, active_cfg_i.mdp_disable,
                        active_cfg_i.lq_limit, active_cfg_i.sq_limit};

  // Wake loads a cycle after an MSHR or a tracker entry frees
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_event_q <= 1'b0;
    end else begin
      free_event_q <= done_valid || ack_valid;
    end
  end

  assign mshr_free_o = free_event_q;

  // Checks
  `SFL_ASSERT_INIT(a_mshr_count_range, (MSHR_COUNT >= 4) && (MSHR_COUNT <= MSHR_COUNT_MAX))
  `SFL_ASSERT_INIT(a_ways_range, (NUM_WAYS >= 4) && (NUM_WAYS <= WAYS_MAX))
  `SFL_ASSERT(a_rsp_closed_in_reset, !alive_q |-> !l2_rsp_ready_o)
  `SFL_ASSERT(a_rsp_ready_after_reset, alive_q && !l2_rsp_ready_o |-> $past(fill_holdoff))
  `SFL_ASSERT(a_rsp_no_holdoff_between_beats,
              l2_rsp_valid_i && l2_rsp_ready_o && !l2_rsp_i.last |=> l2_rsp_ready_o)
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_request_checks
    `SFL_ASSERT(a_no_merge_into_done, rsp[r].accepted |-> !req_on_done[r])
  end
  `SFL_ASSERT(a_snoop_closed_in_reset, !alive_q |-> !l2_snp_ready_o)
  `SFL_ASSERT(a_one_release_source, !(victim_release_valid && other_release_valid))
  `SFL_ASSERT(a_snp_input_stable, l2_snp_valid_i && !l2_snp_ready_o |=> l2_snp_valid_i && $stable
                                  (l2_snp_i))
  `SFL_ASSERT(
      a_release_found_line,
      coh_rsp_valid_i && coh_rsp_i.released |-> !coh_rsp_i.retry && (coh_rsp_i.state != MESI_I))
  `SFL_ASSERT(a_dirty_only_in_m, coh_rsp_valid_i && coh_rsp_i.dirty |-> (coh_rsp_i.state == MESI_M))
  `SFL_ASSERT(a_coh_rsp_known, coh_rsp_valid_i |-> !$isunknown(coh_rsp_i.client))
  `SFL_ASSERT_KNOWN(a_l2_valids_known, {l2_req_valid_o, l2_snp_rsp_valid_o, fill_wr_valid_o,
                                        install_valid_o, fill_done_o.valid})

  // Share release space between the victim engine, the flush engine and a
  // CBO eviction. The victim leaves room for every flush line still pending.
  // The flush keeps one entry back for a CBO, and one more while the victim
  // engine may be evicting, because neither is seen until its line drops.
  assign release_free = (buffer_free_count < track_free_count) ? buffer_free_count
                                                              : track_free_count;
  assign victim_space = release_space && (release_free > flush_pending_i);
  assign victim_room = victim_space && (!cbo_claim || (release_free > flush_pending_i + 1'b1));
  assign release_space_o = release_space
                           && (release_free > flush_pending_i + RELEASE_CREDIT_W'(victim_busy));
  assign release_credit_o = (release_free > RELEASE_CREDIT_W'(victim_busy))
                            ? release_free - RELEASE_CREDIT_W'(victim_busy) - 1'b1 : '0;

  // Count a CBO eviction from its first presentation to its answer. The
  // victim engine leaves it the last free entry, and the CBO sees no space
  // while the victim engine is busy, so the two never take one entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cbo_flight_q <= 1'b0;
    end else if (coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_AMO)) begin
      cbo_flight_q <= 1'b0;
    end else if (cbo_evict_valid_i) begin
      cbo_flight_q <= 1'b1;
    end
  end

  assign cbo_claim = cbo_evict_valid_i || cbo_flight_q;

  `SFL_ASSERT(a_ack_error_room, ack_error |-> ack_error_push_ready)
  `SFL_ASSERT(a_victim_leaves_cbo_entry,
              way_valid |-> (release_free > flush_pending_i + RELEASE_CREDIT_W'(cbo_claim)))
  `SFL_ASSERT(a_cbo_starts_with_room, cbo_evict_valid_i && !cbo_flight_q |-> release_space_o)

  // A line with an Upgrade decided stays in the cache until the MSHR is done
  for (genvar i = 0; i < MSHR_COUNT; i++) begin : g_upgrade_checks
    `SFL_ASSERT(a_no_release_under_upgrade,
                release_valid && entries[i].valid && (entries[i].line == release_line)
                |-> (entries[i].op != L2_UPGRADE))
  end

  logic unused_ack_error_count;
  assign unused_ack_error_count = ^ack_error_count;

endmodule
