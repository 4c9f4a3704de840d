// L2 request channel
module sfl_mshr_l2_req
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
#(
  parameter int unsigned MSHR_COUNT = 12
) (
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  mshr_entry_t [MSHR_COUNT-1:0] entries_i,
  output logic                         send_valid_o,
  output mshr_id_t                     send_id_o,
  input  logic                         release_valid_i,
  input  l2_req_t                      release_i,
  input  wb_idx_t                      release_buffer_i,
  output logic                         release_take_o,
  output logic                         buffer_free_valid_o,
  output wb_idx_t                      buffer_free_idx_o,
  output logic                         l2_req_valid_o,
  input  logic                         l2_req_ready_i,
  output l2_req_t                      l2_req_o
);

  `include "sfl_assert.svh"

  logic     [MSHR_COUNT-1:0] read_request;
  logic     [MSHR_COUNT-1:0] read_grant;
  logic                      read_valid;
  mshr_id_t                  read_id;
  logic                      load;
  logic                      pick_release;
  logic                      pick_read;
  logic                      out_valid_q;
  l2_req_t                   out_q;
  logic                      out_buffer_last_q;
  wb_idx_t                   out_buffer_q;
  logic                      beat_lock_q;
  logic                      prefer_release_q;

  // Reads ready to leave
  always_comb begin
    read_id = '0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      read_request[i] = entries_i[i].valid && (entries_i[i].phase == MSHR_REQ)
                        && !entries_i[i].release_wait && !entries_i[i].track_wait;
      if (read_grant[i]) begin
        read_id = read_id | mshr_id_t'(i);
      end
    end
  end

  sfl_rr_arb #(
    .N(MSHR_COUNT)
  ) u_read_pick (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (read_request),
    .advance_i    (send_valid_o),
    .grant_o      (read_grant),
    .grant_valid_o(read_valid)
  );

  // Alternate reads and releases, with both WriteBack beats back to back
  assign load = !out_valid_q || l2_req_ready_i;
  assign pick_release = load && release_valid_i && (beat_lock_q || !read_valid || prefer_release_q);
  assign pick_read = load && read_valid && !beat_lock_q && !pick_release;

  assign send_valid_o = pick_read;
  assign send_id_o = read_id;
  assign release_take_o = pick_release;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q       <= 1'b0;
      out_q             <= '0;
      out_buffer_last_q <= 1'b0;
      out_buffer_q      <= '0;
      beat_lock_q       <= 1'b0;
      prefer_release_q  <= 1'b0;
    end else if (load) begin
      out_valid_q       <= pick_release || pick_read;
      out_buffer_last_q <= pick_release && (release_i.op == L2_WRITEBACK) && release_i.last;
      out_buffer_q      <= release_buffer_i;
      if (pick_release) begin
        out_q            <= release_i;
        beat_lock_q      <= !release_i.last;
        prefer_release_q <= !release_i.last;
      end else if (pick_read) begin
        out_q            <= '0;
        out_q.op         <= entries_i[read_id].op;
        out_q.addr       <= entries_i[read_id].line;
        out_q.txn        <= L2_TXN_W'(read_id);
        out_q.last       <= 1'b1;
        prefer_release_q <= 1'b1;
      end
    end
  end

  assign l2_req_valid_o      = out_valid_q;
  assign l2_req_o            = out_q;

  // Free the buffer entry once the L2 took its last beat
  assign buffer_free_valid_o = out_valid_q && l2_req_ready_i && out_buffer_last_q;
  assign buffer_free_idx_o   = out_buffer_q;

  // Checks
  `SFL_ASSERT(a_request_stable, l2_req_valid_o && !l2_req_ready_i |=> l2_req_valid_o && $stable
                                (l2_req_o))
  `SFL_ASSERT(a_writeback_beats_adjacent, beat_lock_q |-> !pick_read)
  `SFL_ASSERT(
      a_read_txn_below_base,
      l2_req_valid_o && (l2_req_o.op inside {L2_READ_SHARED, L2_READ_UNIQUE, L2_UPGRADE}) |-> (l2_req_o.txn < L2_TXN_W'(WB_TRACK_BASE)))
  `SFL_ASSERT(
      a_release_txn_above_base,
      l2_req_valid_o && (l2_req_o.op inside {L2_WRITEBACK, L2_EVICT}) |-> (l2_req_o.txn >= L2_TXN_W'(WB_TRACK_BASE)))

endmodule
