// L1 data cache
module sfl_dcache
  import sfl_pkg::*;
#(
  parameter int unsigned NUM_WAYS = 8
) (
  input  logic                                           clk_i,
  input  logic                                           rst_ni,
  input  lsu_cfg_t                                       active_cfg_i,
  input  logic                                           kill_valid_i,
  input  kill_t                                          kill_i,
  input  logic          [ LOAD_PIPES-1:0]                tag_rd_valid_i,
  input  logic          [ LOAD_PIPES-1:0][TAG_ROW_W-1:0] tag_rd_index_i,
  input  pipe_e3_t      [   LOAD_PIPES:0]                e3_i,
  input  fwd_result_t   [ LOAD_PIPES-1:0]                sq_fwd_i,
  input  fwd_result_t   [ LOAD_PIPES-1:0]                sb_fwd_i,
  input  xdata_t        [ LOAD_PIPES-1:0]                split_data_i,
  input  logic          [ LOAD_PIPES-1:0]                prefetch_write_i,
  output logic          [ LOAD_PIPES-1:0]                miss_valid_o,
  output miss_req_t     [ LOAD_PIPES-1:0]                miss_req_o,
  input  miss_rsp_t     [ LOAD_PIPES-1:0]                miss_rsp_i,
  output ld_result_t    [ LOAD_PIPES-1:0]                ld_result_o,
  output logic          [ LOAD_PIPES-1:0]                ld_wb_valid_o,
  output load_wb_t      [ LOAD_PIPES-1:0]                ld_wb_o,
  input  drain_write_t                                   drain_i,
  output logic          [      BANKS-1:0]                drain_accept_o,
  input  drain_word_t                                    amo_wr_i,
  output logic                                           amo_wr_ready_o,
  input  logic                                           fill_wr_valid_i,
  input  fill_write_t                                    fill_wr_i,
  input  logic                                           install_valid_i,
  input  line_install_t                                  install_i,
  input  set_idx_t                                       victim_set_i,
  input  way_mask_t                                      victim_exclude_i,
  output way_t                                           victim_way_o,
  output logic                                           victim_found_o,
  input  line_event_t                                    sb_busy_line_i,
  input  line_event_t                                    amo_busy_line_i,
  input  logic                                           amo_lock_i,
  input  logic          [COH_CLIENTS-1:0]                coh_req_valid_i,
  output logic          [COH_CLIENTS-1:0]                coh_req_ready_o,
  input  coh_req_t      [COH_CLIENTS-1:0]                coh_req_i,
  input  logic                                           snoop_urgent_i,
  input  line_event_t   [  SNOOP_MAX-1:0]                snoop_wait_i,
  input  line_event_t   [  SNOOP_MAX-1:0]                snoop_stop_i,
  output line_event_t   [WRITE_KINDS-1:0]                writing_o,
  output logic                                           coh_rsp_valid_o,
  output coh_rsp_t                                       coh_rsp_o,
  output line_event_t   [ LOAD_PIPES-1:0]                line_lost_o,
  output line_event_t   [      BANKS-1:0]                line_write_o,
  output set_idx_t                                      mshr_busy_set_o,
  input  way_mask_t                                     mshr_busy_ways_i
);

  `include "sfl_assert.svh"

  localparam int unsigned TreeWays = 1 << $clog2(NUM_WAYS);
  localparam int unsigned LruBits = TreeWays - 1;
  localparam int unsigned WayIdxW = $clog2(NUM_WAYS);
  localparam int unsigned DrainRanks = 1 << $bits(drain_i.word[0].rank);

  // Port opening after reset
  logic                                       active_q;

  // Tag writes to all three copies
  logic                                       tag_write_valid;
  set_idx_t                                   tag_write_set;
  way_t                                       tag_write_way;
  tag_t                                       tag_write_tag;

  // Load pipes
  logic        [LOAD_PIPES-1:0][TAG_ROW_W-1:0] lookup_row;
  logic        [LOAD_PIPES-1:0][SETS/TAG_ROWS-1:0][NUM_WAYS-1:0] lookup_valid;
  logic        [LOAD_PIPES-1:0]               load_read;
  logic        [LOAD_PIPES-1:0][NUM_WAYS-1:0] load_way;
  bank_idx_t   [LOAD_PIPES-1:0]               load_bank;
  bank_row_t   [LOAD_PIPES-1:0]               load_row;
  logic        [LOAD_PIPES-1:0]               load_conflict;
  logic                                       load0_older;
  logic        [LOAD_PIPES-1:0]               touch_valid;
  set_idx_t    [LOAD_PIPES-1:0]               touch_set;
  way_t        [LOAD_PIPES-1:0]               touch_way;

  // Data banks
  xdata_t      [     BANKS-1:0][NUM_WAYS-1:0] rdata;
  xdata_t      [     BANKS-1:0][NUM_WAYS-1:0] coh_rdata;
  logic        [     BANKS-1:0]               drain_owned;
  logic        [     BANKS-1:0]               drain_blocked;
  logic        [     BANKS-1:0]               drain_lost;
  set_idx_t    [     BANKS-1:0]               drain_set;
  drain_write_t                               array_wr;
  logic        [     BANKS-1:0]               array_accept;
  way_t        [     BANKS-1:0]               drain_way;
  logic                                       drain_hold_q;
  line_event_t                                merge_line;
  way_t                                       merge_way;
  logic        [  NUM_WAYS-1:0]               coh_wants_way;
  logic        [  NUM_WAYS-1:0]               coh_wants_group;
  logic        [     BANKS-1:0]               merge_valid;
  logic        [     BANKS-1:0][WayIdxW-1:0]  merge_group;

  // Coherence port
  logic                                       coh_lookup_active;
  set_idx_t                                   coh_lookup_set;
  mesi_e       [  NUM_WAYS-1:0]               coh_state;
  logic                                       coh_update_valid;
  set_idx_t                                   coh_update_set;
  way_t                                       coh_update_way;
  mesi_e                                      coh_update_state;
  logic                                       coh_read;
  way_t                                       coh_read_way;
  bank_row_t                                  coh_read_row;
  logic                                       coh_read_go;
  line_event_t                                coh_line_lost;

  // Victim select
  logic        [  NUM_WAYS-1:0]               victim_invalid;
  logic        [   LruBits-1:0]               victim_lru;
  logic        [  NUM_WAYS-1:0]               victim_busy;
  logic        [  NUM_WAYS-1:0]               victim_eligible;

  // Ways of the lines that a drain or an AMO holds
  logic                                       sb_track_valid_q;
  line_addr_t                                 sb_track_line_q;
  way_t                                       sb_track_way_q;
  logic                                       amo_track_valid_q;
  line_addr_t                                 amo_track_line_q;
  way_t                                       amo_track_way_q;
  line_event_t [     BANKS-1:0]               line_write_q;

  // SB entry that has written some of its words and not all
  line_event_t                                sb_open_q;
  line_event_t                                sb_open_d;
  logic        [SB_SNOOP_WAITS-1:0]           drain_stop_valid;
  set_idx_t    [SB_SNOOP_WAITS-1:0]           drain_stop_set;
  way_t        [SB_SNOOP_WAITS-1:0]           drain_stop_way;
  logic        [         BANKS-1:0]           drain_stopped;
  logic        [         BANKS-1:0]           drain_stop_hit;
  logic        [         BANKS-1:0]           blocked_if_open;
  logic        [         BANKS-1:0]           blocked_if_new;
  logic        [         BANKS-1:0]           drain_under_way;
  logic        [         BANKS-1:0]           drain_in_lookup;
  logic                                       snoop_stop_any;
  logic                                       lost_open_line;
  logic                                       open_continues;
  logic                                       open_stale;
  logic        [    DrainRanks-1:0]           drain_ranks;
  logic        [$clog2(DrainRanks)-1:0]       drain_first_rank;
  logic                                       snoop_on_busy_line;

  // Open the ready outputs one cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe
    sfl_dcache_load_pipe #(
      .NUM_WAYS(NUM_WAYS)
    ) u_pipe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .kill_valid_i     (kill_valid_i),
      .kill_i           (kill_i),
      .tag_read_valid_i (tag_rd_valid_i[pipe]),
      .tag_read_row_i   (tag_rd_index_i[pipe]),
      .tag_write_valid_i(tag_write_valid),
      .tag_write_set_i  (tag_write_set),
      .tag_write_way_i  (tag_write_way),
      .tag_write_tag_i  (tag_write_tag),
      .e3_i             (e3_i[pipe]),
      .lookup_row_o     (lookup_row[pipe]),
      .way_valid_i      (lookup_valid[pipe]),
      .read_o           (load_read[pipe]),
      .read_way_o       (load_way[pipe]),
      .read_bank_o      (load_bank[pipe]),
      .read_row_o       (load_row[pipe]),
      .conflict_i       (load_conflict[pipe]),
      .touch_valid_o    (touch_valid[pipe]),
      .touch_set_o      (touch_set[pipe]),
      .touch_way_o      (touch_way[pipe]),
      .rdata_i          (rdata),
      .sq_fwd_i         (sq_fwd_i[pipe]),
      .sb_fwd_i         (sb_fwd_i[pipe]),
      .split_data_i     (split_data_i[pipe]),
      .prefetch_write_i (prefetch_write_i[pipe]),
      .miss_valid_o     (miss_valid_o[pipe]),
      .miss_req_o       (miss_req_o[pipe]),
      .miss_rsp_i       (miss_rsp_i[pipe]),
      .ld_result_o      (ld_result_o[pipe]),
      .ld_wb_valid_o    (ld_wb_valid_o[pipe]),
      .ld_wb_o          (ld_wb_o[pipe])
    );
  end

  // Give the older load by LQ position the shared macro
  assign load0_older = lq_ptr_older(e3_i[0].req.lq_ptr, e3_i[1].req.lq_ptr);

  // Offer an AMO word write alone and urgent, ahead of the store buffer
  always_comb begin
    array_wr = drain_i;
    if (amo_wr_i.valid) begin
      array_wr        = '0;
      array_wr.urgent = 1'b1;
      array_wr.word[amo_wr_i.word[BANK_W-1:0]] = amo_wr_i;
    end

    // Select the line and data by the bank of the AMO word alone. Only the
    // fields that the accept reads follow the AMO valid, which keeps its
    // fanout, and so its buffer tree, small.
    for (int bank = 0; bank < BANKS; bank++) begin
      if (amo_wr_i.valid && (amo_wr_i.word[BANK_W-1:0] == BANK_W'(bank))) begin
        array_wr.word[bank].line = amo_wr_i.line;
        array_wr.word[bank].data = amo_wr_i.data;
      end else begin
        array_wr.word[bank].line = drain_i.word[bank].line;
        array_wr.word[bank].data = drain_i.word[bank].data;
      end
    end
  end

  // Build both accept ports apart from the data module's own accept. That
  // one drives the macros and the merge registers, and its buffer tree would
  // lie on the port path. The logic of this module reads drain_taken.
  logic [BANKS-1:0] drain_taken;
  assign drain_taken = amo_wr_i.valid ? '0 : array_accept;

  // Find the lowest rank of the offer. While an entry is open, its words are
  // that rank: rank 0 of a new offer, or the first entry of refused words,
  // which keep the ranks they were offered with.
  always_comb begin
    drain_ranks = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (drain_i.word[bank].valid) begin
        drain_ranks[drain_i.word[bank].rank] = 1'b1;
      end
    end
    drain_first_rank = '0;
    for (int rank = DrainRanks - 1; rank >= 0; rank--) begin
      if (drain_ranks[rank]) begin
        drain_first_rank = $clog2(DrainRanks)'(rank);
      end
    end
  end

  // Hold drains off a set while the coherence port decides on it
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_drain
    logic in_lookup_set;
    logic in_lost_set;

    // Name the remaining words of the open entry
    assign drain_under_way[bank] = sb_open_q.valid && in_first_rank(drain_i.word, bank)
                                   && (drain_i.word[bank].line == sb_open_q.line) && !amo_wr_i.valid;

    // Find a wait register on the word's set and way, and a snoop that stops
    // entries from starting
    always_comb begin
      drain_stop_hit[bank] = 1'b0;
      for (int w = 0; w < SB_SNOOP_WAITS; w++) begin
        if (drain_stop_valid[w] && (drain_i.word[bank].line[SET_W-1:0] == drain_stop_set[w])
            && (drain_i.word[bank].way == drain_stop_way[w])) begin
          drain_stop_hit[bank] = 1'b1;
        end
      end
    end

    always_comb begin
      drain_stopped[bank] = snoop_stop_any && !drain_under_way[bank];
      if (drain_stop_hit[bank]) begin
        drain_stopped[bank] = 1'b1;
      end
    end

    // Let the open entry write through lookups and line losses of other
    // lines in its set. A lookup never takes the open line, because the busy
    // line sends every such lookup back.
    assign drain_in_lookup[bank] = coh_lookup_active && in_lookup_set;

    // Hold drains off the set of a lost line for one more cycle, because the
    // SB learns of the loss only from line_lost and may still offer the line.
    // This stands in for a look at the line state, which is too slow for the
    // accept.
    assign drain_lost[bank] = line_lost_o[0].valid
                              && in_lost_set
                              && !(drain_under_way[bank] && !lost_open_line);

    // Let the AMO word through every lookup and line loss. The line lock
    // sends back every lookup that would change the locked line, and a
    // refusal for lookups of other lines would stretch the lock past its 12
    // cycles while snoops keep coming.
    assign drain_blocked[bank] = !amo_wr_i.valid && ((drain_in_lookup[bank] && !drain_under_way[bank])
                                                     || drain_lost[bank] || drain_stopped[bank]);

    // Give the accept port the block of a word both for a write under way
    // and for one that is not. The port takes the under-way term last.
    assign blocked_if_open[bank] = (line_lost_o[0].valid && in_lost_set && lost_open_line)
                                   || drain_stop_hit[bank];
    assign blocked_if_new[bank]  = drain_in_lookup[bank] || (line_lost_o[0].valid && in_lost_set)
                                   || snoop_stop_any || drain_stop_hit[bank];

    set_idx_t word_set;

    assign word_set = drain_i.word[bank].line[SET_W-1:0];
    assign in_lookup_set = word_set == coh_lookup_set;
    assign in_lost_set = word_set == line_lost_o[0].line[SET_W-1:0];

    // Name the word's set and way for the line state
    assign drain_set[bank] = array_wr.word[bank].line[SET_W-1:0];
    assign drain_way[bank] = array_wr.word[bank].way;
  end

  // Stop every entry that has not begun writing while a snoop nears the end
  // of its budget, so that no write started then delays the snoop's line read.
  always_comb begin
    snoop_stop_any = 1'b0;
    for (int s = 0; s < SNOOP_MAX; s++) begin
      snoop_stop_any = snoop_stop_any || snoop_stop_i[s].valid;
    end
  end

  // The open entry's line is never lost while it writes, so this compare
  // only keeps the rule that no word meets the loss of its own line
  assign lost_open_line = line_lost_o[0].line == sb_open_q.line;

  // Tell whether no valid word of the offer has a lower rank than this one.
  // The pairwise compares stand in for drain_first_rank, which is too slow
  // for the accept.
  function automatic logic in_first_rank(drain_word_t [BANKS-1:0] words, int unsigned bank);
    in_first_rank = 1'b1;
    for (int other = 0; other < BANKS; other++) begin
      if (words[other].valid && (words[other].rank < words[bank].rank)) begin
        in_first_rank = 1'b0;
      end
    end
  endfunction

  // Find a held snoop on the line of the busy SB entry
  always_comb begin
    snoop_on_busy_line = 1'b0;
    for (int s = 0; s < SNOOP_MAX; s++) begin
      if (snoop_wait_i[s].valid && (snoop_wait_i[s].line == sb_busy_line_i.line)) begin
        snoop_on_busy_line = 1'b1;
      end
    end
  end

  // Give the drain priority over loads once a coherence request has found
  // the set of the busy SB entry or a snoop waits on its line, until that
  // entry is finished
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_hold_q <= 1'b0;
    end else begin
      drain_hold_q <= sb_busy_line_i.valid && (drain_hold_q || snoop_on_busy_line || (coh_lookup_active
                      && (sb_busy_line_i.line[SET_W-1:0] == coh_lookup_set)));
    end
  end

  sfl_dcache_data #(
    .NUM_WAYS(NUM_WAYS)
  ) u_data (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .active_i       (active_q),
    .fill_valid_i   (fill_wr_valid_i),
    .fill_i         (fill_wr_i),
    .coh_read_i     (coh_read),
    .coh_way_i      (coh_read_way),
    .coh_row_i      (coh_read_row),
    .coh_read_go_o  (coh_read_go),
    .coh_rdata_o    (coh_rdata),
    .drain_i        (array_wr),
    .drain_hold_i   (drain_hold_q),
    .drain_accept_o (array_accept),
    .coh_wants_way_o(coh_wants_way),
    .coh_wants_group_o(coh_wants_group),
    .merge_valid_o  (merge_valid),
    .merge_group_o  (merge_group),
    .drain_blocked_i(drain_blocked),
    .drain_under_way_i(drain_under_way),
    .merge_line_o   (merge_line),
    .merge_way_o    (merge_way),
    .load_read_i    (load_read),
    .load_way_i     (load_way),
    .load_bank_i    (load_bank),
    .load_row_i     (load_row),
    .load0_older_i  (load0_older),
    .load_conflict_o(load_conflict),
    .rdata_o        (rdata)
  );

  sfl_dcache_accept_port #(
    .NUM_WAYS(NUM_WAYS)
  ) u_accept_port (
    .active_i         (active_q),
    .drain_i          (drain_i),
    .drain_hold_i     (drain_hold_q),
    .under_way_i      (drain_under_way),
    .blocked_if_open_i(blocked_if_open),
    .blocked_if_new_i (blocked_if_new),
    .amo_wr_i         (amo_wr_i),
    .fill_valid_i     (fill_wr_valid_i),
    .fill_way_i       (fill_wr_i.way),
    .fill_beat_i      (fill_wr_i.beat),
    .coh_wants_way_i  (coh_wants_way),
    .coh_wants_group_i(coh_wants_group),
    .merge_valid_i    (merge_valid),
    .merge_group_i    (merge_group),
    .load_way_i       (load_way),
    .load_bank_i      (load_bank),
    .load_row_i       (load_row),
    .drain_accept_o   (drain_accept_o),
    .amo_wr_ready_o   (amo_wr_ready_o)
  );

  sfl_dcache_state #(
    .NUM_WAYS(NUM_WAYS)
  ) u_state (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .load_row_i        (lookup_row),
    .load_valid_o      (lookup_valid),
    .coh_set_i         (coh_lookup_set),
    .coh_state_o       (coh_state),
    .coh_update_i      (coh_update_valid),
    .coh_update_set_i  (coh_update_set),
    .coh_update_way_i  (coh_update_way),
    .coh_update_state_i(coh_update_state),
    .fill_valid_i      (fill_wr_valid_i),
    .fill_i            (fill_wr_i),
    .install_valid_i   (install_valid_i),
    .install_i         (install_i),
    .drain_set_i       (drain_set),
    .drain_way_i       (drain_way),
    .drain_owned_o     (drain_owned),
    .drain_write_i     (array_accept),
    .touch_valid_i     (touch_valid),
    .touch_set_i       (touch_set),
    .touch_way_i       (touch_way),
    .victim_set_i      (victim_set_i),
    .victim_invalid_o  (victim_invalid),
    .victim_lru_o      (victim_lru)
  );

  sfl_dcache_coh #(
    .NUM_WAYS(NUM_WAYS)
  ) u_coh (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .active_i         (active_q),
    .req_valid_i      (coh_req_valid_i),
    .req_ready_o      (coh_req_ready_o),
    .req_i            (coh_req_i),
    .snoop_urgent_i   (snoop_urgent_i),
    .rsp_valid_o      (coh_rsp_valid_o),
    .rsp_o            (coh_rsp_o),
    .sb_busy_line_i   (sb_busy_line_i),
    .amo_busy_line_i  (amo_busy_line_i),
    .amo_lock_i       (amo_lock_i),
    .merge_line_i     (merge_line),
    .sb_open_i        (sb_open_q),
    .line_write_i     (line_write_q),
    .drain_stop_valid_o(drain_stop_valid),
    .drain_stop_set_o (drain_stop_set),
    .drain_stop_way_o (drain_stop_way),
    .writing_o        (writing_o),
    .mshr_busy_ways_i (mshr_busy_ways_i),
    .lookup_active_o  (coh_lookup_active),
    .lookup_set_o     (coh_lookup_set),
    .state_i          (coh_state),
    .update_valid_o   (coh_update_valid),
    .update_set_o     (coh_update_set),
    .update_way_o     (coh_update_way),
    .update_state_o   (coh_update_state),
    .tag_write_valid_o(tag_write_valid),
    .tag_write_set_o  (tag_write_set),
    .tag_write_way_o  (tag_write_way),
    .tag_write_tag_o  (tag_write_tag),
    .read_o           (coh_read),
    .read_way_o       (coh_read_way),
    .read_row_o       (coh_read_row),
    .read_go_i        (coh_read_go),
    .rdata_i          (coh_rdata),
    .line_lost_o      (coh_line_lost)
  );

  assign mshr_busy_set_o = coh_lookup_set;

  // Only the coherence port loses lines, so the second event slot stays idle
  assign line_lost_o[0] = coh_line_lost;
  assign line_lost_o[1] = '0;

  // Remember the way of the draining line and of the line the AMO holds. Of
  // the words written in one cycle, the entry that may be left partly written
  // is the highest rank under TSO and rank 0 under RVWMO, where later ranks go
  // only whole. The bank order is worked out from the offer alone, so that the
  // accept only masks it.
  logic       [BANKS-1:0][     1:0] track_rank;
  logic       [BANKS-1:0][BANKS-1:0] track_beaten_by;
  logic       [BANKS-1:0]            track_pick;
  line_addr_t                        track_line;
  way_t                              track_way;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      track_rank[bank] = drain_i.word[bank].rank;
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int other = 0; other < BANKS; other++) begin
        track_beaten_by[bank][other] = (other != bank) && (drain_i.in_order
            ? ((track_rank[other] > track_rank[bank])
               || ((track_rank[other] == track_rank[bank]) && (other > bank)))
            : ((track_rank[other] < track_rank[bank])
               || ((track_rank[other] == track_rank[bank]) && (other < bank))));
      end
    end
  end

  always_comb begin
    track_line = '0;
    track_way  = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      track_pick[bank] = drain_taken[bank] && ((track_beaten_by[bank] & drain_taken) == '0);
      if (track_pick[bank]) begin
        track_line = track_line | drain_i.word[bank].line;
        track_way  = track_way | drain_i.word[bank].way;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_track_valid_q  <= 1'b0;
      sb_track_line_q   <= '0;
      sb_track_way_q    <= '0;
      amo_track_valid_q <= 1'b0;
      amo_track_line_q  <= '0;
      amo_track_way_q   <= '0;
    end else begin
      if (drain_taken != '0) begin
        sb_track_valid_q <= 1'b1;
        sb_track_line_q  <= track_line;
        sb_track_way_q   <= track_way;
      end
      if (coh_rsp_valid_o && (coh_rsp_o.client == COH_CLIENT_AMO) && coh_rsp_o.hit
          && !coh_rsp_o.retry) begin
        amo_track_valid_q <= 1'b1;
        amo_track_line_q  <= coh_rsp_o.line;
        amo_track_way_q   <= coh_rsp_o.way;
      end
    end
  end

  // Report the lines of the words written into the arrays, so that the
  // MSHRs can end the after-fill hold of an owner that has started writing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_write_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        line_write_q[bank].valid <= array_accept[bank];
        line_write_q[bank].line  <= array_wr.word[bank].line;
      end
    end
  end

  assign line_write_o = line_write_q;

  // Follow the partly written SB entry. It is the lowest rank of the offer
  // while it lasts, and an entry ends once its last offer is taken whole.
  always_comb begin
    logic [DrainRanks-1:0] rank_any;
    logic [DrainRanks-1:0] rank_all;
    logic [DrainRanks-1:0] rank_last;
    line_addr_t [DrainRanks-1:0] rank_line;
    rank_any  = '0;
    rank_all  = '1;
    rank_last = '0;
    rank_line = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (drain_i.word[bank].valid) begin
        rank_line[drain_i.word[bank].rank] = drain_i.word[bank].line;
        if (drain_taken[bank]) begin
          rank_any[drain_i.word[bank].rank] = 1'b1;
        end else begin
          rank_all[drain_i.word[bank].rank] = 1'b0;
        end
        if (drain_i.word[bank].last) begin
          rank_last[drain_i.word[bank].rank] = 1'b1;
        end
      end
    end

    // Drop an open entry that the offer no longer leads with, because the
    // store buffer has finished or dropped it
    open_stale      = (drain_ranks != '0) && (rank_line[drain_first_rank] != sb_open_q.line);
    open_continues  = sb_open_q.valid && !open_stale
                      && !(rank_any[drain_first_rank] && rank_all[drain_first_rank]
                           && rank_last[drain_first_rank]);
    sb_open_d.valid = sb_open_q.valid && !open_stale && !rank_any[drain_first_rank];
    sb_open_d.line  = sb_open_q.line;
    for (int rank = 0; rank < DrainRanks; rank++) begin
      if (rank_any[rank] && !(rank_all[rank] && rank_last[rank])) begin
        sb_open_d.valid = 1'b1;
        sb_open_d.line  = rank_line[rank];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_open_q <= '0;
    end else begin
      sb_open_q <= sb_open_d;
    end
  end

  // Keep busy lines out of victim selection
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_busy
    assign victim_busy[way] =
        (sb_busy_line_i.valid && sb_track_valid_q && (sb_track_line_q == sb_busy_line_i.line)
         && (sb_track_line_q[SET_W-1:0] == victim_set_i) && (sb_track_way_q == way_t'(way)))
        || (amo_busy_line_i.valid && amo_track_valid_q
            && (amo_track_line_q == amo_busy_line_i.line)
            && (amo_track_line_q[SET_W-1:0] == victim_set_i) && (amo_track_way_q == way_t'(way)))
        || (merge_line.valid && (merge_line.line[SET_W-1:0] == victim_set_i)
            && (merge_way == way_t'(way)));
  end

  assign victim_eligible = active_cfg_i.way_enable[NUM_WAYS-1:0] & ~victim_exclude_i[NUM_WAYS-1:0]
                           & ~victim_busy;

  sfl_dcache_victim #(
    .NUM_WAYS(NUM_WAYS)
  ) u_victim (
    .eligible_i(victim_eligible),
    .invalid_i (victim_invalid),
    .lru_i     (victim_lru),
    .way_o     (victim_way_o),
    .found_o   (victim_found_o)
  );

  // Inputs that the cache does not use
  logic unused_inputs;
  assign unused_inputs = ^{active_cfg_i, victim_exclude_i, e3_i[LOAD_PIPES]};

  // Checks
  `SFL_ASSERT_INIT(a_ways_in_range, (NUM_WAYS >= 2) && (NUM_WAYS <= WAYS_MAX))
  `SFL_ASSERT(a_no_ready_in_reset_exit, !active_q |-> ((drain_accept_o == '0) && (coh_req_ready_o == '0)))
  `SFL_ASSERT(a_amo_word_whole, amo_wr_i.valid |-> ((amo_wr_i.mask == '1) && amo_wr_i.last
                                                    && (amo_wr_i.rank == '0)))
  `SFL_ASSERT(a_victim_in_mask, victim_found_o |-> victim_eligible[victim_way_o[WayIdxW-1:0]])
  `SFL_ASSERT(a_line_lost_one_slot, !line_lost_o[1].valid)
  `SFL_ASSERT(a_accept_owned_line, (array_accept & ~drain_owned) == '0)
  `SFL_ASSERT(a_amo_ready_written,
              amo_wr_ready_o == (amo_wr_i.valid && array_accept[amo_wr_i.word[BANK_W-1:0]]))
  `SFL_ASSERT(a_accept_port_taken, drain_accept_o == drain_taken)

  // Check that only the macros refuse the AMO word and that no lookup
  // changes its line while it is offered
  `SFL_ASSERT(a_amo_word_macro_refusal, amo_wr_i.valid && !amo_wr_ready_o
                                        |-> coh_read || fill_wr_valid_i || merge_line.valid)
  `SFL_ASSERT(a_amo_line_kept, amo_wr_i.valid && coh_update_valid
                               |-> !((coh_update_set == amo_wr_i.line[SET_W-1:0])
                                     && (coh_update_way == amo_wr_i.way)))
  `SFL_ASSERT(a_amo_line_not_lost, amo_wr_i.valid && line_lost_o[0].valid
                                   |-> (line_lost_o[0].line != amo_wr_i.line))
  `SFL_ASSERT_ONEHOT0(a_one_track_pick, track_pick)
  `SFL_ASSERT(a_track_pick_on_accept, (drain_accept_o != '0) |-> (track_pick != '0))

  // Check the length of a write under way. The open entry has its last words
  // taken within 3 cycles after its first word or after the last fill beat,
  // whichever is later, and a held merge waits only for fill beats, so the
  // write ends by 5 cycles after that point.
`ifndef SYNTHESIS
  localparam int unsigned OpenCycles = 3;

  logic [2:0] open_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_age_q <= '0;
    end else if ((sb_open_d.valid && !open_continues) || fill_wr_valid_i) begin
      open_age_q <= 3'd1;
    end else if (open_age_q != '1) begin
      open_age_q <= open_age_q + 3'd1;
    end
  end

  `SFL_ASSERT(a_write_under_way_ends, sb_open_q.valid |-> (32'(open_age_q) <= OpenCycles))
`endif

  // Check that only the open entry writes in a lookup of its set or while a
  // snoop stops new entries, and that no drain word meets the loss of its
  // line
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_loss_checks
    `SFL_ASSERT(a_no_accept_in_lookup, drain_in_lookup[bank] && drain_accept_o[bank] |-> drain_under_way[bank])
    `SFL_ASSERT(a_no_start_in_stop, snoop_stop_any && drain_accept_o[bank] |-> drain_under_way[bank])
    `SFL_ASSERT(a_first_rank_word,
                drain_i.word[bank].valid |-> (in_first_rank(drain_i.word, bank)
                                              == (drain_i.word[bank].rank == drain_first_rank)))
    `SFL_ASSERT(a_under_way_on_open_line, drain_under_way[bank] && drain_i.word[bank].valid
                                          |-> (drain_i.word[bank].line == sb_open_q.line))
    `SFL_ASSERT(a_no_accept_of_lost_line,
                line_lost_o[0].valid && drain_accept_o[bank] |-> (drain_i.word[bank].line
                                                                  != line_lost_o[0].line))
  end

  // Reject way counts outside the supported range
  if ((NUM_WAYS < 4) || (NUM_WAYS > 8)) begin : g_bad_ways
    $error("sfl_dcache: NUM_WAYS must be 4 to 8");
  end

endmodule
