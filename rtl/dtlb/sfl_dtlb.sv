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

  // Physical page of a translation: VPN bits inside the page, PPN bits above
  function automatic ppn_t page_of(vpn_t vpn, ppn_t ppn, page_level_e size);
    ppn_t page;
    for (int level = 0; level < LEVELS; level++) begin
      page[level*LEVEL_BITS+:LEVEL_BITS] = (level < int'(size)) ?
          vpn[level*LEVEL_BITS+:LEVEL_BITS] : ppn[level*LEVEL_BITS+:LEVEL_BITS];
    end
    return page;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset release and fence
  // ---------------------------------------------------------------------------

  logic live_q;
  logic fence_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Hold a fence until every older committed store has drained
  assign sfence_ready_o = live_q && sq_commit_empty_i && sb_empty_i;
  assign fence_accept   = sfence_valid_i && sfence_ready_o;

  // ---------------------------------------------------------------------------
  // Settings register
  // ---------------------------------------------------------------------------

  // Register the translation and protection inputs, so a part in E2 uses the
  // values presented in the cycle before. A PMP or PMA change is seen in the
  // cycle the new values are first used, and clears every cached result then.
  xlate_cfg_t                    xlate_q;
  pmp_cfg_t    [PMP_ENTRIES-1:0] pmp_cfg_q;
  pmp_addr_t   [PMP_ENTRIES-1:0] pmp_addr_q;
  pma_region_t [PMA_REGIONS-1:0] pma_q;
  logic                          phys_change_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xlate_q       <= '{mode: SATP_BARE, asid: '0, priv: PRIV_M, sum: 1'b0, mxr: 1'b0};
      pmp_cfg_q     <= '0;
      pmp_addr_q    <= '0;
      pma_q         <= '0;
      phys_change_q <= 1'b0;
    end else begin
      xlate_q       <= xlate_cfg_i;
      pmp_cfg_q     <= pmp_cfg_i;
      pmp_addr_q    <= pmp_addr_i;
      pma_q         <= pma_i;
      phys_change_q <= (pmp_cfg_q != pmp_cfg_i) || (pmp_addr_q != pmp_addr_i) || (pma_q != pma_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------

  logic                         translate;
  logic       [ADDR_PIPES-1:0]  lookup_valid;
  vpn_t       [ADDR_PIPES-1:0]  lookup_vpn;
  logic       [ADDR_PIPES-1:0]  array_hit;
  tlb_entry_t [ADDR_PIPES-1:0]  hit_entry;
  logic                         fill_write;
  tlb_entry_t                   fill_entry;

  // Translate only in Sv39 and Sv48 below M mode
  assign translate = (xlate_q.mode != SATP_BARE) && (xlate_q.priv != PRIV_M);

  for (genvar pipe = 0; pipe < ADDR_PIPES; pipe++) begin : g_lookup
    assign lookup_valid[pipe] = e2_i[pipe].valid && translate;
    assign lookup_vpn[pipe]   = e2_i[pipe].va[PAGE_OFF_W+:VPN_W];
  end

  sfl_dtlb_array #(
    .PORTS(ADDR_PIPES)
  ) u_array (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_valid_i(lookup_valid),
    .lookup_vpn_i  (lookup_vpn),
    .lookup_asid_i (xlate_q.asid),
    .hit_o         (array_hit),
    .entry_o       (hit_entry),
    .write_i       (fill_write),
    .write_entry_i (fill_entry),
    .flush_i       (phys_change_q),
    .drop_faults_i (kill_valid_i),
    .sfence_i      (fence_accept),
    .sfence_req_i  (sfence_i)
  );

  // ---------------------------------------------------------------------------
  // E2 checks
  // ---------------------------------------------------------------------------

  logic     [ADDR_PIPES-1:0] translated;
  logic     [ADDR_PIPES-1:0] need_walk;
  logic     [ADDR_PIPES-1:0] need_dirty;
  logic     [ADDR_PIPES-1:0] may_wait;
  logic     [ADDR_PIPES-1:0] is_store;
  logic     [ADDR_PIPES-1:0] is_manage;
  rob_idx_t [ADDR_PIPES-1:0] part_rob;
  walk_id_t [ADDR_PIPES-1:0] walk_id;
  pipe_e3_t [ADDR_PIPES-1:0] e3_d;
  pipe_e3_t [ADDR_PIPES-1:0] e3_q;

  for (genvar pipe = 0; pipe < ADDR_PIPES; pipe++) begin : g_pipe
    pipe_e2_t      req;
    logic          live;
    access_kind_e  kind;
    logic          writes;
    logic          manage;
    logic          is_prefetch;
    logic          entry_allow;
    logic          bare_allowed;
    logic          bare_too_wide;
    access_allow_t bare_allow;
    logic          bare_cacheable;
    logic          bad_va;
    logic          hit;
    tlb_entry_t    entry;
    logic          user_ok;
    logic          page_load;
    logic          page_store;
    logic          perm_ok;
    logic          page_fault;
    logic          access_fault;
    logic          wait_walk;
    logic          unused_entry;

    assign req = e2_i[pipe];
    assign live = req.valid && !killed(kill_valid_i, kill_i, req.rob);
    assign kind = access_kind(req.mtype);
    assign writes = access_writes(req.mtype);
    assign is_prefetch = (req.mtype == MOP_PREFETCH);

    // Let CBO.CLEAN, CBO.FLUSH and CBO.INVAL through wherever a load or a
    // store would go. They need A but not D, and fault as stores.
    assign manage = (req.mtype == MOP_CBO) && (req.cbo_op != CBO_ZERO);

    // Check an untranslated address directly
    assign bare_too_wide = |req.va[VA_W-1:PA_W];

    sfl_dtlb_phys u_bare (
      .pmp_cfg_i  (pmp_cfg_q),
      .pmp_addr_i (pmp_addr_q),
      .pma_i      (pma_q),
      .priv_i     (xlate_q.priv),
      .page_i     (req.va[PAGE_OFF_W+:PPN_W]),
      .allow_o    (bare_allow),
      .cacheable_o(bare_cacheable)
    );

    // Require the upper VA bits to copy the top bit of the mode's range
    always_comb begin
      if (xlate_q.mode == SATP_SV39) begin
        bad_va = !((&req.va[VA_W-1:38]) || (req.va[VA_W-1:38] == '0));
      end else begin
        bad_va = !((&req.va[VA_W-1:47]) || (req.va[VA_W-1:47] == '0));
      end
    end

    // Check the entry. A PMP or PMA change in this cycle turns a hit into a miss.
    assign hit = array_hit[pipe] && !phys_change_q;
    assign entry = hit_entry[pipe];
    assign user_ok = (xlate_q.priv == PRIV_U) ? entry.u : (!entry.u || xlate_q.sum);
    assign page_load = entry.r || (xlate_q.mxr && entry.x);
    assign page_store = entry.w;
    assign perm_ok = user_ok && (manage ? (page_load || page_store) : writes ? page_store : page_load);

    // Pass a line operation only as a load or as a store in full. A page that
    // permits only loads must not combine with PMP or PMA that permit only stores.
    assign entry_allow = manage ? ((page_load && entry.allow[ACC_LOAD]) ||
                                   (page_store && entry.allow[ACC_STORE])) : entry.allow[kind];
    assign bare_allowed = manage ? (bare_allow[ACC_LOAD] || bare_allow[ACC_STORE]) :
        bare_allow[kind];

    always_comb begin
      page_fault   = 1'b0;
      access_fault = 1'b0;
      need_walk[pipe] = 1'b0;
      need_dirty[pipe] = 1'b0;
      if (translate && live && !req.fault.valid) begin
        if (bad_va) begin
          page_fault = 1'b1;
        end else if (!hit) begin
          need_walk[pipe] = 1'b1;
        end else if (entry.fault == TLB_FAULT_PAGE) begin
          page_fault = 1'b1;
        end else if (entry.fault == TLB_FAULT_ACCESS) begin
          access_fault = 1'b1;
        end else if (!perm_ok) begin
          page_fault = 1'b1;
        end else if (!entry_allow) begin
          access_fault = 1'b1;
        end else if (is_prefetch) begin
          need_walk[pipe] = 1'b0;
        end else if (!entry.a) begin
          need_walk[pipe] = 1'b1;
        end else if (writes && !manage && !entry.d) begin
          need_dirty[pipe] = 1'b1;
        end
      end
    end

    assign translated[pipe] = translate && live && !req.fault.valid;
    assign wait_walk = need_walk[pipe] || need_dirty[pipe];
    assign unused_entry = ^{entry.vpn, entry.asid, entry.is_global, entry.leaf_size};
    assign may_wait[pipe] = !is_prefetch;
    assign is_store[pipe] = writes;
    assign is_manage[pipe] = manage;
    assign part_rob[pipe] = req.rob;

    // Keep E1 faults ahead of page faults, and page faults ahead of access faults
    always_comb begin
      e3_d[pipe]           = '0;
      e3_d[pipe].req       = req;
      e3_d[pipe].req.valid = live;
      e3_d[pipe].fault     = req.fault;
      if (translate) begin
        e3_d[pipe].pa        = {page_of(req.va[PAGE_OFF_W+:VPN_W], entry.ppn, entry.size),
                                req.va[PAGE_OFF_W-1:0]};
        e3_d[pipe].tlb_miss  = wait_walk;
        e3_d[pipe].walk_id   = walk_id[pipe];
        e3_d[pipe].cacheable = hit && entry.cacheable && !page_fault && !access_fault;
        if (!req.fault.valid && page_fault) begin
          e3_d[pipe].fault.valid = 1'b1;
          e3_d[pipe].fault.cause = writes ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
        end else if (!req.fault.valid && access_fault) begin
          e3_d[pipe].fault.valid = 1'b1;
          e3_d[pipe].fault.cause = writes ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
        end
      end else begin
        e3_d[pipe].pa        = req.va[PA_W-1:0];
        e3_d[pipe].cacheable = bare_cacheable && !bare_too_wide;
        if (!req.fault.valid && (bare_too_wide || !bare_allowed)) begin
          e3_d[pipe].fault.valid = 1'b1;
          e3_d[pipe].fault.cause = writes ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
        end
      end

      // Pass a doomed prefetch on as uncacheable, so the data cache drops it
      if (is_prefetch) begin
        if (e3_d[pipe].fault.valid || e3_d[pipe].tlb_miss) begin
          e3_d[pipe].cacheable = 1'b0;
        end
        e3_d[pipe].fault = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Walk table
  // ---------------------------------------------------------------------------

  logic       fill_valid;
  walk_fill_t fill;
  vpn_t       fill_vpn;
  asid_t      fill_asid;
  logic       fill_stale;

  sfl_dtlb_walk #(
    .PORTS(ADDR_PIPES)
  ) u_walk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .asid_i           (xlate_q.asid),
    .mode_i           (xlate_q.mode),
    .priv_i           (xlate_q.priv),
    .sum_i            (xlate_q.sum),
    .mxr_i            (xlate_q.mxr),
    .translated_i     (translated),
    .need_walk_i      (need_walk),
    .need_dirty_i     (need_dirty),
    .may_wait_i       (may_wait),
    .vpn_i            (lookup_vpn),
    .is_store_i       (is_store),
    .is_manage_i      (is_manage),
    .rob_i            (part_rob),
    .walk_id_o        (walk_id),
    .rob_head_i       (rob_head_i),
    .kill_valid_i     (kill_valid_i),
    .kill_i           (kill_i),
    .fence_pending_i  (sfence_valid_i),
    .fence_accept_i   (fence_accept),
    .walk_req_valid_o (walk_req_valid_o),
    .walk_req_ready_i (walk_req_ready_i),
    .walk_req_o       (walk_req_o),
    .walk_fill_valid_i(walk_fill_valid_i),
    .walk_fill_ready_o(walk_fill_ready_o),
    .walk_fill_i      (walk_fill_i),
    .fill_valid_o     (fill_valid),
    .fill_o           (fill),
    .fill_vpn_o       (fill_vpn),
    .fill_asid_o      (fill_asid),
    .fill_stale_o     (fill_stale),
    .walk_done_o      (walk_done_o)
  );

  // ---------------------------------------------------------------------------
  // Fill
  // ---------------------------------------------------------------------------

  logic          fill_fault;
  logic          fill_too_wide;
  ppn_t          fill_page;
  access_allow_t fill_allow;
  logic          fill_cacheable;
  logic          fill_uniform;

  assign fill_fault = fill.page_fault || fill.access_fault;
  assign fill_too_wide = |fill.ppn[PTE_PPN_W-1:PPN_W];
  assign fill_page = page_of(fill_vpn, fill.ppn[PPN_W-1:0], fill.level);

  // Check the accessed 4 KiB piece as an S-mode access; PMP treats S and U alike
  sfl_dtlb_phys u_fill_phys (
    .pmp_cfg_i  (pmp_cfg_q),
    .pmp_addr_i (pmp_addr_q),
    .pma_i      (pma_q),
    .priv_i     (PRIV_S),
    .page_i     (fill_page),
    .allow_o    (fill_allow),
    .cacheable_o(fill_cacheable)
  );

  sfl_dtlb_span u_fill_span (
    .pmp_cfg_i (pmp_cfg_q),
    .pmp_addr_i(pmp_addr_q),
    .pma_i     (pma_q),
    .page_i    (fill_page),
    .level_i   (fill.level),
    .uniform_o (fill_uniform)
  );

  // Build the entry: the whole leaf, or only its accessed piece
  always_comb begin
    fill_entry           = '0;
    fill_entry.vpn       = fill_vpn;
    fill_entry.asid      = fill_asid;
    fill_entry.r         = fill.flags.r;
    fill_entry.w         = fill.flags.w;
    fill_entry.x         = fill.flags.x;
    fill_entry.u         = fill.flags.u;
    fill_entry.a         = fill.flags.a;
    fill_entry.d         = fill.flags.d;
    fill_entry.allow     = fill_too_wide ? '0 : fill_allow;
    fill_entry.cacheable = fill_cacheable && !fill_too_wide;
    if (fill_fault) begin
      fill_entry.size      = LEVEL_4K;
      fill_entry.leaf_size = LEVEL_4K;
      fill_entry.fault     = fill.page_fault ? TLB_FAULT_PAGE : TLB_FAULT_ACCESS;
    end else begin
      fill_entry.is_global = fill.flags.g;
      fill_entry.leaf_size = fill.level;
      fill_entry.size      = fill_uniform ? fill.level : LEVEL_4K;
      fill_entry.ppn       = fill_uniform ? fill.ppn[PPN_W-1:0] : fill_page;
    end
  end

  // Drop a stale fill, a fill in a PMP or PMA change, and a fault fill in a kill
  assign fill_write = fill_valid && !fill_stale && !phys_change_q && !(fill_fault && kill_valid_i);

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

  // Parts of the fill that an entry does not keep
  logic unused_fill;
  assign unused_fill = ^{fill.id, fill.flags.v, fill.ppn};

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  `SFL_ASSERT(a_sfence_after_drain, sfence_ready_o |-> (sq_commit_empty_i && sb_empty_i))
  `SFL_ASSERT(a_no_walk_in_bare, walk_req_valid_o |-> live_q)

  for (genvar pipe = 0; pipe < ADDR_PIPES; pipe++) begin : g_checks
    `SFL_ASSERT(a_prefetch_no_fault,
                (e3_o[pipe].req.valid && (e3_o[pipe].req.mtype == MOP_PREFETCH))
                |-> !e3_o[pipe].fault.valid)
    `SFL_ASSERT(a_killed_dropped,
                killed(kill_valid_i, kill_i, e2_i[pipe].rob) |=> !e3_o[pipe].req.valid)
    `SFL_ASSERT(a_miss_has_no_fault,
                (e3_o[pipe].req.valid && e3_o[pipe].tlb_miss) |-> !e3_o[pipe].fault.valid)
    `SFL_ASSERT_KNOWN(a_e3_valid_known, e3_o[pipe].req.valid)
  end

endmodule
