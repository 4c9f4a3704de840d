// Committed store buffer
module sfl_sb
  import sfl_pkg::*;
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
  output logic                          drain_valid_o,
  input  logic                          drain_ready_i,
  output drain_write_t                  drain_o,
  output sb_event_t                     release_evt_o,
  output line_event_t                   busy_line_o,
  output logic                          empty_o
);

  `include "sfl_assert.svh"

  localparam int unsigned STORE_PIPE = LOAD_PIPES;
  localparam int unsigned EpochW = SB_IDX_W + 1;
  localparam int unsigned WordIdxW = $clog2(LINE_WORDS);
  localparam int unsigned CountW = SB_IDX_W + 1;
  localparam int unsigned CheckSlots = 3;
  localparam logic [CountW-1:0] FullCount = CountW'(SB_DEPTH);

  typedef logic [SB_DEPTH-1:0] entry_vec_t;
  typedef logic [EpochW-1:0] epoch_t;
  typedef logic [WordIdxW-1:0] word_idx_t;
  typedef logic [LINE_WORDS-1:0] word_vec_t;

  // Pointers carry a wrap bit above the index
  typedef logic [SB_IDX_W:0] sb_ptr_t;

  typedef enum logic [2:0] {
    OWN_CHECK      = 3'd0,
    OWN_CHECK_WAIT = 3'd1,
    OWN_MISS       = 3'd2,
    OWN_FILL_WAIT  = 3'd3,
    OWN_OWNED      = 3'd4,
    OWN_LOST       = 3'd5,
    OWN_DROPPED    = 3'd6
  } own_state_e;

  // Per-entry control state, reset
  typedef struct packed {
    logic       valid;
    own_state_e own;
    logic       have_shared;
    logic       lost_in_check;
    logic       closed;
    epoch_t     epoch;
  } entry_ctrl_t;

  function automatic entry_vec_t lowest_set(entry_vec_t vec);
    entry_vec_t below;
    below = vec << 1;
    for (int step = 1; step < SB_DEPTH; step = step * 2) begin
      below = below | (below << step);
    end
    return vec & ~below;
  endfunction

  function automatic entry_vec_t first_from(entry_vec_t vec, sb_idx_t start);
    entry_vec_t upper;
    for (int i = 0; i < SB_DEPTH; i++) begin
      upper[i] = vec[i] && (sb_idx_t'(i) >= start);
    end
    return (upper != '0) ? lowest_set(upper) : lowest_set(vec);
  endfunction

  function automatic sb_idx_t encode(entry_vec_t onehot);
    sb_idx_t idx;
    idx = '0;
    for (int i = 0; i < SB_DEPTH; i++) begin
      if (onehot[i]) begin
        idx = idx | sb_idx_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic word_vec_t words_of(line_mask_t mask);
    word_vec_t words;
    for (int w = 0; w < LINE_WORDS; w++) begin
      words[w] = (mask[w*WORD_BYTES+:WORD_BYTES] != '0);
    end
    return words;
  endfunction

  function automatic word_vec_t lowest_word(word_vec_t vec);
    word_vec_t below;
    below = vec << 1;
    for (int step = 1; step < LINE_WORDS; step = step * 2) begin
      below = below | (below << step);
    end
    return vec & ~below;
  endfunction

  function automatic word_idx_t encode_word(word_vec_t onehot);
    word_idx_t idx;
    idx = '0;
    for (int w = 0; w < LINE_WORDS; w++) begin
      if (onehot[w]) begin
        idx = idx | word_idx_t'(w);
      end
    end
    return idx;
  endfunction

  // Hold entry and pointer state
  entry_ctrl_t [SB_DEPTH-1:0] ctrl_q;
  entry_ctrl_t [SB_DEPTH-1:0] ctrl_d;
  line_mask_t  [SB_DEPTH-1:0] mask_q;
  line_mask_t  [SB_DEPTH-1:0] mask_d;
  line_addr_t  [SB_DEPTH-1:0] line_q;
  line_data_t  [SB_DEPTH-1:0] data_q;
  way_t        [SB_DEPTH-1:0] way_q;
  mshr_id_t    [SB_DEPTH-1:0] mshr_id_q;

  sb_ptr_t                    head_q;
  sb_ptr_t                    head_d;
  sb_ptr_t                    tail_q;
  sb_ptr_t                    tail_d;
  logic        [  CountW-1:0] count_q;
  logic        [  CountW-1:0] count_d;
  epoch_t                     epoch_q;
  epoch_t                     epoch_d;
  word_vec_t                  sent_q;
  word_vec_t                  sent_d;
  logic                       started_q;
  logic                       started_d;
  logic                       ready_q;
  entry_vec_t                 valid;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      valid[i] = ctrl_q[i].valid;
    end
  end

  // Drain the head entry one word at a time
  sb_idx_t     head_idx;
  entry_ctrl_t head_ctrl;
  word_vec_t   head_words;
  word_vec_t   pending_words;
  word_vec_t   drain_word;
  logic        drain_fire;
  logic        head_lost;
  logic        drain_last;
  logic        release_now;
  entry_vec_t  lost_hit;

  assign head_idx      = head_q[SB_IDX_W-1:0];
  assign head_ctrl     = ctrl_q[head_idx];
  assign head_words    = words_of(mask_q[head_idx]);
  assign pending_words = head_words & ~sent_q;
  assign drain_word    = lowest_word(pending_words);

  assign drain_valid_o = head_ctrl.valid && (head_ctrl.own == OWN_OWNED) && (pending_words != '0);
  assign drain_fire    = drain_valid_o && drain_ready_i;
  assign head_lost     = lost_hit[head_idx];

  always_comb begin
    drain_o      = '0;
    drain_o.line = line_q[head_idx];
    drain_o.way  = way_q[head_idx];
    drain_o.word = encode_word(drain_word);
    drain_o.data = data_q[head_idx][drain_o.word*XLEN+:XLEN];
    drain_o.mask = mask_q[head_idx][drain_o.word*WORD_BYTES+:WORD_BYTES];
  end

  // A word accepted in the cycle the line is lost may not have reached the
  // line before the snoop read it, so the whole entry is written again once
  // ownership is back. Rewriting the same bytes is harmless because nothing
  // younger drains before this entry.
  assign drain_last = drain_fire && ((pending_words & ~drain_word) == '0) && !head_lost;
  assign release_now = drain_last || (head_ctrl.valid && (head_ctrl.own == OWN_DROPPED));

  assign busy_line_o.valid = head_ctrl.valid && (head_ctrl.own == OWN_OWNED) &&
      (started_q || drain_valid_o);
  assign busy_line_o.line = line_q[head_idx];

  always_comb begin
    sent_d    = sent_q;
    started_d = started_q || drain_valid_o;
    if (drain_fire) begin
      sent_d = sent_q | drain_word;
    end
    if (head_lost) begin
      sent_d = '0;
    end
    if (release_now) begin
      sent_d    = '0;
      started_d = 1'b0;
    end
  end

  // Decode the incoming write
  line_addr_t write_line;
  word_idx_t  write_word;
  logic       write_zero;
  logic       write_store;
  line_mask_t write_mask;
  line_data_t write_data;
  sb_idx_t    youngest_idx;
  logic       combine_ok;
  logic       full;
  logic       write_fire;
  logic       alloc;
  logic       combine;
  sb_idx_t    target_idx;

  assign write_line = write_i.pa[PA_W-1:LINE_OFF_W];
  assign write_word = write_i.pa[LINE_OFF_W-1:WORD_OFF_W];
  assign write_zero = (write_i.mtype == MOP_CBO) && (write_i.cbo_op == CBO_ZERO);
  assign write_store = (write_i.mtype == MOP_STORE) || write_zero;
  assign write_mask = write_zero ? '1 : (line_mask_t'(write_i.mask) << (write_word * WORD_BYTES));
  assign write_data = write_zero ? '0 : {LINE_WORDS{write_i.data}};
  assign youngest_idx = tail_q[SB_IDX_W-1:0] - sb_idx_t'(1);
  assign full = (count_q == FullCount);

  // Combine only into the youngest entry, and never once its drain has begun
  assign combine_ok = write_store && (count_q != '0) && !ctrl_q[youngest_idx].closed &&
      (ctrl_q[youngest_idx].epoch == epoch_q) && (line_q[youngest_idx] == write_line) &&
      !((youngest_idx == head_idx) && (started_q || drain_valid_o));

  assign write_ready_o = ready_q && (!write_store || combine_ok || !full);
  assign write_fire = write_valid_i && write_ready_o;
  assign alloc = write_fire && write_store && !combine_ok;
  assign combine = write_fire && write_store && combine_ok;
  assign target_idx = combine ? youngest_idx : tail_q[SB_IDX_W-1:0];

  // Request ownership checks, oldest first, held until accepted
  entry_vec_t                            check_request;
  entry_vec_t                            check_pick;
  logic                                  hold_q;
  sb_idx_t                               hold_idx_q;
  sb_idx_t                               check_idx;
  logic                                  check_slot_free;
  logic                                  check_fire;
  logic                                  rsp_fire;
  sb_idx_t                               rsp_idx;
  logic                                  rsp_pending;
  logic       [$clog2(CheckSlots+1)-1:0] check_count;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      check_request[i] = ctrl_q[i].valid && (ctrl_q[i].own == OWN_CHECK);
    end
  end

  assign check_pick      = first_from(check_request, head_idx);
  assign check_idx       = hold_q ? hold_idx_q : encode(check_pick);
  assign own_req_valid_o = (hold_q || (check_request != '0)) && check_slot_free;
  assign check_fire      = own_req_valid_o && own_req_ready_i;
  assign rsp_fire        = coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_SB);

  always_comb begin
    own_req_o      = '0;
    own_req_o.op   = COH_OWN_CHECK;
    own_req_o.line = line_q[check_idx];
    own_req_o.set  = line_q[check_idx][SET_W-1:0];
  end

  sfl_fifo #(
    .T    (sb_idx_t),
    .DEPTH(CheckSlots)
  ) u_check_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(check_fire),
    .push_ready_o(check_slot_free),
    .push_data_i (check_idx),
    .pop_valid_o (rsp_pending),
    .pop_ready_i (rsp_fire),
    .pop_data_o  (rsp_idx),
    .count_o     (check_count)
  );

  // Request MSHRs, oldest first
  entry_vec_t miss_request;
  entry_vec_t miss_pick;
  sb_idx_t    miss_idx;
  logic       miss_fire;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      miss_request[i] = ctrl_q[i].valid && (ctrl_q[i].own == OWN_MISS);
    end
  end

  assign miss_pick        = first_from(miss_request, head_idx);
  assign miss_idx         = encode(miss_pick);
  assign own_miss_valid_o = (miss_request != '0);
  assign miss_fire        = own_miss_valid_o && own_miss_rsp_i.accepted;

  always_comb begin
    own_miss_req_o             = '0;
    own_miss_req_o.kind        = MISS_OWN;
    own_miss_req_o.line        = line_q[miss_idx];
    own_miss_req_o.have_shared = ctrl_q[miss_idx].have_shared;
    own_miss_req_o.way         = way_q[miss_idx];
  end

  // Match lines taken by snoops and evictions
  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      lost_hit[i] = 1'b0;
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (ctrl_q[i].valid && line_lost_i[p].valid && (line_lost_i[p].line == line_q[i])) begin
          lost_hit[i] = 1'b1;
        end
      end
    end
  end

  // Update entries
  entry_vec_t drop;
  entry_vec_t way_write;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      entry_ctrl_t entry;
      logic        is_head;
      entry        = ctrl_q[i];
      is_head      = (head_idx == sb_idx_t'(i));
      drop[i]      = 1'b0;
      way_write[i] = 1'b0;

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
          entry.own    = OWN_DROPPED;
          entry.closed = 1'b1;
          drop[i]      = 1'b1;
        end else begin
          entry.own = OWN_CHECK;
        end
      end

      // Give up ownership of a lost line; only the head asks again at once
      if (lost_hit[i]) begin
        unique case (entry.own)
          OWN_OWNED: entry.own = is_head ? OWN_CHECK : OWN_LOST;
          OWN_MISS: entry.own = OWN_CHECK;
          OWN_CHECK_WAIT: entry.lost_in_check = 1'b1;
          default: ;
        endcase
      end
      if ((entry.own == OWN_LOST) && is_head) begin
        entry.own = OWN_CHECK;
      end

      if (release_now && is_head) begin
        entry = '0;
      end
      if (alloc && (tail_q[SB_IDX_W-1:0] == sb_idx_t'(i))) begin
        entry       = '0;
        entry.valid = 1'b1;
        entry.own   = OWN_CHECK;
        entry.epoch = epoch_q;
      end
      ctrl_d[i] = entry;

      // Merge byte masks
      mask_d[i] = mask_q[i];
      if (write_fire && write_store && (target_idx == sb_idx_t'(i))) begin
        mask_d[i] = (alloc ? '0 : mask_q[i]) | write_mask;
      end
      if (drop[i]) begin
        mask_d[i] = '0;
      end
    end
  end

  // Advance pointers
  always_comb begin
    head_d  = head_q;
    tail_d  = tail_q;
    count_d = count_q;
    epoch_d = epoch_q;
    if (release_now) begin
      head_d = head_q + sb_ptr_t'(1);
    end
    if (alloc) begin
      tail_d = tail_q + sb_ptr_t'(1);
    end
    count_d = count_q + CountW'(alloc) - CountW'(release_now);
    if (write_fire && write_i.epoch_close) begin
      epoch_d = epoch_q + epoch_t'(1);
    end
  end

  // Register the release event
  sb_event_t release_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q        <= '0;
      mask_q        <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      epoch_q       <= '0;
      sent_q        <= '0;
      started_q     <= 1'b0;
      ready_q       <= 1'b0;
      hold_q        <= 1'b0;
      hold_idx_q    <= '0;
      release_evt_q <= '0;
    end else begin
      ctrl_q               <= ctrl_d;
      mask_q               <= mask_d;
      head_q               <= head_d;
      tail_q               <= tail_d;
      count_q              <= count_d;
      epoch_q              <= epoch_d;
      sent_q               <= sent_d;
      started_q            <= started_d;
      ready_q              <= 1'b1;
      hold_q               <= own_req_valid_o && !own_req_ready_i;
      hold_idx_q           <= check_idx;
      release_evt_q.valid  <= release_now;
      release_evt_q.sb_idx <= head_idx;
    end
  end

  // Write payload
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      if (alloc && (tail_q[SB_IDX_W-1:0] == sb_idx_t'(i))) begin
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
  assign empty_o       = (count_q == '0);

  // Search for forwarding, one per load pipe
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
      .tail_idx_i   (tail_q[SB_IDX_W-1:0]),
      .wr_valid_i   (write_fire && write_store),
      .wr_idx_i     (target_idx),
      .wr_line_i    (write_line),
      .wr_mask_i    (write_mask),
      .fwd_o        (fwd_o[p])
    );
  end

  // Sink unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{active_cfg_i, e2_i[STORE_PIPE], e3_i[STORE_PIPE], write_i.pa[WORD_OFF_W-1:0],
                           coh_rsp_i.hit, coh_rsp_i.dirty, coh_rsp_i.released, coh_rsp_i.line, coh_rsp_i.data, check_count,
                           head_ctrl.have_shared, head_ctrl.lost_in_check, head_ctrl.closed,
                           head_ctrl.epoch};

  // Checks
`ifndef SYNTHESIS
  logic [CountW-1:0] valid_count;
  logic              alloc_slot_free;
  logic              masks_nonzero;

  assign valid_count     = CountW'($countones(valid));
  assign alloc_slot_free = !ctrl_q[tail_q[SB_IDX_W-1:0]].valid;

  always_comb begin
    masks_nonzero = 1'b1;
    for (int i = 0; i < SB_DEPTH; i++) begin
      if (ctrl_q[i].valid && (ctrl_q[i].own != OWN_DROPPED) && (mask_q[i] == '0)) begin
        masks_nonzero = 1'b0;
      end
    end
  end
`endif

  `SFL_ASSERT(a_count_matches_valid, count_q == valid_count)
  `SFL_ASSERT(a_count_matches_pointers, count_q == CountW'(tail_q - head_q))
  `SFL_ASSERT(a_alloc_at_free_tail, alloc |-> alloc_slot_free)
  `SFL_ASSERT(a_head_valid, (count_q != '0) |-> head_ctrl.valid)
  `SFL_ASSERT(a_live_masks, masks_nonzero)
  `SFL_ASSERT(a_write_only_when_ready, write_valid_i && !write_ready_o |-> !write_fire)
  `SFL_ASSERT(
      a_write_types,
      write_valid_i |-> (write_i.mtype inside {MOP_STORE, MOP_CBO, MOP_FENCE, MOP_FENCE_TSO}))
  `SFL_ASSERT(a_no_write_in_reset_exit, !ready_q |-> !write_ready_o)
  `SFL_ASSERT(a_drain_stable,
              drain_valid_o && !drain_ready_i && !head_lost |=> drain_valid_o && $stable(drain_o))
  `SFL_ASSERT(a_drain_while_busy,
              drain_valid_o |-> (busy_line_o.valid && (busy_line_o.line == drain_o.line)))
  `SFL_ASSERT(a_release_after_last_word,
              drain_last |=> (release_evt_o.valid && (release_evt_o.sb_idx == $past(head_idx))))
  `SFL_ASSERT(a_release_cause, release_evt_o.valid |-> $past
                               (drain_last || (head_ctrl.own == OWN_DROPPED)))
  `SFL_ASSERT(a_own_req_stable, own_req_valid_o && !own_req_ready_i |=> own_req_valid_o && $stable
                                (own_req_o))
  `SFL_ASSERT(a_rsp_expected, rsp_fire |-> rsp_pending)
  `SFL_ASSERT(a_rsp_entry_waiting, rsp_fire |-> (ctrl_q[rsp_idx].own == OWN_CHECK_WAIT))
  `SFL_ASSERT(a_miss_entry_owned_by_sb, miss_fire |-> ctrl_q[miss_idx].valid)
  `SFL_ASSERT_ONEHOT0(a_check_onehot, check_pick)
  `SFL_ASSERT_ONEHOT0(a_miss_onehot, miss_pick)
  `SFL_ASSERT_ONEHOT0(a_drain_word_onehot, drain_word)
  `SFL_ASSERT(a_combine_not_draining, combine |-> !((youngest_idx == head_idx) && started_q))
  `SFL_ASSERT_KNOWN(a_control_known, {write_ready_o, drain_valid_o, own_req_valid_o,
                                      own_miss_valid_o, count_q})

endmodule
