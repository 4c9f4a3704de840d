// Data TLB with PMP and PMA checks
module sfl_dtlb
  import sfl_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  xlate_cfg_t                    xlate_cfg_i,
  input  pmp_cfg_t    [PMP_ENTRIES-1:0] pmp_cfg_i,
  input  pmp_addr_t   [PMP_ENTRIES-1:0] pmp_addr_i,
  input  pma_region_t [PMA_REGIONS-1:0] pma_i,
  input  logic                          sfence_valid_i,
  output logic                          sfence_ready_o,
  input  sfence_t                       sfence_i,
  input  logic                          sq_commit_empty_i,
  input  logic                          sb_empty_i,
  input  rob_idx_t                      rob_head_i,
  input  logic                          kill_valid_i,
  input  kill_t                         kill_i,
  input  pipe_e2_t    [   LOAD_PIPES:0] e2_i,
  output pipe_e3_t    [   LOAD_PIPES:0] e3_o,
  output logic                          walk_req_valid_o,
  input  logic                          walk_req_ready_i,
  output walk_req_t                     walk_req_o,
  input  logic                          walk_fill_valid_i,
  output logic                          walk_fill_ready_o,
  input  walk_fill_t                    walk_fill_i,
  output walk_event_t                   walk_done_o
);

  `include "sfl_assert.svh"

  localparam int unsigned ADDR_PIPES = LOAD_PIPES + 1;

  // Kill coverage of one ROB index
  function automatic logic killed(logic valid, kill_t kill, rob_idx_t rob);
    return valid && (rob_older(kill.rob, rob) || (kill.inclusive && (rob == kill.rob)));
  endfunction

  // ---------------------------------------------------------------------------
  // Reset release
  // ---------------------------------------------------------------------------

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // E2 checks
  // ---------------------------------------------------------------------------

  pipe_e3_t [ADDR_PIPES-1:0] e3_d;
  pipe_e3_t [ADDR_PIPES-1:0] e3_q;

  for (genvar pipe = 0; pipe < ADDR_PIPES; pipe++) begin : g_pipe
    pipe_e2_t req;
    paddr_t   pa;
    logic     need_read;
    logic     pma_read;
    logic     need_write;
    logic     need_atomic;
    logic     store_cause;
    logic     too_wide;
    logic     pma_allow;
    logic     pma_cacheable;
    logic     pmp_allow;
    logic     access_fault;
    logic     is_prefetch;

    assign req = e2_i[pipe];

    // Pass the address through as in satp Bare mode
    assign pa = req.va[PA_W-1:0];
    assign too_wide = |req.va[VA_W-1:PA_W];

    // Derive the access kind. PMP asks an AMO for read and write permission, as the
    // privileged specification does, while the PMA table asks it for write only.
    assign need_read = req.mtype inside {MOP_LOAD, MOP_LR, MOP_AMO, MOP_PREFETCH};
    assign pma_read = req.mtype inside {MOP_LOAD, MOP_LR, MOP_PREFETCH};
    assign need_write = req.mtype inside {MOP_STORE, MOP_AMO, MOP_SC, MOP_CBO};
    assign need_atomic = req.mtype inside {MOP_AMO, MOP_LR, MOP_SC};
    assign store_cause = req.mtype inside {MOP_STORE, MOP_AMO, MOP_SC, MOP_CBO};
    assign is_prefetch = (req.mtype == MOP_PREFETCH);

    sfl_dtlb_pma u_pma (
      .pma_i        (pma_i),
      .page_i       (pa[PA_W-1:PAGE_OFF_W]),
      .need_read_i  (pma_read),
      .need_write_i (need_write),
      .need_atomic_i(need_atomic),
      .allow_o      (pma_allow),
      .cacheable_o  (pma_cacheable)
    );

    sfl_dtlb_pmp u_pmp (
      .pmp_cfg_i   (pmp_cfg_i),
      .pmp_addr_i  (pmp_addr_i),
      .priv_i      (xlate_cfg_i.priv),
      .word_i      (pa[PA_W-1:WORD_OFF_W]),
      .mask_i      (req.mask),
      .need_read_i (need_read),
      .need_write_i(need_write),
      .allow_o     (pmp_allow)
    );

    assign access_fault = too_wide || !pma_allow || !pmp_allow;

    // Keep E1 faults ahead of access faults
    always_comb begin
      e3_d[pipe]           = '0;
      e3_d[pipe].req       = req;
      e3_d[pipe].req.valid = req.valid && !killed(kill_valid_i, kill_i, req.rob);
      e3_d[pipe].pa        = pa;
      e3_d[pipe].tlb_miss  = 1'b0;
      e3_d[pipe].walk_id   = '0;
      e3_d[pipe].cacheable = pma_cacheable && !too_wide;
      e3_d[pipe].fault     = req.fault;
      if (!req.fault.valid && access_fault) begin
        e3_d[pipe].fault.valid = 1'b1;
        e3_d[pipe].fault.cause = store_cause ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
      end

      // Pass a doomed prefetch on as uncacheable, so the data cache drops it
      if (is_prefetch) begin
        e3_d[pipe].fault = '0;
        if (req.fault.valid || access_fault) begin
          e3_d[pipe].cacheable = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // E3 register
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      e3_q <= '0;
    end else begin
      e3_q <= e3_d;
    end
  end

  assign e3_o = e3_q;

  // ---------------------------------------------------------------------------
  // Walker and fence ports
  // ---------------------------------------------------------------------------

  // Keep the walker idle until translation is built
  assign walk_req_valid_o = 1'b0;
  assign walk_req_o = '0;
  assign walk_done_o = '0;

  // Take a stray fill and drop it
  assign walk_fill_ready_o = live_q;

  // Hold a fence until every older committed store has drained
  assign sfence_ready_o = live_q && sq_commit_empty_i && sb_empty_i;

  // Translation inputs wait for the TLB array and the walker
  logic unused_xlate;
  assign unused_xlate = ^{
    xlate_cfg_i.mode,
    xlate_cfg_i.asid,
    xlate_cfg_i.sum,
    xlate_cfg_i.mxr,
    sfence_valid_i,
    sfence_i,
    rob_head_i,
    walk_req_ready_i,
    walk_fill_i
  };

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `SFL_ASSERT(a_no_walk_fill, !walk_fill_valid_i)
  `SFL_ASSERT(a_sfence_after_drain, sfence_ready_o |-> (sq_commit_empty_i && sb_empty_i))

  for (genvar pipe = 0; pipe < ADDR_PIPES; pipe++) begin : g_checks
    `SFL_ASSERT(a_no_miss, !e3_o[pipe].tlb_miss)
    `SFL_ASSERT(a_prefetch_no_fault,
                (e3_o[pipe].req.valid && (e3_o[pipe].req.mtype == MOP_PREFETCH))
                |-> !e3_o[pipe].fault.valid)
    `SFL_ASSERT(a_killed_dropped,
                killed(kill_valid_i, kill_i, e2_i[pipe].rob) |=> !e3_o[pipe].req.valid)
    `SFL_ASSERT_KNOWN(a_e3_valid_known, e3_o[pipe].req.valid)
  end

endmodule
