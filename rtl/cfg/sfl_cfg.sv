// Configuration controller
module sfl_cfg
  import sfl_pkg::*;
#(
  parameter int unsigned LQ_DEPTH   = 64,
  parameter int unsigned SQ_DEPTH   = 48,
  parameter int unsigned MSHR_COUNT = 12,
  parameter int unsigned NUM_WAYS   = 8
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             cfg_req_valid_i,
  output logic                             cfg_req_ready_o,
  input  cfg_req_t                         cfg_req_i,
  output logic                             cfg_rsp_valid_o,
  output logic          [  CFG_DATA_W-1:0] cfg_rsp_rdata_o,
  input  logic                             apply_req_i,
  output logic                             apply_ack_o,
  output apply_status_e                    apply_status_o,
  output lsu_cfg_t                         active_cfg_o,
  output logic                             dispatch_stop_o,
  input  logic          [  LQ_LIMIT_W-1:0] lq_count_i,
  input  logic          [  SQ_LIMIT_W-1:0] sq_count_i,
  input  logic                             sb_empty_i,
  input  logic          [MSHR_LIMIT_W-1:0] mshr_busy_count_i,
  output logic                             flush_req_valid_o,
  input  logic                             flush_req_ready_i,
  output coh_req_t                         flush_req_o,
  input  logic                             coh_rsp_valid_i,
  input  coh_rsp_t                         coh_rsp_i,
  input  logic          [  RELEASE_CREDIT_W-1:0] release_credit_i,
  output logic          [  RELEASE_CREDIT_W-1:0] flush_pending_o
);

  `include "sfl_assert.svh"

  localparam int unsigned MODEL_BIT = 0;

  // Lines the flush engine keeps between presentation and answer
  localparam int unsigned FLUSH_FLIGHT_MAX = 4;
  localparam logic [RELEASE_CREDIT_W-1:0] FLIGHT_MAX = RELEASE_CREDIT_W'(FLUSH_FLIGHT_MAX);

  localparam logic [CFG_ADDR_W-1:0] REG_ACTIVE_MODEL = REG_ACTIVE_OFFSET + REG_MODEL;
  localparam logic [CFG_ADDR_W-1:0] REG_ACTIVE_CTRL = REG_ACTIVE_OFFSET + REG_CTRL;
  localparam logic [CFG_ADDR_W-1:0] REG_ACTIVE_LQ_LIMIT = REG_ACTIVE_OFFSET + REG_LQ_LIMIT;
  localparam logic [CFG_ADDR_W-1:0] REG_ACTIVE_SQ_LIMIT = REG_ACTIVE_OFFSET + REG_SQ_LIMIT;
  localparam logic [CFG_ADDR_W-1:0] REG_ACTIVE_MSHR_LIMIT = REG_ACTIVE_OFFSET + REG_MSHR_LIMIT;
  localparam logic [CFG_ADDR_W-1:0] REG_ACTIVE_WAY_ENABLE = REG_ACTIVE_OFFSET + REG_WAY_ENABLE;

  localparam logic [LQ_LIMIT_W-1:0] LQ_BUILD = LQ_LIMIT_W'(LQ_DEPTH);
  localparam logic [SQ_LIMIT_W-1:0] SQ_BUILD = SQ_LIMIT_W'(SQ_DEPTH);
  localparam logic [MSHR_LIMIT_W-1:0] MSHR_BUILD = MSHR_LIMIT_W'(MSHR_COUNT);
  localparam way_mask_t BUILT_WAYS = way_mask_t'((1 << NUM_WAYS) - 1);
  localparam set_idx_t LAST_SET = set_idx_t'(SETS - 1);

  localparam logic [CFG_DATA_W-1:0] BUILD_WORD =
      (CFG_DATA_W'(BUILD_FIELD_W'(LQ_DEPTH)) << BUILD_LQ_DEPTH_LSB) |
      (CFG_DATA_W'(BUILD_FIELD_W'(SQ_DEPTH)) << BUILD_SQ_DEPTH_LSB) |
      (CFG_DATA_W'(BUILD_FIELD_W'(MSHR_COUNT)) << BUILD_MSHR_COUNT_LSB) |
      (CFG_DATA_W'(BUILD_FIELD_W'(NUM_WAYS)) << BUILD_NUM_WAYS_LSB);

  localparam lsu_cfg_t RESET_CFG = '{
      model: MODEL_RVWMO,
      fwd_disable: 1'b0,
      mdp_disable: 1'b0,
      lq_limit: LQ_BUILD,
      sq_limit: SQ_BUILD,
      mshr_limit: MSHR_BUILD,
      way_enable: BUILT_WAYS
  };

  typedef enum logic [1:0] {
    APPLY_IDLE,
    APPLY_WAIT,
    APPLY_ACK
  } apply_state_e;

  typedef struct packed {
    set_idx_t set;
    way_t     way;
  } flush_line_t;

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow registers
  // ---------------------------------------------------------------------------

  lsu_cfg_t shadow_q;
  logic     reg_write;
  logic     reg_read;
  logic     shadow_ok;

  assign cfg_req_ready_o = live_q;
  assign reg_write = cfg_req_valid_i && cfg_req_ready_o && cfg_req_i.write;
  assign reg_read = cfg_req_valid_i && cfg_req_ready_o && !cfg_req_i.write;

  // Keep only the defined field bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= RESET_CFG;
    end else if (reg_write) begin
      unique case (cfg_req_i.addr)
        REG_MODEL: shadow_q.model <= mem_model_e'(cfg_req_i.wdata[MODEL_BIT]);
        REG_CTRL: begin
          shadow_q.fwd_disable <= cfg_req_i.wdata[CTRL_FWD_DISABLE_BIT];
          shadow_q.mdp_disable <= cfg_req_i.wdata[CTRL_MDP_DISABLE_BIT];
        end
        REG_LQ_LIMIT: shadow_q.lq_limit <= cfg_req_i.wdata[LQ_LIMIT_W-1:0];
        REG_SQ_LIMIT: shadow_q.sq_limit <= cfg_req_i.wdata[SQ_LIMIT_W-1:0];
        REG_MSHR_LIMIT: shadow_q.mshr_limit <= cfg_req_i.wdata[MSHR_LIMIT_W-1:0];
        REG_WAY_ENABLE: shadow_q.way_enable <= cfg_req_i.wdata[WAYS_MAX-1:0] & BUILT_WAYS;
        default: ;
      endcase
    end
  end

  // Check the request against the build
  assign shadow_ok = (shadow_q.lq_limit != '0) && (shadow_q.lq_limit <= LQ_BUILD) &&
                     (shadow_q.sq_limit != '0) && (shadow_q.sq_limit <= SQ_BUILD) &&
                     (shadow_q.mshr_limit != '0) && (shadow_q.mshr_limit <= MSHR_BUILD) &&
                     (shadow_q.way_enable != '0);

  // ---------------------------------------------------------------------------
  // Apply sequence
  // ---------------------------------------------------------------------------

  apply_state_e                    apply_state_q;
  apply_state_e                    apply_state_d;
  lsu_cfg_t                        active_q;
  lsu_cfg_t                        target_q;
  way_mask_t                       way_present_q;
  logic         [MSHR_LIMIT_W-1:0] mshr_present_q;
  way_mask_t                       flush_ways_q;
  logic                            dispatch_stop_q;
  logic                            rejected_q;
  logic                            start;
  logic                            reject;
  logic                            commit;
  logic                            mode_ready;
  logic                            lq_ready;
  logic                            sq_ready;
  logic                            mshr_ready;
  logic                            flush_done;
  way_mask_t                       leaving_ways;

  assign start = live_q && (apply_state_q == APPLY_IDLE) && apply_req_i && shadow_ok;
  assign reject = live_q && (apply_state_q == APPLY_IDLE) && apply_req_i && !shadow_ok;
  assign leaving_ways = active_q.way_enable & ~shadow_q.way_enable;

  // Wait for what each change needs
  assign mode_ready = (target_q.model == active_q.model) ||
                      ((lq_count_i == '0) && (sq_count_i == '0) && sb_empty_i);
  assign lq_ready = (lq_count_i <= target_q.lq_limit);
  assign sq_ready = (sq_count_i <= target_q.sq_limit);
  assign mshr_ready = (mshr_busy_count_i <= target_q.mshr_limit);
  assign commit = (apply_state_q == APPLY_WAIT) && mode_ready && lq_ready && sq_ready &&
                  mshr_ready && flush_done;

  always_comb begin
    apply_state_d = apply_state_q;
    unique case (apply_state_q)
      APPLY_IDLE: begin
        if (start) begin
          apply_state_d = APPLY_WAIT;
        end else if (reject) begin
          apply_state_d = APPLY_ACK;
        end
      end
      APPLY_WAIT: begin
        if (commit) begin
          apply_state_d = APPLY_ACK;
        end
      end
      default: apply_state_d = APPLY_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_state_q   <= APPLY_IDLE;
      active_q        <= RESET_CFG;
      target_q        <= RESET_CFG;
      way_present_q   <= BUILT_WAYS;
      mshr_present_q  <= MSHR_BUILD;
      flush_ways_q    <= '0;
      dispatch_stop_q <= 1'b0;
      rejected_q      <= 1'b0;
    end else begin
      apply_state_q <= apply_state_d;

      // Capture the request and stop dispatch from the next cycle
      if (start) begin
        target_q        <= shadow_q;
        flush_ways_q    <= leaving_ways;
        dispatch_stop_q <= 1'b1;
        // Take leaving ways out of victim selection and cap new misses now. These
        // are the only fields that move before the acknowledge. The old ways still
        // hit until the flush engine has emptied them.
        if (leaving_ways != '0) begin
          way_present_q <= shadow_q.way_enable;
        end
        if (shadow_q.mshr_limit < active_q.mshr_limit) begin
          mshr_present_q <= shadow_q.mshr_limit;
        end
      end

      if (reject) begin
        rejected_q <= 1'b1;
      end

      // Write the whole set in one cycle
      if (commit) begin
        active_q        <= target_q;
        way_present_q   <= target_q.way_enable;
        mshr_present_q  <= target_q.mshr_limit;
        flush_ways_q    <= '0;
        dispatch_stop_q <= 1'b0;
        rejected_q      <= 1'b0;
      end
    end
  end

  assign dispatch_stop_o = dispatch_stop_q;
  assign apply_ack_o = (apply_state_q == APPLY_ACK);
  assign apply_status_o = rejected_q ? APPLY_REJECTED : APPLY_OK;

  always_comb begin
    active_cfg_o            = active_q;
    active_cfg_o.way_enable = way_present_q;
    active_cfg_o.mshr_limit = mshr_present_q;
  end

  // ---------------------------------------------------------------------------
  // Way flush engine
  // ---------------------------------------------------------------------------

  logic                         flush_active_q;
  logic                         sweep_done_q;
  set_idx_t                     sweep_set_q;
  way_mask_t                    sweep_left_q;
  way_mask_t                    sweep_left_next;
  way_t                         sweep_way;
  logic         [RELEASE_CREDIT_W-1:0] pending_q;
  logic                         out_valid_q;
  flush_line_t                  out_q;
  logic                         out_load;
  logic                         take_retry;
  logic                         take_sweep;
  logic                         flush_rsp;
  logic                         flush_retry;
  logic                         flush_answered;
  logic                         retry_push_ready;
  logic                         retry_valid;
  flush_line_t                  retry_line;
  flush_line_t                  retry_push;
  logic         [           2:0] retry_count;

  // Find the lowest way still to go in the current set
  way_mask_t sweep_pick;

  sfl_bit_pick #(
    .N      (WAYS_MAX),
    .HIGHEST(1'b0)
  ) u_sweep_pick (
    .vec_i   (sweep_left_q),
    .onehot_o(sweep_pick),
    /* verilator lint_off PINCONNECTEMPTY */
    .found_o ()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  sfl_onehot_encode #(
    .N(WAYS_MAX)
  ) u_sweep_encode (
    .onehot_i(sweep_pick),
    .index_o (sweep_way)
  );

  assign sweep_left_next = sweep_left_q & ~sweep_pick;

  // Answers come back out of order. A retried line goes to the retry queue
  // and stays counted as pending until it is answered without retry.
  assign flush_rsp       = coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_FLUSH);
  assign flush_retry     = flush_rsp && coh_rsp_i.retry;
  assign flush_answered  = flush_rsp && !coh_rsp_i.retry;
  assign retry_push.set  = coh_rsp_i.line[SET_W-1:0];
  assign retry_push.way  = coh_rsp_i.way;

  sfl_fifo #(
    .T    (flush_line_t),
    .DEPTH(FLUSH_FLIGHT_MAX)
  ) u_retry (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(flush_retry),
    .push_ready_o(retry_push_ready),
    .push_data_i (retry_push),
    .pop_valid_o (retry_valid),
    .pop_ready_i (take_retry),
    .pop_data_o  (retry_line),
    .count_o     (retry_count)
  );

  // Present one line a cycle, retried lines first. A new line is taken only
  // while every pending line can still be released into the writeback
  // buffer and the tracker, because the MSHRs cannot refuse a dropped line.
  assign out_load   = !out_valid_q || flush_req_ready_i;
  assign take_retry = flush_active_q && out_load && retry_valid;
  assign take_sweep = flush_active_q && out_load && !retry_valid && !sweep_done_q
                      && (pending_q < release_credit_i) && (pending_q < FLIGHT_MAX);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_active_q <= 1'b0;
      sweep_done_q   <= 1'b1;
      sweep_set_q    <= '0;
      sweep_left_q   <= '0;
      pending_q      <= '0;
      out_valid_q    <= 1'b0;
      out_q          <= '0;
    end else begin
      if (out_load) begin
        out_valid_q <= take_retry || take_sweep;
        out_q       <= take_retry ? retry_line : '{set: sweep_set_q, way: sweep_way};
      end

      // Walk the leaving ways of each set, then the next set
      if (take_sweep) begin
        sweep_left_q <= sweep_left_next;
        if (sweep_left_next == '0) begin
          sweep_left_q <= flush_ways_q;
          sweep_set_q  <= sweep_set_q + set_idx_t'(1);
          sweep_done_q <= (sweep_set_q == LAST_SET);
        end
      end

      pending_q <= pending_q + RELEASE_CREDIT_W'(take_sweep) - RELEASE_CREDIT_W'(flush_answered);

      if (flush_active_q && sweep_done_q && (pending_q == '0)) begin
        flush_active_q <= 1'b0;
      end

      if (start && (leaving_ways != '0)) begin
        flush_active_q <= 1'b1;
        sweep_done_q   <= 1'b0;
        sweep_set_q    <= '0;
        sweep_left_q   <= leaving_ways;
      end
    end
  end

  assign flush_done = !flush_active_q;
  assign flush_pending_o = pending_q;

  assign flush_req_valid_o = out_valid_q;

  always_comb begin
    flush_req_o        = '0;
    flush_req_o.op     = COH_EVICT;
    flush_req_o.by_way = 1'b1;
    flush_req_o.set    = out_q.set;
    flush_req_o.way    = out_q.way;
  end

  // ---------------------------------------------------------------------------
  // Register reads
  // ---------------------------------------------------------------------------

  logic                  rsp_valid_q;
  logic [CFG_DATA_W-1:0] rsp_rdata_q;
  logic [CFG_DATA_W-1:0] read_data;
  logic [CFG_DATA_W-1:0] status_word;

  always_comb begin
    status_word                      = '0;
    status_word[STATUS_BUSY_BIT]     = (apply_state_q != APPLY_IDLE);
    status_word[STATUS_REJECTED_BIT] = rejected_q;
  end

  always_comb begin
    read_data = '0;
    unique case (cfg_req_i.addr)
      REG_MODEL: read_data = CFG_DATA_W'(shadow_q.model);
      REG_CTRL: begin
        read_data[CTRL_FWD_DISABLE_BIT] = shadow_q.fwd_disable;
        read_data[CTRL_MDP_DISABLE_BIT] = shadow_q.mdp_disable;
      end
      REG_LQ_LIMIT: read_data = CFG_DATA_W'(shadow_q.lq_limit);
      REG_SQ_LIMIT: read_data = CFG_DATA_W'(shadow_q.sq_limit);
      REG_MSHR_LIMIT: read_data = CFG_DATA_W'(shadow_q.mshr_limit);
      REG_WAY_ENABLE: read_data = CFG_DATA_W'(shadow_q.way_enable);
      REG_ACTIVE_MODEL: read_data = CFG_DATA_W'(active_q.model);
      REG_ACTIVE_CTRL: begin
        read_data[CTRL_FWD_DISABLE_BIT] = active_q.fwd_disable;
        read_data[CTRL_MDP_DISABLE_BIT] = active_q.mdp_disable;
      end
      REG_ACTIVE_LQ_LIMIT: read_data = CFG_DATA_W'(active_q.lq_limit);
      REG_ACTIVE_SQ_LIMIT: read_data = CFG_DATA_W'(active_q.sq_limit);
      REG_ACTIVE_MSHR_LIMIT: read_data = CFG_DATA_W'(active_q.mshr_limit);
      REG_ACTIVE_WAY_ENABLE: read_data = CFG_DATA_W'(active_q.way_enable);
      REG_STATUS: read_data = status_word;
      REG_BUILD: read_data = BUILD_WORD;
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_rdata_q <= '0;
    end else begin
      rsp_valid_q <= reg_read;
      if (reg_read) begin
        rsp_rdata_q <= read_data;
      end
    end
  end

  assign cfg_rsp_valid_o = rsp_valid_q;
  assign cfg_rsp_rdata_o = rsp_rdata_q;

  // Only the client, retry flag, way and set of a response concern the flush
  logic unused_rsp;
  assign unused_rsp = ^{
    coh_rsp_i.hit,
    coh_rsp_i.state,
    coh_rsp_i.dirty,
    coh_rsp_i.released,
    coh_rsp_i.line[LINE_ADDR_W-1:SET_W],
    coh_rsp_i.data,
    retry_count
  };

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `SFL_ASSERT_INIT(a_lq_depth_range, (LQ_DEPTH > 0) && (LQ_DEPTH <= LQ_DEPTH_MAX))
  `SFL_ASSERT_INIT(a_sq_depth_range, (SQ_DEPTH > 0) && (SQ_DEPTH <= SQ_DEPTH_MAX))
  `SFL_ASSERT_INIT(a_mshr_count_range, (MSHR_COUNT > 0) && (MSHR_COUNT <= MSHR_COUNT_MAX))
  `SFL_ASSERT_INIT(a_ways_range, (NUM_WAYS > 0) && (NUM_WAYS <= WAYS_MAX))

  // Apply handshake
  `SFL_ASSERT(a_ack_one_cycle, apply_ack_o |=> !apply_ack_o)
  `SFL_ASSERT(a_ack_answers_request, apply_ack_o |-> apply_req_i)
  `SFL_ASSERT(a_request_held, (apply_state_q == APPLY_WAIT) |-> apply_req_i)
  `SFL_ASSERT(a_stop_while_waiting, (apply_state_q == APPLY_WAIT) |-> dispatch_stop_o)
  `SFL_ASSERT(a_stop_dropped_at_ack, apply_ack_o |-> !dispatch_stop_o)
  `SFL_ASSERT(a_active_moves_at_ack, !commit |=> (active_q == $past(active_q)))
  `SFL_ASSERT(a_reject_changes_nothing,
              (apply_ack_o && (apply_status_o == APPLY_REJECTED)) |-> !$past(dispatch_stop_o))
  `SFL_ASSERT(
      a_active_set_valid,
      (active_q.lq_limit != '0) && (active_q.sq_limit != '0) && (active_q.mshr_limit != '0) && (active_q.way_enable != '0))
  `SFL_ASSERT(a_request_dropped_after_ack, apply_ack_o |=> !apply_req_i)
  `SFL_ASSERT(
      a_early_fields_settled,
      (apply_state_q != APPLY_WAIT) |-> ((way_present_q == active_q.way_enable) && (mshr_present_q == active_q.mshr_limit)))
  `SFL_ASSERT(a_ways_within_build, (way_present_q & ~BUILT_WAYS) == '0)

  // Flush engine
  `SFL_ASSERT(a_flush_answer_pending, flush_rsp |-> (pending_q != '0))
  `SFL_ASSERT(a_flush_retry_room, flush_retry |-> retry_push_ready)
  `SFL_ASSERT(a_flush_pending_bound, pending_q <= FLIGHT_MAX)
  `SFL_ASSERT(a_flush_only_in_apply, flush_active_q |-> (apply_state_q == APPLY_WAIT))
  `SFL_ASSERT(
      a_flush_leaving_ways_only,
      flush_req_valid_o |-> (flush_ways_q[flush_req_o.way] && !way_present_q[flush_req_o.way]))
  `SFL_ASSERT(
      a_flush_request_stable,
      (flush_req_valid_o && !flush_req_ready_i) |=> (flush_req_valid_o && (flush_req_o == $past
      (flush_req_o))))
  `SFL_ASSERT_KNOWN(a_controls_known, {apply_ack_o, dispatch_stop_o, flush_req_valid_o})

endmodule
