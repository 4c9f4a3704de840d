// Data cache cover points
`include "sfl_assert.svh"

/* verilator lint_off UNUSEDSIGNAL */
module sfl_dcache_cover
  import sfl_pkg::*;
#(
  parameter int unsigned NUM_WAYS = 8
) (
  input logic                             clk_i,
  input logic                             rst_ni,
  input pipe_e3_t      [   LOAD_PIPES:0]  e3_i,
  input ld_result_t    [ LOAD_PIPES-1:0]  ld_result_o,
  input logic                             fill_wr_valid_i,
  input fill_write_t                      fill_wr_i,
  input logic                             install_valid_i,
  input line_install_t                    install_i,
  input logic          [COH_CLIENTS-1:0]  coh_req_valid_i,
  input logic          [COH_CLIENTS-1:0]  coh_req_ready_o,
  input coh_req_t      [COH_CLIENTS-1:0]  coh_req_i,
  input logic                             coh_rsp_valid_o,
  input coh_rsp_t                         coh_rsp_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned Stages = 4;
  localparam int unsigned Near = 4;

  // Take the SnpToInvalid requests that the coherence port accepts
  logic       snoop_invalid;
  line_addr_t snoop_line;

  assign snoop_invalid = coh_req_valid_i[COH_CLIENT_SNOOP] && coh_req_ready_o[COH_CLIENT_SNOOP] &&
                         (coh_req_i[COH_CLIENT_SNOOP].op == COH_SNOOP_INVALID);
  assign snoop_line    = coh_req_i[COH_CLIENT_SNOOP].line;

  // Keep the last three cycles of them, one per load stage before E4
  logic       [Stages-1:1] snoop_past_q;
  line_addr_t [Stages-1:1] snoop_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_past_q <= '0;
      snoop_line_q <= '0;
    end else begin
      snoop_past_q[1] <= snoop_invalid;
      snoop_line_q[1] <= snoop_line;
      for (int k = 2; k < Stages; k++) begin
        snoop_past_q[k] <= snoop_past_q[k-1];
        snoop_line_q[k] <= snoop_line_q[k-1];
      end
    end
  end

  // Match a load that hits in E4 against a snoop taken in each of its stages.
  // Index 0 is E4 and index 3 is E1.
  logic [Stages-1:0] snoop_in_stage;

  always_comb begin
    snoop_in_stage = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (ld_result_o[p].valid && (ld_result_o[p].outcome == LD_DONE) &&
          !ld_result_o[p].forwarded) begin
        if (snoop_invalid && (snoop_line == ld_result_o[p].pa[PA_W-1:LINE_OFF_W])) begin
          snoop_in_stage[0] = 1'b1;
        end
        for (int k = 1; k < Stages; k++) begin
          if (snoop_past_q[k] && (snoop_line_q[k] == ld_result_o[p].pa[PA_W-1:LINE_OFF_W])) begin
            snoop_in_stage[k] = 1'b1;
          end
        end
      end
    end
  end

  `SFL_COVER(c_snoop_invalid_in_e1_of_hit, snoop_in_stage[3])
  `SFL_COVER(c_snoop_invalid_in_e2_of_hit, snoop_in_stage[2])
  `SFL_COVER(c_snoop_invalid_in_e3_of_hit, snoop_in_stage[1])
  `SFL_COVER(c_snoop_invalid_in_e4_of_hit, snoop_in_stage[0])

  // Record the victim that each set gave up, until the fill that replaces it
  logic       [SETS-1:0] victim_valid_q;
  line_addr_t [SETS-1:0] victim_line_q;
  way_t       [SETS-1:0] victim_way_q;
  logic                  victim_released;
  set_idx_t              victim_set;

  assign victim_released = coh_rsp_valid_o && (coh_rsp_o.client == COH_CLIENT_VICTIM) &&
                           coh_rsp_o.hit && coh_rsp_o.released;
  assign victim_set      = coh_rsp_o.line[SET_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_valid_q <= '0;
      victim_line_q  <= '0;
      victim_way_q   <= '0;
    end else begin
      if (install_valid_i) begin
        victim_valid_q[install_i.set] <= 1'b0;
      end
      if (victim_released) begin
        victim_valid_q[victim_set] <= 1'b1;
        victim_line_q[victim_set]  <= coh_rsp_o.line;
        victim_way_q[victim_set]   <= coh_rsp_o.way;
      end
    end
  end

  // Find the last fill beat into a victim's way
  logic       last_beat;
  line_addr_t last_beat_victim;

  assign last_beat = fill_wr_valid_i && (fill_wr_i.beat == 1'(BEATS - 1)) &&
                     victim_valid_q[fill_wr_i.set] && (victim_way_q[fill_wr_i.set] == fill_wr_i.way);
  assign last_beat_victim = victim_line_q[fill_wr_i.set];

  // Keep four cycles of last beats and of load lines in E3
  logic       [Near:1]                 last_beat_q;
  line_addr_t [Near:1]                 last_beat_victim_q;
  logic       [Near:1][LOAD_PIPES-1:0] load_past_q;
  line_addr_t [Near:1][LOAD_PIPES-1:0] load_line_q;
  logic       [LOAD_PIPES-1:0]         load_now;
  line_addr_t [LOAD_PIPES-1:0]         load_line;

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      load_now[p]  = e3_i[p].req.valid && (e3_i[p].req.mtype == MOP_LOAD) && !e3_i[p].tlb_miss;
      load_line[p] = e3_i[p].pa[PA_W-1:LINE_OFF_W];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_beat_q        <= '0;
      last_beat_victim_q <= '0;
      load_past_q        <= '0;
      load_line_q        <= '0;
    end else begin
      last_beat_q[1]        <= last_beat;
      last_beat_victim_q[1] <= last_beat_victim;
      load_past_q[1]        <= load_now;
      load_line_q[1]        <= load_line;
      for (int k = 2; k <= Near; k++) begin
        last_beat_q[k]        <= last_beat_q[k-1];
        last_beat_victim_q[k] <= last_beat_victim_q[k-1];
        load_past_q[k]        <= load_past_q[k-1];
        load_line_q[k]        <= load_line_q[k-1];
      end
    end
  end

  // Match loads of the victim line up to four cycles either side of the last beat
  logic [Near:0] victim_load_before;
  logic [Near:1] victim_load_after;

  always_comb begin
    victim_load_before = '0;
    victim_load_after  = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (last_beat && load_now[p] && (load_line[p] == last_beat_victim)) begin
        victim_load_before[0] = 1'b1;
      end
      for (int k = 1; k <= Near; k++) begin
        if (last_beat && load_past_q[k][p] && (load_line_q[k][p] == last_beat_victim)) begin
          victim_load_before[k] = 1'b1;
        end
        if (last_beat_q[k] && load_now[p] && (load_line[p] == last_beat_victim_q[k])) begin
          victim_load_after[k] = 1'b1;
        end
      end
    end
  end

  `SFL_COVER(c_victim_load_4_before_last_beat, victim_load_before[4])
  `SFL_COVER(c_victim_load_3_before_last_beat, victim_load_before[3])
  `SFL_COVER(c_victim_load_2_before_last_beat, victim_load_before[2])
  `SFL_COVER(c_victim_load_1_before_last_beat, victim_load_before[1])
  `SFL_COVER(c_victim_load_at_last_beat, victim_load_before[0])
  `SFL_COVER(c_victim_load_1_after_last_beat, victim_load_after[1])
  `SFL_COVER(c_victim_load_2_after_last_beat, victim_load_after[2])
  `SFL_COVER(c_victim_load_3_after_last_beat, victim_load_after[3])
  `SFL_COVER(c_victim_load_4_after_last_beat, victim_load_after[4])

  // Track the ways that a fill has begun and not yet installed
  logic [NUM_WAYS-1:0] filling_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filling_q <= '0;
    end else begin
      if (install_valid_i && (32'(install_i.way) < NUM_WAYS)) begin
        filling_q[install_i.way] <= 1'b0;
      end
      if (fill_wr_valid_i && (fill_wr_i.beat == 1'b0) && (32'(fill_wr_i.way) < NUM_WAYS)) begin
        filling_q[fill_wr_i.way] <= 1'b1;
      end
    end
  end

  // Find a way flush request for a way that a fill is writing
  logic flush_while_filling;

  assign flush_while_filling = coh_req_valid_i[COH_CLIENT_FLUSH] && coh_req_i[COH_CLIENT_FLUSH].by_way &&
                               (32'(coh_req_i[COH_CLIENT_FLUSH].way) < NUM_WAYS) &&
                               filling_q[coh_req_i[COH_CLIENT_FLUSH].way];

  `SFL_COVER(c_way_flush_while_filling, flush_while_filling)

endmodule

bind sfl_dcache sfl_dcache_cover #(
  .NUM_WAYS(NUM_WAYS)
) u_dcache_cover (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .e3_i           (e3_i),
  .ld_result_o    (ld_result_o),
  .fill_wr_valid_i(fill_wr_valid_i),
  .fill_wr_i      (fill_wr_i),
  .install_valid_i(install_valid_i),
  .install_i      (install_i),
  .coh_req_valid_i(coh_req_valid_i),
  .coh_req_ready_o(coh_req_ready_o),
  .coh_req_i      (coh_req_i),
  .coh_rsp_valid_o(coh_rsp_valid_o),
  .coh_rsp_o      (coh_rsp_o)
);
