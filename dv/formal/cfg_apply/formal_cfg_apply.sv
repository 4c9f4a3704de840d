// Configuration apply proof
module formal_cfg_apply
  import sfl_pkg::*;
#(
  parameter int unsigned LQ_DEPTH    = 16,
  parameter int unsigned SQ_DEPTH    = 12,
  parameter int unsigned MSHR_COUNT  = 4,
  parameter int unsigned NUM_WAYS    = 4,
  parameter int unsigned APPLY_BOUND = 150
) (
  input logic                            clk_i,
  input logic                            rst_ni,
  input logic                            cfg_req_valid_i,
  input cfg_req_t                        cfg_req_i,
  input logic                            apply_req_i,
  input logic     [      LQ_LIMIT_W-1:0] lq_count_i,
  input logic     [      SQ_LIMIT_W-1:0] sq_count_i,
  input logic                            sb_empty_i,
  input logic     [    MSHR_LIMIT_W-1:0] mshr_busy_count_i,
  input logic                            flush_req_ready_i,
  input logic                            coh_rsp_valid_i,
  input coh_rsp_t                        coh_rsp_i,
  input logic     [RELEASE_CREDIT_W-1:0] release_credit_i,
  input logic                            amo_req_valid_i,
  input set_idx_t                        watch_set_i,
  input way_t                            watch_way_i
);

  localparam int unsigned WaitW = $clog2(APPLY_BOUND + 2);

  logic                                 cfg_req_ready;
  logic                                 cfg_rsp_valid;
  logic          [      CFG_DATA_W-1:0] cfg_rsp_rdata;
  logic                                 apply_ack;
  apply_status_e                        apply_status;
  lsu_cfg_t                             active_cfg;
  logic                                 dispatch_stop;
  logic                                 flush_req_valid;
  coh_req_t                             flush_req;
  logic          [RELEASE_CREDIT_W-1:0] flush_pending;

  sfl_cfg #(
    .LQ_DEPTH  (LQ_DEPTH),
    .SQ_DEPTH  (SQ_DEPTH),
    .MSHR_COUNT(MSHR_COUNT),
    .NUM_WAYS  (NUM_WAYS)
  ) u_cfg (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cfg_req_valid_i  (cfg_req_valid_i),
    .cfg_req_ready_o  (cfg_req_ready),
    .cfg_req_i        (cfg_req_i),
    .cfg_rsp_valid_o  (cfg_rsp_valid),
    .cfg_rsp_rdata_o  (cfg_rsp_rdata),
    .apply_req_i      (apply_req_i),
    .apply_ack_o      (apply_ack),
    .apply_status_o   (apply_status),
    .active_cfg_o     (active_cfg),
    .dispatch_stop_o  (dispatch_stop),
    .lq_count_i       (lq_count_i),
    .sq_count_i       (sq_count_i),
    .sb_empty_i       (sb_empty_i),
    .mshr_busy_count_i(mshr_busy_count_i),
    .flush_req_valid_o(flush_req_valid),
    .flush_req_ready_i(flush_req_ready_i),
    .flush_req_o      (flush_req),
    .coh_rsp_valid_i  (coh_rsp_valid_i),
    .coh_rsp_i        (coh_rsp_i),
    .release_credit_i (release_credit_i),
    .amo_req_valid_i  (amo_req_valid_i),
    .flush_pending_o  (flush_pending)
  );

  // Shadow set as software wrote it
  lsu_cfg_t shadow_q;
  lsu_cfg_t reset_cfg;
  logic     write_fire;

  always_comb begin
    reset_cfg            = '0;
    reset_cfg.model      = MODEL_RVWMO;
    reset_cfg.lq_limit   = LQ_LIMIT_W'(LQ_DEPTH);
    reset_cfg.sq_limit   = SQ_LIMIT_W'(SQ_DEPTH);
    reset_cfg.mshr_limit = MSHR_LIMIT_W'(MSHR_COUNT);
    reset_cfg.way_enable = way_mask_t'((1 << NUM_WAYS) - 1);
  end

  assign write_fire = cfg_req_valid_i && cfg_req_ready && cfg_req_i.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= reset_cfg;
    end else if (write_fire) begin
      case (cfg_req_i.addr)
        REG_MODEL: shadow_q.model <= mem_model_e'(cfg_req_i.wdata[0]);
        REG_CTRL: begin
          shadow_q.fwd_disable <= cfg_req_i.wdata[CTRL_FWD_DISABLE_BIT];
          shadow_q.mdp_disable <= cfg_req_i.wdata[CTRL_MDP_DISABLE_BIT];
        end
        REG_LQ_LIMIT: shadow_q.lq_limit <= cfg_req_i.wdata[LQ_LIMIT_W-1:0];
        REG_SQ_LIMIT: shadow_q.sq_limit <= cfg_req_i.wdata[SQ_LIMIT_W-1:0];
        REG_MSHR_LIMIT: shadow_q.mshr_limit <= cfg_req_i.wdata[MSHR_LIMIT_W-1:0];
        REG_WAY_ENABLE: shadow_q.way_enable <= cfg_req_i.wdata[WAYS_MAX-1:0] & reset_cfg.way_enable;
        default: ;
      endcase
    end
  end

  // Apply in progress from the cycle after the request through the acknowledge.
  // A request in the first cycle after reset is seen one cycle later, because
  // no port takes a transfer in that cycle.
  logic     out_of_reset_q;
  logic     busy_q;
  logic     start;
  logic     shadow_valid;
  logic     rejected_q;
  lsu_cfg_t sampled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  assign start = apply_req_i && !busy_q && out_of_reset_q;
  assign shadow_valid = (shadow_q.way_enable != '0) &&
                        (shadow_q.lq_limit != '0) && (32'(shadow_q.lq_limit) <= LQ_DEPTH) &&
                        (shadow_q.sq_limit != '0) && (32'(shadow_q.sq_limit) <= SQ_DEPTH) &&
                        (shadow_q.mshr_limit != '0) && (32'(shadow_q.mshr_limit) <= MSHR_COUNT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q     <= 1'b0;
      rejected_q <= 1'b0;
      sampled_q  <= reset_cfg;
    end else if (start) begin
      busy_q     <= 1'b1;
      rejected_q <= !shadow_valid;
      sampled_q  <= shadow_q;
    end else if (apply_ack) begin
      busy_q <= 1'b0;
    end
  end

  // Keep the ways that were enabled before the apply, and mark its first cycle
  way_mask_t old_ways_q;
  way_mask_t leaving_ways;
  logic      first_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      old_ways_q   <= reset_cfg.way_enable;
      first_busy_q <= 1'b0;
    end else begin
      first_busy_q <= start;
      if (start) begin
        old_ways_q <= active_cfg.way_enable;
      end
    end
  end

  assign leaving_ways = busy_q && !rejected_q ? (old_ways_q & ~sampled_q.way_enable) : '0;

  // Count the flush lines that the L1 holds, and follow one watched (set, way)
  logic                          flush_fire;
  logic                          flush_rsp;
  logic                          flush_names_watch;
  logic                          rsp_names_watch;
  logic [RELEASE_CREDIT_W-1:0]   in_flight_q;
  logic                          watch_in_flight_q;
  logic                          watch_answered_q;
  logic                          watch_leaving;

  assign flush_fire        = flush_req_valid && flush_req_ready_i;
  assign flush_rsp         = coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_FLUSH);
  assign flush_names_watch = (flush_req.set == watch_set_i) && (flush_req.way == watch_way_i);
  assign rsp_names_watch   = (coh_rsp_i.line[SET_W-1:0] == watch_set_i) &&
                             (coh_rsp_i.way == watch_way_i);
  assign watch_leaving     = leaving_ways[watch_way_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q       <= '0;
      watch_in_flight_q <= 1'b0;
      watch_answered_q  <= 1'b0;
    end else begin
      in_flight_q <= in_flight_q + RELEASE_CREDIT_W'(flush_fire) - RELEASE_CREDIT_W'(flush_rsp);
      if (flush_rsp && rsp_names_watch) begin
        watch_in_flight_q <= 1'b0;
        watch_answered_q  <= watch_answered_q || !coh_rsp_i.retry;
      end
      if (flush_fire && flush_names_watch) begin
        watch_in_flight_q <= 1'b1;
      end
      if (start) begin
        watch_answered_q <= 1'b0;
      end
    end
  end

  // Count the cycles an accepted apply waits with the LSU drained
  logic             drained;
  logic [WaitW-1:0] drained_wait_q;

  assign drained = (lq_count_i == '0) && (sq_count_i == '0) && sb_empty_i &&
                   (mshr_busy_count_i == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_wait_q <= '0;
    end else if (!busy_q || apply_ack || !drained || (leaving_ways != '0)) begin
      drained_wait_q <= '0;
    end else if (32'(drained_wait_q) <= APPLY_BOUND) begin
      drained_wait_q <= drained_wait_q + 1'b1;
    end
  end

  // Active fields that move only at the apply
  logic [3+LQ_LIMIT_W+SQ_LIMIT_W-1:0] held_fields;
  logic [3+LQ_LIMIT_W+SQ_LIMIT_W-1:0] held_fields_q;
  logic                               held_changed;
  logic                               ack_ok;
  logic                               ack_rejected;
  logic                               ack_matches;

  assign held_fields = {
    active_cfg.model,
    active_cfg.fwd_disable,
    active_cfg.mdp_disable,
    active_cfg.lq_limit,
    active_cfg.sq_limit
  };
  assign ack_ok = apply_ack && apply_status == APPLY_OK;
  assign ack_rejected = apply_ack && apply_status == APPLY_REJECTED;
  assign ack_matches = (active_cfg == sampled_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_fields_q <= {
        reset_cfg.model,
        reset_cfg.fwd_disable,
        reset_cfg.mdp_disable,
        reset_cfg.lq_limit,
        reset_cfg.sq_limit
      };
    end else begin
      held_fields_q <= held_fields;
    end
  end

  assign held_changed = (held_fields != held_fields_q);

  way_mask_t ways_q;
  logic      ways_changed;
  logic      ways_taken_early;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ways_q <= reset_cfg.way_enable;
    end else begin
      ways_q <= active_cfg.way_enable;
    end
  end

  assign ways_changed     = (active_cfg.way_enable != ways_q);
  assign ways_taken_early = first_busy_q && (leaving_ways != '0) &&
                            (active_cfg.way_enable == sampled_q.way_enable);

  // Flush requests name a leaving way of an accepted apply
  logic flush_leaving;

  assign flush_leaving = busy_q && !rejected_q && !apply_ack && leaving_ways[flush_req.way];

`ifdef FORMAL
  // Start in reset, hold the apply request until the acknowledge and drop it
  // for a cycle after, write nothing in the cycle the request is sampled,
  // and answer only flush lines that the L1 holds, watched line included
  logic     started_q = 1'b0;
  logic     ack_seen_q = 1'b0;
  set_idx_t watch_set_q;
  way_t     watch_way_q;
  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    ack_seen_q  <= apply_ack;
    watch_set_q <= watch_set_i;
    watch_way_q <= watch_way_i;
  end
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !busy_q || apply_ack || apply_req_i || !rst_ni);
  assume property (@(posedge clk_i) !ack_seen_q || !apply_req_i);
  assume property (@(posedge clk_i) !(start && write_fire));
`ifdef CFG_WAYS_KEPT
  assume property (@(posedge clk_i) !(write_fire && cfg_req_i.addr == REG_WAY_ENABLE) ||
                                    (cfg_req_i.wdata[NUM_WAYS-1:0] == '1));
`endif
  assume property (@(posedge clk_i) !flush_rsp || !rsp_names_watch || watch_in_flight_q);
  assume property (@(posedge clk_i) !flush_rsp || rsp_names_watch ||
                                    (in_flight_q > RELEASE_CREDIT_W'(watch_in_flight_q)));
  assume property (@(posedge clk_i) !flush_rsp || leaving_ways[coh_rsp_i.way]);
  assume property (@(posedge clk_i) 32'(watch_way_i) < NUM_WAYS);
  assume property (@(posedge clk_i) !started_q || (watch_set_i == watch_set_q && watch_way_i == watch_way_q));

  // Check the acknowledge, the stop, the active set and the wait bound
  assert property (@(posedge clk_i) !rst_ni || !apply_ack || busy_q);
  assert property (@(posedge clk_i) !rst_ni || !busy_q || !rejected_q || ack_rejected);
  assert property (@(posedge clk_i) !rst_ni || !busy_q || rejected_q || !apply_ack || ack_ok);
  assert property (@(posedge clk_i) !rst_ni || !busy_q || rejected_q || apply_ack || dispatch_stop);
  assert property (@(posedge clk_i) !rst_ni || !dispatch_stop || (busy_q && !rejected_q));
  assert property (@(posedge clk_i) !rst_ni || !ack_ok || ack_matches);
  assert property (@(posedge clk_i) !rst_ni || !held_changed || ack_ok);
  assert property (@(posedge clk_i) !rst_ni || 32'(drained_wait_q) <= APPLY_BOUND);

  // Check the way mask and the flush
  assert property (@(posedge clk_i) !rst_ni || !ways_changed || ack_ok || ways_taken_early);
  assert property (@(posedge clk_i) !rst_ni || !flush_req_valid || flush_leaving);
  assert property (@(posedge clk_i) !rst_ni || !ack_ok || !watch_leaving || watch_answered_q);
  assert property (@(posedge clk_i) !rst_ni || !ack_ok || !watch_leaving || !watch_in_flight_q);

  // Reach a rejected apply, an accepted one that waited for a drain, and a
  // watched line answered during a flush
  logic waited_q = 1'b0;
  always_ff @(posedge clk_i) waited_q <= !start && (waited_q || (busy_q && !drained));
  cover property (@(posedge clk_i) rst_ni && ack_rejected);
  cover property (@(posedge clk_i) rst_ni && ack_ok && waited_q &&
                                   sampled_q.model != reset_cfg.model &&
                                   sampled_q.lq_limit != reset_cfg.lq_limit);
  cover property (@(posedge clk_i) rst_ni && watch_leaving && watch_answered_q && in_flight_q != '0);
`else
  // Hold the apply request until the acknowledge and drop it for a cycle
  // after, write nothing in the cycle the request is sampled, and answer only
  // flush lines that the L1 holds
  m_apply_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni) busy_q && !apply_ack |-> apply_req_i);
  m_apply_drop :
  assume property (@(posedge clk_i) disable iff (!rst_ni) apply_ack |=> !apply_req_i);
  m_no_write_at_start :
  assume property (@(posedge clk_i) disable iff (!rst_ni) start |-> !write_fire);
  m_watch_answer_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    flush_rsp && rsp_names_watch |-> watch_in_flight_q);
  m_answer_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
    flush_rsp && !rsp_names_watch |-> in_flight_q > RELEASE_CREDIT_W'(watch_in_flight_q));
  m_answer_leaving :
  assume property (@(posedge clk_i) disable iff (!rst_ni) flush_rsp |-> leaving_ways[coh_rsp_i.way]);

  // Check the acknowledge, the stop, the active set and the wait bound
  a_ack_in_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni) apply_ack |-> busy_q);
  a_reject_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start && !shadow_valid |=> ack_rejected ##1 !busy_q);
  a_accept_ok :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && !rejected_q && apply_ack |-> ack_ok);
  a_stop_while_waiting :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_q && !rejected_q && !apply_ack |-> dispatch_stop);
  a_stop_only_in_apply :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_stop |-> busy_q && !rejected_q);
  a_active_at_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_ok |-> ack_matches);
  a_fields_move_at_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_changed |-> ack_ok);
  a_ack_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(drained_wait_q) <= APPLY_BOUND);

  // Check the way mask and the flush
  a_ways_move_at_start_or_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ways_changed |-> ack_ok || ways_taken_early);
  a_flush_leaving_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_req_valid |-> flush_leaving);
  a_watch_flushed_before_ack :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_ok && watch_leaving |-> watch_answered_q && !watch_in_flight_q);
`endif

endmodule
