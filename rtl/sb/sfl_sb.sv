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
  localparam int unsigned EpochW = SB_IDX_W + 1;
  localparam int unsigned WordIdxW = $clog2(LINE_WORDS);
  localparam int unsigned CountW = SB_IDX_W + 1;
  localparam int unsigned CheckSlots = 3;
  localparam int unsigned Ranks = 4;
  localparam int unsigned HighWater = 12;
  localparam int unsigned StarveLimit = 4;
  localparam int unsigned StarveW = $clog2(StarveLimit + 1);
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
    logic       is_cbo;
    cbo_op_e    cbo_op;
    own_state_e own;
    logic       have_shared;
    logic       lost_in_check;
    epoch_t     epoch;
  } entry_ctrl_t;

  // Word offered in one bank
  typedef struct packed {
    logic      valid;
    sb_idx_t   entry;
    word_idx_t word;
    logic [1:0] rank;
    logic      last;
  } offer_t;

  function automatic word_vec_t words_of(line_mask_t mask);
    word_vec_t words;
    for (int w = 0; w < LINE_WORDS; w++) begin
      words[w] = (mask[w*WORD_BYTES+:WORD_BYTES] != '0);
    end
    return words;
  endfunction

  // Hold entry and pointer state
  entry_ctrl_t [SB_DEPTH-1:0] ctrl_q;
  entry_ctrl_t [SB_DEPTH-1:0] ctrl_d;
  line_mask_t  [SB_DEPTH-1:0] mask_q;
  line_mask_t  [SB_DEPTH-1:0] mask_d;
  word_vec_t   [SB_DEPTH-1:0] sent_q;
  word_vec_t   [SB_DEPTH-1:0] sent_d;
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
  entry_vec_t                 evt_pending_q;
  entry_vec_t                 evt_pending_d;
  logic        [ StarveW-1:0] refused_q;
  logic                       ready_q;

  entry_vec_t                 valid;
  entry_vec_t                 valid_d;
  entry_vec_t                 partial;
  word_vec_t   [SB_DEPTH-1:0] pending;
  sb_idx_t                    head_idx;
  sb_idx_t                    tail_idx;
  epoch_t                     oldest_epoch;
  logic                       tso;

  assign head_idx     = head_q[SB_IDX_W-1:0];
  assign tail_idx     = tail_q[SB_IDX_W-1:0];
  assign oldest_epoch = ctrl_q[head_idx].epoch;
  assign tso          = active_cfg_i.model == MODEL_TSO;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      valid[i]   = ctrl_q[i].valid;
      pending[i] = words_of(mask_q[i]) & ~sent_q[i];
      partial[i] = ctrl_q[i].valid && (sent_q[i] != '0);
    end
  end

  // Find the entries that may write now
  entry_vec_t owned_ready;
  entry_vec_t candidate;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      owned_ready[i] = ctrl_q[i].valid && !ctrl_q[i].is_cbo && (ctrl_q[i].own == OWN_OWNED) &&
          (pending[i] != '0);
      candidate[i] = tso ? ctrl_q[i].valid :
          (owned_ready[i] && (ctrl_q[i].epoch == oldest_epoch) && ((wait_q[i] & valid) == '0));
    end
  end

  // Rank up to four entries, the partly written one first. Under TSO the
  // ranks are consecutive entries from the head, and the partly written
  // entry is always the head.
  entry_vec_t [Ranks:0] remain;
  entry_vec_t [Ranks-1:0] rank_pick;
  logic       [Ranks-1:0] rank_found;
  sb_idx_t    [Ranks-1:0] rank_idx;
  logic       [Ranks-1:0] rank_ok;
  entry_vec_t             first_pick;
  logic                   first_found;

  sfl_bit_pick_from #(
    .N(SB_DEPTH)
  ) u_first_pick (
    .vec_i   (candidate),
    .start_i (head_idx),
    .onehot_o(first_pick),
    .found_o (first_found)
  );

  assign rank_pick[0]  = (partial != '0) ? partial : first_pick;
  assign rank_found[0] = (partial != '0) || first_found;
  assign remain[0]     = candidate;

  for (genvar rank = 0; rank < Ranks; rank++) begin : g_rank
    assign remain[rank+1] = remain[rank] & ~rank_pick[rank];

    if (rank > 0) begin : g_next
      sfl_bit_pick_from #(
        .N(SB_DEPTH)
      ) u_pick (
        .vec_i   (remain[rank]),
        .start_i (head_idx),
        .onehot_o(rank_pick[rank]),
        .found_o (rank_found[rank])
      );
    end

    sfl_onehot_encode #(
      .N(SB_DEPTH)
    ) u_encode (
      .onehot_i(rank_pick[rank]),
      .index_o (rank_idx[rank])
    );

    if (rank == 0) begin : g_first_ok
      assign rank_ok[rank] = rank_found[rank] && owned_ready[rank_idx[rank]];
    end else begin : g_later_ok
      assign rank_ok[rank] = rank_found[rank] && owned_ready[rank_idx[rank]] &&
          (!tso || rank_ok[rank-1]);
    end
  end

  // Give each bank the lowest pending word of the first ranked entry that has
  // one there. A later entry is offered only behind entries offered whole.
  offer_t [BANKS-1:0] offer;

  logic [BANKS-1:0] offer_used;
  logic             offer_go;
  logic             offer_whole;
  word_vec_t        offer_words;

  always_comb begin
    offer       = '0;
    offer_used  = '0;
    offer_go    = 1'b1;
    offer_whole = 1'b1;
    offer_words = '0;
    for (int rank = 0; rank < Ranks; rank++) begin
      if (offer_go && rank_ok[rank]) begin
        offer_words = pending[rank_idx[rank]];
        offer_whole = 1'b1;
        for (int bank = 0; bank < BANKS; bank++) begin
          if (offer_words[bank] || offer_words[bank+BANKS]) begin
            if (!offer_used[bank]) begin
              offer[bank].valid = 1'b1;
              offer[bank].entry = rank_idx[rank];
              offer[bank].word  = offer_words[bank] ? word_idx_t'(bank) : word_idx_t'(bank + BANKS);
              offer[bank].rank  = 2'(rank);
              offer_used[bank]        = 1'b1;
              if (offer_words[bank] && offer_words[bank+BANKS]) begin
                offer_whole = 1'b0;
              end
            end else begin
              offer_whole = 1'b0;
            end
          end
        end
        for (int bank = 0; bank < BANKS; bank++) begin
          if (offer[bank].valid && (offer[bank].rank == 2'(rank))) begin
            offer[bank].last = offer_whole;
          end
        end
        offer_go = offer_whole;
      end else begin
        offer_go = 1'b0;
      end
    end
  end

  // Present the offered words
  logic urgent;

  assign urgent = (count_q >= CountW'(HighWater)) || (refused_q >= StarveW'(StarveLimit)) ||
      drain_wait_i;

  always_comb begin
    drain_o        = '0;
    drain_o.urgent = urgent;
    for (int bank = 0; bank < BANKS; bank++) begin
      drain_o.word[bank].valid = offer[bank].valid;
      drain_o.word[bank].line  = line_q[offer[bank].entry];
      drain_o.word[bank].way   = way_q[offer[bank].entry];
      drain_o.word[bank].word  = offer[bank].word;
      drain_o.word[bank].rank  = offer[bank].rank;
      drain_o.word[bank].last  = offer[bank].last;
      drain_o.word[bank].data  = data_q[offer[bank].entry][offer[bank].word*XLEN+:XLEN];
      drain_o.word[bank].mask  = mask_q[offer[bank].entry][offer[bank].word*WORD_BYTES+:WORD_BYTES];
    end
  end

  // Collect the accepted words per entry
  word_vec_t [SB_DEPTH-1:0] accepted;
  logic      [   BANKS-1:0] offered_any;

  always_comb begin
    accepted = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      offered_any[bank] = offer[bank].valid;
      if (offer[bank].valid && drain_accept_i[bank]) begin
        accepted[offer[bank].entry][offer[bank].word] = 1'b1;
      end
    end
  end

  // Report the partly written entry, whose line snoops must wait for
  sb_idx_t partial_idx;

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_partial_encode (
    .onehot_i(partial),
    .index_o (partial_idx)
  );

  assign busy_line_o.valid = partial != '0;
  assign busy_line_o.line  = line_q[partial_idx];

  // Hand a line operation at the head to the atomics unit
  entry_ctrl_t head_ctrl;

  assign head_ctrl   = ctrl_q[head_idx];
  assign cbo_valid_o = (count_q != '0) && head_ctrl.valid && head_ctrl.is_cbo;
  assign cbo_o.op    = head_ctrl.cbo_op;
  assign cbo_o.line  = line_q[head_idx];

  // Decode the incoming write
  line_addr_t write_line;
  word_idx_t  write_word;
  logic       write_zero;
  logic       write_store;
  logic       write_line_op;
  line_mask_t write_mask;
  line_data_t write_data;
  sb_idx_t    youngest_idx;
  entry_vec_t same_line;
  entry_vec_t combine_match;
  entry_vec_t combine_pick;
  logic       combine_ok;
  logic       full;
  logic       needs_entry;
  logic       write_fire;
  logic       alloc;
  logic       combine;
  sb_idx_t    combine_idx;
  sb_idx_t    target_idx;

  assign write_line    = write_i.pa[PA_W-1:LINE_OFF_W];
  assign write_word    = write_i.pa[LINE_OFF_W-1:WORD_OFF_W];
  assign write_zero    = (write_i.mtype == MOP_CBO) && (write_i.cbo_op == CBO_ZERO);
  assign write_store   = (write_i.mtype == MOP_STORE) || write_zero;
  assign write_line_op = (write_i.mtype == MOP_CBO) && (write_i.cbo_op != CBO_ZERO);
  assign write_mask    = write_zero ? '1 : (line_mask_t'(write_i.mask) << (write_word * WORD_BYTES));
  assign write_data    = write_zero ? '0 : {LINE_WORDS{write_i.data}};
  assign youngest_idx  = tail_idx - sb_idx_t'(1);
  assign full          = (count_q == FullCount);

  // Combine into an entry of the current epoch that has not begun to write:
  // only the youngest under TSO, any such entry under RVWMO
  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      same_line[i] = ctrl_q[i].valid && !ctrl_q[i].is_cbo && (line_q[i] == write_line);
      combine_match[i] = same_line[i] && (ctrl_q[i].own != OWN_DROPPED) &&
          (ctrl_q[i].epoch == epoch_q) && (sent_q[i] == '0) &&
          (!tso || (sb_idx_t'(i) == youngest_idx));
    end
  end

  sfl_bit_pick #(
    .N      (SB_DEPTH),
    .HIGHEST(1'b0)
  ) u_combine_pick (
    .vec_i   (combine_match),
    .onehot_o(combine_pick),
    .found_o (combine_ok)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_combine_encode (
    .onehot_i(combine_pick),
    .index_o (combine_idx)
  );

  assign needs_entry   = (write_store && !combine_ok) || write_line_op;
  assign write_ready_o = ready_q && (!needs_entry || !full);
  assign write_fire    = write_valid_i && write_ready_o;
  assign alloc         = write_fire && needs_entry;
  assign combine       = write_fire && write_store && combine_ok;
  assign target_idx    = combine ? combine_idx : tail_idx;

  // Request ownership checks, oldest first, held until accepted
  entry_vec_t                            check_request;
  entry_vec_t                            check_pick;
  sb_idx_t                               check_pick_idx;
  logic                                  check_found;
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
      check_request[i] = ctrl_q[i].valid && !ctrl_q[i].is_cbo && (ctrl_q[i].own == OWN_CHECK);
    end
  end

  sfl_bit_pick_from #(
    .N(SB_DEPTH)
  ) u_check_pick (
    .vec_i   (check_request),
    .start_i (head_idx),
    .onehot_o(check_pick),
    .found_o (check_found)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_check_encode (
    .onehot_i(check_pick),
    .index_o (check_pick_idx)
  );

  assign check_idx       = hold_q ? hold_idx_q : check_pick_idx;
  assign own_req_valid_o = (hold_q || check_found) && check_slot_free;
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
  logic       miss_found;
  logic       miss_fire;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      miss_request[i] = ctrl_q[i].valid && (ctrl_q[i].own == OWN_MISS);
    end
  end

  sfl_bit_pick_from #(
    .N(SB_DEPTH)
  ) u_miss_pick (
    .vec_i   (miss_request),
    .start_i (head_idx),
    .onehot_o(miss_pick),
    .found_o (miss_found)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_miss_encode (
    .onehot_i(miss_pick),
    .index_o (miss_idx)
  );

  assign own_miss_valid_o = miss_found;
  assign miss_fire        = own_miss_valid_o && own_miss_rsp_i.accepted;

  always_comb begin
    own_miss_req_o             = '0;
    own_miss_req_o.kind        = MISS_OWN;
    own_miss_req_o.line        = line_q[miss_idx];
    own_miss_req_o.have_shared = ctrl_q[miss_idx].have_shared;
    own_miss_req_o.way         = way_q[miss_idx];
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

  // Update entries
  entry_vec_t drop;
  entry_vec_t way_write;
  entry_vec_t done;
  word_vec_t  write_words;

  assign write_words = words_of(write_mask);

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      entry_ctrl_t entry;
      logic        at_drain_point;
      logic        target;
      entry          = ctrl_q[i];
      target         = write_fire && write_store && (target_idx == sb_idx_t'(i));
      at_drain_point = tso ? (head_idx == sb_idx_t'(i)) : (ctrl_q[i].epoch == oldest_epoch);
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

      // Merge byte masks
      mask_d[i] = mask_q[i];
      if (target) begin
        mask_d[i] = (alloc ? '0 : mask_q[i]) | write_mask;
      end
      if (drop[i]) begin
        mask_d[i] = '0;
      end

      // Mark written words. A word accepted in the cycle the line is lost may
      // not have reached the line before the snoop read it, so the whole
      // entry is written again once ownership is back, which is harmless
      // because nothing that must follow it has been written. A word combined
      // in the cycle it is accepted is written again for the same reason.
      sent_d[i] = sent_q[i] | accepted[i];
      if (target) begin
        sent_d[i] = sent_d[i] & ~write_words;
      end
      if (lost_hit[i]) begin
        sent_d[i] = '0;
      end

      // Release a finished entry, a dropped one, and a finished line operation
      done[i] = ctrl_q[i].valid &&
          ((!ctrl_q[i].is_cbo && (accepted[i] != '0) && !lost_hit[i] &&
            ((words_of(mask_d[i]) & ~sent_d[i]) == '0)) ||
           (ctrl_q[i].own == OWN_DROPPED) ||
           (ctrl_q[i].is_cbo && cbo_done_i && (head_idx == sb_idx_t'(i))));
      if (done[i]) begin
        entry     = '0;
        sent_d[i] = '0;
      end

      // Keep stores to one line in order
      wait_d[i] = wait_q[i] & valid_d;

      if (alloc && (tail_idx == sb_idx_t'(i))) begin
        entry        = '0;
        entry.valid  = 1'b1;
        entry.is_cbo = write_line_op;
        entry.cbo_op = write_i.cbo_op;
        entry.own    = write_line_op ? OWN_OWNED : OWN_CHECK;
        entry.epoch  = epoch_q;
        sent_d[i]    = '0;
        wait_d[i]    = same_line;
      end
      ctrl_d[i] = entry;
    end
  end

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      valid_d[i] = ctrl_d[i].valid;
    end
  end

  // Move the head to the oldest live entry
  entry_vec_t head_pick;
  sb_idx_t    head_pick_idx;
  logic       head_found;

  sfl_bit_pick_from #(
    .N(SB_DEPTH)
  ) u_head_pick (
    .vec_i   (valid_d),
    .start_i (head_idx),
    .onehot_o(head_pick),
    .found_o (head_found)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_head_encode (
    .onehot_i(head_pick),
    .index_o (head_pick_idx)
  );

  always_comb begin
    tail_d  = tail_q + sb_ptr_t'(alloc);
    epoch_d = epoch_q;
    if (head_found) begin
      head_d = {head_q[SB_IDX_W] ^ (head_pick_idx < head_idx), head_pick_idx};
    end else begin
      head_d = tail_d;
    end
    if (write_fire && write_i.epoch_close) begin
      epoch_d = epoch_q + epoch_t'(1);
    end
  end

  // Send one release event a cycle, any order
  entry_vec_t evt_request;
  entry_vec_t evt_pick;
  sb_idx_t    evt_idx;
  logic       evt_found;
  sb_event_t  release_evt_q;

  assign evt_request = evt_pending_q | done;

  sfl_bit_pick_from #(
    .N(SB_DEPTH)
  ) u_evt_pick (
    .vec_i   (evt_request),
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

  assign evt_pending_d = evt_request & ~evt_pick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q        <= '0;
      mask_q        <= '0;
      sent_q        <= '0;
      wait_q        <= '0;
      head_q        <= '0;
      tail_q        <= '0;
      count_q       <= '0;
      epoch_q       <= '0;
      evt_pending_q <= '0;
      refused_q     <= '0;
      ready_q       <= 1'b0;
      hold_q        <= 1'b0;
      hold_idx_q    <= '0;
      release_evt_q <= '0;
    end else begin
      ctrl_q               <= ctrl_d;
      mask_q               <= mask_d;
      sent_q               <= sent_d;
      wait_q               <= wait_d;
      head_q               <= head_d;
      tail_q               <= tail_d;
      count_q              <= CountW'(tail_d - head_d);
      epoch_q              <= epoch_d;
      evt_pending_q        <= evt_pending_d;
      ready_q              <= 1'b1;
      hold_q               <= own_req_valid_o && !own_req_ready_i;
      hold_idx_q           <= check_idx;
      release_evt_q.valid  <= evt_found;
      release_evt_q.sb_idx <= evt_idx;
      if ((offered_any != '0) && ((drain_accept_i & offered_any) == '0)) begin
        if (refused_q < StarveW'(StarveLimit)) begin
          refused_q <= refused_q + StarveW'(1);
        end
      end else begin
        refused_q <= '0;
      end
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
      .tail_idx_i   (tail_idx),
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
                           coh_rsp_i.hit, coh_rsp_i.dirty, coh_rsp_i.released, coh_rsp_i.line,
                           coh_rsp_i.data, check_count, head_ctrl.have_shared,
                           head_ctrl.lost_in_check, head_ctrl.own, head_ctrl.epoch, rank_pick[Ranks-1],
                           remain[Ranks]};

  // Checks
`ifndef SYNTHESIS
  logic [CountW-1:0] valid_count;
  logic              alloc_slot_free;
  logic              masks_nonzero;
  logic              tso_in_order;

  assign valid_count     = CountW'($countones(valid));
  assign alloc_slot_free = !ctrl_q[tail_idx].valid;
  assign tso_in_order    = !tso || (partial == '0) || partial[head_idx];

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
  `SFL_ASSERT(a_head_valid, (count_q != '0) |-> head_ctrl.valid)
  `SFL_ASSERT(a_live_masks, masks_nonzero)
  `SFL_ASSERT(a_write_only_when_ready, write_valid_i && !write_ready_o |-> !write_fire)
  `SFL_ASSERT(
      a_write_types,
      write_valid_i |-> (write_i.mtype inside {MOP_STORE, MOP_CBO, MOP_FENCE, MOP_FENCE_TSO}))
  `SFL_ASSERT(a_no_write_in_reset_exit, !ready_q |-> !write_ready_o)
  `SFL_ASSERT(a_accept_offered, (drain_accept_i & ~offered_any) == '0)
  `SFL_ASSERT(a_tso_partial_is_head, tso_in_order)
  `SFL_ASSERT(a_cbo_done_when_presented, cbo_done_i |-> cbo_valid_o)
  `SFL_ASSERT(a_own_req_stable, own_req_valid_o && !own_req_ready_i |=> own_req_valid_o && $stable
                                (own_req_o))
  `SFL_ASSERT(a_rsp_expected, rsp_fire |-> rsp_pending)
  `SFL_ASSERT(a_rsp_entry_waiting, rsp_fire |-> (ctrl_q[rsp_idx].own == OWN_CHECK_WAIT))
  `SFL_ASSERT(a_miss_entry_owned_by_sb, miss_fire |-> ctrl_q[miss_idx].valid)
  `SFL_ASSERT_ONEHOT0(a_one_partial_entry, partial)
  `SFL_ASSERT_ONEHOT0(a_one_combine_target, combine_match)
  `SFL_ASSERT_KNOWN(a_control_known, {write_ready_o, offered_any, own_req_valid_o,
                                      own_miss_valid_o, count_q, cbo_valid_o})

endmodule
