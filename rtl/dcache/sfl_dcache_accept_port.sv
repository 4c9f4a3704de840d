// Data cache accept ports
module sfl_dcache_accept_port
  import sfl_pkg::*;
#(
  parameter int unsigned NUM_WAYS = 8
) (
  input  logic                                                  active_i,
  input  drain_write_t                                          drain_i,
  input  logic                                                  drain_hold_i,
  input  logic         [     BANKS-1:0]                         under_way_i,
  input  logic         [     BANKS-1:0]                         blocked_if_open_i,
  input  logic         [     BANKS-1:0]                         blocked_if_new_i,
  input  drain_word_t                                           amo_wr_i,
  input  logic                                                  fill_valid_i,
  input  way_t                                                  fill_way_i,
  input  logic                                                  fill_beat_i,
  input  logic         [  NUM_WAYS-1:0]                         coh_wants_way_i,
  input  logic         [  NUM_WAYS-1:0]                         coh_wants_group_i,
  input  logic         [     BANKS-1:0]                         merge_valid_i,
  input  logic         [     BANKS-1:0][$clog2(NUM_WAYS)-1:0]   merge_group_i,
  input  logic         [LOAD_PIPES-1:0][          NUM_WAYS-1:0] load_way_i,
  input  bank_idx_t    [LOAD_PIPES-1:0]                         load_bank_i,
  input  bank_row_t    [LOAD_PIPES-1:0]                         load_row_i,
  output logic         [     BANKS-1:0]                         drain_accept_o,
  output logic                                                  amo_wr_ready_o
);

  localparam int unsigned WordIdxW = $clog2(LINE_WORDS);
  localparam int unsigned WayIdxW = $clog2(NUM_WAYS);
  localparam int unsigned HalfWays = NUM_WAYS / 2;
  localparam int unsigned UpperStep = NUM_WAYS - HalfWays;

  // Name the macro group of a half line, as the data module does
  function automatic logic [WayIdxW-1:0] group_of(logic [WayIdxW-1:0] way, logic half);
    if (!half) begin
      return way;
    end else if (NUM_WAYS == (1 << WayIdxW)) begin
      return way ^ WayIdxW'(HalfWays);
    end else begin
      return (way >= WayIdxW'(HalfWays)) ? (way - WayIdxW'(HalfWays)) : (way + WayIdxW'(UpperStep));
    end
  endfunction

  logic [ NUM_WAYS-1:0]          fill_on_way;
  logic [ NUM_WAYS-1:0]          fill_on_group;
  logic [   WayIdxW-1:0]         fill_group;
  logic                          merge_free;
  logic [BANKS-1:0][WayIdxW-1:0] word_group;
  logic [BANKS-1:0]              word_base;
  logic [BANKS-1:0]              free_if_open;
  logic [BANKS-1:0]              free_if_new;
  logic [BANKS-1:0]              word_free;
  logic [BANKS-1:0]              word_full;
  logic [BANKS-1:0]              word_partial;
  logic [BANKS-1:0]              merge_pick;
  logic [BANKS-1:0]              word_whole;
  logic [BANKS-1:0][BANKS-1:0]   word_waits;
  logic [BANKS-1:0]              partial_below;
  logic [BANKS-1:0]              partial_beside;
  logic [          3:0]          rank_partial;
  logic [BANKS-1:0]              urgent_accept;

  // Mark the fill beat's way and macro group here rather than take them from
  // the data module, where they drive every macro and sit behind a deep
  // buffer tree
  assign fill_group = group_of(fill_way_i[WayIdxW-1:0], fill_beat_i);

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_fill
    assign fill_on_way[way]   = fill_valid_i && (fill_way_i == way_t'(way));
    assign fill_on_group[way] = fill_valid_i && (fill_group == WayIdxW'(way));
  end

  // Find whether every held merge goes in this cycle
  always_comb begin
    merge_free = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (merge_valid_i[bank] && fill_on_group[merge_group_i[bank]]) begin
        merge_free = 1'b0;
      end
    end
  end

  // Work out each word's macro state for both cases of a write under way.
  // The under-way term comes from the rank compares and the open line
  // compare, so it only picks between the two at the end.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_word
    logic [WayIdxW-1:0] way_index;

    assign way_index        = drain_i.word[bank].way[WayIdxW-1:0];
    assign word_group[bank] = group_of(way_index, drain_i.word[bank].word[WordIdxW-1]);
    assign word_full[bank]  = drain_i.word[bank].mask == '1;
    assign word_partial[bank] = drain_i.word[bank].valid && !word_full[bank];

    assign word_base[bank] = drain_i.word[bank].valid && active_i
                             && !(fill_on_way[way_index] || fill_on_group[word_group[bank]])
                             && !(merge_valid_i[bank] && (merge_group_i[bank] == word_group[bank]));
    assign free_if_open[bank] = word_base[bank] && !blocked_if_open_i[bank];
    assign free_if_new[bank]  = word_base[bank] && !blocked_if_new_i[bank]
                                && !(coh_wants_way_i[way_index] || coh_wants_group_i[word_group[bank]]);
    assign word_free[bank] = under_way_i[bank] ? free_if_open[bank] : free_if_new[bank];
  end

  // Pick the partial words of the lowest rank for the merge stage
  always_comb begin
    rank_partial = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (word_partial[bank]) begin
        rank_partial[drain_i.word[bank].rank] = 1'b1;
      end
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      merge_pick[bank] = word_partial[bank];
      for (int rank = 0; rank < 4; rank++) begin
        if (rank_partial[rank] && (2'(rank) < drain_i.word[bank].rank)) begin
          merge_pick[bank] = 1'b0;
        end
      end
    end
  end

  // Mark the words each word waits for, by the rank order of the data module
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      word_whole[bank] = word_free[bank] && drain_i.word[bank].last
                         && (word_full[bank] || (merge_pick[bank] && merge_free));
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      partial_below[bank]  = 1'b0;
      partial_beside[bank] = 1'b0;
      for (int other = 0; other < BANKS; other++) begin
        if (word_partial[other] && (drain_i.word[other].rank < drain_i.word[bank].rank)) begin
          partial_below[bank] = 1'b1;
        end
        if (word_partial[other] && (drain_i.word[other].rank == drain_i.word[bank].rank)) begin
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

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_urgent
    assign urgent_accept[bank] = word_free[bank] && ((word_waits[bank] & ~word_whole) == '0)
                                 && (word_full[bank] || (word_partial[bank] && merge_pick[bank] && merge_free));
  end

  // Find the words whose macro a load reads, each against its own group so
  // that no select by the load's bank lies on the drain path. The read way
  // comes from the tag compare and enters last.
  logic [BANKS-1:0] load_on_word;
  logic [BANKS-1:0] word_yields;
  logic [BANKS-1:0] load_yield;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_load_on_word
    logic [LOAD_PIPES-1:0] pipe_meets;

    for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe
      logic [NUM_WAYS-1:0] meets;

      for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
        assign meets[way] = group_of(WayIdxW'(way), load_row_i[pipe][0]) == word_group[bank];
      end

      assign pipe_meets[pipe] = (load_bank_i[pipe] == bank_idx_t'(bank))
                                && ((load_way_i[pipe] & meets) != '0);
    end

    assign load_on_word[bank] = !drain_i.urgent && !drain_hold_i && (pipe_meets != '0);
    assign word_yields[bank]  = load_on_word[bank] && !under_way_i[bank];
  end

  // Hold back a word on a load's macro and every word that waits for it
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_load_yield
    assign load_yield[bank] = ((word_waits[bank] | (BANKS'(1) << bank)) & word_yields) != '0;
  end

  // Close the drain port while an AMO word is offered
  assign drain_accept_o = amo_wr_i.valid ? '0 : (urgent_accept & ~load_yield);

  // Take the AMO word alone. No other word is written beside it, no rank
  // comes before it, and nothing blocks it but its macro, so the ready reads
  // none of the drain offer.
  logic [WayIdxW-1:0] amo_way_index;
  logic [WayIdxW-1:0] amo_group;
  bank_idx_t          amo_bank;
  logic               amo_full;
  logic               amo_take;
  logic               amo_free;
  logic               amo_whole;

  assign amo_way_index = amo_wr_i.way[WayIdxW-1:0];
  assign amo_group     = group_of(amo_way_index, amo_wr_i.word[WordIdxW-1]);
  assign amo_bank      = amo_wr_i.word[BANK_W-1:0];
  assign amo_full      = amo_wr_i.mask == '1;
  assign amo_take      = amo_full || merge_free;
  assign amo_free      = amo_wr_i.valid && active_i
                         && !(fill_on_way[amo_way_index] || fill_on_group[amo_group])
                         && !(coh_wants_way_i[amo_way_index] || coh_wants_group_i[amo_group])
                         && !(merge_valid_i[amo_bank] && (merge_group_i[amo_bank] == amo_group));
  assign amo_whole     = amo_wr_i.last && amo_take;

  assign amo_wr_ready_o = amo_free && amo_take && ((amo_wr_i.rank == '0) || amo_whole);

  // Fields of the AMO word that the accept does not read
  logic unused_amo_fields;
  assign unused_amo_fields = ^{amo_wr_i.line, amo_wr_i.data};

endmodule
