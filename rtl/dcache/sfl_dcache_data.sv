// Data cache data banks and macro arbiter
module sfl_dcache_data
  import sfl_pkg::*;
#(
  parameter int unsigned NUM_WAYS = 8
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic                                        active_i,
  input  logic                                        fill_valid_i,
  input  fill_write_t                                 fill_i,
  input  logic                                        coh_read_i,
  input  way_t                                        coh_way_i,
  input  bank_row_t                                   coh_row_i,
  output logic                                        coh_read_go_o,
  output xdata_t       [     BANKS-1:0][NUM_WAYS-1:0] coh_rdata_o,
  input  drain_write_t                                drain_i,
  input  logic                                        drain_hold_i,
  output logic         [     BANKS-1:0]               drain_accept_o,
  output logic         [  NUM_WAYS-1:0]               coh_wants_way_o,
  output logic         [  NUM_WAYS-1:0]               coh_wants_group_o,
  output logic         [     BANKS-1:0]               merge_valid_o,
  output logic         [     BANKS-1:0][$clog2(NUM_WAYS)-1:0] merge_group_o,
  input  logic         [     BANKS-1:0]               drain_blocked_i,
  input  logic         [     BANKS-1:0]               drain_under_way_i,
  output line_event_t                                 merge_line_o,
  output way_t                                        merge_way_o,
  input  logic         [LOAD_PIPES-1:0]               load_read_i,
  input  logic         [LOAD_PIPES-1:0][NUM_WAYS-1:0] load_way_i,
  input  bank_idx_t    [LOAD_PIPES-1:0]               load_bank_i,
  input  bank_row_t    [LOAD_PIPES-1:0]               load_row_i,
  input  logic                                        load0_older_i,
  output logic         [LOAD_PIPES-1:0]               load_conflict_o,
  output xdata_t       [     BANKS-1:0][NUM_WAYS-1:0] rdata_o
);

  `include "sfl_assert.svh"

  localparam int unsigned WordIdxW = $clog2(LINE_WORDS);
  localparam int unsigned WayIdxW = $clog2(NUM_WAYS);
  localparam int unsigned HalfWays = NUM_WAYS / 2;
  localparam int unsigned UpperStep = NUM_WAYS - HalfWays;

  // Name the macro group of a half line. Words 0 to 3 of way v sit in group
  // v and words 4 to 7 in group v + UpperStep, wrapped below NUM_WAYS, in
  // bank w[1:0] at row {set, w[2]}. One way thus spreads over eight macros,
  // and ways 0 and 1 share none. At 4 and 8 ways the wrap is written as an
  // XOR, which keeps an adder off the drain accept path.
  function automatic logic [WayIdxW-1:0] group_of(logic [WayIdxW-1:0] way, logic half);
    if (!half) begin
      return way;
    end else if (NUM_WAYS == (1 << WayIdxW)) begin
      return way ^ WayIdxW'(HalfWays);
    end else begin
      return (way >= WayIdxW'(HalfWays)) ? (way - WayIdxW'(HalfWays)) : (way + WayIdxW'(UpperStep));
    end
  endfunction

  // Turn a one-hot way into its one-hot group by the same step
  function automatic logic [NUM_WAYS-1:0] groups_of(logic [NUM_WAYS-1:0] ways, logic half);
    return half ? {ways[HalfWays-1:0], ways[NUM_WAYS-1:HalfWays]} : ways;
  endfunction

  // Drain request fields
  logic                                                      urgent;
  logic       [     BANKS-1:0]                               urgent_accept;
  logic       [     BANKS-1:0]                               load_yield;
  logic       [     BANKS-1:0]                               drain_full;
  logic       [     BANKS-1:0]                               drain_free;
  logic       [     BANKS-1:0]                               drain_partial;
  logic       [     BANKS-1:0]                               merge_pick;
  logic       [     BANKS-1:0]                               merge_take;
  logic       [     BANKS-1:0]                               merge_taken;
  logic       [     BANKS-1:0]                               word_whole;
  logic       [     BANKS-1:0][BANKS-1:0]                    word_waits;
  logic       [     BANKS-1:0]                               partial_below;
  logic       [     BANKS-1:0]                               partial_beside;
  logic       [           3:0]                               rank_partial;
  logic       [  NUM_WAYS-1:0]                               fill_on_way;
  logic       [  NUM_WAYS-1:0]                               coh_wants_way;
  logic       [  NUM_WAYS-1:0]                               write_on_way;
  logic       [  NUM_WAYS-1:0]                               fill_on_group;
  logic       [  NUM_WAYS-1:0]                               coh_on_group;
  logic       [  NUM_WAYS-1:0]                               coh_wants_group;
  logic       [  NUM_WAYS-1:0]                               write_on_group;
  logic       [   WayIdxW-1:0]                               fill_group;
  logic       [   WayIdxW-1:0]                               coh_group;
  logic       [     BANKS-1:0][ WayIdxW-1:0]                 word_group;
  logic                                                      coh_half_q;

  // Merge stage of a partial drain, one word per bank, all of one entry
  logic       [   WayIdxW-1:0]                               merge_way_index;
  logic       [     BANKS-1:0][ WayIdxW-1:0]                 merge_group;
  logic       [     BANKS-1:0]                               merge_valid_q;
  logic                                                      merge_first_q;
  line_addr_t                                                merge_line_q;
  way_t                                                      merge_way_q;
  bank_row_t  [     BANKS-1:0]                               merge_row_q;
  byte_mask_t [     BANKS-1:0]                               merge_mask_q;
  xdata_t     [     BANKS-1:0]                               merge_data_q;
  xdata_t     [     BANKS-1:0]                               merge_held_q;
  xdata_t     [     BANKS-1:0]                               merge_bit_mask;
  xdata_t     [     BANKS-1:0]                               merged;
  logic       [     BANKS-1:0]                               merge_go;
  logic                                                      merge_free;
  logic                                                      merge_take_any;
  line_addr_t                                                merge_take_line;
  way_t                                                      merge_take_way;

  // Macro ownership
  logic       [     BANKS-1:0][NUM_WAYS-1:0]                 fixed;
  logic       [     BANKS-1:0][NUM_WAYS-1:0]                 taken;
  logic       [     BANKS-1:0][NUM_WAYS-1:0]                 merge_here;
  logic       [     BANKS-1:0][NUM_WAYS-1:0]                 drain_here;
  logic       [     BANKS-1:0][NUM_WAYS-1:0][LOAD_PIPES-1:0] load_here;
  logic       [LOAD_PIPES-1:0][NUM_WAYS-1:0]                 load_groups;
  logic       [LOAD_PIPES-1:0]                               load_lost_high;
  logic       [LOAD_PIPES-1:0]                               load_lost_load;
  logic       [LOAD_PIPES-1:0]                               load_go;
  logic                                                      load_same_macro;

  assign merge_way_index = merge_way_q[WayIdxW-1:0];
  assign fill_group = group_of(fill_i.way[WayIdxW-1:0], fill_i.beat);
  assign coh_group = group_of(coh_way_i[WayIdxW-1:0], coh_row_i[0]);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_groups
    assign word_group[bank]  = group_of(drain_i.word[bank].way[WayIdxW-1:0],
                                        drain_i.word[bank].word[WordIdxW-1]);
    assign merge_group[bank] = group_of(merge_way_index, merge_row_q[bank][0]);
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load_groups
    assign load_groups[pipe] = groups_of(load_way_i[pipe], load_row_i[pipe][0]);
  end

  // Take macros from loads only when the SB or a waiting snoop needs it
  assign urgent = drain_i.urgent || drain_hold_i;

  // Mark the ways and macro groups of fill beats and coherence reads
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way_use
    assign fill_on_way[way]     = fill_valid_i && (fill_i.way == way_t'(way));
    assign coh_wants_way[way]   = coh_read_i && (coh_way_i == way_t'(way));
    assign fill_on_group[way]   = fill_valid_i && (fill_group == WayIdxW'(way));
    assign coh_wants_group[way] = coh_read_i && (coh_group == WayIdxW'(way));
    assign coh_on_group[way]    = coh_read_go_o && (coh_group == WayIdxW'(way));
  end

  // Mark the ways and groups of the words of a write under way and of held
  // merges. They come from registers, so the coherence read can wait for
  // them.
  always_comb begin
    write_on_way   = '0;
    write_on_group = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (drain_i.word[bank].valid && drain_under_way_i[bank]) begin
        write_on_way[drain_i.word[bank].way[WayIdxW-1:0]] = 1'b1;
        write_on_group[word_group[bank]] = 1'b1;
      end
      if (merge_valid_q[bank]) begin
        write_on_way[merge_way_index]     = 1'b1;
        write_on_group[merge_group[bank]] = 1'b1;
      end
    end
  end

  // Let a coherence read wait for fill beats and for a write under way in
  // its way, and also for those in the other way of its macro group
  assign coh_read_go_o = coh_read_i && !fill_on_way[coh_way_i[WayIdxW-1:0]] && !fill_on_group[coh_group]
                         && !write_on_way[coh_way_i[WayIdxW-1:0]] && !write_on_group[coh_group];

  // Present the coherence row in way order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_half_q <= 1'b0;
    end else if (coh_read_go_o) begin
      coh_half_q <= coh_row_i[0];
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_coh_rdata
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      assign coh_rdata_o[bank][way] = rdata_o[bank][group_of(WayIdxW'(way), coh_half_q)];
    end
  end

  // Write each held merge once its macro is free of fills. Loads on that
  // macro are replayed until then, because the entry may have left the SB and
  // the macro still holds the old word. New partial words take the stage only
  // once every held merge goes.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_merge_go
    assign merge_go[bank] = merge_valid_q[bank] && !fill_on_group[merge_group[bank]];
  end

  assign merge_free = (merge_valid_q & ~merge_go) == '0;

  // Find the offered words whose macro is free. A word on the macro of a held
  // merge waits, because the merge would overwrite it. The partial words of
  // one entry are read for merging together, one per bank. A write under way
  // yields only to fill beats. Any other word also keeps off a way and a
  // macro group that the coherence port reads or waits to read, so that the
  // read never waits for a write that started after it.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_drain_bank
    logic [WayIdxW-1:0] way_index;
    logic               way_used;

    assign way_index = drain_i.word[bank].way[WayIdxW-1:0];
    assign way_used  = drain_under_way_i[bank]
                       ? (fill_on_way[way_index] || fill_on_group[word_group[bank]])
                       : (fill_on_way[way_index] || fill_on_group[word_group[bank]]
                          || coh_wants_way[way_index] || coh_wants_group[word_group[bank]]);
    assign drain_full[bank] = drain_i.word[bank].mask == '1;
    assign drain_partial[bank] = drain_i.word[bank].valid && !drain_full[bank];
    assign drain_free[bank] = drain_i.word[bank].valid && !drain_blocked_i[bank] && active_i && !way_used
                              && !(merge_valid_q[bank] && (merge_group[bank] == word_group[bank]));
  end

  // Let the partial words of the lowest rank have the merge stage. A later
  // rank must never take it from rank 0, because under TSO rank 0 would then
  // wait for itself.
  always_comb begin
    rank_partial = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (drain_partial[bank]) begin
        rank_partial[drain_i.word[bank].rank] = 1'b1;
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      merge_pick[bank] = drain_partial[bank];
      for (int rank = 0; rank < 4; rank++) begin
        if (rank_partial[rank] && (2'(rank) < drain_i.word[bank].rank)) begin
          merge_pick[bank] = 1'b0;
        end
      end
    end
  end

  // Accept ranks in order under TSO: a rank goes only when every word of the
  // ranks before it goes and those ranks complete their entries. Under RVWMO
  // the entries need no order, so a later rank goes whole or not at all,
  // which still leaves rank 0 the only entry that can be partly written.
  // Each word masks the words it waits for, so the accept decodes no rank.
  //
  // Partial words of one entry and the start or continuation of another
  // never go in one cycle. The held merge would take a macro from the other
  // entry's next word, and a write under way may lose a cycle only to its
  // own merge. Under TSO a later rank therefore goes whole when a rank
  // before it offers a partial word, and under RVWMO a later rank with a
  // partial word waits for rank 0 to go whole.
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      word_whole[bank] = drain_free[bank] && drain_i.word[bank].last
                         && (drain_full[bank] || (merge_pick[bank] && merge_free));
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      partial_below[bank]  = 1'b0;
      partial_beside[bank] = 1'b0;
      for (int other = 0; other < BANKS; other++) begin
        if (drain_partial[other] && (drain_i.word[other].rank < drain_i.word[bank].rank)) begin
          partial_below[bank] = 1'b1;
        end
        if (drain_partial[other] && (drain_i.word[other].rank == drain_i.word[bank].rank)) begin
          partial_beside[bank] = 1'b1;
        end
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int other = 0; other < BANKS; other++) begin
        if (drain_i.in_order) begin
          word_waits[bank][other] = drain_i.word[other].valid
                                    && ((drain_i.word[other].rank < drain_i.word[bank].rank)
                                        || (partial_below[bank]
                                            && (drain_i.word[other].rank == drain_i.word[bank].rank)));
        end else begin
          word_waits[bank][other] = drain_i.word[other].valid && (drain_i.word[bank].rank != '0)
                                    && ((drain_i.word[other].rank == drain_i.word[bank].rank)
                                        || (partial_beside[bank] && (drain_i.word[other].rank == '0)));
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_accept
    assign merge_take[bank] = drain_partial[bank] && merge_pick[bank] && merge_free;
    assign urgent_accept[bank] = drain_free[bank] && ((word_waits[bank] & ~word_whole) == '0)
                                   && (drain_full[bank] || merge_take[bank]);
  end

  assign merge_taken    = merge_take & drain_accept_o;
  assign merge_take_any = merge_taken != '0;

  // Name the line and way of the words taken for merging, one entry
  always_comb begin
    merge_take_line = '0;
    merge_take_way  = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (merge_taken[bank]) begin
        merge_take_line = drain_i.word[bank].line;
        merge_take_way  = drain_i.word[bank].way;
      end
    end
  end

  // Merge the store bytes into the words read in the cycle before
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_merge
    for (genvar byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin : g_merge_mask
      assign merge_bit_mask[bank][byte_index*8+:8] = {8{merge_mask_q[bank][byte_index]}};
    end
    assign merged[bank] = merge_first_q
        ? ((rdata_o[bank][merge_group[bank]] & ~merge_bit_mask[bank])
           | (merge_data_q[bank] & merge_bit_mask[bank]))
        : merge_held_q[bank];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_valid_q <= '0;
      merge_first_q <= 1'b0;
      merge_line_q  <= '0;
      merge_way_q   <= '0;
      merge_row_q   <= '0;
      merge_mask_q  <= '0;
    end else begin
      merge_first_q <= merge_take_any;
      if (merge_take_any) begin
        merge_line_q <= merge_take_line;
        merge_way_q  <= merge_take_way;
      end
      for (int bank = 0; bank < BANKS; bank++) begin
        if (merge_take_any) begin
          merge_valid_q[bank] <= merge_taken[bank];
        end else if (merge_go[bank]) begin
          merge_valid_q[bank] <= 1'b0;
        end
        if (merge_taken[bank]) begin
          merge_row_q[bank]  <= {drain_i.word[bank].line[SET_W-1:0], drain_i.word[bank].word[WordIdxW-1]};
          merge_mask_q[bank] <= drain_i.word[bank].mask;
        end
      end
    end
  end

  // Hold the store data, and the merged words while their writes wait
  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (merge_taken[bank]) begin
        merge_data_q[bank] <= drain_i.word[bank].data;
      end
      if (merge_valid_q[bank] && !merge_go[bank]) begin
        merge_held_q[bank] <= merged[bank];
      end
    end
  end

  assign merge_line_o.valid = merge_valid_q != '0;
  assign merge_line_o.line  = merge_line_q;
  assign merge_way_o        = merge_way_q;

  // Mark the macros taken by requesters above the loads
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_taken_bank
    for (genvar group = 0; group < NUM_WAYS; group++) begin : g_taken_group
      assign fixed[bank][group] = fill_on_group[group] || coh_on_group[group];
      assign merge_here[bank][group] = merge_go[bank] && (merge_group[bank] == WayIdxW'(group));
      assign drain_here[bank][group] = drain_accept_o[bank] && (word_group[bank] == WayIdxW'(group));
      assign taken[bank][group] = fixed[bank][group] || drain_here[bank][group]
                                  || (merge_valid_q[bank] && (merge_group[bank] == WayIdxW'(group)));
    end
  end

  // Replay a load whose macro is taken, or the younger of two loads that
  // need one macro at different rows
  assign load_same_macro = load_read_i[0] && load_read_i[1] && (load_bank_i[0] == load_bank_i[1])
                           && ((load_groups[0] & load_groups[1]) != '0);
  assign load_lost_load[0] = load_same_macro && (load_row_i[0] != load_row_i[1]) && !load0_older_i;
  assign load_lost_load[1] = load_same_macro && (load_row_i[0] != load_row_i[1]) && load0_older_i;

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load
    assign load_lost_high[pipe] = (load_groups[pipe] & taken[load_bank_i[pipe]]) != '0;
    assign load_conflict_o[pipe] = load_read_i[pipe]
                                   && (load_lost_high[pipe] || load_lost_load[pipe]);
    assign load_go[pipe] = load_read_i[pipe] && !load_conflict_o[pipe];
  end

  // Keep the words off the macros that loads read, unless the offer is
  // urgent or the word belongs to a write under way. A word that yields also
  // holds back the words that wait for it. The load ways come from the E3
  // tag compare, so every other term is worked out first from the offer and
  // the load's bank and row half, and the ways enter last. The load pipe
  // sets a way only for a load that reads, so the ways need no hit test.
  logic [LOAD_PIPES-1:0][  NUM_WAYS-1:0] load_meets;
  logic [     BANKS-1:0][LOAD_PIPES-1:0] word_held;

  // Mark the ways whose read meets the yielding word of the load's bank
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load_meets
    logic               word_open;
    logic [WayIdxW-1:0] word_group_here;

    assign word_open       = !urgent && !drain_under_way_i[load_bank_i[pipe]];
    assign word_group_here = word_group[load_bank_i[pipe]];

    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      logic [WayIdxW-1:0] group;

      assign group = group_of(WayIdxW'(way), load_row_i[pipe][0]);
      assign load_meets[pipe][way] = word_open && (group == word_group_here);
    end
  end

  // Mark the pipes whose bank holds this word or a word it waits for
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_load_block
    logic [BANKS-1:0] held_by;

    assign held_by = word_waits[bank] | (BANKS'(1) << bank);

    for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe
      assign word_held[bank][pipe] = held_by[load_bank_i[pipe]];
    end
  end

  // Form the AND-OR in a module that synthesis keeps whole. Within the data
  // module ABC takes every input as arriving at once, and it would move the
  // load ways back under the drain terms to shorten their paths.
  sfl_dcache_load_yield #(
    .NUM_WAYS(NUM_WAYS)
  ) u_load_yield (
    .load_way_i  (load_way_i),
    .load_meets_i(load_meets),
    .word_held_i (word_held),
    .load_yield_o(load_yield)
  );

  assign drain_accept_o = urgent_accept & ~load_yield;

  // Give the unit's accept ports the coherence reads and held merges
  assign coh_wants_way_o   = coh_wants_way;
  assign coh_wants_group_o = coh_wants_group;
  assign merge_valid_o     = merge_valid_q;
  assign merge_group_o     = merge_group;

  // Drive each macro from its highest requester
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar group = 0; group < NUM_WAYS; group++) begin : g_group
      logic      enable;
      logic      write;
      bank_row_t address;
      xdata_t    write_data;

      for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load_here
        assign load_here[bank][group][pipe] = load_go[pipe] && load_groups[pipe][group]
                                              && (load_bank_i[pipe] == bank_idx_t'(bank));
      end

      assign enable = taken[bank][group] || (load_here[bank][group] != '0);
      assign write = fill_on_group[group] || merge_here[bank][group]
                     || (drain_here[bank][group] && drain_full[bank]);

      always_comb begin
        if (fill_on_group[group]) begin
          address = {fill_i.set, fill_i.beat};
        end else if (coh_on_group[group]) begin
          address = coh_row_i;
        end else if (merge_here[bank][group]) begin
          address = merge_row_q[bank];
        end else if (drain_here[bank][group]) begin
          address = {drain_i.word[bank].line[SET_W-1:0], drain_i.word[bank].word[WordIdxW-1]};
        end else if (load_here[bank][group][0]) begin
          address = load_row_i[0];
        end else begin
          address = load_row_i[1];
        end
      end

      always_comb begin
        if (fill_on_group[group]) begin
          write_data = fill_i.data[bank*XLEN+:XLEN];
        end else if (merge_here[bank][group]) begin
          write_data = merged[bank];
        end else begin
          write_data = drain_i.word[bank].data;
        end
      end

      sfl_ram_1p #(
        .DEPTH(BANK_ROWS),
        .WIDTH(XLEN)
      ) u_macro (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .ce_i   (enable),
        .we_i   (write),
        .addr_i (address),
        .wdata_i(write_data),
        .rdata_o(rdata_o[bank][group])
      );

      // Check one owner per macro, so a fill is never refused
      `SFL_ASSERT_ONEHOT0(a_one_owner, {
                          fill_on_group[group],
                          coh_on_group[group],
                          merge_here[bank][group],
                          drain_here[bank][group]
                          })
      `SFL_ASSERT(a_loads_yield, taken[bank][group] |-> (load_here[bank][group] == '0))
      `SFL_ASSERT(a_shared_read_one_row,
                  (load_here[bank][group] == '1) |-> (load_row_i[0] == load_row_i[1]))
    end
  end

  // Checks
  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_group_checks
    `SFL_ASSERT_INIT(a_group_forms_agree,
                     groups_of(NUM_WAYS'(1) << way, 1'b1) == (NUM_WAYS'(1) << group_of(WayIdxW'(way), 1'b1)))
  end
  `SFL_ASSERT_INIT(a_two_load_pipes, LOAD_PIPES == 2)
  `SFL_ASSERT_INIT(a_beat_covers_banks, BEAT_WORDS == BANKS)
  `SFL_ASSERT(a_fill_way_in_range, fill_valid_i |-> (32'(fill_i.way) < NUM_WAYS))
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_drain_checks
    `SFL_ASSERT(a_drain_way_in_range,
                drain_i.word[bank].valid |-> (32'(drain_i.word[bank].way) < NUM_WAYS))
    `SFL_ASSERT(a_drain_word_in_bank, drain_i.word[bank].valid
                |-> (drain_i.word[bank].word[BANK_W-1:0] == bank_idx_t'(bank)))
  end
  `SFL_ASSERT(a_drain_spares_loads, !urgent && !fill_valid_i && !coh_read_go_o && (merge_valid_q == '0)
                                    && (drain_under_way_i == '0)
                                    |-> ((load_conflict_o & ~load_lost_load) == '0))
  `SFL_ASSERT(a_urgent_accept_whole, urgent |-> (drain_accept_o == urgent_accept))
  `SFL_ASSERT(a_coh_way_in_range, coh_read_i |-> (32'(coh_way_i) < NUM_WAYS))
  `SFL_ASSERT_ONEHOT0(a_load_way_one_hot_0, load_way_i[0])
  `SFL_ASSERT_ONEHOT0(a_load_way_one_hot_1, load_way_i[1])
  // Check the merge stage. The SB offers only words with a byte to write, a
  // full word never takes the stage, and the words merged together belong
  // to one entry.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_merge_checks
    `SFL_ASSERT(a_merge_take_partial,
                merge_taken[bank] |-> (drain_i.word[bank].mask != '0)
                                                             && (drain_i.word[bank].mask != '1))
    `SFL_ASSERT(a_merge_mask_partial,
                merge_valid_q[bank] |-> (merge_mask_q[bank] != '0) && (merge_mask_q[bank] != '1))
    `SFL_ASSERT(a_merge_loaded_by_take, $rose(merge_valid_q[bank]) |-> $past(merge_take_any))
    `SFL_ASSERT(a_merge_take_loads, merge_taken[bank] |=> merge_valid_q[bank] && merge_first_q)
    `SFL_ASSERT(a_merge_waits_for_fill, merge_valid_q[bank] && !merge_first_q |-> $past(fill_valid_i))
    for (genvar other = 0; other < BANKS; other++) begin : g_pairs
      `SFL_ASSERT(a_merge_one_entry,
                  merge_taken[bank] && merge_taken[other] |-> (drain_i.word[bank].line == drain_i.word[other].line)
                      && (drain_i.word[bank].rank == drain_i.word[other].rank))
    end
  end
  `SFL_ASSERT(a_merge_first_valid, merge_first_q |-> (merge_valid_q != '0))
  // Check that a word of a write under way meets only the merge of its own
  // entry on its macro
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_under_way_checks
    `SFL_ASSERT(a_under_way_own_merge,
                drain_i.word[bank].valid && drain_under_way_i[bank] && merge_valid_q[bank]
                && (merge_group[bank] == word_group[bank]) |-> (merge_line_q == drain_i.word[bank].line))
  end
  `SFL_ASSERT_KNOWN(a_drain_accept_known, drain_accept_o)

endmodule
