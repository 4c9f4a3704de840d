// Store buffer drain offer
module sfl_sb_drain
  import sfl_pkg::*;
(
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  logic                                          tso_i,
  input  sb_idx_t                                       head_idx_i,
  input  logic         [  SB_DEPTH-1:0]                 valid_i,
  input  logic         [  SB_DEPTH-1:0]                 owned_i,
  input  logic         [  SB_DEPTH-1:0]                 oldest_epoch_i,
  input  logic         [  SB_DEPTH-1:0]                 partial_i,
  input  logic         [  SB_DEPTH-1:0][LINE_WORDS-1:0] pending_i,
  input  logic         [  SB_DEPTH-1:0][  SB_DEPTH-1:0] order_wait_i,
  input  line_addr_t   [  SB_DEPTH-1:0]                 line_i,
  input  way_t         [  SB_DEPTH-1:0]                 way_i,
  input  line_mask_t   [  SB_DEPTH-1:0]                 mask_i,
  input  line_data_t   [  SB_DEPTH-1:0]                 data_i,
  input  logic                                          joined_valid_i,
  input  sb_idx_t                                       joined_idx_i,
  input  logic         [LINE_WORDS-1:0]                 joined_words_i,
  input  logic                                          urgent_i,
  input  logic                                          drain_wait_i,
  output drain_write_t                                  drain_o,
  input  logic         [     BANKS-1:0]                 accept_i,
  output logic         [  SB_DEPTH-1:0][LINE_WORDS-1:0] accepted_o,
  output logic         [  SB_DEPTH-1:0]                 offered_o,
  output logic                                          offer_any_o,
  output logic                                          first_valid_o,
  output line_addr_t                                    first_line_o
);

  `include "sfl_assert.svh"

  localparam int unsigned Ranks = 4;
  localparam int unsigned WordIdxW = $clog2(LINE_WORDS);
  localparam int unsigned RankW = $clog2(Ranks);

  typedef logic [SB_DEPTH-1:0] entry_vec_t;
  typedef logic [LINE_WORDS-1:0] word_vec_t;
  typedef logic [WordIdxW-1:0] word_idx_t;
  typedef logic [RankW-1:0] rank_t;

  // Offered word of one bank, held for the cycle it is presented
  typedef struct packed {
    logic       valid;
    entry_vec_t entry;
    logic       upper;
    rank_t      rank;
    logic       last;
    line_addr_t line;
    way_t       way;
  } slot_t;

  typedef slot_t [BANKS-1:0] offer_t;
  typedef word_vec_t [SB_DEPTH-1:0] entry_words_t;

  // Mark the words of the given banks in their entries
  function automatic entry_words_t words_by_entry(offer_t offer, logic [BANKS-1:0] banks);
    entry_words_t words;
    words = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int i = 0; i < SB_DEPTH; i++) begin
        if (banks[bank] && offer[bank].entry[i]) begin
          words[i][{offer[bank].upper, BANK_W'(bank)}] = 1'b1;
        end
      end
    end
    return words;
  endfunction

  // List the entries of the given banks
  function automatic entry_vec_t entries_of(offer_t offer, logic [BANKS-1:0] banks);
    entry_vec_t entries;
    entries = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (banks[bank]) begin
        entries = entries | offer[bank].entry;
      end
    end
    return entries;
  endfunction

  // Find the bank of the lowest rank among the given banks, the highest bank
  // on a tie
  function automatic bank_idx_t first_bank(offer_t offer, logic [BANKS-1:0] banks);
    bank_idx_t first;
    first = '0;
    for (int rank = Ranks - 1; rank >= 0; rank--) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (banks[bank] && (offer[bank].rank == rank_t'(rank))) begin
          first = bank_idx_t'(bank);
        end
      end
    end
    return first;
  endfunction

  // Offer with what its presentation needs, built from registers alone
  typedef struct packed {
    offer_t           slot;
    entry_vec_t       entries;
    entry_vec_t       whole;
    logic             owned;
    logic             joined_outside;
    logic [BANKS-1:0] last;
  } variant_t;

  // Complete an offer variant. A store that joined the entry in the choosing
  // cycle and wrote a word outside the offer keeps the entry from finishing,
  // because only bytes of a presented word are read with it.
  function automatic variant_t finish_variant(offer_t slots, entry_vec_t entries, entry_vec_t whole,
                                              entry_vec_t owned, logic joined,
                                              entry_vec_t joined_entry, word_vec_t joined_words);
    variant_t   variant;
    word_vec_t  offered;
    entry_vec_t kept_whole;
    variant.slot    = slots;
    variant.entries = entries;
    variant.whole   = whole;
    variant.owned   = (entries & ~owned) == '0;

    offered         = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (slots[bank].valid && ((slots[bank].entry & joined_entry) != '0)) begin
        offered[{slots[bank].upper, BANK_W'(bank)}] = 1'b1;
      end
    end
    variant.joined_outside = joined && ((joined_words & ~offered) != '0);

    kept_whole = whole & ~(variant.joined_outside ? joined_entry : '0);
    for (int bank = 0; bank < BANKS; bank++) begin
      variant.last[bank] = (slots[bank].entry & kept_whole) != '0;
    end
    return variant;
  endfunction

  // Read the data and mask words that an offer names
  function automatic xdata_t [BANKS-1:0] data_of(offer_t slots, line_data_t [SB_DEPTH-1:0] data);
    xdata_t [BANKS-1:0] words;
    words = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int i = 0; i < SB_DEPTH; i++) begin
        if (slots[bank].entry[i]) begin
          words[bank] = words[bank] | data[i][{slots[bank].upper, BANK_W'(bank)}*XLEN+:XLEN];
        end
      end
    end
    return words;
  endfunction

  function automatic byte_mask_t [BANKS-1:0] mask_of(offer_t slots,
                                                     line_mask_t [SB_DEPTH-1:0] mask);
    byte_mask_t [BANKS-1:0] words;
    words = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int i = 0; i < SB_DEPTH; i++) begin
        if (slots[bank].entry[i]) begin
          words[bank] = words[bank] | mask[i][{slots[bank].upper, BANK_W'(bank)}*WORD_BYTES+:WORD_BYTES];
        end
      end
    end
    return words;
  endfunction

  slot_t      [BANKS-1:0] next_q;
  slot_t      [BANKS-1:0] next_d;
  entry_vec_t             next_entries_q;
  entry_vec_t             next_entries_d;
  entry_vec_t             next_whole_q;
  entry_vec_t             next_whole_d;
  slot_t      [BANKS-1:0] retry_q;
  slot_t      [BANKS-1:0] retry_d;
  entry_vec_t             retry_entries_q;
  entry_vec_t             retry_entries_d;
  entry_vec_t             retry_whole_q;
  entry_vec_t             retry_whole_d;
  entry_vec_t             retry_first_q;
  entry_vec_t             retry_first_d;
  rank_t                  retry_rank_q;
  rank_t                  retry_rank_d;
  logic                   all_taken_q;
  logic                   retried_q;
  logic                   urgent_q;
  logic                   joined_q;
  entry_vec_t             joined_entry_q;
  word_vec_t              joined_words_q;

  // Present the chosen offer only after a fully accepted one, because it was
  // chosen as if every word of the previous offer had been written. After a
  // refusal, present the refused words once more, and after a second refusal
  // present nothing for a cycle, so that the next offer is chosen from the
  // real state. The refused words of an entry that has begun to write are
  // presented again in every cycle instead, because the data cache refuses
  // them only for fill beats and held merges and the write must end within
  // its bound. Drop the offer whole if one of its entries lost the line
  // meanwhile, so that under TSO a later entry never goes ahead of it.
  slot_t      [BANKS-1:0] slot;
  entry_vec_t             slot_entries;
  entry_vec_t             slot_whole;
  logic                   present;
  logic                   retry_started;
  logic                   joined_outside;
  logic       [BANKS-1:0] live;
  logic       [BANKS-1:0] last;
  entry_vec_t             entry_live;
  entry_vec_t             entry_whole;

  // Fill the banks that a repeated offer leaves free with the chosen words of
  // its first entry, when that entry is the one the chosen offer continues
  slot_t      [BANKS-1:0] repeat_slot;
  logic       [BANKS-1:0] extend;
  logic                   clash;
  entry_vec_t             repeat_whole;

  always_comb begin
    repeat_slot = retry_q;
    clash       = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      extend[bank] = next_q[bank].valid && ((next_q[bank].entry & retry_first_q) != '0);
      if (extend[bank] && retry_q[bank].valid) begin
        clash = 1'b1;
      end else if (extend[bank]) begin
        repeat_slot[bank]      = next_q[bank];
        repeat_slot[bank].rank = retry_rank_q;
      end
    end
    repeat_whole = retry_whole_q;
    if ((extend != '0) && !clash) begin
      repeat_whole = repeat_whole | (retry_first_q & next_whole_q);
    end
  end

  // Keep the partly written entry on the banks in every cycle. The chosen
  // offer continues it at rank 0, so only that rank is presented when a later
  // entry of the chosen offer lost its line, or when a repeated offer leaves
  // the entry out. The second happens when a store joined the entry in the
  // choosing cycle, every presented word of it was taken, and a later rank
  // was refused. A repeated offer of the entry's refused words likewise drops
  // its later ranks when one of them lost its line. The dropped ranks are
  // chosen again from the entries.
  slot_t    [BANKS-1:0] lead_slot;
  slot_t    [BANKS-1:0] first_slot;
  logic                 next_lead;
  logic                 retry_lead;
  logic                 first_only;
  variant_t             next_variant;
  variant_t             lead_variant;
  variant_t             first_variant;
  variant_t             repeat_variant;
  variant_t             chosen;
  variant_t             repeated;
  variant_t             offer;

  always_comb begin
    lead_slot  = next_q;
    first_slot = repeat_slot;
    for (int bank = 0; bank < BANKS; bank++) begin
      lead_slot[bank].valid  = next_q[bank].valid && (next_q[bank].rank == '0);
      first_slot[bank].valid = repeat_slot[bank].valid && (repeat_slot[bank].rank == retry_rank_q);
    end
  end

  assign next_lead  = (partial_i != '0) && ((next_entries_q & ~owned_i) != '0);
  assign retry_lead = (partial_i & ~retry_first_q) != '0;
  assign first_only = retry_started && ((retry_entries_q & ~owned_i) != '0);

  // Build each variant from registers, so that the lead rule only selects
  always_comb begin
    next_variant = finish_variant(next_q, next_entries_q, next_whole_q, owned_i, joined_q,
                                  joined_entry_q, joined_words_q);
    lead_variant = finish_variant(
      lead_slot,
      next_entries_q & partial_i,
      next_whole_q & partial_i,
      owned_i,
      joined_q,
      joined_entry_q,
      joined_words_q
    );
    first_variant = finish_variant(
      first_slot,
      retry_first_q,
      repeat_whole & retry_first_q,
      owned_i,
      joined_q,
      joined_entry_q,
      joined_words_q
    );
    repeat_variant = finish_variant(repeat_slot, retry_entries_q, repeat_whole, owned_i, joined_q,
                                    joined_entry_q, joined_words_q);
  end

  // Select the variant
  always_comb begin
    chosen   = next_lead ? lead_variant : next_variant;

    repeated = repeat_variant;
    if (retry_lead) begin
      repeated = lead_variant;
    end else if (first_only) begin
      repeated = first_variant;
    end

    offer = all_taken_q ? chosen : repeated;
  end

  assign slot = offer.slot;
  assign slot_entries = offer.entries;
  assign slot_whole = offer.whole;
  assign retry_started = (retry_first_q & partial_i) != '0;
  assign joined_outside = offer.joined_outside;
  assign present = (all_taken_q || retry_lead || !retried_q || retry_started) && offer.owned;
  assign entry_live = present ? slot_entries : '0;
  assign entry_whole = present ? (slot_whole & ~(joined_outside ? joined_entry_q : '0)) : '0;
  assign last = present ? offer.last : '0;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      live[bank] = present && slot[bank].valid;
    end
  end

  // Read mask and data at presentation, so a store that joined the entry in
  // the previous cycle is included. Both possible words are read from
  // registers, and only the lead rule picks one, because the lead and first
  // variants name the words of the chosen and repeated offers.
  logic                   from_next;
  xdata_t     [BANKS-1:0] next_data;
  xdata_t     [BANKS-1:0] repeat_data;
  byte_mask_t [BANKS-1:0] next_mask;
  byte_mask_t [BANKS-1:0] repeat_mask;

  assign from_next   = all_taken_q || retry_lead;
  assign next_data   = data_of(next_q, data_i);
  assign repeat_data = data_of(repeat_slot, data_i);
  assign next_mask   = mask_of(next_q, mask_i);
  assign repeat_mask = mask_of(repeat_slot, mask_i);

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      drain_o.word[bank]       = '0;
      drain_o.word[bank].valid = live[bank];
      drain_o.word[bank].line  = slot[bank].line;
      drain_o.word[bank].way   = slot[bank].way;
      drain_o.word[bank].word  = {slot[bank].upper, BANK_W'(bank)};
      drain_o.word[bank].rank  = slot[bank].rank;
      drain_o.word[bank].last  = last[bank];
      drain_o.word[bank].data  = from_next ? next_data[bank] : repeat_data[bank];
      drain_o.word[bank].mask  = from_next ? next_mask[bank] : repeat_mask[bank];
    end
  end

  // Offer only the entries with a word on the banks. A ranked entry that got
  // no bank can still take a store, which it then offers from its mask.
  assign drain_o.urgent   = urgent_q || drain_wait_i;
  assign drain_o.in_order = tso_i;
  assign offered_o        = entries_of(slot, live);
  assign offer_any_o      = live != '0;

  // Name the line of the lowest presented rank
  bank_idx_t first_live_bank;

  assign first_live_bank = first_bank(slot, live);
  assign first_valid_o   = live != '0;
  assign first_line_o    = first_valid_o ? slot[first_live_bank].line : '0;

  // Keep the refused words for the next cycle. A later RVWMO rank that is not
  // whole is dropped, because the arrays never take it; it lost its last mark
  // to a joining store and is chosen again from the entry.
  logic      [BANKS-1:0] retry_banks;
  bank_idx_t             retry_bank;

  always_comb begin
    retry_d = slot;
    for (int bank = 0; bank < BANKS; bank++) begin
      retry_banks[bank] = live[bank] && !accept_i[bank] &&
          (tso_i || (slot[bank].rank == '0) || last[bank]);
      retry_d[bank].valid = retry_banks[bank];
    end
    retry_entries_d = entries_of(slot, retry_banks);
    retry_whole_d   = entry_whole & retry_entries_d;
  end

  always_comb begin
    retry_bank    = first_bank(slot, retry_banks);
    retry_first_d = (retry_banks != '0) ? slot[retry_bank].entry : '0;
    retry_rank_d  = (retry_banks != '0) ? slot[retry_bank].rank : '0;
  end

  // Report accepted words per entry
  assign accepted_o = words_by_entry(slot, live & accept_i);

  // Assume the presented words are written
  entry_words_t presented_words;
  entry_vec_t   gone;
  entry_vec_t   alive;
  entry_vec_t   started;
  entry_vec_t   ready;
  entry_words_t left;

  assign presented_words = words_by_entry(slot, live);

  assign gone    = entry_live & entry_whole;
  assign alive   = valid_i & ~gone;
  assign started = (partial_i | entry_live) & alive;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      left[i]  = pending_i[i] & ~presented_words[i];
      ready[i] = alive[i] && owned_i[i] && (left[i] != '0);
    end
  end

  // Rank TSO entries as consecutive slots from the oldest live one
  entry_vec_t             oldest_pick;
  logic                   oldest_found;
  sb_idx_t                oldest_idx;
  entry_vec_t [Ranks-1:0] tso_pick;
  logic       [Ranks-1:0] tso_ok;

  sfl_bit_pick_from #(
    .N(SB_DEPTH)
  ) u_oldest_pick (
    .vec_i   (alive),
    .start_i (head_idx_i),
    .onehot_o(oldest_pick),
    .found_o (oldest_found)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_oldest_encode (
    .onehot_i(oldest_pick),
    .index_o (oldest_idx)
  );

  for (genvar rank = 0; rank < Ranks; rank++) begin : g_tso_rank
    sb_idx_t idx;

    assign idx            = oldest_idx + sb_idx_t'(rank);
    assign tso_pick[rank] = entry_vec_t'(1) << idx;

    if (rank == 0) begin : g_first
      assign tso_ok[rank] = oldest_found && ready[idx];
    end else begin : g_next
      assign tso_ok[rank] = tso_ok[rank-1] && ready[idx];
    end
  end

  // Rank RVWMO entries of the oldest epoch, the started entry first
  entry_vec_t             candidate;
  entry_vec_t [  Ranks:0] remain;
  entry_vec_t [Ranks-1:0] pick;
  logic       [Ranks-1:0] found;
  entry_vec_t [Ranks-1:0] wmo_pick;
  logic       [Ranks-1:0] wmo_found;
  logic                   any_started;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      candidate[i] = ready[i] && oldest_epoch_i[i] && !started[i] && ((order_wait_i[i] & alive) == '0);
    end
  end

  assign remain[0] = candidate;

  for (genvar rank = 0; rank < Ranks; rank++) begin : g_wmo_pick
    sfl_bit_pick_from #(
      .N(SB_DEPTH)
    ) u_pick (
      .vec_i   (remain[rank]),
      .start_i (head_idx_i),
      .onehot_o(pick[rank]),
      .found_o (found[rank])
    );

    assign remain[rank+1] = remain[rank] & ~pick[rank];
  end

  // Put the started entry ahead of the picks
  assign any_started = started != '0;

  always_comb begin
    for (int rank = 0; rank < Ranks; rank++) begin
      if (!any_started) begin
        wmo_pick[rank]  = pick[rank];
        wmo_found[rank] = found[rank];
      end else if (rank == 0) begin
        wmo_pick[rank]  = started;
        wmo_found[rank] = (started & ready) != '0;
      end else begin
        wmo_pick[rank]  = pick[rank-1];
        wmo_found[rank] = found[rank-1];
      end
    end
  end

  // Give each bank the lowest left word of the first ranked entry that has
  // one there. A later entry follows only entries that are offered whole, and
  // under RVWMO it must fit whole itself, because the arrays take a later
  // RVWMO rank whole or not at all.
  entry_vec_t [Ranks-1:0] rank_pick;
  logic       [Ranks-1:0] rank_ok;
  word_vec_t  [Ranks-1:0] rank_words;
  line_addr_t [Ranks-1:0] rank_line;
  way_t       [Ranks-1:0] rank_way;

  always_comb begin
    for (int rank = 0; rank < Ranks; rank++) begin
      rank_pick[rank]  = tso_i ? tso_pick[rank] : wmo_pick[rank];
      rank_ok[rank]    = tso_i ? tso_ok[rank] : wmo_found[rank];
      rank_words[rank] = '0;
      rank_line[rank]  = '0;
      rank_way[rank]   = '0;
      for (int i = 0; i < SB_DEPTH; i++) begin
        if (rank_pick[rank][i]) begin
          rank_words[rank] = rank_words[rank] | left[i];
          rank_line[rank]  = rank_line[rank] | line_i[i];
          rank_way[rank]   = rank_way[rank] | way_i[i];
        end
      end
    end
  end

  logic [BANKS-1:0] bank_used;
  logic             go;
  logic             whole;

  always_comb begin
    next_d         = '0;
    next_entries_d = '0;
    next_whole_d   = '0;
    bank_used      = '0;
    go             = 1'b1;
    for (int rank = 0; rank < Ranks; rank++) begin
      logic [BANKS-1:0] banks;
      logic [BANKS-1:0] both;
      banks = rank_words[rank][BANKS-1:0] | rank_words[rank][LINE_WORDS-1:BANKS];
      both  = rank_words[rank][BANKS-1:0] & rank_words[rank][LINE_WORDS-1:BANKS];
      whole = ((banks & bank_used) == '0) && (both == '0);
      if (go && rank_ok[rank] && (whole || tso_i || (rank == 0))) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (banks[bank] && !bank_used[bank]) begin
            next_d[bank].valid = 1'b1;
            next_d[bank].entry = rank_pick[rank];
            next_d[bank].upper = !rank_words[rank][bank];
            next_d[bank].rank  = rank_t'(rank);
            next_d[bank].last  = whole;
            next_d[bank].line  = rank_line[rank];
            next_d[bank].way   = rank_way[rank];
          end
        end
        bank_used      = bank_used | banks;
        next_entries_d = next_entries_d | rank_pick[rank];
        if (whole) begin
          next_whole_d = next_whole_d | rank_pick[rank];
        end
        go = whole;
      end else begin
        go = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q          <= '0;
      next_entries_q  <= '0;
      next_whole_q    <= '0;
      retry_q         <= '0;
      retry_entries_q <= '0;
      retry_whole_q   <= '0;
      retry_first_q   <= '0;
      retry_rank_q    <= '0;
      all_taken_q     <= 1'b1;
      retried_q       <= 1'b0;
      urgent_q        <= 1'b0;
      joined_q        <= 1'b0;
      joined_entry_q  <= '0;
      joined_words_q  <= '0;
    end else begin
      next_q          <= next_d;
      next_entries_q  <= next_entries_d;
      next_whole_q    <= next_whole_d;
      retry_q         <= retry_d;
      retry_entries_q <= retry_entries_d;
      retry_whole_q   <= retry_whole_d;
      retry_first_q   <= retry_first_d;
      retry_rank_q    <= retry_rank_d;
      all_taken_q     <= (live & ~accept_i) == '0;
      retried_q       <= !all_taken_q;
      urgent_q        <= urgent_i;
      joined_q        <= joined_valid_i;
      joined_entry_q  <= entry_vec_t'(1) << joined_idx_i;
      joined_words_q  <= joined_words_i;
    end
  end

  // Sink unused pick outputs
  logic unused_picks;
  assign unused_picks = ^{remain[Ranks]};

  // Checks
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_checks
    `SFL_ASSERT_ONEHOT0(a_slot_one_entry, slot[bank].entry)
    `SFL_ASSERT(a_slot_has_entry, slot[bank].valid |-> (slot[bank].entry != '0))
    `SFL_ASSERT(a_live_word_pending, live[bank] |-> ((slot[bank].entry & valid_i) != '0))
  end
  `SFL_ASSERT(a_accept_live, (accept_i & ~live) == '0)
  `SFL_ASSERT_ONEHOT0(a_one_started, started)
  `SFL_ASSERT(
      a_partial_leads,
      (partial_i != '0) |-> (live != '0) && ((slot[first_live_bank].entry & partial_i) != '0))
  `SFL_ASSERT_KNOWN(a_offer_known, {live, all_taken_q, urgent_q})

endmodule
