// Store buffer ownership requests
module sfl_sb_own
  import sfl_pkg::*;
  import sfl_sb_pkg::*;
(
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  sb_idx_t                    head_idx_i,
  input  entry_ctrl_t [SB_DEPTH-1:0] ctrl_i,
  input  line_addr_t  [SB_DEPTH-1:0] line_i,
  input  way_t        [SB_DEPTH-1:0] way_i,
  output logic                       own_req_valid_o,
  input  logic                       own_req_ready_i,
  output coh_req_t                   own_req_o,
  input  logic                       coh_rsp_valid_i,
  input  coh_rsp_t                   coh_rsp_i,
  output logic                       own_miss_valid_o,
  output miss_req_t                  own_miss_req_o,
  input  miss_rsp_t                  own_miss_rsp_i,
  output logic                       check_fire_o,
  output sb_idx_t                    check_idx_o,
  output logic                       rsp_fire_o,
  output sb_idx_t                    rsp_idx_o,
  output logic                       miss_fire_o,
  output entry_vec_t                 miss_pick_o
);

  `include "sfl_assert.svh"

  localparam int unsigned CheckSlots = 3;

  // Request ownership checks, oldest first. The next request is picked a
  // cycle ahead without the presented one, so checks can go back to back.
  entry_vec_t                            check_request;
  entry_vec_t                            check_next;
  logic                                  check_next_found;
  sb_idx_t                               check_next_idx;
  logic                                  check_valid_q;
  sb_idx_t                               check_idx_q;
  line_addr_t                            check_line_q;
  logic                                  check_slot_free;
  logic                                  check_fire;
  logic                                  rsp_fire;
  sb_idx_t                               rsp_idx;
  logic                                  rsp_pending;
  logic       [$clog2(CheckSlots+1)-1:0] check_count;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      check_request[i] = ctrl_i[i].valid && !ctrl_i[i].is_cbo && (ctrl_i[i].own == OWN_CHECK) &&
          !(check_valid_q && (check_idx_q == sb_idx_t'(i)));
    end
  end

  sfl_bit_pick_from #(
    .N(SB_DEPTH)
  ) u_check_pick (
    .vec_i   (check_request),
    .start_i (head_idx_i),
    .onehot_o(check_next),
    .found_o (check_next_found)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_check_encode (
    .onehot_i(check_next),
    .index_o (check_next_idx)
  );

  assign own_req_valid_o = check_valid_q && check_slot_free;
  assign check_fire      = own_req_valid_o && own_req_ready_i;
  assign rsp_fire        = coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_SB);

  always_comb begin
    own_req_o      = '0;
    own_req_o.op   = COH_OWN_CHECK;
    own_req_o.line = check_line_q;
    own_req_o.set  = check_line_q[SET_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid_q <= 1'b0;
      check_idx_q   <= '0;
      check_line_q  <= '0;
    end else if (!check_valid_q || check_fire) begin
      check_valid_q <= check_next_found;
      check_idx_q   <= check_next_idx;
      check_line_q  <= line_i[check_next_idx];
    end
  end

  sfl_fifo #(
    .T    (sb_idx_t),
    .DEPTH(CheckSlots)
  ) u_check_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(check_fire),
    .push_ready_o(check_slot_free),
    .push_data_i (check_idx_q),
    .pop_valid_o (rsp_pending),
    .pop_ready_i (rsp_fire),
    .pop_data_o  (rsp_idx),
    .count_o     (check_count)
  );

  // Request MSHRs, oldest first, from a request picked a cycle ahead
  entry_vec_t miss_request;
  entry_vec_t miss_next;
  logic       miss_next_found;
  sb_idx_t    miss_next_idx;
  entry_vec_t miss_pick;
  sb_idx_t    miss_idx;
  logic       miss_fire;
  miss_req_t  miss_req_d;
  miss_req_t  miss_req_q;

  always_comb begin
    for (int i = 0; i < SB_DEPTH; i++) begin
      miss_request[i] = ctrl_i[i].valid && (ctrl_i[i].own == OWN_MISS);
    end
  end

  sfl_bit_pick_from #(
    .N(SB_DEPTH)
  ) u_miss_pick (
    .vec_i   (miss_request & ~miss_pick),
    .start_i (head_idx_i),
    .onehot_o(miss_next),
    .found_o (miss_next_found)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_miss_next_encode (
    .onehot_i(miss_next),
    .index_o (miss_next_idx)
  );

  sfl_onehot_encode #(
    .N(SB_DEPTH)
  ) u_miss_encode (
    .onehot_i(miss_pick),
    .index_o (miss_idx)
  );

  // Withdraw the held request once its entry has left OWN_MISS
  assign own_miss_valid_o = (miss_pick & miss_request) != '0;
  assign miss_fire        = own_miss_valid_o && own_miss_rsp_i.accepted;
  assign own_miss_req_o   = miss_req_q;

  always_comb begin
    miss_req_d             = '0;
    miss_req_d.kind        = MISS_OWN;
    miss_req_d.line        = line_i[miss_next_idx];
    miss_req_d.have_shared = ctrl_i[miss_next_idx].have_shared;
    miss_req_d.way         = way_i[miss_next_idx];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_pick  <= '0;
      miss_req_q <= '0;
    end else if (!own_miss_valid_o || miss_fire) begin
      miss_pick  <= miss_next_found ? miss_next : '0;
      miss_req_q <= miss_req_d;
    end
  end

  assign check_fire_o = check_fire;
  assign check_idx_o  = check_idx_q;
  assign rsp_fire_o   = rsp_fire;
  assign rsp_idx_o    = rsp_idx;
  assign miss_fire_o  = miss_fire;
  assign miss_pick_o  = miss_pick;

  // Sink unused inputs
  logic unused_inputs;
  assign unused_inputs = ^{coh_rsp_i, own_miss_rsp_i, check_count};

  // Checks
  `SFL_ASSERT(a_own_req_stable, own_req_valid_o && !own_req_ready_i |=> own_req_valid_o && $stable
                                (own_req_o))
  `SFL_ASSERT(a_rsp_expected, rsp_fire |-> rsp_pending)
  `SFL_ASSERT(a_rsp_entry_waiting, rsp_fire |-> (ctrl_i[rsp_idx].own == OWN_CHECK_WAIT))
  `SFL_ASSERT(a_miss_entry_owned_by_sb, miss_fire |-> ctrl_i[miss_idx].valid)

endmodule
