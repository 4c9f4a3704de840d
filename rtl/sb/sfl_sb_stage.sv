// Store buffer staging and combining
module sfl_sb_stage
  import sfl_pkg::*;
  import sfl_sb_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       ready_i,
  input  logic                       tso_i,
  input  logic        [  CountW-1:0] count_i,
  input  sb_idx_t                    tail_idx_i,
  input  entry_ctrl_t [SB_DEPTH-1:0] ctrl_i,
  input  line_addr_t  [SB_DEPTH-1:0] line_i,
  input  entry_vec_t  [SB_DEPTH-1:0] wait_i,
  input  word_vec_t   [SB_DEPTH-1:0] sent_i,
  input  epoch_t                     epoch_i,
  input  entry_vec_t                 offered_i,
  input  entry_vec_t                 dropping_i,
  input  logic                       write_valid_i,
  output logic                       write_ready_o,
  input  sb_write_t                  write_i,
  output logic                       write_take_o,
  output logic                       stage_valid_o,
  output cbo_op_e                    stage_cbo_op_o,
  output logic                       stage_epoch_close_o,
  output logic                       write_fire_o,
  output line_addr_t                 write_line_o,
  output logic                       write_store_o,
  output logic                       write_line_op_o,
  output line_mask_t                 write_mask_o,
  output line_data_t                 write_data_o,
  output entry_vec_t                 same_line_o,
  output logic                       combine_ok_o,
  output logic                       alloc_o,
  output sb_idx_t                    target_idx_o,
  output logic                       write_joins_o
);

  `include "sfl_assert.svh"

  // Take the write from the SQ into the stage register. Its combining match
  // and entry write happen in the next cycle, so the SQ's hand-off never
  // waits on them. Ready is registered. It leaves a slot for the staged write
  // and for the one accepted in this cycle, so a staged write always finds
  // room and stays exactly one cycle.
  logic                   space_q;
  logic                   space_d;
  logic                   stage_valid_q;
  sb_write_t              stage_q;
  logic      [CountW-1:0] room_needed;

  assign write_ready_o = ready_i && space_q;
  assign write_take_o  = write_valid_i && write_ready_o;
  assign room_needed   = count_i + CountW'(stage_valid_q) + CountW'(write_take_o);
  assign space_d       = (room_needed < FullCount);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      space_q       <= 1'b0;
      stage_valid_q <= 1'b0;
      stage_q       <= '0;
    end else begin
      space_q       <= space_d;
      stage_valid_q <= write_take_o;
      if (write_take_o) begin
        stage_q <= write_i;
      end
    end
  end

  // Decode the staged write
  logic       write_zero;
  sb_idx_t    youngest_idx;
  entry_vec_t combine_match;
  entry_vec_t combine_pick;
  logic       full;
  logic       needs_entry;
  logic       combine;
  sb_idx_t    combine_idx;

  assign write_line_o = stage_q.pa[PA_W-1:LINE_OFF_W];
  assign write_zero = (stage_q.mtype == MOP_CBO) && (stage_q.cbo_op == CBO_ZERO);
  assign write_store_o = write_has_bytes(stage_q.mtype, stage_q.cbo_op);
  assign write_line_op_o = (stage_q.mtype == MOP_CBO) && (stage_q.cbo_op != CBO_ZERO);
  assign write_mask_o = write_line_mask(
      stage_q.mtype, stage_q.cbo_op, stage_q.mask, stage_q.pa[LINE_OFF_W-1:WORD_OFF_W]
  );
  assign write_data_o = write_zero ? '0 : {LINE_WORDS{stage_q.data}};
  assign youngest_idx = tail_idx_i - sb_idx_t'(1);
  assign full = (count_i == FullCount);

  // Combine into an entry of the line that is in the current epoch and has
  // not begun to write, only the youngest entry under TSO. An entry offered
  // in this cycle takes no more stores, because its words may be written now
  // and the entry must stay whole or be the one partly written entry. A store
  // that joins an entry chosen for the next offer clears the last mark of
  // that entry when the offer is presented.
  entry_vec_t superseded;

  always_comb begin
    superseded = '0;
    for (int j = 0; j < SB_DEPTH; j++) begin
      if (ctrl_i[j].valid) begin
        superseded = superseded | wait_i[j];
      end
    end
    for (int i = 0; i < SB_DEPTH; i++) begin
      same_line_o[i] = ctrl_i[i].valid && !ctrl_i[i].is_cbo && (line_i[i] == write_line_o);
      combine_match[i] = same_line_o[i] && !superseded[i] && !dropping_i[i] &&
          (ctrl_i[i].own != OWN_DROPPED) &&
          (ctrl_i[i].epoch == epoch_i) && (sent_i[i] == '0) && !offered_i[i] &&
          (!tso_i || (sb_idx_t'(i) == youngest_idx));
    end
  end

  sfl_bit_pick #(
    .N      (SB_DEPTH),
    .HIGHEST(1'b0)
  ) u_combine_pick (
    .vec_i   (combine_match),
    .onehot_o(combine_pick),
    .found_o (combine_ok_o)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_combine_encode (
    .onehot_i(combine_pick),
    .index_o (combine_idx)
  );

  assign needs_entry         = (write_store_o && !combine_ok_o) || write_line_op_o;
  assign write_fire_o        = stage_valid_q;
  assign alloc_o             = write_fire_o && needs_entry;
  assign combine             = write_fire_o && write_store_o && combine_ok_o;
  assign target_idx_o        = combine ? combine_idx : tail_idx_i;
  assign write_joins_o       = write_fire_o && write_store_o;

  assign stage_valid_o       = stage_valid_q;
  assign stage_cbo_op_o      = stage_q.cbo_op;
  assign stage_epoch_close_o = stage_q.epoch_close;

  // Sink unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{stage_q.pa[WORD_OFF_W-1:0]};

  // Checks
  `SFL_ASSERT(a_take_only_when_ready, write_valid_i && !write_ready_o |-> !write_take_o)
  `SFL_ASSERT(a_stage_has_room, alloc_o |-> !full)
  `SFL_ASSERT(a_write_stable, write_valid_i && !write_ready_o |=> write_valid_i && $stable(write_i))
  `SFL_ASSERT(
      a_write_types,
      write_valid_i |-> (write_i.mtype inside {MOP_STORE, MOP_CBO, MOP_FENCE, MOP_FENCE_TSO}))
  `SFL_ASSERT(a_no_write_in_reset_exit, !ready_i |-> !write_ready_o)
  `SFL_ASSERT(a_combine_not_offered, combine |-> !offered_i[combine_idx])
  `SFL_ASSERT_ONEHOT0(a_one_combine_target, combine_match)

endmodule
