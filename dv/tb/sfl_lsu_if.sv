// LSU port bundle
interface sfl_lsu_if
  import sfl_pkg::*;
(
  input logic clk
);

  logic                                 rst_n;
  logic                                 checks_on;

  logic          [DISPATCH_W-1:0]       dispatch_valid;
  dispatch_uop_t [DISPATCH_W-1:0]       dispatch_uop;
  logic          [1:0]                  dispatch_ready;

  logic          [LOAD_PIPES-1:0]       ld_issue_valid;
  logic          [LOAD_PIPES-1:0]       ld_issue_ready;
  load_issue_t   [LOAD_PIPES-1:0]       ld_issue;
  logic                                 st_issue_valid;
  logic                                 st_issue_ready;
  store_issue_t                         st_issue;
  logic                                 std_valid;
  logic                                 std_ready;
  store_data_t                          std;

  logic          [1:0]                  st_commit_count;
  lq_ptr_t                              ld_retire_ptr;
  rob_idx_t                             rob_head;
  logic                                 kill_valid;
  kill_t                                kill;

  logic          [LOAD_PIPES-1:0]       ld_wb_valid;
  load_wb_t      [LOAD_PIPES-1:0]       ld_wb;
  logic                                 st_done_valid;
  store_done_t                          st_done;
  logic                                 amo_done_valid;
  amo_done_t                            amo_done;
  logic                                 replay_valid;
  rob_idx_t                             replay_rob;

  xlate_cfg_t                           xlate_cfg;
  pmp_cfg_t      [PMP_ENTRIES-1:0]      pmp_cfg;
  pmp_addr_t     [PMP_ENTRIES-1:0]      pmp_addr;
  pma_region_t   [PMA_REGIONS-1:0]      pma;
  logic                                 sfence_valid;
  logic                                 sfence_ready;
  sfence_t                              sfence;

  logic                                 walk_req_valid;
  logic                                 walk_req_ready;
  walk_req_t                            walk_req;
  logic                                 walk_fill_valid;
  logic                                 walk_fill_ready;
  walk_fill_t                           walk_fill;

  logic                                 l2_req_valid;
  logic                                 l2_req_ready;
  l2_req_t                              l2_req;
  logic                                 l2_rsp_valid;
  logic                                 l2_rsp_ready;
  l2_rsp_t                              l2_rsp;
  logic                                 l2_snp_valid;
  logic                                 l2_snp_ready;
  l2_snp_t                              l2_snp;
  logic                                 l2_snp_rsp_valid;
  logic                                 l2_snp_rsp_ready;
  l2_snp_rsp_t                          l2_snp_rsp;

  logic                                 cfg_req_valid;
  logic                                 cfg_req_ready;
  cfg_req_t                             cfg_req;
  logic                                 cfg_rsp_valid;
  logic          [CFG_DATA_W-1:0]       cfg_rsp_rdata;
  logic                                 cfg_apply_req;
  logic                                 cfg_apply_ack;
  apply_status_e                        cfg_apply_status;

  logic                                 bus_err_valid;
  line_addr_t                           bus_err_line;

  // Track the first cycle after reset
  logic                                 reset_seen_q;
  logic                                 out_of_reset_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q   <= 1'b1;
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= reset_seen_q;
    end
  end

  // Check ready outputs during reset and in the first cycle after it
  property p_ready_low_in_reset;
    @(posedge clk) disable iff (!checks_on) (!rst_n || !out_of_reset_q) |->
      (dispatch_ready == 2'd0 && ld_issue_ready == '0 && !st_issue_ready && !std_ready &&
       !l2_rsp_ready && !l2_snp_ready && !sfence_ready && !walk_fill_ready && !cfg_req_ready);
  endproperty
  a_ready_low_in_reset : assert property (p_ready_low_in_reset)
    else $error("TEST FAILED: a ready output is high during reset or in the first cycle after it");

  // Check that no valid output is high during reset or in the first cycle after it
  a_valid_low_in_reset : assert property (@(posedge clk) disable iff (!checks_on) (!rst_n || !out_of_reset_q) |->
    (ld_wb_valid == '0 && !st_done_valid && !amo_done_valid && !replay_valid && !walk_req_valid &&
     !l2_req_valid && !l2_snp_rsp_valid && !cfg_rsp_valid && !cfg_apply_ack && !bus_err_valid))
    else $error("TEST FAILED: a valid output is high during reset or in the first cycle after it");

  // Check store data is always accepted after the first cycle
  a_std_ready : assert property (@(posedge clk) disable iff (!checks_on || !rst_n) out_of_reset_q |-> std_ready)
    else $error("TEST FAILED: std_ready_o low after the first cycle after reset");

  // Check the dispatch count range
  a_dispatch_count : assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
    dispatch_ready <= 2'd3)
    else $error("TEST FAILED: dispatch_ready_o above 3");

  // Count the snoops held, from the cycle after acceptance to the last transfer of the response
  logic [2:0]                           snoops_held_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) snoops_held_q <= '0;
    else
      snoops_held_q <= snoops_held_q + 3'(l2_snp_valid && l2_snp_ready) -
                       3'(l2_snp_rsp_valid && l2_snp_rsp_ready && l2_snp_rsp.last);
  end

  // Follow every atomic op from its dispatch to its result or kill, because only such an op can hold a line lock
  localparam int unsigned RobValues = 2 ** $bits(rob_idx_t);
  logic [RobValues-1:0] atomic_pending_q;
  logic                 atomic_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) atomic_pending_q <= '0;
    else begin
      if (kill_valid) begin
        for (int r = 0; r < RobValues; r++) begin
          if (rob_older(kill.rob, rob_idx_t'(r)) || (kill.inclusive && kill.rob == rob_idx_t'(r)))
            atomic_pending_q[r] <= 1'b0;
        end
      end
      for (int i = 0; i < DISPATCH_W; i++) begin
        if (dispatch_valid[i] && i < int'(dispatch_ready) && dispatch_uop[i].mtype inside {MOP_AMO, MOP_LR, MOP_SC})
          atomic_pending_q[dispatch_uop[i].rob] <= 1'b1;
      end
      if (amo_done_valid) atomic_pending_q[amo_done.rob] <= 1'b0;
    end
  end
  assign atomic_open = atomic_pending_q != '0;

  // Check the response hold-off: never after a first beat, and only with a snoop held or an atomic op open in the
  // cycle before
  a_rsp_ready_second_beat : assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
    l2_rsp_valid && l2_rsp_ready && !l2_rsp.last |=> l2_rsp_ready)
    else $error("TEST FAILED: l2_rsp_ready_o low in the cycle after a first response beat was accepted");
  a_rsp_hold_off_snoop : assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
    out_of_reset_q && !l2_rsp_ready |-> $past(snoops_held_q) != 3'd0 || $past(atomic_open))
    else $error("TEST FAILED: l2_rsp_ready_o low after reset with no snoop held and no atomic op open in the cycle before");

  // Check that LSU-driven valids hold with a stable payload until accepted
  a_l2_req_hold : assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
    l2_req_valid && !l2_req_ready |=> l2_req_valid && $stable(l2_req))
    else $error("TEST FAILED: l2_req_o dropped or changed before it was accepted");
  a_snp_rsp_hold : assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
    l2_snp_rsp_valid && !l2_snp_rsp_ready |=> l2_snp_rsp_valid && $stable(l2_snp_rsp))
    else $error("TEST FAILED: l2_snp_rsp_o dropped or changed before it was accepted");
  a_walk_req_hold : assert property (@(posedge clk) disable iff (!checks_on || !rst_n)
    walk_req_valid && !walk_req_ready |=> walk_req_valid && $stable(walk_req))
    else $error("TEST FAILED: walk_req_o dropped or changed before it was accepted");

  // Check that no result output is unknown while valid
  a_wb_known : assert property (@(posedge clk) disable iff (!checks_on || !rst_n || !out_of_reset_q)
    !$isunknown(ld_wb_valid) && !$isunknown(st_done_valid) && !$isunknown(replay_valid) &&
    !$isunknown(l2_req_valid) && !$isunknown(l2_snp_rsp_valid) && !$isunknown(walk_req_valid))
    else $error("TEST FAILED: a valid output is unknown after reset");

endinterface
