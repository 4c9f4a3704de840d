// Writeback buffer and release tracker
module sfl_mshr_wb
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            push_valid_i,
  input  line_addr_t                      push_line_i,
  input  logic                            push_writeback_i,
  input  line_data_t                      push_data_i,
  output track_idx_t                      push_idx_o,
  output logic                            release_space_o,
  output logic       [RELEASE_CREDIT_W-1:0] buffer_free_count_o,
  output logic       [RELEASE_CREDIT_W-1:0] track_free_count_o,
  output logic       [WB_TRACK_DEPTH-1:0] track_valid_o,
  output line_addr_t [WB_TRACK_DEPTH-1:0] track_line_o,
  input  logic       [     SNOOP_MAX-1:0] hold_valid_i,
  input  line_addr_t [     SNOOP_MAX-1:0] hold_line_i,
  output logic                            head_valid_o,
  output l2_req_t                         head_o,
  output wb_idx_t                         head_buffer_o,
  input  logic                            head_take_i,
  input  logic                            buffer_free_valid_i,
  input  wb_idx_t                         buffer_free_idx_i,
  input  logic                            ack_valid_i,
  input  track_idx_t                      ack_idx_i
);

  `include "sfl_assert.svh"

  localparam int unsigned OrderCountW = $clog2(WB_TRACK_DEPTH + 1);

  logic       [WB_TRACK_DEPTH-1:0] track_valid_q;
  logic       [WB_TRACK_DEPTH-1:0] track_sent_q;
  logic       [WB_TRACK_DEPTH-1:0] track_writeback_q;
  line_addr_t [WB_TRACK_DEPTH-1:0] track_line_q;
  wb_idx_t    [WB_TRACK_DEPTH-1:0] track_buffer_q;
  logic       [      WB_DEPTH-1:0] buffer_valid_q;
  line_data_t                      buffer_data_q     [WB_DEPTH];
  logic                            beat_q;
  track_idx_t                      track_free_idx;
  logic                            track_free_any;
  wb_idx_t                         buffer_free_idx;
  logic                            buffer_free_any;
  logic                            order_push_ready;
  logic                            order_valid;
  track_idx_t                      order_head;
  logic       [   OrderCountW-1:0] order_count;
  logic                            head_held;
  logic                            head_last;
  logic                            push;
  logic                            push_buffer;

  // Find free tracker and buffer entries
  always_comb begin
    track_free_idx = '0;
    track_free_any = 1'b0;
    for (int t = WB_TRACK_DEPTH - 1; t >= 0; t--) begin
      if (!track_valid_q[t]) begin
        track_free_idx = track_idx_t'(t);
        track_free_any = 1'b1;
      end
    end
    buffer_free_idx = '0;
    buffer_free_any = 1'b0;
    for (int b = WB_DEPTH - 1; b >= 0; b--) begin
      if (!buffer_valid_q[b]) begin
        buffer_free_idx = wb_idx_t'(b);
        buffer_free_any = 1'b1;
      end
    end
  end

  assign release_space_o = track_free_any && buffer_free_any;

  // Count free entries for the flush engine's credit
  always_comb begin
    buffer_free_count_o = '0;
    track_free_count_o  = '0;
    for (int b = 0; b < WB_DEPTH; b++) begin
      buffer_free_count_o = buffer_free_count_o + RELEASE_CREDIT_W'(!buffer_valid_q[b]);
    end
    for (int t = 0; t < WB_TRACK_DEPTH; t++) begin
      track_free_count_o = track_free_count_o + RELEASE_CREDIT_W'(!track_valid_q[t]);
    end
  end
  assign push            = push_valid_i && track_free_any;
  assign push_buffer     = push && push_writeback_i;
  assign push_idx_o      = track_free_idx;
  assign track_valid_o   = track_valid_q;
  assign track_line_o    = track_line_q;

  // Keep releases in the order they were made
  sfl_fifo #(
    .T    (track_idx_t),
    .DEPTH(WB_TRACK_DEPTH)
  ) u_order (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(push),
    .push_ready_o(order_push_ready),
    .push_data_i (track_free_idx),
    .pop_valid_o (order_valid),
    .pop_ready_i (head_take_i && head_last),
    .pop_data_o  (order_head),
    .count_o     (order_count)
  );

  // Present the oldest release, beat by beat
  always_comb begin
    head_held = 1'b0;
    for (int s = 0; s < SNOOP_MAX; s++) begin
      if (hold_valid_i[s] && (hold_line_i[s] == track_line_q[order_head])) begin
        head_held = 1'b1;
      end
    end
  end

  assign head_last     = !track_writeback_q[order_head] || beat_q;
  assign head_valid_o  = order_valid && !(head_held && !beat_q);
  assign head_buffer_o = track_buffer_q[order_head];

  always_comb begin
    head_o      = '0;
    head_o.op   = track_writeback_q[order_head] ? L2_WRITEBACK : L2_EVICT;
    head_o.addr = track_line_q[order_head];
    head_o.txn  = L2_TXN_W'(WB_TRACK_BASE) + L2_TXN_W'(order_head);
    head_o.beat = beat_q;
    head_o.last = head_last;
    if (track_writeback_q[order_head]) begin
      head_o.data = beat_q ? buffer_data_q[head_buffer_o][2*BEAT_W-1:BEAT_W]
                           : buffer_data_q[head_buffer_o][BEAT_W-1:0];
    end
  end

  // Tracker and buffer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_valid_q     <= '0;
      track_sent_q      <= '0;
      track_writeback_q <= '0;
      track_line_q      <= '0;
      track_buffer_q    <= '0;
      buffer_valid_q    <= '0;
      beat_q            <= 1'b0;
    end else begin
      if (head_take_i) begin
        beat_q <= !head_last;
        if (head_last) begin
          track_sent_q[order_head] <= 1'b1;
        end
      end
      if (ack_valid_i) begin
        track_valid_q[ack_idx_i] <= 1'b0;
        track_sent_q[ack_idx_i]  <= 1'b0;
      end
      if (buffer_free_valid_i) begin
        buffer_valid_q[buffer_free_idx_i] <= 1'b0;
      end
      if (push) begin
        track_valid_q[track_free_idx]     <= 1'b1;
        track_sent_q[track_free_idx]      <= 1'b0;
        track_writeback_q[track_free_idx] <= push_writeback_i;
        track_line_q[track_free_idx]      <= push_line_i;
        track_buffer_q[track_free_idx]    <= buffer_free_idx;
      end
      if (push_buffer) begin
        buffer_valid_q[buffer_free_idx] <= 1'b1;
      end
    end
  end

  // Store writeback data
  always_ff @(posedge clk_i) begin
    if (push_buffer) begin
      buffer_data_q[buffer_free_idx] <= push_data_i;
    end
  end

  // Checks
  logic unused_order_count;
  assign unused_order_count = ^order_count;

  `SFL_ASSERT(a_tracker_no_overflow, push_valid_i |-> track_free_any)
  `SFL_ASSERT(a_buffer_no_overflow, push_valid_i && push_writeback_i |-> buffer_free_any)
  `SFL_ASSERT(a_order_no_overflow, push |-> order_push_ready)
  `SFL_ASSERT(a_ack_sent_only, ack_valid_i |-> track_valid_q[ack_idx_i] && track_sent_q[ack_idx_i])
  `SFL_ASSERT(a_take_valid_head, head_take_i |-> head_valid_o)
  `SFL_ASSERT(a_buffer_free_live, buffer_free_valid_i |-> buffer_valid_q[buffer_free_idx_i])
  `SFL_ASSERT(a_head_tracked,
              order_valid |-> track_valid_q[order_head] && !track_sent_q[order_head])

endmodule
