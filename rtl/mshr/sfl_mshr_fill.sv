// L2 responses, fill writes and install
module sfl_mshr_fill
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
#(
  parameter int unsigned MSHR_COUNT = 12
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  input  logic                           alive_i,
  input  logic                           holdoff_i,
  input  logic                           l2_rsp_valid_i,
  output logic                           l2_rsp_ready_o,
  input  l2_rsp_t                        l2_rsp_i,
  input  mshr_entry_t   [MSHR_COUNT-1:0] entries_i,
  input  logic                           owned_valid_i,
  input  mshr_id_t                       owned_id_i,
  output logic                           start_valid_o,
  output mshr_id_t                       start_id_o,
  output logic                           last_valid_o,
  output mshr_id_t                       last_id_o,
  output logic                           install_stage_o,
  output mshr_id_t                       install_id_o,
  output logic                           done_valid_o,
  output mshr_id_t                       done_id_o,
  output logic                           ack_valid_o,
  output track_idx_t                     ack_idx_o,
  output logic                           fill_wr_valid_o,
  output fill_write_t                    fill_wr_o,
  output logic                           install_valid_o,
  output line_install_t                  install_o,
  output mshr_event_t                    fill_done_o,
  output logic                           fill_error_o,
  output logic                           bus_err_valid_o,
  output line_addr_t                     bus_err_line_o,
  output logic                           done_clean_o,
  output logic                           ack_error_o
);

  `include "sfl_assert.svh"

  logic                        ready_q;
  logic                        accept;
  logic                        accept_read;
  logic                        rsp_valid_q;
  l2_rsp_op_e                  rsp_op_q;
  l2_txn_t                     rsp_txn_q;
  mesi_e                       rsp_grant_q;
  logic                        rsp_error_q;
  logic                        rsp_beat_q;
  logic                        rsp_last_q;
  beat_data_t                  rsp_data_q;
  logic                        rsp_read;
  mshr_id_t                    rsp_id;
  logic       [MSHR_COUNT-1:0] error_q;
  logic                        line_error;
  logic                        install_q;
  logic                        install_skip_q;
  logic       [MSHR_COUNT-1:0] owned_q;
  logic       [MSHR_COUNT-1:0] owned_now;
  logic       [MSHR_COUNT-1:0] owned_pick;
  logic                        owned_take;
  mshr_id_t                    owned_take_id;
  mshr_id_t                    install_id_q;
  mesi_e                       install_grant_q;
  logic                        install_error_q;
  logic                        done_q;
  mshr_id_t                    done_id_q;
  logic                        done_error_q;
  logic                        done_skip_q;

  // Open the channel from the second cycle after reset. Hold it off while a
  // snoop nears its budget end, but never between the two beats of one
  // response, so that no snoop waits on a held second beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !holdoff_i || (accept && !l2_rsp_i.last);
    end
  end

  assign l2_rsp_ready_o = ready_q;
  assign accept         = l2_rsp_valid_i && ready_q;
  assign accept_read    = accept && (l2_rsp_i.op != L2_RSP_WB_ACK);
  assign start_valid_o  = accept_read;
  assign start_id_o     = mshr_id_t'(l2_rsp_i.txn);

  // Register the response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_op_q    <= L2_RSP_DATA;
      rsp_txn_q   <= '0;
      rsp_grant_q <= MESI_I;
      rsp_error_q <= 1'b0;
      rsp_beat_q  <= 1'b0;
      rsp_last_q  <= 1'b0;
    end else begin
      rsp_valid_q <= accept;
      if (accept) begin
        rsp_op_q    <= l2_rsp_i.op;
        rsp_txn_q   <= l2_rsp_i.txn;
        rsp_grant_q <= l2_rsp_i.grant;
        rsp_error_q <= l2_rsp_i.error;
        rsp_beat_q  <= l2_rsp_i.beat;
        rsp_last_q  <= l2_rsp_i.last;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      rsp_data_q <= l2_rsp_i.data;
    end
  end

  assign rsp_read = rsp_valid_q && (rsp_op_q != L2_RSP_WB_ACK);
  assign rsp_id   = mshr_id_t'(rsp_txn_q);
  always_comb begin
    line_error = rsp_error_q;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (error_q[i] && (rsp_id == mshr_id_t'(i))) begin
        line_error = 1'b1;
      end
    end
  end

  // Write each data beat into the line's way
  assign fill_wr_valid_o = rsp_read && (rsp_op_q == L2_RSP_DATA) && !line_error;
  always_comb begin
    fill_wr_o      = '0;
    fill_wr_o.set  = line_set(entries_i[rsp_id].line);
    fill_wr_o.way  = entries_i[rsp_id].way;
    fill_wr_o.beat = rsp_beat_q;
    fill_wr_o.data = rsp_data_q;
  end

  assign last_valid_o = rsp_read && rsp_last_q;
  assign last_id_o    = rsp_id;

  // Acknowledge of a release
  assign ack_valid_o = rsp_valid_q && (rsp_op_q == L2_RSP_WB_ACK);
  assign ack_error_o = ack_valid_o && rsp_error_q;
  assign ack_idx_o   = track_idx_t'(rsp_txn_q - L2_TXN_W'(WB_TRACK_BASE));

  // An ownership miss that found its line already in E or M completes without
  // a request. It takes the install stage in a cycle without a last beat.
  always_comb begin
    owned_pick    = '0;
    owned_take_id = '0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      owned_now[i] = owned_q[i] || (owned_valid_i && (owned_id_i == mshr_id_t'(i)));
    end
    for (int i = MSHR_COUNT - 1; i >= 0; i--) begin
      if (owned_now[i]) begin
        owned_pick    = '0;
        owned_pick[i] = 1'b1;
        owned_take_id = mshr_id_t'(i);
      end
    end
    owned_take = (owned_now != '0) && !last_valid_o;
  end

  // Install after the last beat, then report the fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q         <= '0;
      install_q       <= 1'b0;
      install_skip_q  <= 1'b0;
      owned_q         <= '0;
      install_id_q    <= '0;
      install_grant_q <= MESI_I;
      install_error_q <= 1'b0;
      done_q          <= 1'b0;
      done_id_q       <= '0;
      done_error_q    <= 1'b0;
      done_skip_q     <= 1'b0;
    end else begin
      for (int i = 0; i < MSHR_COUNT; i++) begin
        if (rsp_read && (rsp_id == mshr_id_t'(i))) begin
          error_q[i] <= !rsp_last_q && line_error;
        end
      end
      install_q <= last_valid_o || owned_take;
      owned_q   <= owned_take ? (owned_now & ~owned_pick) : owned_now;
      if (last_valid_o) begin
        install_id_q    <= rsp_id;
        install_grant_q <= rsp_grant_q;
        install_error_q <= line_error;
        install_skip_q  <= 1'b0;
      end else if (owned_take) begin
        install_id_q    <= owned_take_id;
        install_error_q <= 1'b0;
        install_skip_q  <= 1'b1;
      end
      done_q <= install_q;
      if (install_q) begin
        done_id_q    <= install_id_q;
        done_error_q <= install_error_q;
        done_skip_q  <= install_skip_q;
      end
    end
  end

  assign install_stage_o = install_q;
  assign install_id_o    = install_id_q;
  assign install_valid_o = install_q && !install_error_q && !install_skip_q;
  always_comb begin
    install_o       = '0;
    install_o.set   = line_set(entries_i[install_id_q].line);
    install_o.way   = entries_i[install_id_q].way;
    install_o.tag   = line_tag(entries_i[install_id_q].line);
    install_o.state = install_grant_q;
    install_o.dirty = (install_grant_q == MESI_M);
  end

  assign done_valid_o        = done_q;
  assign done_id_o           = done_id_q;
  assign fill_done_o.valid   = done_q;
  assign fill_done_o.mshr_id = done_id_q;
  assign fill_error_o        = done_q && done_error_q;
  assign bus_err_valid_o     = done_q && done_error_q && entries_i[done_id_q].own_waiting;
  assign bus_err_line_o      = entries_i[done_id_q].line;
  assign done_clean_o        = done_q && !done_error_q && !done_skip_q;

  // Checks
  `SFL_ASSERT(a_closed_in_reset, !alive_i |-> !l2_rsp_ready_o)
  `SFL_ASSERT(a_ready_after_reset, alive_i && !l2_rsp_ready_o |-> $past(holdoff_i))
  `SFL_ASSERT(a_read_txn_in_build, accept_read |-> (32'(l2_rsp_i.txn) < MSHR_COUNT))
  `SFL_ASSERT(
      a_ack_txn_tracked,
      accept && (l2_rsp_i.op == L2_RSP_WB_ACK) |-> (l2_rsp_i.txn >= L2_TXN_W'(WB_TRACK_BASE)))
  `SFL_ASSERT(a_grant_known, rsp_read && rsp_last_q && !line_error |-> (rsp_grant_q != MESI_I))
  `SFL_ASSERT(a_install_has_way, install_valid_o |-> entries_i[install_id_q].way_valid)
  `SFL_ASSERT(
      a_grant_only_for_upgrade,
      rsp_read && (rsp_op_q == L2_RSP_GRANT) && !rsp_error_q |-> (entries_i[rsp_id].op == L2_UPGRADE))

endmodule
