// Store queue forwarding search
module sfl_sq_fwd
  import sfl_pkg::*;
#(
  parameter int unsigned SQ_DEPTH = 48,
  parameter int unsigned WRITE_PORTS = 3
) (
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  pipe_e2_t                      e2_i,
  input  pipe_e3_t                      e3_i,
  input  logic        [   SQ_DEPTH-1:0] entry_wrap_i,
  input  logic        [   SQ_DEPTH-1:0] entry_forwardable_i,
  input  logic        [   SQ_DEPTH-1:0] entry_line_op_i,
  input  logic        [   SQ_DEPTH-1:0] part0_live_i,
  input  logic        [   SQ_DEPTH-1:0] part1_live_i,
  input  paddr_t      [   SQ_DEPTH-1:0] part0_pa_i,
  input  paddr_t      [   SQ_DEPTH-1:0] part1_pa_i,
  input  byte_mask_t  [   SQ_DEPTH-1:0] part0_mask_i,
  input  byte_mask_t  [   SQ_DEPTH-1:0] part1_mask_i,
  input  logic        [   SQ_DEPTH-1:0] data_valid_i,
  input  xdata_t      [   SQ_DEPTH-1:0] data_i,
  input  logic        [WRITE_PORTS-1:0] wr_valid_i,
  input  sq_idx_t     [WRITE_PORTS-1:0] wr_idx_i,
  input  logic        [WRITE_PORTS-1:0] wr_half_i,
  input  paddr_t      [WRITE_PORTS-1:0] wr_pa_i,
  input  byte_mask_t  [WRITE_PORTS-1:0] wr_mask_i,
  input  logic        [WRITE_PORTS-1:0] wr_line_op_i,
  output fwd_result_t                   fwd_o
);

  `include "sfl_assert.svh"

  localparam int unsigned PageTagW = PA_W - PAGE_OFF_W;

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;
  typedef logic [PageTagW-1:0] page_tag_t;
  typedef logic [PAGE_OFF_W-1:WORD_OFF_W] word_off_t;

  // Match one store part against a load part within the page
  function automatic logic offset_match(word_off_t store_word, byte_mask_t store_mask,
                                        logic line_op, word_off_t load_word, byte_mask_t load_mask);
    logic line_hit;
    logic word_hit;
    line_hit = (store_word[PAGE_OFF_W-1:LINE_OFF_W] == load_word[PAGE_OFF_W-1:LINE_OFF_W]);
    word_hit = (store_word[LINE_OFF_W-1:WORD_OFF_W] == load_word[LINE_OFF_W-1:WORD_OFF_W]);
    if (line_op) begin
      return line_hit;
    end
    return line_hit && word_hit && ((store_mask & load_mask) != '0);
  endfunction

  // Match page offsets in E2
  word_off_t  load_word;
  entry_vec_t near0_d;
  entry_vec_t near0_q;
  entry_vec_t near1_d;
  entry_vec_t near1_q;

  // Addresses written in this cycle land in the flops at its end, so they are
  // matched here too. Otherwise the E3 search in the next cycle would miss a
  // store whose address event is presented in that same cycle.
  assign load_word = e2_i.va[PAGE_OFF_W-1:WORD_OFF_W];

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      near0_d[i] = part0_live_i[i] && offset_match(
        part0_pa_i[i][PAGE_OFF_W-1:WORD_OFF_W],
        part0_mask_i[i],
        entry_line_op_i[i],
        load_word,
        e2_i.mask
      );
      near1_d[i] = part1_live_i[i] && offset_match(part1_pa_i[i][PAGE_OFF_W-1:WORD_OFF_W],
                                                   part1_mask_i[i], 1'b0, load_word, e2_i.mask);
    end
    for (int w = 0; w < WRITE_PORTS; w++) begin
      if (wr_valid_i[w] && offset_match(
              wr_pa_i[w][PAGE_OFF_W-1:WORD_OFF_W],
              wr_mask_i[w],
              wr_line_op_i[w],
              load_word,
              e2_i.mask
          )) begin
        for (int i = 0; i < SQ_DEPTH; i++) begin
          if (wr_idx_i[w] == sq_idx_t'(i)) begin
            if (wr_half_i[w]) begin
              near1_d[i] = 1'b1;
            end else begin
              near0_d[i] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near0_q <= '0;
      near1_q <= '0;
    end else begin
      near0_q <= near0_d;
      near1_q <= near1_d;
    end
  end

  // Match full addresses of older entries in E3
  logic       load_valid;
  sq_ptr_t    load_ptr;
  page_tag_t  load_page;
  entry_vec_t older;
  entry_vec_t below;
  entry_vec_t hit;
  entry_vec_t select;

  assign load_valid = e3_i.req.valid && (e3_i.req.mtype == MOP_LOAD) && !e3_i.tlb_miss;
  assign load_ptr   = e3_i.req.sq_ptr;
  assign load_page  = e3_i.pa[PA_W-1:PAGE_OFF_W];

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      below[i] = (sq_idx_t'(i) < load_ptr.idx);
      older[i] = (entry_wrap_i[i] == load_ptr.wrap) ? below[i] : (sq_idx_t'(i) > load_ptr.idx);
      hit[i] = older[i] &&
          ((near0_q[i] && part0_live_i[i] && (part0_pa_i[i][PA_W-1:PAGE_OFF_W] == load_page)) ||
           (near1_q[i] && part1_live_i[i] && (part1_pa_i[i][PA_W-1:PAGE_OFF_W] == load_page)));
    end
  end

  // Pick the youngest: entries below the load's position are younger than
  // those at or above it, because the older window wraps around there
  entry_vec_t select_below;
  entry_vec_t select_any;
  logic       found_below;
  logic       found_any;
  sq_idx_t    select_idx;
  logic       [$clog2(SQ_DEPTH)-1:0] select_local;

  sfl_bit_pick #(
    .N      (SQ_DEPTH),
    .HIGHEST(1'b1)
  ) u_pick_below (
    .vec_i   (hit & below),
    .onehot_o(select_below),
    .found_o (found_below)
  );

  sfl_bit_pick #(
    .N      (SQ_DEPTH),
    .HIGHEST(1'b1)
  ) u_pick_any (
    .vec_i   (hit),
    .onehot_o(select_any),
    .found_o (found_any)
  );

  assign select = found_below ? select_below : select_any;

  sfl_onehot_encode #(
    .N(SQ_DEPTH)
  ) u_encode (
    .onehot_i(select),
    .index_o (select_local)
  );

  assign select_idx = sq_idx_t'(select_local);

  // Read the selected entry
  xdata_t                      select_data;
  byte_mask_t                  select_mask;
  logic       [WORD_OFF_W-1:0] select_offset;
  logic                        select_forwardable;
  logic                        select_data_valid;
  logic                        select_wrap;

  always_comb begin
    select_data        = '0;
    select_mask        = '0;
    select_offset      = '0;
    select_forwardable = 1'b0;
    select_data_valid  = 1'b0;
    select_wrap        = 1'b0;
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (select[i]) begin
        select_data        = select_data | data_i[i];
        select_mask        = select_mask | part0_mask_i[i];
        select_offset      = select_offset | part0_pa_i[i][WORD_OFF_W-1:0];
        select_forwardable = select_forwardable | entry_forwardable_i[i];
        select_data_valid  = select_data_valid | data_valid_i[i];
        select_wrap        = select_wrap | entry_wrap_i[i];
      end
    end
  end

  // Rotate the store data into the lanes of its word
  xdata_t select_lanes;

  sfl_lane_rotate #(
    .LANES (WORD_BYTES),
    .LANE_W(8)
  ) u_lanes (
    .data_i (select_data),
    .shift_i(select_offset),
    .data_o (select_lanes)
  );

  // Classify the result
  fwd_result_t fwd_d;
  fwd_result_t fwd_q;
  logic        covered;

  assign covered = ((e3_i.req.mask & ~select_mask) == '0);

  always_comb begin
    fwd_d        = '0;
    fwd_d.status = FWD_NONE;
    fwd_d.sq_ptr = '{wrap: select_wrap, idx: select_idx};
    if (load_valid && (hit != '0)) begin
      if (e3_i.req.fwd_disable || !select_forwardable || !covered) begin
        fwd_d.status = FWD_WAIT_DRAIN;
      end else if (!select_data_valid) begin
        fwd_d.status = FWD_WAIT_DATA;
      end else begin
        fwd_d.status = FWD_HIT;
        fwd_d.data   = select_lanes;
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
                            part0_pa_i, part1_pa_i,
                            e3_i.pa[PAGE_OFF_W-1:0], e3_i.walk_id, e3_i.cacheable, e3_i.fault,
                            e3_i.req.replay, e3_i.req.rob, e3_i.req.size, e3_i.req.is_unsigned,
                            e3_i.req.amo_op, e3_i.req.lq_ptr, e3_i.req.split, e3_i.req.half,
                            e3_i.req.va, e3_i.req.order_wait, e3_i.req.fault};

  // Checks
  `SFL_ASSERT(a_pick_found, found_any == (hit != '0))
  `SFL_ASSERT_ONEHOT0(a_select_onehot, select)
  `SFL_ASSERT(a_select_is_hit, (select & ~hit) == '0)
  `SFL_ASSERT(a_hit_selects, (hit != '0) == (select != '0))
  `SFL_ASSERT(a_hit_needs_data, (fwd_q.status == FWD_HIT) |-> ($past(select_data_valid) && $past
                                (select_forwardable)))
  `SFL_ASSERT_KNOWN(a_status_known, fwd_q.status)

endmodule
