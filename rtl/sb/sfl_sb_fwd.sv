// Store buffer forwarding search
module sfl_sb_fwd
  import sfl_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  pipe_e2_t                   e2_i,
  input  pipe_e3_t                   e3_i,
  input  logic        [SB_DEPTH-1:0] entry_valid_i,
  input  line_addr_t  [SB_DEPTH-1:0] entry_line_i,
  input  line_mask_t  [SB_DEPTH-1:0] entry_mask_i,
  input  line_data_t  [SB_DEPTH-1:0] entry_data_i,
  input  sb_idx_t                    tail_idx_i,
  input  logic                       in_valid_i,
  input  line_addr_t                 in_line_i,
  input  line_mask_t                 in_mask_i,
  input  logic                       wr_valid_i,
  input  sb_idx_t                    wr_idx_i,
  input  logic                       wr_combine_i,
  input  line_addr_t                 wr_line_i,
  input  line_mask_t                 wr_mask_i,
  input  line_data_t                 wr_data_i,
  output fwd_result_t                fwd_o
);

  `include "sfl_assert.svh"

  localparam int unsigned LineOffW = PAGE_OFF_W - LINE_OFF_W;
  localparam int unsigned WordIdxW = LINE_OFF_W - WORD_OFF_W;

  typedef logic [SB_DEPTH-1:0] entry_vec_t;
  typedef logic [LineOffW-1:0] line_off_t;
  typedef logic [WordIdxW-1:0] word_idx_t;

  function automatic byte_mask_t word_mask(line_mask_t mask, word_idx_t word);
    return mask[word*WORD_BYTES+:WORD_BYTES];
  endfunction

  function automatic xdata_t word_data(line_data_t data, word_idx_t word);
    return data[word*XLEN+:XLEN];
  endfunction

  // Match line offsets and bytes in E2
  line_off_t  load_line_off;
  word_idx_t  load_word_e2;
  entry_vec_t near_d;
  entry_vec_t near_q;

  assign load_line_off = e2_i.va[PAGE_OFF_W-1:LINE_OFF_W];
  assign load_word_e2  = e2_i.va[LINE_OFF_W-1:WORD_OFF_W];

  // The SB write of this cycle is matched too, because its bytes are in the
  // entry by the time this load searches in E3. The write taken from the SQ
  // now is matched on its own, because it is still staged then.
  logic stage_near_d;
  logic stage_near_q;

  assign stage_near_d = in_valid_i && (in_line_i[LineOffW-1:0] == load_line_off) && ((word_mask(
      in_mask_i, load_word_e2
  ) & e2_i.mask) != '0);

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      near_d[i] = entry_valid_i[i] && (entry_line_i[i][LineOffW-1:0] == load_line_off) &&
          ((word_mask(entry_mask_i[i], load_word_e2) & e2_i.mask) != '0);
    end
    if (wr_valid_i && (wr_line_i[LineOffW-1:0] == load_line_off) && ((word_mask(
            wr_mask_i, load_word_e2
        ) & e2_i.mask) != '0)) begin
      for (int i = 0; i < SB_DEPTH; i++) begin
        if (wr_idx_i == sb_idx_t'(i)) begin
          near_d[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_q       <= '0;
      stage_near_q <= 1'b0;
    end else begin
      near_q       <= near_d;
      stage_near_q <= stage_near_d;
    end
  end

  // Match full lines in E3; every SB entry is older than every load in flight
  logic       load_valid;
  word_idx_t  load_word;
  entry_vec_t hit;
  entry_vec_t below;
  entry_vec_t select;

  assign load_valid = e3_i.req.valid && (e3_i.req.mtype == MOP_LOAD) && !e3_i.tlb_miss;
  assign load_word  = e3_i.pa[LINE_OFF_W-1:WORD_OFF_W];

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      below[i] = (sb_idx_t'(i) < tail_idx_i);
      hit[i] = near_q[i] && entry_valid_i[i] &&
          (entry_line_i[i][LINE_ADDR_W-1:LineOffW] == e3_i.pa[PA_W-1:PAGE_OFF_W]);
    end
  end

  // Match the staged write, which is younger than every entry
  logic stage_hit;

  assign stage_hit = stage_near_q && wr_valid_i &&
      (wr_line_i[LINE_ADDR_W-1:LineOffW] == e3_i.pa[PA_W-1:PAGE_OFF_W]);

  // Pick the youngest: entries below the tail are younger than those at or above it
  entry_vec_t select_below;
  entry_vec_t select_any;
  logic       found_below;
  logic       found_any;
  sb_idx_t    select_idx;

  sfl_bit_pick #(
    .N      (SB_DEPTH),
    .HIGHEST(1'b1)
  ) u_pick_below (
    .vec_i   (hit & below),
    .onehot_o(select_below),
    .found_o (found_below)
  );

  sfl_bit_pick #(
    .N      (SB_DEPTH),
    .HIGHEST(1'b1)
  ) u_pick_any (
    .vec_i   (hit),
    .onehot_o(select_any),
    .found_o (found_any)
  );

  assign select = found_below ? select_below : select_any;

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_encode (
    .onehot_i(select),
    .index_o (select_idx)
  );

  // Read the selected word, or the staged write over the entry it joins
  xdata_t     select_data;
  byte_mask_t select_mask;
  xdata_t     joined_data;
  byte_mask_t joined_mask;
  byte_mask_t stage_mask;
  xdata_t     stage_data;

  assign joined_data = wr_combine_i ? word_data(entry_data_i[wr_idx_i], load_word) : '0;
  assign joined_mask = wr_combine_i ? word_mask(entry_mask_i[wr_idx_i], load_word) : '0;
  assign stage_mask  = word_mask(wr_mask_i, load_word);
  assign stage_data  = word_data(wr_data_i, load_word);

  always_comb begin
    select_data = '0;
    select_mask = '0;
    for (int i = 0; i < SB_DEPTH; i++) begin
      if (select[i]) begin
        select_data = select_data | word_data(entry_data_i[i], load_word);
        select_mask = select_mask | word_mask(entry_mask_i[i], load_word);
      end
    end
    if (stage_hit) begin
      select_mask = joined_mask | stage_mask;
      for (int b = 0; b < WORD_BYTES; b++) begin
        select_data[b*8+:8] = stage_mask[b] ? stage_data[b*8+:8] : joined_data[b*8+:8];
      end
    end
  end

  // Classify the result
  fwd_result_t fwd_d;
  fwd_result_t fwd_q;

  always_comb begin
    fwd_d        = '0;
    fwd_d.status = FWD_NONE;
    fwd_d.sb_idx = stage_hit ? wr_idx_i : select_idx;
    if (load_valid && ((hit != '0) || stage_hit)) begin
      if (e3_i.req.fwd_disable || ((e3_i.req.mask & ~select_mask) != '0)) begin
        fwd_d.status = FWD_WAIT_DRAIN;
      end else begin
        fwd_d.status = FWD_HIT;
        fwd_d.data   = select_data;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_q <= '0;
    end else begin
      fwd_q <= fwd_d;
    end
  end

  assign fwd_o = fwd_q;

  // Sink unused payload
  logic unused_payload;
  assign unused_payload = ^{e2_i.valid, e2_i.replay, e2_i.rob, e2_i.mtype, e2_i.size,
                            e2_i.is_unsigned, e2_i.amo_op, e2_i.cbo_op, e2_i.lq_ptr, e2_i.sq_ptr,
                            e2_i.split, e2_i.half, e2_i.order_wait, e2_i.fwd_disable, e2_i.fault,
                            e2_i.va[VA_W-1:PAGE_OFF_W], e2_i.va[WORD_OFF_W-1:0],
                            e3_i.pa[WORD_OFF_W-1:0], e3_i.pa[PAGE_OFF_W-1:LINE_OFF_W],
                            e3_i.walk_id, e3_i.cacheable, e3_i.fault, e3_i.req.replay,
                            e3_i.req.rob, e3_i.req.size, e3_i.req.is_unsigned, e3_i.req.amo_op,
                            e3_i.req.lq_ptr, e3_i.req.sq_ptr, e3_i.req.split, e3_i.req.half,
                            e3_i.req.va, e3_i.req.order_wait, e3_i.req.fault,
                            in_line_i[LINE_ADDR_W-1:LineOffW]};

  // Checks
  `SFL_ASSERT_ONEHOT0(a_select_onehot, select)
  `SFL_ASSERT(a_select_is_hit, (select & ~hit) == '0)
  `SFL_ASSERT(a_hit_selects, (hit != '0) == (select != '0))
  `SFL_ASSERT(a_pick_found, found_any == (hit != '0))
  `SFL_ASSERT_KNOWN(a_status_known, fwd_q.status)

endmodule
