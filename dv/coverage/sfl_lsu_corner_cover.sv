// Cover points of the corner cases that span units
`include "sfl_assert.svh"

/* verilator lint_off UNUSEDSIGNAL */
module sfl_lsu_corner_cover
  import sfl_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        cfg_apply_req_i,
  input logic        cfg_apply_ack_o,
  input logic        l2_req_valid_o,
  input logic        l2_req_ready_i,
  input l2_req_t     l2_req_o,
  input logic        l2_rsp_valid_i,
  input logic        l2_rsp_ready_o,
  input l2_rsp_t     l2_rsp_i,
  input logic        l2_snp_valid_i,
  input logic        l2_snp_ready_o,
  input l2_snp_t     l2_snp_i,
  input logic        sb_write_valid_i,
  input logic        sb_write_ready_o,
  input logic        amo_head_valid_i,
  input amo_head_t   amo_head_i,
  input logic        amo_head_done_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned Reads = WB_TRACK_BASE;

  // Track the reads and upgrades that wait for their fill
  logic       [Reads-1:0] read_pending_q;
  logic       [Reads-1:0] read_filling_q;
  line_addr_t [Reads-1:0] read_line_q;
  logic                   read_sent;
  logic                   read_beat;

  assign read_sent = l2_req_valid_o && l2_req_ready_i && (32'(l2_req_o.txn) < Reads) &&
                     (l2_req_o.op inside {L2_READ_SHARED, L2_READ_UNIQUE, L2_UPGRADE});
  assign read_beat = l2_rsp_valid_i && l2_rsp_ready_o && (32'(l2_rsp_i.txn) < Reads) &&
                     (l2_rsp_i.op inside {L2_RSP_DATA, L2_RSP_GRANT});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= '0;
      read_filling_q <= '0;
      read_line_q    <= '0;
    end else begin
      if (read_beat) begin
        read_pending_q[l2_rsp_i.txn] <= !l2_rsp_i.last;
        read_filling_q[l2_rsp_i.txn] <= !l2_rsp_i.last;
      end
      if (read_sent) begin
        read_pending_q[l2_req_o.txn] <= 1'b1;
        read_filling_q[l2_req_o.txn] <= 1'b0;
        read_line_q[l2_req_o.txn]    <= l2_req_o.addr;
      end
    end
  end

  // Find a snoop to a line whose read is outstanding or between its beats
  logic snoop_fire;
  logic snoop_hits_read;
  logic snoop_hits_fill;

  assign snoop_fire = l2_snp_valid_i && l2_snp_ready_o;

  always_comb begin
    snoop_hits_read = 1'b0;
    snoop_hits_fill = 1'b0;
    for (int t = 0; t < Reads; t++) begin
      if (snoop_fire && read_pending_q[t] && (read_line_q[t] == l2_snp_i.addr)) begin
        snoop_hits_read = 1'b1;
        snoop_hits_fill |= read_filling_q[t];
      end
    end
  end

  // Follow each apply from its request to its acknowledge
  logic apply_q;
  logic apply_start;
  logic sc_waits;
  logic sb_full;
  logic sc_at_start_q;
  logic snoop_in_apply_q;
  logic sb_full_in_apply_q;

  assign apply_start = cfg_apply_req_i && !apply_q && !cfg_apply_ack_o;
  assign sc_waits    = amo_head_valid_i && (amo_head_i.mtype == MOP_SC) && !amo_head_done_o;
  assign sb_full     = sb_write_valid_i && !sb_write_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q            <= 1'b0;
      sc_at_start_q      <= 1'b0;
      snoop_in_apply_q   <= 1'b0;
      sb_full_in_apply_q <= 1'b0;
    end else if (cfg_apply_ack_o) begin
      apply_q            <= 1'b0;
      sc_at_start_q      <= 1'b0;
      snoop_in_apply_q   <= 1'b0;
      sb_full_in_apply_q <= 1'b0;
    end else if (cfg_apply_req_i) begin
      apply_q            <= 1'b1;
      sc_at_start_q      <= apply_start ? sc_waits : sc_at_start_q;
      snoop_in_apply_q   <= snoop_in_apply_q || snoop_hits_read;
      sb_full_in_apply_q <= sb_full_in_apply_q || sb_full;
    end
  end

  `SFL_COVER(c_snoop_hits_pending_read, snoop_hits_read)
  `SFL_COVER(c_snoop_hits_filling_read, snoop_hits_fill)
  `SFL_COVER(c_apply_while_sc_waits, apply_start && sc_waits)
  `SFL_COVER(c_apply_with_sb_full, apply_q && sb_full)
  `SFL_COVER(c_apply_with_snoop_on_read, apply_q && snoop_hits_read)
  `SFL_COVER(c_apply_sc_snoop_sb_full, cfg_apply_ack_o && sc_at_start_q && snoop_in_apply_q &&
             sb_full_in_apply_q)
  `SFL_COVER(c_apply_sc_snoop_sb_full_same_cycle, apply_q && sc_waits && snoop_hits_read && sb_full)

endmodule

bind sfl_lsu sfl_lsu_corner_cover u_corner_cover (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .cfg_apply_req_i (cfg_apply_req_i),
  .cfg_apply_ack_o (cfg_apply_ack_o),
  .l2_req_valid_o  (l2_req_valid_o),
  .l2_req_ready_i  (l2_req_ready_i),
  .l2_req_o        (l2_req_o),
  .l2_rsp_valid_i  (l2_rsp_valid_i),
  .l2_rsp_ready_o  (l2_rsp_ready_o),
  .l2_rsp_i        (l2_rsp_i),
  .l2_snp_valid_i  (l2_snp_valid_i),
  .l2_snp_ready_o  (l2_snp_ready_o),
  .l2_snp_i        (l2_snp_i),
  .sb_write_valid_i(u_sb.write_valid_i),
  .sb_write_ready_o(u_sb.write_ready_o),
  .amo_head_valid_i(u_amo.head_valid_i),
  .amo_head_i      (u_amo.head_i),
  .amo_head_done_o (u_amo.head_done_o)
);
