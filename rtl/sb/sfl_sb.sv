// Committed store buffer
module sfl_sb
  import sfl_pkg::*;
  import sfl_sb_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  lsu_cfg_t                      active_cfg_i,
  input  logic                          write_valid_i,
  output logic                          write_ready_o,
  input  sb_write_t                     write_i,
  input  pipe_e2_t     [  LOAD_PIPES:0] e2_i,
  input  pipe_e3_t     [  LOAD_PIPES:0] e3_i,
  output fwd_result_t  [LOAD_PIPES-1:0] fwd_o,
  output logic                          own_req_valid_o,
  input  logic                          own_req_ready_i,
  output coh_req_t                      own_req_o,
  input  logic                          coh_rsp_valid_i,
  input  coh_rsp_t                      coh_rsp_i,
  output logic                          own_miss_valid_o,
  output miss_req_t                     own_miss_req_o,
  input  miss_rsp_t                     own_miss_rsp_i,
  input  mshr_event_t                   fill_done_i,
  input  logic                          fill_error_i,
  input  line_event_t  [LOAD_PIPES-1:0] line_lost_i,
  input  logic                          drain_wait_i,
  output drain_write_t                  drain_o,
  input  logic         [     BANKS-1:0] drain_accept_i,
  output logic                          cbo_valid_o,
  output cbo_req_t                      cbo_o,
  input  logic                          cbo_done_i,
  output sb_event_t                     release_evt_o,
  output line_event_t                   busy_line_o,
  output logic                          empty_o
);

  `include "sfl_assert.svh"

  localparam int unsigned STORE_PIPE = LOAD_PIPES;
  // Scale the high-water mark (12) and the TSO ask window (4) with the
  // depth, so that a reduced build keeps their share of the entries
  localparam int unsigned HighWater = SB_DEPTH - SB_DEPTH / 4;
  localparam int unsigned AskWindow = SB_DEPTH / 4;
  localparam int unsigned StarveLimit = 4;
  localparam int unsigned StarveW = $clog2(StarveLimit + 1);

  // Hold entry and pointer state
  entry_ctrl_t [SB_DEPTH-1:0] ctrl_q;
  entry_ctrl_t [SB_DEPTH-1:0] ctrl_d;
  line_mask_t  [SB_DEPTH-1:0] mask_q;
  line_mask_t  [SB_DEPTH-1:0] mask_d;
  word_vec_t   [SB_DEPTH-1:0] sent_q;
  word_vec_t   [SB_DEPTH-1:0] sent_d;
  entry_vec_t                 partial_q;
  entry_vec_t                 partial_d;
  entry_vec_t                 owned_q;
  entry_vec_t                 owned_d;
  entry_vec_t  [SB_DEPTH-1:0] wait_q;
  entry_vec_t  [SB_DEPTH-1:0] wait_d;
  line_addr_t  [SB_DEPTH-1:0] line_q;
  line_data_t  [SB_DEPTH-1:0] data_q;
  way_t        [SB_DEPTH-1:0] way_q;
  mshr_id_t    [SB_DEPTH-1:0] mshr_id_q;

  sb_ptr_t                    head_q;
  sb_ptr_t                    head_d;
  sb_ptr_t                    tail_q;
  sb_ptr_t                    tail_d;
  logic        [  CountW-1:0] count_q;
  epoch_t                     epoch_q;
  epoch_t                     epoch_d;
  epoch_t                     oldest_epoch_q;
  epoch_t                     oldest_epoch_d;
  entry_vec_t                 evt_pending_q;
  entry_vec_t                 evt_pending_d;
  logic        [ StarveW-1:0] refused_q;
  logic                       ready_q;

  entry_vec_t                 valid;
  entry_vec_t                 partial;
  word_vec_t   [SB_DEPTH-1:0] pending;
  sb_idx_t                    head_idx;
  sb_idx_t                    tail_idx;
  logic                       tso;

  assign head_idx = head_q[SB_IDX_W-1:0];
  assign tail_idx = tail_q[SB_IDX_W-1:0];
  assign tso      = active_cfg_i.model == MODEL_TSO;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      valid[i]   = ctrl_q[i].valid;
      pending[i] = words_of(mask_q[i]) & ~sent_q[i];
      partial[i] = ctrl_q[i].valid && (sent_q[i] != '0);
    end
  end

  // Find the entries that may write and those of the oldest epoch
  entry_vec_t owned;
  entry_vec_t in_oldest_epoch;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      owned[i] = ctrl_q[i].valid && !ctrl_q[i].is_cbo && (ctrl_q[i].own == OWN_OWNED);
      in_oldest_epoch[i] = ctrl_q[i].epoch == oldest_epoch_q;
    end
  end

  // Offer words to the data arrays one cycle after choosing them
  logic                      urgent_d;
  logic                      write_joins;
  word_vec_t                 write_words;
  sb_idx_t                   target_idx;
  word_vec_t  [SB_DEPTH-1:0] accepted;
  entry_vec_t                offered_entry;
  logic                      offered_any;
  logic                      first_offered;
  line_addr_t                first_line;

  sfl_sb_drain u_drain (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .tso_i         (tso),
    .head_idx_i    (head_idx),
    .valid_i       (valid),
    .owned_i       (owned_q),
    .oldest_epoch_i(in_oldest_epoch),
    .partial_i     (partial_q),
    .pending_i     (pending),
    .order_wait_i  (wait_q),
    .line_i        (line_q),
    .way_i         (way_q),
    .mask_i        (mask_q),
    .data_i        (data_q),
    .joined_valid_i(write_joins),
    .joined_idx_i  (target_idx),
    .joined_words_i(write_words),
    .urgent_i      (urgent_d),
    .drain_wait_i  (drain_wait_i),
    .drain_o       (drain_o),
    .accept_i      (drain_accept_i),
    .accepted_o    (accepted),
    .offered_o     (offered_entry),
    .offer_any_o   (offered_any),
    .first_valid_o (first_offered),
    .first_line_o  (first_line)
  );

  // Report the partly written entry, or else the first offered one, as the
  // line that snoops and evictions must wait for. Holding the offered entry
  // too keeps an eviction from taking a line just before it is written, which
  // would otherwise repeat while loads keep the macro busy.
  sb_idx_t partial_idx;

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_partial_encode (
    .onehot_i(partial),
    .index_o (partial_idx)
  );

  assign busy_line_o.valid = (partial != '0) || first_offered;
  assign busy_line_o.line  = (partial != '0) ? line_q[partial_idx] : first_line;

  // Hand a line operation at the head to the atomics unit
  entry_ctrl_t head_ctrl;

  assign head_ctrl   = ctrl_q[head_idx];
  assign cbo_valid_o = (count_q != '0) && head_ctrl.valid && head_ctrl.is_cbo;
  assign cbo_o.op    = head_ctrl.cbo_op;
  assign cbo_o.line  = line_q[head_idx];

  // Stage the SQ write and find its combining target
  logic       stage_valid;
  cbo_op_e    stage_cbo_op;
  logic       stage_epoch_close;
  logic       write_take;
  logic       write_fire;
  line_addr_t write_line;
  logic       write_store;
  logic       write_line_op;
  line_mask_t write_mask;
  line_data_t write_data;
  entry_vec_t same_line;
  logic       combine_ok;
  logic       alloc;
  entry_vec_t dropping;

  sfl_sb_stage u_stage (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .ready_i            (ready_q),
    .tso_i              (tso),
    .count_i            (count_q),
    .tail_idx_i         (tail_idx),
    .ctrl_i             (ctrl_q),
    .line_i             (line_q),
    .wait_i             (wait_q),
    .sent_i             (sent_q),
    .epoch_i            (epoch_q),
    .offered_i          (offered_entry),
    .dropping_i         (dropping),
    .write_valid_i      (write_valid_i),
    .write_ready_o      (write_ready_o),
    .write_i            (write_i),
    .write_take_o       (write_take),
    .stage_valid_o      (stage_valid),
    .stage_cbo_op_o     (stage_cbo_op),
    .stage_epoch_close_o(stage_epoch_close),
    .write_fire_o       (write_fire),
    .write_line_o       (write_line),
    .write_store_o      (write_store),
    .write_line_op_o    (write_line_op),
    .write_mask_o       (write_mask),
    .write_data_o       (write_data),
    .same_line_o        (same_line),
    .combine_ok_o       (combine_ok),
    .alloc_o            (alloc),
    .target_idx_o       (target_idx),
    .write_joins_o      (write_joins)
  );

  // Mark the words of the staged store
  always_comb begin
    for (int w = 0; w < LINE_WORDS; w++) begin
      write_words[w] = write_mask[w*WORD_BYTES+:WORD_BYTES] != '0;
    end
  end

  // Request ownership checks and MSHRs
  logic       check_fire;
  sb_idx_t    check_idx;
  logic       rsp_fire;
  sb_idx_t    rsp_idx;
  logic       miss_fire;
  entry_vec_t miss_pick;

  sfl_sb_own u_own (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .head_idx_i      (head_idx),
    .ctrl_i          (ctrl_q),
    .line_i          (line_q),
    .way_i           (way_q),
    .own_req_valid_o (own_req_valid_o),
    .own_req_ready_i (own_req_ready_i),
    .own_req_o       (own_req_o),
    .coh_rsp_valid_i (coh_rsp_valid_i),
    .coh_rsp_i       (coh_rsp_i),
    .own_miss_valid_o(own_miss_valid_o),
    .own_miss_req_o  (own_miss_req_o),
    .own_miss_rsp_i  (own_miss_rsp_i),
    .check_fire_o    (check_fire),
    .check_idx_o     (check_idx),
    .rsp_fire_o      (rsp_fire),
    .rsp_idx_o       (rsp_idx),
    .miss_fire_o     (miss_fire),
    .miss_pick_o     (miss_pick)
  );

  // Find entries that a fill error drops in this cycle, so no store joins them
  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      dropping[i] = fill_done_i.valid && fill_error_i &&
          (((ctrl_q[i].own == OWN_FILL_WAIT) && (fill_done_i.mshr_id == mshr_id_q[i])) ||
           (miss_fire && miss_pick[i] && (fill_done_i.mshr_id == own_miss_rsp_i.mshr_id)));
    end
  end

  // Match lines taken by snoops and evictions
  entry_vec_t lost_hit;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      lost_hit[i] = 1'b0;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (ctrl_q[i].valid && !ctrl_q[i].is_cbo && line_lost_i[p].valid &&
            (line_lost_i[p].line == line_q[i])) begin
          lost_hit[i] = 1'b1;
        end
      end
    end
  end

  // Find the oldest live entry, where the head moves next
  entry_vec_t oldest_live;
  sb_idx_t    oldest_idx;
  logic       any_live;

  sfl_bit_pick_from #(
    .N(SB_DEPTH)
  ) u_oldest_pick (
    .vec_i   (valid),
    .start_i (head_idx),
    .onehot_o(oldest_live),
    .found_o (any_live)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_oldest_encode (
    .onehot_i(oldest_live),
    .index_o (oldest_idx)
  );

  // Find the entries that ask again for a lost line. Under TSO these are the
  // four oldest slots, not only the oldest entry, so that their ownership
  // requests overlap the writes ahead of them. Otherwise every entry that a
  // snoop robbed while it waited costs a whole L2 round trip at the head.
  entry_vec_t drain_point;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      sb_idx_t distance;
      distance = sb_idx_t'(i) - head_idx;
      drain_point[i] = tso ? (oldest_live[i] || (distance < sb_idx_t'(AskWindow)))
                           : in_oldest_epoch[i];
    end
  end

  // Update entries
  entry_vec_t valid_d;
  entry_vec_t drop;
  entry_vec_t way_write;
  entry_vec_t done;
  entry_vec_t still_owned;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      entry_ctrl_t entry;
      logic        at_drain_point;
      logic        target;
      entry          = ctrl_q[i];
      target         = write_fire && write_store && (target_idx == sb_idx_t'(i));
      at_drain_point = drain_point[i];
      drop[i]        = 1'b0;
      way_write[i]   = 1'b0;

      // Take the check result
      if (rsp_fire && (rsp_idx == sb_idx_t'(i))) begin
        if (entry.lost_in_check || coh_rsp_i.retry) begin
          entry.own = OWN_CHECK;
        end else if (coh_rsp_i.state inside {MESI_M, MESI_E}) begin
          entry.own    = OWN_OWNED;
          way_write[i] = 1'b1;
        end else if (coh_rsp_i.state == MESI_S) begin
          entry.own         = OWN_MISS;
          entry.have_shared = 1'b1;
          way_write[i]      = 1'b1;
        end else begin
          entry.own         = OWN_MISS;
          entry.have_shared = 1'b0;
        end
        entry.lost_in_check = 1'b0;
      end

      // Note requests sent
      if (check_fire && (check_idx == sb_idx_t'(i))) begin
        entry.own           = OWN_CHECK_WAIT;
        entry.lost_in_check = 1'b0;
      end
      if (miss_fire && miss_pick[i]) begin
        entry.own = OWN_FILL_WAIT;
      end

      // Check again after the fill, or drop the stores on a bus error. The
      // held MSHR number counts only from the cycle after the miss was taken,
      // and a miss taken in the cycle its MSHR finishes counts that event.
      if (fill_done_i.valid &&
          (((ctrl_q[i].own == OWN_FILL_WAIT) && (fill_done_i.mshr_id == mshr_id_q[i])) ||
           (miss_fire && miss_pick[i] && (fill_done_i.mshr_id == own_miss_rsp_i.mshr_id)))) begin
        if (fill_error_i) begin
          entry.own = OWN_DROPPED;
          drop[i]   = 1'b1;
        end else begin
          entry.own = OWN_CHECK;
        end
      end

      // Give up ownership of a lost line, and ask again at the drain point
      if (lost_hit[i]) begin
        unique case (entry.own)
          OWN_OWNED: entry.own = at_drain_point ? OWN_CHECK : OWN_LOST;
          OWN_MISS: entry.own = OWN_CHECK;
          OWN_CHECK_WAIT: entry.lost_in_check = 1'b1;
          default: ;
        endcase
      end
      if ((entry.own == OWN_LOST) && at_drain_point) begin
        entry.own = OWN_CHECK;
      end
      still_owned[i] = entry.valid && !entry.is_cbo && (entry.own == OWN_OWNED);

      // Merge byte masks. A line operation takes an entry with an empty mask,
      // because a stale mask left in the slot would let loads forward from it.
      mask_d[i] = mask_q[i];
      if (alloc && (tail_idx == sb_idx_t'(i))) begin
        mask_d[i] = '0;
      end
      if (target) begin
        mask_d[i] = (alloc ? '0 : mask_q[i]) | write_mask;
      end
      if (drop[i]) begin
        mask_d[i] = '0;
      end

      // Mark written words. They stay written when the line is lost, because
      // the data cache accepts no word of a line from the lookup that takes
      // it until it is owned again, so every accepted word is in the line
      // that the snoop or eviction reads. Writing them again would overwrite
      // the stores of other harts.
      sent_d[i] = sent_q[i] | accepted[i];

      // Release a finished entry, a dropped one, and a finished line operation
      done[i] = ctrl_q[i].valid &&
          ((!ctrl_q[i].is_cbo && (accepted[i] != '0) &&
            ((pending[i] & ~accepted[i]) == '0)) ||
           (ctrl_q[i].own == OWN_DROPPED) ||
           (ctrl_q[i].is_cbo && cbo_done_i && (head_idx == sb_idx_t'(i))));
      if (done[i]) begin
        entry     = '0;
        sent_d[i] = '0;
      end

      if (alloc && (tail_idx == sb_idx_t'(i))) begin
        entry        = '0;
        entry.valid  = 1'b1;
        entry.is_cbo = write_line_op;
        entry.cbo_op = stage_cbo_op;
        entry.own    = write_line_op ? OWN_OWNED : OWN_CHECK;
        entry.epoch  = epoch_q;
        sent_d[i]    = '0;
      end
      ctrl_d[i] = entry;
    end
  end

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      valid_d[i] = ctrl_d[i].valid;
    end
  end

  // Keep stores to one line in order. An entry finishing in the cycle of the
  // allocation is left out, because its slot may be taken again at once.
  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      wait_d[i] = wait_q[i] & valid_d;
      if (alloc && (tail_idx == sb_idx_t'(i))) begin
        wait_d[i] = same_line & ~done;
      end
    end
  end

  // Register the partly written and owned entries of the next cycle for the
  // drain offer, so that its path does not begin by decoding them from ctrl_q
  // and sent_q. They are built from done and the accepted words rather than
  // from ctrl_d and sent_d, which keeps them one gate behind done.
  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      logic kept;
      kept         = ctrl_q[i].valid && !done[i] && !(alloc && (tail_idx == sb_idx_t'(i)));
      partial_d[i] = kept && ((sent_q[i] != '0) || (accepted[i] != '0));
      owned_d[i]   = kept && still_owned[i];
    end
  end

  // Move the head to the entry that was oldest in this cycle. The head may
  // then rest for a cycle on a slot that has just finished, which only delays
  // the reuse of that slot, and keeps the accept of the drain out of the
  // head and count update.
  logic [StarveW-1:0] refused_d;
  logic [ CountW-1:0] count_d;

  always_comb begin
    tail_d         = tail_q + sb_ptr_t'(alloc);
    epoch_d        = epoch_q;
    head_d         = tail_q;
    oldest_epoch_d = epoch_q;
    if (any_live) begin
      head_d         = {head_q[SB_IDX_W] ^ (oldest_idx < head_idx), oldest_idx};
      oldest_epoch_d = ctrl_q[oldest_idx].epoch;
    end
    if (write_fire && stage_epoch_close) begin
      epoch_d = epoch_q + epoch_t'(1);
    end
    count_d = CountW'(tail_d - head_d);
  end

  // Count offers refused whole, and raise the drain priority after a few
  always_comb begin
    refused_d = refused_q;
    if (drain_accept_i != '0) begin
      refused_d = '0;
    end else if (offered_any && (refused_q < StarveW'(StarveLimit))) begin
      refused_d = refused_q + StarveW'(1);
    end
  end

  // Raise the drain priority at the high-water mark or after the refusals.
  // An entry that finishes now still counts for one more cycle, and the
  // accept is applied last to the refusal limit, so that the drain accept
  // stays off the population count.
  logic [CountW-1:0] live_count;
  logic              starving;

  assign live_count = CountW'($countones(valid)) + CountW'(alloc);
  assign starving = (drain_accept_i == '0) && ((refused_q == StarveW'(StarveLimit)) ||
                                               (offered_any && (refused_q == StarveW'(StarveLimit - 1))));
  assign urgent_d = (live_count >= CountW'(HighWater)) || starving;

  // Send one release event a cycle, any order
  entry_vec_t evt_pick;
  sb_idx_t    evt_idx;
  logic       evt_found;
  sb_event_t  release_evt_q;

  sfl_bit_pick_from #(
    .N(SB_DEPTH)
  ) u_evt_pick (
    .vec_i   (evt_pending_q),
    .start_i (head_idx),
    .onehot_o(evt_pick),
    .found_o (evt_found)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_evt_encode (
    .onehot_i(evt_pick),
    .index_o (evt_idx)
  );

  assign evt_pending_d = (evt_pending_q & ~evt_pick) | done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q         <= '0;
      mask_q         <= '0;
      sent_q         <= '0;
      partial_q      <= '0;
      owned_q        <= '0;
      wait_q         <= '0;
      head_q         <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      epoch_q        <= '0;
      oldest_epoch_q <= '0;
      evt_pending_q  <= '0;
      refused_q      <= '0;
      ready_q        <= 1'b0;
      release_evt_q  <= '0;
    end else begin
      ctrl_q               <= ctrl_d;
      mask_q               <= mask_d;
      sent_q               <= sent_d;
      partial_q            <= partial_d;
      owned_q              <= owned_d;
      wait_q               <= wait_d;
      head_q               <= head_d;
      tail_q               <= tail_d;
      count_q              <= count_d;
      epoch_q              <= epoch_d;
      oldest_epoch_q       <= oldest_epoch_d;
      evt_pending_q        <= evt_pending_d;
      refused_q            <= refused_d;
      ready_q              <= 1'b1;
      release_evt_q.valid  <= evt_found;
      release_evt_q.sb_idx <= evt_idx;
    end
  end

  // Write payload
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      if (alloc && (tail_idx == sb_idx_t'(i))) begin
        line_q[i] <= write_line;
      end
      if (write_fire && write_store && (target_idx == sb_idx_t'(i))) begin
        for (int b = 0; b < LINE_BYTES; b++) begin
          if (write_mask[b]) begin
            data_q[i][b*8+:8] <= write_data[b*8+:8];
          end
        end
      end
      if (way_write[i]) begin
        way_q[i] <= coh_rsp_i.way;
      end
      if (miss_fire && miss_pick[i]) begin
        mshr_id_q[i] <= own_miss_rsp_i.mshr_id;
      end
    end
  end

  assign release_evt_o = release_evt_q;
  assign empty_o       = (count_q == '0) && !stage_valid;

  // Search for forwarding, one per load pipe. The write accepted in this
  // cycle is matched in E2 for the load that searches while it is staged.
  logic       write_in_store;
  line_mask_t write_in_mask;

  assign write_in_store = write_has_bytes(write_i.mtype, write_i.cbo_op);
  assign write_in_mask = write_line_mask(
      write_i.mtype, write_i.cbo_op, write_i.mask, write_i.pa[LINE_OFF_W-1:WORD_OFF_W]
  );

  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_fwd
    sfl_sb_fwd u_fwd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .e2_i         (e2_i[p]),
      .e3_i         (e3_i[p]),
      .entry_valid_i(valid),
      .entry_line_i (line_q),
      .entry_mask_i (mask_q),
      .entry_data_i (data_q),
      .tail_idx_i   (tail_idx),
      .in_valid_i   (write_take && write_in_store),
      .in_line_i    (write_i.pa[PA_W-1:LINE_OFF_W]),
      .in_mask_i    (write_in_mask),
      .wr_valid_i   (write_fire && write_store),
      .wr_idx_i     (target_idx),
      .wr_combine_i (combine_ok),
      .wr_line_i    (write_line),
      .wr_mask_i    (write_mask),
      .wr_data_i    (write_data),
      .fwd_o        (fwd_o[p])
    );
  end

  // Sink unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{active_cfg_i, e2_i[STORE_PIPE], e3_i[STORE_PIPE], write_i.pa[WORD_OFF_W-1:0],
                           coh_rsp_i.hit, coh_rsp_i.dirty, coh_rsp_i.released, coh_rsp_i.line,
                           coh_rsp_i.data, coh_rsp_i.client, own_miss_rsp_i.accepted,
                           head_ctrl.have_shared,
                           head_ctrl.lost_in_check, head_ctrl.own, head_ctrl.epoch};

  // Checks
`ifndef SYNTHESIS
  logic [CountW-1:0] valid_count;
  logic              alloc_slot_free;
  logic              masks_nonzero;
  logic              tso_in_order;
  logic              live_in_window;

  assign valid_count     = CountW'($countones(valid));
  assign alloc_slot_free = !ctrl_q[tail_idx].valid;
  assign tso_in_order    = !tso || (partial == '0) || (partial == oldest_live);

  always_comb begin
    live_in_window = 1'b1;
    for (int i = 0; i < SB_DEPTH; i++) begin
      sb_idx_t distance;
      distance = sb_idx_t'(i) - head_idx;
      if (ctrl_q[i].valid && (CountW'(distance) >= count_q)) begin
        live_in_window = 1'b0;
      end
    end
  end

  entry_vec_t accepted_entry;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      accepted_entry[i] = accepted[i] != '0;
    end
  end

  always_comb begin
    masks_nonzero = 1'b1;
    for (int i = 0; i < SB_DEPTH; i++) begin
      if (ctrl_q[i].valid && !ctrl_q[i].is_cbo && (ctrl_q[i].own != OWN_DROPPED) &&
          (mask_q[i] == '0)) begin
        masks_nonzero = 1'b0;
      end
    end
  end
`endif

  `SFL_ASSERT(a_count_covers_valid, valid_count <= count_q)
  `SFL_ASSERT(a_count_matches_pointers, count_q == CountW'(tail_q - head_q))
  `SFL_ASSERT(a_alloc_at_free_tail, alloc |-> alloc_slot_free)
  `SFL_ASSERT(a_live_in_window, live_in_window)
  `SFL_ASSERT(a_live_masks, masks_nonzero)
  `SFL_ASSERT(a_accept_offered, (drain_accept_i != '0) |-> offered_any)
  `SFL_ASSERT(a_starving_at_limit, starving == (refused_d >= StarveW'(StarveLimit)))
  `SFL_ASSERT(a_tso_partial_is_head, tso_in_order)
  `SFL_ASSERT(a_no_loss_at_accept, (lost_hit & accepted_entry) == '0)
  `SFL_ASSERT(a_no_loss_when_partial, (lost_hit & partial) == '0)
  `SFL_ASSERT(a_partial_copy, partial_q == partial)
  `SFL_ASSERT(a_owned_copy, owned_q == owned)
  `SFL_ASSERT(a_cbo_done_when_presented, cbo_done_i |-> cbo_valid_o)
  `SFL_ASSERT_ONEHOT0(a_one_partial_entry, partial)
  `SFL_ASSERT_KNOWN(a_control_known, {write_ready_o, offered_any, own_req_valid_o,
                                      own_miss_valid_o, count_q, cbo_valid_o})

endmodule
