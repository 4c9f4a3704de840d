// Cover points at the LSU ports
`include "sfl_assert.svh"

// The monitor reads a few fields of each payload
/* verilator lint_off UNUSEDSIGNAL */
module sfl_lsu_port_cover
  import sfl_pkg::*;
(
  input logic                                 clk_i,
  input logic                                 rst_ni,
  input logic          [DISPATCH_W-1:0]       dispatch_valid_i,
  input logic          [1:0]                  dispatch_ready_o,
  input logic          [LOAD_PIPES-1:0]       ld_issue_valid_i,
  input logic          [LOAD_PIPES-1:0]       ld_issue_ready_o,
  input logic                                 st_issue_valid_i,
  input logic                                 st_issue_ready_o,
  input logic                                 std_valid_i,
  input logic                                 std_ready_o,
  input logic          [1:0]                  st_commit_count_i,
  input logic                                 kill_valid_i,
  input logic          [LOAD_PIPES-1:0]       ld_wb_valid_o,
  input load_wb_t      [LOAD_PIPES-1:0]       ld_wb_o,
  input logic                                 st_done_valid_o,
  input store_done_t                          st_done_o,
  input logic                                 amo_done_valid_o,
  input amo_done_t                            amo_done_o,
  input logic                                 replay_valid_o,
  input logic                                 sfence_valid_i,
  input logic                                 sfence_ready_o,
  input logic                                 walk_req_valid_o,
  input logic                                 walk_req_ready_i,
  input walk_req_t                            walk_req_o,
  input logic                                 walk_fill_valid_i,
  input logic                                 walk_fill_ready_o,
  input walk_fill_t                           walk_fill_i,
  input logic                                 l2_req_valid_o,
  input logic                                 l2_req_ready_i,
  input l2_req_t                              l2_req_o,
  input logic                                 l2_rsp_valid_i,
  input logic                                 l2_rsp_ready_o,
  input l2_rsp_t                              l2_rsp_i,
  input logic                                 l2_snp_valid_i,
  input logic                                 l2_snp_ready_o,
  input l2_snp_t                              l2_snp_i,
  input logic                                 l2_snp_rsp_valid_o,
  input logic                                 l2_snp_rsp_ready_i,
  input l2_snp_rsp_t                          l2_snp_rsp_o,
  input logic                                 cfg_apply_req_i,
  input logic                                 cfg_apply_ack_o,
  input apply_status_e                        cfg_apply_status_o,
  input logic                                 bus_err_valid_o
);
  /* verilator lint_on UNUSEDSIGNAL */

  logic [LOAD_PIPES-1:0] load_fault;
  logic [LOAD_PIPES-1:0] load_page_fault;
  logic [LOAD_PIPES-1:0] load_access_fault;
  logic [LOAD_PIPES-1:0] load_fault_page_start;
  logic                  l2_req_fire;
  logic                  snoop_fire;
  logic                  apply_pending;

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_fault[pipe]            = ld_wb_valid_o[pipe] && ld_wb_o[pipe].fault.valid;
      load_page_fault[pipe]       = load_fault[pipe] && ld_wb_o[pipe].fault.cause == EXC_LOAD_PAGE;
      load_access_fault[pipe]     = load_fault[pipe] && ld_wb_o[pipe].fault.cause == EXC_LOAD_ACCESS;
      load_fault_page_start[pipe] = load_page_fault[pipe] && ld_wb_o[pipe].tval[PAGE_OFF_W-1:0] == '0;
    end
  end

  assign l2_req_fire   = l2_req_valid_o && l2_req_ready_i;
  assign snoop_fire    = l2_snp_valid_i && l2_snp_ready_o;
  assign apply_pending = cfg_apply_req_i && !cfg_apply_ack_o;

  // Dispatch, issue and commit width
  `SFL_COVER(c_dispatch_three, dispatch_valid_i == '1 && dispatch_ready_o == 2'd3)
  `SFL_COVER(c_dispatch_held, dispatch_valid_i != '0 && dispatch_ready_o == 2'd0 && !kill_valid_i)
  `SFL_COVER(c_issue_full_width, ld_issue_valid_i == '1 && ld_issue_ready_o == '1
             && st_issue_valid_i && st_issue_ready_o && std_valid_i && std_ready_o)
  `SFL_COVER(c_load_issue_held, ld_issue_valid_i[0] && !ld_issue_ready_o[0])
  `SFL_COVER(c_store_issue_held, st_issue_valid_i && !st_issue_ready_o)
  `SFL_COVER(c_two_store_commits, st_commit_count_i == 2'd2)

  // Results
  `SFL_COVER(c_two_load_writebacks, ld_wb_valid_o == '1)
  `SFL_COVER(c_replay, replay_valid_o)
  `SFL_COVER(c_replay_with_kill, replay_valid_o && kill_valid_i)
  `SFL_COVER(c_load_page_fault, |load_page_fault)
  `SFL_COVER(c_load_access_fault, |load_access_fault)
  `SFL_COVER(c_load_fault_next_page, |load_fault_page_start)
  `SFL_COVER(c_store_page_fault, st_done_valid_o && st_done_o.fault.valid
             && st_done_o.fault.cause == EXC_STORE_PAGE)
  `SFL_COVER(c_store_access_fault, st_done_valid_o && st_done_o.fault.valid
             && st_done_o.fault.cause == EXC_STORE_ACCESS)
  `SFL_COVER(c_amo_done, amo_done_valid_o && !amo_done_o.fault.valid)
  `SFL_COVER(c_amo_misaligned, amo_done_valid_o && amo_done_o.fault.valid
             && amo_done_o.fault.cause inside {EXC_LOAD_MISALIGNED, EXC_STORE_MISALIGNED})

  // Translation
  `SFL_COVER(c_sfence, sfence_valid_i && sfence_ready_o)
  `SFL_COVER(c_walk_request, walk_req_valid_o && walk_req_ready_i)
  `SFL_COVER(c_walk_request_held, walk_req_valid_o && !walk_req_ready_i)
  `SFL_COVER(c_walk_set_dirty, walk_req_valid_o && walk_req_ready_i && walk_req_o.set_dirty)
  `SFL_COVER(c_walk_fill_fault, walk_fill_valid_i && walk_fill_ready_o && walk_fill_i.page_fault)

  // L2 requests
  `SFL_COVER(c_read_shared, l2_req_fire && l2_req_o.op == L2_READ_SHARED)
  `SFL_COVER(c_read_unique, l2_req_fire && l2_req_o.op == L2_READ_UNIQUE)
  `SFL_COVER(c_upgrade, l2_req_fire && l2_req_o.op == L2_UPGRADE)
  `SFL_COVER(c_writeback, l2_req_fire && l2_req_o.op == L2_WRITEBACK)
  `SFL_COVER(c_evict, l2_req_fire && l2_req_o.op == L2_EVICT)
  `SFL_COVER(c_request_held, l2_req_valid_o && !l2_req_ready_i)

  // L2 responses and errors
  `SFL_COVER(c_response_error, l2_rsp_valid_i && l2_rsp_ready_o && l2_rsp_i.error)
  `SFL_COVER(c_bus_error, bus_err_valid_o)

  // Snoops
  `SFL_COVER(c_snoop_to_shared, snoop_fire && l2_snp_i.op == SNP_TO_SHARED)
  `SFL_COVER(c_snoop_to_invalid, snoop_fire && l2_snp_i.op == SNP_TO_INVALID)
  `SFL_COVER(c_snoop_held, l2_snp_valid_i && !l2_snp_ready_o)
  `SFL_COVER(c_snoop_answer_data, l2_snp_rsp_valid_o && l2_snp_rsp_ready_i && l2_snp_rsp_o.has_data)
  `SFL_COVER(c_snoop_answer_held, l2_snp_rsp_valid_o && !l2_snp_rsp_ready_i)
  `SFL_COVER(c_snoop_with_fill_beat, snoop_fire && l2_rsp_valid_i && l2_rsp_i.op == L2_RSP_DATA)
  `SFL_COVER(c_snoop_with_kill, snoop_fire && kill_valid_i)

  // Count the walks outstanding
  logic [WALK_SLOTS-1:0] walk_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_busy_q <= '0;
    end else begin
      if (walk_fill_valid_i && walk_fill_ready_o) begin
        walk_busy_q[walk_fill_i.id] <= 1'b0;
      end
      if (walk_req_valid_o && walk_req_ready_i) begin
        walk_busy_q[walk_req_o.id] <= 1'b1;
      end
    end
  end

  `SFL_COVER(c_walks_outstanding_3, $countones(walk_busy_q) == 3)
  `SFL_COVER(c_walks_outstanding_4, walk_busy_q == '1)

  // Time each snoop from its acceptance to the first beat of its answer
  localparam int unsigned SnoopBound = 40;
  localparam int unsigned SnoopMarkMid = 24;
  localparam int unsigned SnoopMarkHigh = 32;
  localparam int unsigned SnoopAgeW = $clog2(SnoopBound + 2);

  logic [SNOOP_MAX-1:0]                snoop_open_q;
  logic [SNOOP_MAX-1:0][SnoopAgeW-1:0] snoop_age_q;
  logic                                answer_first;
  logic                                answer_open_q;
  logic [SnoopAgeW-1:0]                answer_age;

  assign answer_first = l2_snp_rsp_valid_o && l2_snp_rsp_ready_i && !answer_open_q;
  assign answer_age   = snoop_age_q[l2_snp_rsp_o.id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_open_q  <= '0;
      snoop_age_q   <= '0;
      answer_open_q <= 1'b0;
    end else begin
      for (int s = 0; s < SNOOP_MAX; s++) begin
        if (snoop_open_q[s] && (32'(snoop_age_q[s]) <= SnoopBound)) begin
          snoop_age_q[s] <= snoop_age_q[s] + SnoopAgeW'(1);
        end
      end
      if (l2_snp_rsp_valid_o && l2_snp_rsp_ready_i) begin
        answer_open_q <= !l2_snp_rsp_o.last;
        snoop_open_q[l2_snp_rsp_o.id] <= 1'b0;
      end
      if (snoop_fire) begin
        snoop_open_q[l2_snp_i.id] <= 1'b1;
        snoop_age_q[l2_snp_i.id]  <= SnoopAgeW'(1);
      end
    end
  end

  `SFL_COVER(c_snoop_answer_at_mid_mark, answer_first && 32'(answer_age) >= SnoopMarkMid)
  `SFL_COVER(c_snoop_answer_at_high_mark, answer_first && 32'(answer_age) >= SnoopMarkHigh)

  // Reconfiguration
  `SFL_COVER(c_apply_ok, cfg_apply_ack_o && cfg_apply_status_o == APPLY_OK)
  `SFL_COVER(c_apply_rejected, cfg_apply_ack_o && cfg_apply_status_o == APPLY_REJECTED)
  `SFL_COVER(c_apply_with_snoop, apply_pending && snoop_fire)
  `SFL_COVER(c_apply_with_kill, apply_pending && kill_valid_i)
  `SFL_COVER(c_apply_with_store_commit, apply_pending && st_commit_count_i != 2'd0)

endmodule

bind sfl_lsu sfl_lsu_port_cover u_port_cover (.*);
