// Address generation and dispatch gate
module sfl_agu
  import sfl_pkg::*;
#(
  parameter int unsigned LQ_DEPTH = 64,
  parameter int unsigned SQ_DEPTH = 48
) (
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  lsu_cfg_t                                      active_cfg_i,
  input  logic                                          dispatch_stop_i,
  input  logic          [DISPATCH_W-1:0]                dispatch_valid_i,
  input  dispatch_uop_t [DISPATCH_W-1:0]                dispatch_uop_i,
  output logic          [           1:0]                dispatch_ready_o,
  output logic          [DISPATCH_W-1:0]                disp_valid_o,
  output dispatch_uop_t [DISPATCH_W-1:0]                disp_uop_o,
  input  logic          [LQ_LIMIT_W-1:0]                lq_count_i,
  input  logic          [SQ_LIMIT_W-1:0]                sq_count_i,
  input  logic                                          kill_valid_i,
  input  kill_t                                         kill_i,
  input  logic          [LOAD_PIPES-1:0]                ld_issue_valid_i,
  output logic          [LOAD_PIPES-1:0]                ld_issue_ready_o,
  input  load_issue_t   [LOAD_PIPES-1:0]                ld_issue_i,
  input  logic                                          st_issue_valid_i,
  output logic                                          st_issue_ready_o,
  input  store_issue_t                                  st_issue_i,
  input  logic          [LOAD_PIPES-1:0]                lq_replay_valid_i,
  input  pipe_replay_t  [LOAD_PIPES-1:0]                lq_replay_i,
  input  logic                                          sq_replay_valid_i,
  input  pipe_replay_t                                  sq_replay_i,
  output lq_idx_t       [LOAD_PIPES-1:0]                lq_info_idx_o,
  input  queue_info_t   [LOAD_PIPES-1:0]                lq_info_i,
  output sq_idx_t                                       sq_info_idx_o,
  input  queue_info_t                                   sq_info_i,
  output logic          [LOAD_PIPES-1:0]                tag_rd_valid_o,
  output logic          [LOAD_PIPES-1:0][TAG_ROW_W-1:0] tag_rd_index_o,
  output pipe_e2_t      [  LOAD_PIPES:0]                e2_o
);

  `include "sfl_assert.svh"

  localparam int unsigned ADDR_PIPES = LOAD_PIPES + 1;
  localparam int unsigned STORE_PIPE = LOAD_PIPES;
  localparam int unsigned COUNT_W = 2;
  localparam logic [COUNT_W-1:0] MAX_COUNT = COUNT_W'(DISPATCH_W);
  localparam int unsigned SPAN_W = 2 * WORD_BYTES;
  localparam int unsigned TAG_INDEX_LSB = LINE_OFF_W;
  localparam logic [LQ_LIMIT_W-1:0] LQ_BUILD_LIMIT = LQ_LIMIT_W'(LQ_DEPTH);
  localparam logic [SQ_LIMIT_W-1:0] SQ_BUILD_LIMIT = SQ_LIMIT_W'(SQ_DEPTH);

  // Kill coverage of one ROB index
  function automatic logic killed(logic valid, kill_t kill, rob_idx_t rob);
    return valid && (rob_older(kill.rob, rob) || (kill.inclusive && (rob == kill.rob)));
  endfunction

  // Bytes of an access at offset zero
  function automatic byte_mask_t size_mask(mem_size_e size);
    unique case (size)
      SIZE_B:  return byte_mask_t'(8'h01);
      SIZE_H:  return byte_mask_t'(8'h03);
      SIZE_W:  return byte_mask_t'(8'h0F);
      default: return byte_mask_t'(8'hFF);
    endcase
  endfunction

  // Address bits that must be zero for natural alignment
  function automatic logic [WORD_OFF_W-1:0] align_mask(mem_size_e size);
    return WORD_OFF_W'((WORD_OFF_W + 1)'(size_bytes(size)) - (WORD_OFF_W + 1)'(1));
  endfunction

  // ---------------------------------------------------------------------------
  // Reset and kill history
  // ---------------------------------------------------------------------------

  logic live_q;
  logic kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      kill_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
      kill_q <= kill_valid_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch gate
  // ---------------------------------------------------------------------------

  logic [LQ_LIMIT_W-1:0] lq_limit;
  logic [SQ_LIMIT_W-1:0] sq_limit;
  logic [LQ_LIMIT_W-1:0] lq_free;
  logic [SQ_LIMIT_W-1:0] sq_free;
  logic [   COUNT_W-1:0] lq_room;
  logic [   COUNT_W-1:0] sq_room;
  logic [   COUNT_W-1:0] room;
  logic                  dispatch_open;

  // Clamp the limits to the build so that a stray value cannot overfill a queue
  assign lq_limit = (active_cfg_i.lq_limit > LQ_BUILD_LIMIT) ? LQ_BUILD_LIMIT
                                                             : active_cfg_i.lq_limit;
  assign sq_limit = (active_cfg_i.sq_limit > SQ_BUILD_LIMIT) ? SQ_BUILD_LIMIT
                                                             : active_cfg_i.sq_limit;

  // Count free entries under the limits
  assign lq_free = (lq_limit > lq_count_i) ? lq_limit - lq_count_i : '0;
  assign sq_free = (sq_limit > sq_count_i) ? sq_limit - sq_count_i : '0;
  assign lq_room = (lq_free >= LQ_LIMIT_W'(MAX_COUNT)) ? MAX_COUNT : COUNT_W'(lq_free);
  assign sq_room = (sq_free >= SQ_LIMIT_W'(MAX_COUNT)) ? MAX_COUNT : COUNT_W'(sq_free);
  assign room = (lq_room < sq_room) ? lq_room : sq_room;

  // Close the gate in and after reset, while stopped, and around a kill
  assign dispatch_open = live_q && !dispatch_stop_i && !kill_valid_i && !kill_q;
  assign dispatch_ready_o = dispatch_open ? room : '0;

  // Broadcast accepted slots
  always_comb begin
    for (int unsigned slot = 0; slot < DISPATCH_W; slot++) begin
      disp_valid_o[slot] = dispatch_valid_i[slot] && (COUNT_W'(slot) < dispatch_ready_o);
    end
  end

  assign disp_uop_o = dispatch_uop_i;

  // Only the queue limits reach the gate
  logic unused_cfg;
  assign unused_cfg = ^{
    active_cfg_i.model,
    active_cfg_i.fwd_disable,
    active_cfg_i.mdp_disable,
    active_cfg_i.mshr_limit,
    active_cfg_i.way_enable
  };

  // ---------------------------------------------------------------------------
  // E1 sources
  // ---------------------------------------------------------------------------

  logic         [ADDR_PIPES-1:0] issue_valid;
  logic         [ADDR_PIPES-1:0] issue_ready;
  xdata_t       [ADDR_PIPES-1:0] issue_base;
  imm_t         [ADDR_PIPES-1:0] issue_imm;
  logic         [ADDR_PIPES-1:0] replay_valid;
  pipe_replay_t [ADDR_PIPES-1:0] replay;
  queue_info_t  [ADDR_PIPES-1:0] info;

  // Replays take the slot ahead of issue
  always_comb begin
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      issue_valid[pipe] = ld_issue_valid_i[pipe];
      issue_base[pipe] = ld_issue_i[pipe].base;
      issue_imm[pipe] = ld_issue_i[pipe].imm;
      replay_valid[pipe] = lq_replay_valid_i[pipe];
      replay[pipe] = lq_replay_i[pipe];
      lq_info_idx_o[pipe] = lq_replay_valid_i[pipe] ? lq_replay_i[pipe].lq_idx
                                                    : ld_issue_i[pipe].lq_idx;
      info[pipe] = lq_info_i[pipe];
    end
    issue_valid[STORE_PIPE]  = st_issue_valid_i;
    issue_base[STORE_PIPE]   = st_issue_i.base;
    issue_imm[STORE_PIPE]    = st_issue_i.imm;
    replay_valid[STORE_PIPE] = sq_replay_valid_i;
    replay[STORE_PIPE]       = sq_replay_i;
    sq_info_idx_o            = sq_replay_valid_i ? sq_replay_i.sq_idx : st_issue_i.sq_idx;
    info[STORE_PIPE]         = sq_info_i;

    for (int unsigned pipe = 0; pipe < ADDR_PIPES; pipe++) begin
      issue_ready[pipe] = live_q && !replay_valid[pipe];
    end
  end

  assign ld_issue_ready_o = issue_ready[LOAD_PIPES-1:0];
  assign st_issue_ready_o = issue_ready[STORE_PIPE];

  // ---------------------------------------------------------------------------
  // E1 address, split and faults
  // ---------------------------------------------------------------------------

  pipe_e2_t [ADDR_PIPES-1:0] e2_d;
  pipe_e2_t [ADDR_PIPES-1:0] e2_q;
  vaddr_t   [ADDR_PIPES-1:0] part_va;

  for (genvar pipe = 0; pipe < ADDR_PIPES; pipe++) begin : g_e1
    logic                    op_valid;
    logic                    from_replay;
    vaddr_t                  sum;
    vaddr_t                  va;
    logic                    half;
    byte_mask_t              access_mask;
    logic       [SPAN_W-1:0] span;
    logic                    line_op;
    logic                    atomic;
    logic                    misaligned;
    logic                    crosses;
    logic                    is_prefetch;
    mop_type_e               mtype;

    assign from_replay = replay_valid[pipe];
    assign op_valid = from_replay || (issue_valid[pipe] && issue_ready[pipe]);
    assign mtype = info[pipe].mtype;

    // Add base and sign-extended immediate
    assign sum = issue_base[pipe] + {{(VA_W - IMM_W) {issue_imm[pipe][IMM_W-1]}}, issue_imm[pipe]};
    assign va = from_replay ? replay[pipe].va : sum;
    assign half = from_replay && replay[pipe].half;

    // Classify the operation
    assign line_op = mtype inside {MOP_CBO, MOP_PREFETCH};
    assign atomic = mtype inside {MOP_AMO, MOP_LR, MOP_SC};
    assign is_prefetch = (mtype == MOP_PREFETCH);

    // Place the bytes across two words
    assign access_mask = size_mask(info[pipe].size);
    assign span = {{WORD_BYTES{1'b0}}, access_mask} << va[WORD_OFF_W-1:0];
    assign crosses = |span[SPAN_W-1:WORD_BYTES];
    assign misaligned = atomic && |(va[WORD_OFF_W-1:0] & align_mask(info[pipe].size));

    // Second part starts at the next word
    assign part_va[pipe] = half ? {va[VA_W-1:WORD_OFF_W] + (VA_W - WORD_OFF_W)'(1),
                                   {WORD_OFF_W{1'b0}}} : va;

    // Build the E2 payload
    always_comb begin
      e2_d[pipe]             = '0;
      e2_d[pipe].valid       = op_valid && !killed(kill_valid_i, kill_i, info[pipe].rob);
      e2_d[pipe].replay      = from_replay;
      e2_d[pipe].rob         = info[pipe].rob;
      e2_d[pipe].mtype       = mtype;
      e2_d[pipe].size        = info[pipe].size;
      e2_d[pipe].is_unsigned = info[pipe].is_unsigned;
      e2_d[pipe].amo_op      = info[pipe].amo_op;
      e2_d[pipe].cbo_op      = info[pipe].cbo_op;
      e2_d[pipe].lq_ptr      = info[pipe].lq_ptr;
      e2_d[pipe].sq_ptr      = info[pipe].sq_ptr;
      e2_d[pipe].split       = crosses && !line_op && !atomic;
      e2_d[pipe].half        = half;
      e2_d[pipe].va          = part_va[pipe];
      e2_d[pipe].order_wait  = info[pipe].order_wait;
      e2_d[pipe].fwd_disable = info[pipe].fwd_disable;

      if (line_op) begin
        e2_d[pipe].mask = '1;
      end else if (half) begin
        e2_d[pipe].mask = span[SPAN_W-1:WORD_BYTES];
      end else begin
        e2_d[pipe].mask = span[WORD_BYTES-1:0];
      end

      // Misaligned atomics fault before a bus error can be reported
      if (misaligned) begin
        e2_d[pipe].fault.valid = 1'b1;
        e2_d[pipe].fault.cause = (mtype == MOP_LR) ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      end else if (from_replay && replay[pipe].bus_error && !is_prefetch) begin
        e2_d[pipe].fault.valid = 1'b1;
        e2_d[pipe].fault.cause = EXC_LOAD_ACCESS;
      end
    end
  end

  // Read the tag copies with the part address
  always_comb begin
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      tag_rd_valid_o[pipe] = replay_valid[pipe] || (issue_valid[pipe] && issue_ready[pipe]);
      tag_rd_index_o[pipe] = part_va[pipe][TAG_INDEX_LSB+:TAG_ROW_W];
    end
  end

  // ---------------------------------------------------------------------------
  // E2 register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e2_q <= '0;
    end else begin
      e2_q <= e2_d;
    end
  end

  assign e2_o = e2_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `SFL_ASSERT_INIT(a_lq_depth_range, (LQ_DEPTH > 0) && (LQ_DEPTH <= LQ_DEPTH_MAX))
  `SFL_ASSERT_INIT(a_sq_depth_range, (SQ_DEPTH > 0) && (SQ_DEPTH <= SQ_DEPTH_MAX))

  for (genvar slot = 0; slot < DISPATCH_W; slot++) begin : g_dispatch_checks
    `SFL_ASSERT(a_accept_below_count,
                disp_valid_o[slot] == (dispatch_valid_i[slot] && (slot < dispatch_ready_o)))
    if (slot > 0) begin : g_prefix
      `SFL_ASSERT(a_input_prefix, dispatch_valid_i[slot] |-> dispatch_valid_i[slot-1])
      `SFL_ASSERT(a_accept_prefix, disp_valid_o[slot] |-> disp_valid_o[slot-1])
    end
  end

  `SFL_ASSERT(a_closed_when_stopped, dispatch_stop_i |-> (dispatch_ready_o == '0))
  `SFL_ASSERT(a_closed_on_kill, kill_valid_i |-> (dispatch_ready_o == '0))
  `SFL_ASSERT(a_closed_after_kill, $past(kill_valid_i) |-> (dispatch_ready_o == '0))
  `SFL_ASSERT(
      a_lq_limit_kept,
      (LQ_LIMIT_W + 1)'(lq_count_i) + (LQ_LIMIT_W + 1)'(dispatch_ready_o) <= (LQ_LIMIT_W + 1)'(lq_limit) || (dispatch_ready_o == '0))
  `SFL_ASSERT(
      a_sq_limit_kept,
      (SQ_LIMIT_W + 1)'(sq_count_i) + (SQ_LIMIT_W + 1)'(dispatch_ready_o) <= (SQ_LIMIT_W + 1)'(sq_limit) || (dispatch_ready_o == '0))

  for (genvar pipe = 0; pipe < ADDR_PIPES; pipe++) begin : g_pipe_checks
    `SFL_ASSERT(a_replay_blocks_issue, replay_valid[pipe] |-> !issue_ready[pipe])
    `SFL_ASSERT(a_replay_wins_slot,
                (replay_valid[pipe] && !killed(
                    kill_valid_i, kill_i, info[pipe].rob
                )) |=> (e2_o[pipe].valid && e2_o[pipe].replay))
    `SFL_ASSERT(a_issue_only_part0, (e2_o[pipe].valid && !e2_o[pipe].replay) |-> !e2_o[pipe].half)
    `SFL_ASSERT_KNOWN(a_e2_valid_known, e2_o[pipe].valid)
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_issue_checks
    `SFL_ASSERT(a_load_issue_in_range,
                (ld_issue_valid_i[pipe] && ld_issue_ready_o[pipe]) |->
                (32'(ld_issue_i[pipe].lq_idx) < LQ_DEPTH))
  end
  `SFL_ASSERT(a_store_issue_in_range,
              (st_issue_valid_i && st_issue_ready_o) |-> (32'(st_issue_i.sq_idx) < SQ_DEPTH))

  `SFL_ASSERT_KNOWN(a_ready_known, dispatch_ready_o)

endmodule
