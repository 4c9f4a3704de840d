// Store queue oldest-first picks
module sfl_sq_pick
  import sfl_pkg::*;
  import sfl_sq_pkg::*;
#(
  parameter  int unsigned SQ_DEPTH  = 48,
  localparam int unsigned LocalIdxW = (SQ_DEPTH > 1) ? $clog2(SQ_DEPTH) : 1
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  entry_ctrl_t [ SQ_DEPTH-1:0] ctrl_i,
  input  entry_info_t [ SQ_DEPTH-1:0] info_i,
  input  sq_ptr_t                     head_i,
  input  sq_ptr_t                     commit_next_i,
  input  logic                        kill_valid_i,
  input  kill_t                       kill_i,
  input  logic                        st_write_i,
  input  logic                        tso_i,
  output logic        [ SQ_DEPTH-1:0] killed_o,
  output logic                        kill_any_o,
  output sq_ptr_t                     kill_tail_o,
  output logic        [ SQ_DEPTH-1:0] replay_pick_o,
  output logic                        replay_found_o,
  output sq_idx_t                     replay_idx_o,
  output logic                        replay_half_o,
  output logic        [ SQ_DEPTH-1:0] addr_evt_first_o,
  output logic        [ SQ_DEPTH-1:0] addr_evt_pick_o,
  output logic                        addr_evt_found_o,
  output logic        [LocalIdxW-1:0] addr_evt_local_o,
  output logic        [ SQ_DEPTH-1:0] holder_first_o,
  output logic                        holder_found_o,
  output logic        [LocalIdxW-1:0] holder_local_o
);

  `include "sfl_assert.svh"

  typedef logic [SQ_DEPTH-1:0] entry_vec_t;
  typedef logic [LocalIdxW-1:0] local_idx_t;

  local_idx_t head_local;

  assign head_local = local_idx_t'(head_i.idx);

  // Roll back on kill
  entry_vec_t committed;
  entry_vec_t kill_first;
  local_idx_t kill_local;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      committed[i] = sq_ptr_older('{wrap: ctrl_i[i].wrap, idx: sq_idx_t'(i)}, commit_next_i);
      killed_o[i] = ctrl_i[i].valid && !committed[i] &&
          kill_covers(kill_valid_i, kill_i, info_i[i].rob);
    end
  end

  // Find the oldest killed entry, the new tail
  sfl_bit_pick_from #(
    .N(SQ_DEPTH)
  ) u_kill_pick (
    .vec_i   (killed_o),
    .start_i (head_local),
    .onehot_o(kill_first),
    .found_o (kill_any_o)
  );

  sfl_onehot_encode #(
    .N(SQ_DEPTH)
  ) u_kill_encode (
    .onehot_i(kill_first),
    .index_o (kill_local)
  );

  always_comb begin
    kill_tail_o.idx  = sq_idx_t'(kill_local);
    kill_tail_o.wrap = (kill_tail_o.idx >= head_i.idx) ? head_i.wrap : ~head_i.wrap;
  end


  // Pick a part to replay, oldest first
  entry_vec_t replay_request;
  local_idx_t replay_local;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      replay_request[i] = (ctrl_i[i].replay != '0) && !killed_o[i];
    end
  end

  sfl_bit_pick_from #(
    .N(SQ_DEPTH)
  ) u_replay_pick (
    .vec_i   (replay_request),
    .start_i (head_local),
    .onehot_o(replay_pick_o),
    .found_o (replay_found_o)
  );

  sfl_onehot_encode #(
    .N(SQ_DEPTH)
  ) u_replay_encode (
    .onehot_i(replay_pick_o),
    .index_o (replay_local)
  );

  assign replay_idx_o  = sq_idx_t'(replay_local);
  assign replay_half_o = !ctrl_i[replay_idx_o].replay[0];

  // Pick a delayed AMO, LR or SC address event when the store pipe is idle
  entry_vec_t addr_evt_request;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      addr_evt_request[i] = ctrl_i[i].addr_evt && !killed_o[i];
    end
  end

  sfl_bit_pick_from #(
    .N(SQ_DEPTH)
  ) u_addr_evt_pick (
    .vec_i   (addr_evt_request),
    .start_i (head_local),
    .onehot_o(addr_evt_first_o),
    .found_o (addr_evt_found_o)
  );

  sfl_onehot_encode #(
    .N(SQ_DEPTH)
  ) u_addr_evt_encode (
    .onehot_i(addr_evt_first_o),
    .index_o (addr_evt_local_o)
  );

  assign addr_evt_pick_o = st_write_i ? '0 : addr_evt_first_o;

  // Name the oldest entry that holds younger loads
  entry_vec_t holder;

  always_comb begin
    for (int i = 0; i < SQ_DEPTH; i++) begin
      unique case (ctrl_i[i].mtype)
        MOP_FENCE, MOP_FENCE_TSO: holder[i] = ctrl_i[i].valid;
        MOP_AMO: holder[i] = ctrl_i[i].valid && (ctrl_i[i].aq || tso_i);
        // An LR reads its line only at the head, so every younger load waits
        MOP_LR: holder[i] = ctrl_i[i].valid;
        MOP_SC: holder[i] = ctrl_i[i].valid && ctrl_i[i].aq;
        default: holder[i] = 1'b0;
      endcase
    end
  end

  sfl_bit_pick_from #(
    .N(SQ_DEPTH)
  ) u_holder_pick (
    .vec_i   (holder),
    .start_i (head_local),
    .onehot_o(holder_first_o),
    .found_o (holder_found_o)
  );

  sfl_onehot_encode #(
    .N(SQ_DEPTH)
  ) u_holder_encode (
    .onehot_i(holder_first_o),
    .index_o (holder_local_o)
  );

  // Checks
  `SFL_ASSERT(a_commit_not_killed, (killed_o & committed) == '0)
  `SFL_ASSERT_ONEHOT0(a_replay_onehot, replay_pick_o)
  `SFL_ASSERT_ONEHOT0(a_addr_evt_onehot, addr_evt_pick_o)
  `SFL_ASSERT_ONEHOT0(a_holder_onehot, holder_first_o)
  `SFL_ASSERT_ONEHOT0(a_kill_onehot, kill_first)

endmodule
