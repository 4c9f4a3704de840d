// Data cache load pipe
module sfl_dcache_load_pipe
  import sfl_pkg::*;
#(
  parameter  int unsigned NUM_WAYS = 8,
  localparam int unsigned RowSets  = SETS / TAG_ROWS
) (
  input  logic                                      clk_i,
  input  logic                                      rst_ni,
  input  logic                                      kill_valid_i,
  input  kill_t                                     kill_i,
  input  logic                                      tag_read_valid_i,
  input  logic        [TAG_ROW_W-1:0]               tag_read_row_i,
  input  logic                                      tag_write_valid_i,
  input  set_idx_t                                  tag_write_set_i,
  input  way_t                                      tag_write_way_i,
  input  tag_t                                      tag_write_tag_i,
  input  pipe_e3_t                                  e3_i,
  output logic        [TAG_ROW_W-1:0]               lookup_row_o,
  input  logic        [  RowSets-1:0][NUM_WAYS-1:0] way_valid_i,
  output logic                                      read_o,
  output logic        [ NUM_WAYS-1:0]               read_way_o,
  output bank_idx_t                                 read_bank_o,
  output bank_row_t                                 read_row_o,
  input  logic                                      conflict_i,
  output logic                                      touch_valid_o,
  output set_idx_t                                  touch_set_o,
  output way_t                                      touch_way_o,
  input  xdata_t      [    BANKS-1:0][NUM_WAYS-1:0] rdata_i,
  input  fwd_result_t                               sq_fwd_i,
  input  fwd_result_t                               sb_fwd_i,
  input  xdata_t                                    split_data_i,
  input  logic                                      prefetch_write_i,
  output logic                                      miss_valid_o,
  output miss_req_t                                 miss_req_o,
  input  miss_rsp_t                                 miss_rsp_i,
  output ld_result_t                                ld_result_o,
  output logic                                      ld_wb_valid_o,
  output load_wb_t                                  ld_wb_o
);

  `include "sfl_assert.svh"

  localparam int unsigned TagLo = LINE_OFF_W + SET_W;
  localparam int unsigned RowBit = LINE_OFF_W - 1;
  localparam int unsigned ByteOffW = WORD_OFF_W;
  localparam int unsigned CountW = $clog2(WORD_BYTES + 1);

  // Tag read, E2
  logic                                      tag_read_q;
  logic        [TAG_ROW_W-1:0]               tag_row_q;
  tag_t        [  RowSets-1:0][NUM_WAYS-1:0] row_tags;
  tag_t        [  RowSets-1:0][NUM_WAYS-1:0] row_tags_patched;

  // Tag compare, E3
  tag_t        [  RowSets-1:0][NUM_WAYS-1:0] e3_tags_q;
  logic        [TAG_ROW_W-1:0]               e3_row_q;
  logic                                      e3_tags_valid_q;
  logic        [  RowSets-1:0][NUM_WAYS-1:0] row_hit;
  logic        [ NUM_WAYS-1:0]               hit_way;
  logic                                      e3_needs_data;
  logic                                      e3_killed;

  // Data select, E4
  logic                                      e4_valid_q;
  pipe_e3_t                                  e4_q;
  logic                                      e4_hit_q;
  logic        [ NUM_WAYS-1:0]               e4_way_q;
  logic        [ NUM_WAYS-1:0]               e4_group;
  logic        [    BANKS-1:0]               e4_bank_q;
  logic                                      e4_conflict_q;
  xdata_t                                    e4_split_q;
  logic                                      e4_prefetch_write_q;
  logic                                      e4_touch_q;
  logic                                      e4_live;
  logic                                      e4_is_prefetch;
  logic                                      e4_is_atomic;
  logic                                      e4_part0;
  fault_t                                    e4_fault;
  logic                                      e4_cacheable_miss;
  xdata_t                                    cache_word;
  xdata_t                                    word;
  logic        [   2*XLEN-1:0]               pair;
  logic        [ ByteOffW-1:0]               shift;
  logic        [   CountW-1:0]               part1_bytes;
  logic        [   2*XLEN-1:0]               shifted;
  xdata_t                                    value;
  ld_outcome_e                               outcome;
  logic                                      forwarded;
  logic                                      write_back;
  logic                                      wb_valid_q;
  load_wb_t                                  wb_q;

  // Match a kill against a ROB index
  function automatic logic killed(rob_idx_t rob);
    return kill_valid_i &&
        (rob_older(kill_i.rob, rob) || (kill_i.inclusive && (rob == kill_i.rob)));
  endfunction

  sfl_dcache_tag_copy #(
    .NUM_WAYS(NUM_WAYS)
  ) u_tags (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .read_valid_i (tag_read_valid_i),
    .read_row_i   (tag_read_row_i),
    .read_tags_o  (row_tags),
    .write_valid_i(tag_write_valid_i),
    .write_set_i  (tag_write_set_i),
    .write_way_i  (tag_write_way_i),
    .write_tag_i  (tag_write_tag_i)
  );

  // Lay a tag write during E2 over the row before it is registered
  always_comb begin
    row_tags_patched = row_tags;
    if (tag_write_valid_i && (tag_write_set_i[TAG_ROW_W-1:0] == tag_row_q)) begin
      row_tags_patched[tag_write_set_i[SET_W-1:TAG_ROW_W]][tag_write_way_i] = tag_write_tag_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_read_q      <= 1'b0;
      tag_row_q       <= '0;
      e3_tags_valid_q <= 1'b0;
      e3_row_q        <= '0;
    end else begin
      tag_read_q      <= tag_read_valid_i;
      tag_row_q       <= tag_read_row_i;
      e3_tags_valid_q <= tag_read_q;
      e3_row_q        <= tag_row_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_read_q) begin
      e3_tags_q <= row_tags_patched;
    end
  end

  // Pick the hits of the set that PA[12] names. Both sets of the row are
  // compared first, because PA[12] arrives with the tag.
  assign lookup_row_o = tag_row_q;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_pick
    assign hit_way[way] = row_hit[e3_i.pa[TagLo-1]][way];
  end

  // Request the data macro for a cacheable load with a hit
  assign e3_needs_data = e3_i.req.valid && (e3_i.req.mtype == MOP_LOAD) && !e3_i.req.fault.valid
                         && !e3_i.fault.valid && !e3_i.tlb_miss && e3_i.cacheable;
  assign read_o = e3_needs_data && (hit_way != '0);
  assign read_way_o = e3_needs_data ? hit_way : '0;
  assign read_bank_o = e3_i.pa[LINE_OFF_W-2:WORD_OFF_W];
  assign read_row_o = {e3_i.pa[TagLo-1:LINE_OFF_W], e3_i.pa[RowBit]};
  assign e3_killed = killed(e3_i.req.rob);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e4_valid_q    <= 1'b0;
      e4_q          <= '0;
      e4_hit_q      <= 1'b0;
      e4_way_q      <= '0;
      e4_bank_q     <= '0;
      e4_conflict_q <= 1'b0;
      e4_touch_q    <= 1'b0;
    end else begin
      e4_valid_q <= e3_i.req.valid && !e3_killed;
      e4_touch_q <= read_o && !conflict_i;
      if (e3_i.req.valid) begin
        e4_q          <= e3_i;
        e4_hit_q      <= hit_way != '0;
        e4_way_q      <= hit_way;
        e4_bank_q     <= BANKS'(1) << read_bank_o;
        e4_conflict_q <= conflict_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (e3_i.req.valid) begin
      e4_split_q          <= split_data_i;
      e4_prefetch_write_q <= prefetch_write_i;
    end
  end

  // Touch the replacement bits of a load hit
  assign touch_valid_o = e4_touch_q;
  assign touch_set_o   = e4_q.pa[TagLo-1:LINE_OFF_W];
  always_comb begin
    touch_way_o = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (e4_way_q[way]) begin
        touch_way_o = way_t'(way);
      end
    end
  end

  // Select the word of the hit macro. Words 4 to 7 of way v sit in group
  // v + NUM_WAYS - NUM_WAYS/2, wrapped, so the one-hot way is turned by that
  // step.
  assign e4_group = e4_q.pa[RowBit] ? {e4_way_q[NUM_WAYS/2-1:0], e4_way_q[NUM_WAYS-1:NUM_WAYS/2]} : e4_way_q;

  always_comb begin
    cache_word = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int group = 0; group < NUM_WAYS; group++) begin
        cache_word |= rdata_i[bank][group] & {XLEN{e4_bank_q[bank] && e4_group[group]}};
      end
    end
  end

  // Compare the E3 tag with both sets of the row, with their valid bits read
  // in E2
  for (genvar row_set = 0; row_set < RowSets; row_set++) begin : g_compare
    for (genvar way = 0; way < NUM_WAYS; way++) begin : g_way
      assign row_hit[row_set][way] = way_valid_i[row_set][way]
                                     && (e3_tags_q[row_set][way] == e3_i.pa[PA_W-1:TagLo]);
    end
  end

  // Pick the source: SQ forward, SB forward, then the cache
  always_comb begin
    if (sq_fwd_i.status == FWD_HIT) begin
      word = sq_fwd_i.data;
    end else if (sb_fwd_i.status == FWD_HIT) begin
      word = sb_fwd_i.data;
    end else begin
      word = cache_word;
    end
  end

  // Align the bytes. Part 1 of a split load starts from the part 0 byte that
  // lies size minus part 1 bytes below the end of the word.
  always_comb begin
    part1_bytes = '0;
    for (int byte_index = 0; byte_index < WORD_BYTES; byte_index++) begin
      part1_bytes += CountW'(e4_q.req.mask[byte_index]);
    end
  end

  always_comb begin
    if (e4_q.req.split && e4_q.req.half) begin
      pair  = {word, e4_split_q};
      shift = ByteOffW'(part1_bytes) - ByteOffW'(size_bytes(e4_q.req.size));
    end else begin
      pair  = {XLEN'(0), word};
      shift = e4_q.pa[ByteOffW-1:0];
    end
    shifted = pair >> {shift, 3'b000};
  end

  // Extend to the register width
  always_comb begin
    unique case (e4_q.req.size)
      SIZE_B:  value = e4_q.req.is_unsigned ? XLEN'(shifted[7:0]) : XLEN'($signed(shifted[7:0]));
      SIZE_H:  value = e4_q.req.is_unsigned ? XLEN'(shifted[15:0]) : XLEN'($signed(shifted[15:0]));
      SIZE_W:  value = e4_q.req.is_unsigned ? XLEN'(shifted[31:0]) : XLEN'($signed(shifted[31:0]));
      default: value = shifted[XLEN-1:0];
    endcase
  end

  // Decide the outcome in the order fault, walk, ordering, SQ, SB, macro
  // conflict, miss, hit
  assign e4_live        = e4_valid_q && !killed(e4_q.req.rob);
  assign e4_is_prefetch = e4_q.req.mtype == MOP_PREFETCH;
  assign e4_is_atomic   = e4_q.req.mtype inside {MOP_AMO, MOP_LR, MOP_SC};
  assign e4_part0       = e4_q.req.split && !e4_q.req.half;
  // Take the address fault first, then translation. An uncached region
  // without a fault is refused as well, because the L2 moves only lines.
  always_comb begin
    if (e4_q.req.fault.valid) begin
      e4_fault = e4_q.req.fault;
    end else if (e4_q.fault.valid) begin
      e4_fault = e4_q.fault;
    end else begin
      e4_fault.valid = !e4_q.tlb_miss && !e4_q.cacheable;
      e4_fault.cause = (e4_q.req.mtype inside {MOP_AMO, MOP_SC}) ? EXC_STORE_ACCESS
                                                                  : EXC_LOAD_ACCESS;
    end
  end

  assign e4_cacheable_miss = !e4_fault.valid && !e4_q.tlb_miss && e4_q.cacheable && !e4_hit_q;

  // Send the miss without the kill of this cycle, because the MSHR answer
  // reaches the LQ in the same cycle and kill_i arrives late. The line of a
  // load killed in E4 is fetched as for one killed a cycle later.
  logic e4_miss;

  assign e4_miss = e4_valid_q && e4_cacheable_miss;

  always_comb begin
    outcome      = LD_DONE;
    forwarded    = 1'b0;
    miss_valid_o = 1'b0;
    if (e4_is_prefetch) begin
      miss_valid_o = e4_miss;
    end else if (e4_fault.valid) begin
      outcome = LD_FAULT;
    end else if (e4_q.tlb_miss) begin
      outcome = LD_WAIT_WALK;
    end else if (e4_is_atomic) begin
      outcome = LD_DONE;
    end else if (e4_q.req.order_wait) begin
      outcome = LD_WAIT_ORDER;
    end else if (sq_fwd_i.status == FWD_WAIT_DATA) begin
      outcome = LD_WAIT_SQ_DATA;
    end else if (sq_fwd_i.status == FWD_WAIT_DRAIN) begin
      outcome = LD_WAIT_SQ_DRAIN;
    end else if (sq_fwd_i.status == FWD_HIT) begin
      forwarded = 1'b1;
    end else if (sb_fwd_i.status inside {FWD_WAIT_DATA, FWD_WAIT_DRAIN}) begin
      outcome = LD_WAIT_SB_DRAIN;
    end else if (sb_fwd_i.status == FWD_HIT) begin
      outcome = LD_DONE;
    end else if (e4_conflict_q) begin
      outcome = LD_REPLAY;
    end else if (!e4_hit_q) begin
      miss_valid_o = e4_miss;
      outcome      = miss_rsp_i.accepted ? LD_WAIT_FILL : LD_WAIT_MSHR_FREE;
    end
  end

  // Send the miss of a load or a prefetch
  assign miss_req_o.kind        = !e4_is_prefetch ? MISS_READ
                                : e4_prefetch_write_q ? MISS_PREFETCH_WRITE : MISS_PREFETCH;
  assign miss_req_o.line        = e4_q.pa[PA_W-1:LINE_OFF_W];
  assign miss_req_o.have_shared = 1'b0;
  assign miss_req_o.way         = '0;

  // Report the outcome to the LQ
  always_comb begin
    ld_result_o            = '0;
    ld_result_o.valid      = e4_live;
    ld_result_o.lq_idx     = e4_q.req.lq_ptr.idx;
    ld_result_o.half       = e4_q.req.half;
    ld_result_o.outcome    = outcome;
    ld_result_o.mshr_id    = miss_rsp_i.mshr_id;
    ld_result_o.sq_ptr     = sq_fwd_i.sq_ptr;
    ld_result_o.sb_idx     = sb_fwd_i.sb_idx;
    ld_result_o.walk_id    = e4_q.walk_id;
    ld_result_o.pa         = e4_q.pa;
    ld_result_o.mask       = e4_q.req.mask;
    ld_result_o.forwarded  = forwarded;
    ld_result_o.fwd_sq_ptr = sq_fwd_i.sq_ptr;
    ld_result_o.data       = e4_part0 ? word : value;
  end

  // Write back a finished load, a fault or a prefetch. Part 0 of a split load
  // and the atomics are not written back here.
  assign write_back = e4_live && !e4_is_atomic
                      && (e4_is_prefetch || (outcome == LD_FAULT)
                          || ((outcome == LD_DONE) && !e4_part0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_q       <= '0;
    end else begin
      wb_valid_q <= write_back;
      if (write_back) begin
        wb_q.rob   <= e4_q.req.rob;
        wb_q.data  <= (e4_is_prefetch || (outcome == LD_FAULT)) ? '0 : value;
        wb_q.fault <= e4_is_prefetch ? '0 : e4_fault;
        wb_q.tval  <= e4_q.req.va;
      end
    end
  end

  assign ld_wb_valid_o = wb_valid_q;
  assign ld_wb_o       = wb_q;

  // Fields that the other queue fills
  logic unused_inputs;
  assign unused_inputs = ^{sq_fwd_i.sb_idx, sb_fwd_i.sq_ptr, shifted[2*XLEN-1:XLEN]};

  // Checks
  logic part1_low;

  assign part1_low = (part1_bytes != '0) && !e4_q.req.mask[WORD_BYTES-1];

  `SFL_ASSERT_ONEHOT0(a_hit_one_way, hit_way & {NUM_WAYS{e3_i.req.valid}})
  `SFL_ASSERT(a_tags_read_for_e3, e3_i.req.valid |-> e3_tags_valid_q)
  `SFL_ASSERT(a_tag_row_matches, e3_i.req.valid |-> (e3_row_q == e3_i.req.va[TagLo-2:LINE_OFF_W]))
  `SFL_ASSERT(a_split_part1_mask, e4_valid_q && e4_q.req.split && e4_q.req.half |-> part1_low)
  `SFL_ASSERT(a_miss_not_conflict, miss_valid_o |-> !e4_conflict_q)
  `SFL_ASSERT_KNOWN(a_result_valid_known, ld_result_o.valid)
  `SFL_ASSERT_KNOWN(a_wb_valid_known, ld_wb_valid_o)

endmodule
