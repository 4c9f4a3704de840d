// Page-table walker model over sparse memory

typedef struct {
  walk_req_t       req;
  longint unsigned due;
  longint unsigned accepted;
} sfl_tb_walk_t;

typedef struct {
  walk_req_t       req;
  longint unsigned cycle;
  rob_idx_t        head;
} sfl_tb_walk_log_t;

class sfl_tb_walker;
  virtual sfl_lsu_if vif;
  sfl_tb_memory memory;
  sfl_tb_memory mirror;
  int hart;
  logic [43:0] root_ppn;
  logic [43:0] roots[asid_t];
  int unsigned latency = 20;
  int unsigned latency_spread = 0;
  int unsigned ready_stall_pct = 10;
  bit fill_driven;
  walk_fill_t fill_queue[$];
  sfl_tb_walk_t walking[$];
  int unsigned walks;
  logic [43:0] next_table_ppn;

  // Walks that a test keeps from finishing
  bit hold_all;
  bit hold_vpn[logic [35:0]];

  // Translation inputs, driven over the defaults when drive_xlate is set
  bit drive_xlate;
  xlate_cfg_t cfg;
  pmp_cfg_t pmp_cfg[PMP_ENTRIES];
  pmp_addr_t pmp_addr[PMP_ENTRIES];
  pma_region_t pma[PMA_REGIONS];
  sfence_t sfence_queue[$];
  longint unsigned sfence_done_cycle;
  int unsigned sfences_done;

  // Checks and statistics
  sfl_tb_core core;
  sfl_tb_l2 l2;
  bit coherent;
  sfl_tb_memory view;
  bit access_fault_vpn[logic [35:0]];
  sfl_tb_walk_log_t log[$];
  bit id_busy[int];
  int unsigned max_outstanding;
  int unsigned dirty_requests;
  int unsigned accessed_requests;
  int unsigned snoops_for_walks;
  bit request_seen;

  function new(virtual sfl_lsu_if port, sfl_tb_memory image, logic [43:0] root);
    vif = port;
    memory = image;
    root_ppn = root;
    next_table_ppn = root + 1;
    clear_table(root);
    cfg = '{mode: SATP_BARE, asid: '0, priv: PRIV_M, sum: 1'b0, mxr: 1'b0};
    foreach (pmp_cfg[i]) pmp_cfg[i] = '0;
    foreach (pmp_addr[i]) pmp_addr[i] = '0;
    foreach (pma[i]) pma[i] = '0;
    pma[0] = '{valid: 1'b1, base: '0, mask: '0, readable: 1'b1, writable: 1'b1, cacheable: 1'b1, atomic: 1'b1};
  endfunction

  // Move the page tables into another memory, for example the coherent L2 image
  function void use_memory(sfl_tb_memory image, sfl_tb_memory copy, logic [43:0] root);
    memory = image;
    mirror = copy;
    root_ppn = root;
    next_table_ppn = root + 1;
    roots.delete();
    clear_table(root);
  endfunction

  function logic [43:0] root_of(asid_t asid);
    if (roots.exists(asid)) return roots[asid];
    return root_ppn;
  endfunction

  // Give an address space its own root table
  function void new_root(asid_t asid);
    roots[asid] = next_table_ppn;
    clear_table(next_table_ppn);
    next_table_ppn++;
  endfunction

  static function logic [47:0] pte_addr(logic [43:0] table_ppn, logic [8:0] index);
    return {table_ppn[35:0], 12'h0} + 48'(index) * 8;
  endfunction

  function logic [63:0] read_pte(logic [43:0] table_ppn, logic [8:0] index);
    return memory.read_bytes(pte_addr(table_ppn, index), 8);
  endfunction

  function void write_pte(logic [43:0] table_ppn, logic [8:0] index, logic [63:0] pte);
    memory.write_bytes(pte_addr(table_ppn, index), 8, pte);
    if (mirror != null) mirror.write_bytes(pte_addr(table_ppn, index), 8, pte);
  endfunction

  static function logic [8:0] vpn_part(logic [63:0] va, int level);
    return va[12 + 9 * level +: 9];
  endfunction

  static function int top_level(satp_mode_e mode);
    return mode == SATP_SV48 ? 3 : 2;
  endfunction

  // Map one page of the given level, building tables from the root down
  function void map(logic [63:0] va, logic [43:0] ppn, int level, pte_flags_t flags, satp_mode_e mode,
                    asid_t asid = '0);
    logic [43:0] table_ppn = root_of(asid);
    for (int l = top_level(mode); l > level; l--) begin
      logic [63:0] pte = read_pte(table_ppn, vpn_part(va, l));
      if (!pte[0] || pte[3:1] != 0) begin
        pte = {10'h0, next_table_ppn, 10'b00_0000_0001};
        write_pte(table_ppn, vpn_part(va, l), pte);
        clear_table(next_table_ppn);
        next_table_ppn++;
      end
      table_ppn = pte[53:10];
    end
    write_pte(table_ppn, vpn_part(va, level), {10'h0, ppn, 2'b00, flags});
  endfunction

  // Address of the leaf PTE that maps a page, or zero when there is none
  function logic [47:0] leaf_addr(logic [63:0] va, satp_mode_e mode, asid_t asid = '0);
    logic [43:0] table_ppn = root_of(asid);
    for (int l = top_level(mode); l >= 0; l--) begin
      logic [63:0] pte = read_pte(table_ppn, vpn_part(va, l));
      if (!pte[0]) return '0;
      if (pte[3:1] != 0) return pte_addr(table_ppn, vpn_part(va, l));
      table_ppn = pte[53:10];
    end
    return '0;
  endfunction

  function void clear_table(logic [43:0] table_ppn);
    for (int i = 0; i < 512; i++) write_pte(table_ppn, 9'(i), '0);
  endfunction

  // Find the leaf as the privileged specification describes; lines lists every PTE line read
  function bit lookup(logic [63:0] va, asid_t asid, satp_mode_e mode, output logic [63:0] leaf,
                      output int level, output logic [47:0] leaf_at, ref logic [41:0] lines[$],
                      input sfl_tb_memory source = null);
    logic [43:0] table_ppn = root_of(asid);
    if (source == null) source = memory;
    leaf = '0;
    level = 0;
    leaf_at = '0;
    for (int l = top_level(mode); l >= 0; l--) begin
      logic [47:0] at = pte_addr(table_ppn, vpn_part(va, l));
      logic [63:0] pte = source.read_bytes(at, 8);
      pte_flags_t flags = pte[7:0];
      lines.push_back(at[47:6]);
      if (!flags.v || (!flags.r && flags.w) || pte[63:54] != 0) return 0;
      if (flags.r || flags.x) begin
        // A superpage must have its low PPN bits clear
        for (int k = 0; k < l; k++) if (pte[10 + 9 * k +: 9] != 0) return 0;
        leaf = pte;
        level = l;
        leaf_at = at;
        return 1;
      end
      table_ppn = pte[53:10];
    end
    return 0;
  endfunction

  // Check a leaf against the access of a walk request, every row of the table that applies
  static function bit leaf_permits(pte_flags_t flags, walk_req_t req);
    if (req.priv == PRIV_U && !flags.u) return 0;
    if (req.priv == PRIV_S && flags.u && !req.sum) return 0;
    if (req.is_manage && !(flags.r || flags.w || (flags.x && req.mxr))) return 0;
    if (req.is_store && !req.is_manage && !flags.w) return 0;
    if (!req.is_store && !(flags.r || (flags.x && req.mxr))) return 0;
    return 1;
  endfunction

  // Walk with A/D updates in memory
  function walk_fill_t walk(walk_req_t req);
    walk_fill_t fill = '0;
    logic [63:0] va = {16'h0, req.vpn, 12'h0};
    logic [63:0] leaf;
    logic [47:0] leaf_at;
    logic [41:0] lines[$];
    int level;
    fill.id = req.id;
    if (!lookup(va, req.asid, req.mode, leaf, level, leaf_at, lines)) begin
      fill.page_fault = 1;
      return fill;
    end
    begin
      pte_flags_t flags = leaf[7:0];
      // Write A and D only for an access that the leaf permits
      if (leaf_permits(flags, req)) begin
        if (req.set_accessed) flags.a = 1;
        if (req.set_dirty) flags.d = 1;
      end
      if (flags != leaf[7:0]) begin
        memory.write_bytes(leaf_at, 8, {leaf[63:8], flags});
        if (mirror != null) mirror.write_bytes(leaf_at, 8, {leaf[63:8], flags});
      end
      fill.ppn = leaf[53:10];
      fill.flags = flags;
      fill.level = page_level_e'(level);
    end
    if (access_fault_vpn.exists(req.vpn)) begin
      fill = '0;
      fill.id = req.id;
      fill.access_fault = 1;
    end
    return fill;
  endfunction

  // ---------------------------------------------------------------------------
  // Translation reference
  // ---------------------------------------------------------------------------

  // PMP check of one access at the 4 KiB granularity of the specification
  function bit pmp_allows(logic [47:0] pa, int unsigned bytes, bit need_read, bit need_write);
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      logic [49:0] low;
      logic [49:0] high;
      int unsigned inside_count = 0;
      case (pmp_cfg[i].match_mode)
        PMP_OFF: continue;
        PMP_TOR: begin
          low = i == 0 ? '0 : {pmp_addr[i-1] & ~46'h3ff, 2'b00};
          high = {pmp_addr[i] & ~46'h3ff, 2'b00};
        end
        PMP_NA4: begin
          low = {pmp_addr[i] & ~46'h3ff, 2'b00};
          high = low + 50'h1000;
        end
        default: begin
          pmp_addr_t encoded = pmp_addr[i] | 46'h1ff;
          int ones = 0;
          while (ones < PA_W - 2 && encoded[ones]) ones++;
          low = {encoded & ~((46'(1) << ones) - 1), 2'b00};
          high = low + (50'(1) << (ones + 3));
        end
      endcase
      for (int b = 0; b < bytes; b++) if (50'(pa) + 50'(b) >= low && 50'(pa) + 50'(b) < high) inside_count++;
      if (inside_count == 0) continue;
      if (inside_count != bytes) return 0;
      if (cfg.priv == PRIV_M && !pmp_cfg[i].lock) return 1;
      return (!need_read || pmp_cfg[i].r) && (!need_write || pmp_cfg[i].w);
    end
    return cfg.priv == PRIV_M;
  endfunction

  // Allow when any valid region holding the page allows the access, because regions have no priority
  function bit pma_allows(logic [47:0] pa, bit need_read, bit need_write, bit need_atomic);
    foreach (pma[i]) begin
      if (!pma[i].valid || (pa[47:12] & pma[i].mask) != pma[i].base) continue;
      if (pma[i].cacheable && (!need_read || pma[i].readable) && (!need_write || pma[i].writable) &&
          (!need_atomic || pma[i].atomic)) return 1;
    end
    return 0;
  endfunction

  // Translate one part of an access; returns the cause, or 0 without a fault. CBO.ZERO is checked
  // as a store. CBO.CLEAN, CBO.FLUSH and CBO.INVAL pass where a load or a store would, and fault as stores.
  function int part_outcome(logic [63:0] va, int unsigned bytes, mop_type_e mtype, cbo_op_e cbo_op,
                            output logic [47:0] pa);
    bit manage = mtype == MOP_CBO && cbo_op != CBO_ZERO;
    bit is_write = mtype inside {MOP_STORE, MOP_AMO, MOP_SC, MOP_CBO};
    bit page_read = mtype inside {MOP_LOAD, MOP_LR, MOP_PREFETCH};
    bit pmp_read = mtype inside {MOP_LOAD, MOP_LR, MOP_PREFETCH, MOP_AMO};
    bit need_atomic = mtype inside {MOP_AMO, MOP_LR, MOP_SC};
    int page_cause = is_write ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
    int access_cause = is_write ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    bit page_load = 1;
    bit page_store = 1;
    pa = va[47:0];
    if (cfg.mode != SATP_BARE && cfg.priv != PRIV_M) begin
      logic [63:0] leaf;
      logic [47:0] leaf_at;
      logic [41:0] lines[$];
      int level;
      pte_flags_t flags;
      int top_bit = cfg.mode == SATP_SV48 ? 47 : 38;
      logic [63:0] upper = va >> top_bit;
      logic [55:0] full_pa;
      if (upper != 0 && upper != (64'hffff_ffff_ffff_ffff >> top_bit)) return page_cause;
      if (!lookup(va, cfg.asid, cfg.mode, leaf, level, leaf_at, lines, view)) return page_cause;
      flags = leaf[7:0];
      if (cfg.priv == PRIV_U && !flags.u) return page_cause;
      if (cfg.priv == PRIV_S && flags.u && !cfg.sum) return page_cause;
      if (manage && !(flags.r || flags.w || (cfg.mxr && flags.x))) return page_cause;
      if (is_write && !manage && !flags.w) return page_cause;
      if (page_read && !(flags.r || (cfg.mxr && flags.x))) return page_cause;
      page_load = flags.r || (cfg.mxr && flags.x);
      page_store = flags.w;
      if (access_fault_vpn.exists(va[47:12])) return access_cause;
      full_pa = {leaf[53:10], 12'h0};
      for (int k = 0; k < level; k++) full_pa[12 + 9 * k +: 9] = va[12 + 9 * k +: 9];
      full_pa[11:0] = va[11:0];
      if (full_pa[55:48] != 0) return access_cause;
      pa = full_pa[47:0];
    end else if (va[63:48] != 0) begin
      return access_cause;
    end
    // Pair each side of the page check with the same side of PMP and PMA, so that a load-only
    // page over store-only PMP is refused
    if (manage) begin
      if (!(page_load && pma_allows(pa, 1, 0, 0) && pmp_allows(pa, bytes, 1, 0)) &&
          !(page_store && pma_allows(pa, 0, 1, 0) && pmp_allows(pa, bytes, 0, 1))) return access_cause;
      return 0;
    end
    if (!pma_allows(pa, mtype inside {MOP_LOAD, MOP_LR, MOP_PREFETCH}, is_write, need_atomic)) return access_cause;
    if (!pmp_allows(pa, bytes, pmp_read, is_write)) return access_cause;
    return 0;
  endfunction

  // Expected physical address, fault and tval of an op at dispatch
  function void expect_access(sfl_tb_op op);
    logic [63:0] va = op.mtype == MOP_CBO ? {op.va[63:6], 6'h0} : op.va;
    int unsigned bytes = op.mtype == MOP_CBO ? 64 : op.bytes();
    int unsigned first_bytes = bytes;
    logic [47:0] pa;
    logic [47:0] second_pa;
    int cause;
    if (op.mtype inside {MOP_FENCE, MOP_FENCE_TSO}) return;

    // A misaligned load or store is split at the 8-byte boundary
    if (op.mtype != MOP_CBO && (va[2:0] + bytes) > 8) first_bytes = 8 - va[2:0];
    cause = part_outcome(va, first_bytes, op.mtype, op.cbo_op, pa);
    op.pa = pa;
    if (op.mtype == MOP_CBO) op.pa = {pa[47:6], op.va[5:0]};
    if (cause != 0) begin
      op.expect_fault = '{valid: 1'b1, cause: exc_cause_e'(cause)};
      op.expect_tval = op.va;
      return;
    end
    if (first_bytes == bytes) return;
    cause = part_outcome({va[63:3] + 61'd1, 3'b000}, bytes - first_bytes, op.mtype, op.cbo_op, second_pa);
    if (cause != 0) begin
      op.expect_fault = '{valid: 1'b1, cause: exc_cause_e'(cause)};
      op.expect_tval = {va[63:3] + 61'd1, 3'b000};
      return;
    end
    if (second_pa != pa + 48'(first_bytes))
      sfl_tb_log::error($sformatf("walker: %s crosses into a page that is not contiguous in PA (%h, %h); the test must not do this",
                                  op.describe(), pa, second_pa));
  endfunction

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  function void drive();
    vif.walk_req_ready = !sfl_tb_random::chance(ready_stall_pct);
    fill_driven = fill_queue.size() != 0;
    vif.walk_fill_valid = fill_driven;
    vif.walk_fill = fill_driven ? fill_queue[0] : walk_fill_t'($urandom());
    if (!drive_xlate) return;
    vif.xlate_cfg = cfg;
    foreach (pmp_cfg[i]) vif.pmp_cfg[i] = pmp_cfg[i];
    foreach (pmp_addr[i]) vif.pmp_addr[i] = pmp_addr[i];
    foreach (pma[i]) vif.pma[i] = pma[i];
    vif.sfence_valid = sfence_queue.size() != 0;
    vif.sfence = sfence_queue.size() != 0 ? sfence_queue[0] : sfence_t'({$urandom(), $urandom(), $urandom()});
  endfunction

  // Queue one SFENCE.VMA: by_addr and by_asid select the qualifiers
  function void sfence(bit by_addr, logic [63:0] va, bit by_asid, asid_t asid);
    sfence_queue.push_back('{by_addr: by_addr, vaddr: va, by_asid: by_asid, asid: asid});
  endfunction

  // Check the rule for D-bit updates: only for the store-type op at the ROB head
  function void check_request(walk_req_t req);
    sfl_tb_walk_log_t entry;
    if (id_busy.exists(int'(req.id)))
      sfl_tb_log::error($sformatf("walker %0d: walk id %0d reused before its fill", hart, req.id));
    if (req.mode == SATP_BARE)
      sfl_tb_log::error($sformatf("walker %0d: walk of vpn %h requested in Bare mode", hart, req.vpn));
    if (drive_xlate && (req.mode != cfg.mode || req.asid != cfg.asid))
      sfl_tb_log::error($sformatf("walker %0d: walk of vpn %h with mode %s asid %h, active %s asid %h", hart, req.vpn,
                                  req.mode.name(), req.asid, cfg.mode.name(), cfg.asid));
    if (!req.set_accessed)
      sfl_tb_log::error($sformatf("walker %0d: walk of vpn %h without set_accessed", hart, req.vpn));
    if (req.set_accessed) accessed_requests++;
    if (req.set_dirty) dirty_requests++;
    entry.req = req;
    entry.cycle = sfl_tb_log::cycle;
    entry.head = vif.rob_head;
    log.push_back(entry);
  endfunction

  // A D update is presented only for a store, AMO, SC or CBO.ZERO of its page that is the ROB head
  function void check_presented(walk_req_t req);
    if (req.set_dirty) begin
      if (!req.is_store)
        sfl_tb_log::error($sformatf("walker %0d: D update for vpn %h without is_store", hart, req.vpn));
      if (core != null) begin
        sfl_tb_op head = core.dispatched_count != 0 ? core.stream[0] : null;
        logic [63:0] last = head == null ? '0 : head.va + 64'(head.bytes() - 1);
        bit sets_dirty = head != null && (head.mtype inside {MOP_STORE, MOP_AMO, MOP_SC} ||
                                          (head.mtype == MOP_CBO && head.cbo_op == CBO_ZERO));
        if (!sets_dirty || (head.va[47:12] != req.vpn && last[47:12] != req.vpn))
          sfl_tb_log::error($sformatf("walker %0d: D-bit update for vpn %h while the ROB head is %s", hart, req.vpn,
                                      head == null ? "empty" : head.describe()));
        else if (head.rob != vif.rob_head)
          sfl_tb_log::error($sformatf("walker %0d: D-bit update for %s, but rob_head_i is %0d.%0d", hart,
                                      head.describe(), vif.rob_head.wrap, vif.rob_head.idx));
      end
    end
  endfunction

  // PTE lines the LSU holds must be taken back before a coherent walk reads them
  function bit path_clear(walk_req_t req);
    logic [63:0] leaf;
    logic [47:0] leaf_at;
    logic [41:0] lines[$];
    int level;
    if (!coherent || l2 == null) return 1;
    void'(lookup({16'h0, req.vpn, 12'h0}, req.asid, req.mode, leaf, level, leaf_at, lines));
    foreach (lines[i]) begin
      sfl_tb_dir_line entry = l2.dir(lines[i]);
      if (entry.owner == hart || entry.sharers[hart] || entry.busy) begin
        if (!entry.busy && l2.inject(hart, lines[i], SNP_TO_INVALID, "walker")) snoops_for_walks++;
        return 0;
      end
    end
    return 1;
  endfunction

  function void sample();
    if (!vif.rst_n) begin
      fill_queue.delete();
      walking.delete();
      id_busy.delete();
      request_seen = 0;
      return;
    end
    if (fill_driven && vif.walk_fill_ready === 1'b1) begin
      walk_fill_t done = fill_queue.pop_front();
      id_busy.delete(int'(done.id));
    end
    if (drive_xlate && sfence_queue.size() != 0 && vif.sfence_ready === 1'b1) begin
      void'(sfence_queue.pop_front());
      sfence_done_cycle = sfl_tb_log::cycle;
      sfences_done++;
    end

    // Finish due walks, in any order
    for (int i = 0; i < walking.size(); i++) begin
      if (walking[i].due > sfl_tb_log::cycle || hold_all || hold_vpn.exists(walking[i].req.vpn)) continue;
      if (!path_clear(walking[i].req)) continue;
      fill_queue.push_back(walk(walking[i].req));
      walking.delete(i);
      break;
    end

    if (vif.walk_req_valid === 1'b1 && !request_seen) check_presented(vif.walk_req);
    request_seen = vif.walk_req_valid === 1'b1 && !vif.walk_req_ready;
    if (vif.walk_req_valid === 1'b1 && vif.walk_req_ready) begin
      sfl_tb_walk_t item;
      walks++;
      check_request(vif.walk_req);
      id_busy[int'(vif.walk_req.id)] = 1;
      item.req = vif.walk_req;
      item.accepted = sfl_tb_log::cycle;
      item.due = sfl_tb_log::cycle + latency + $urandom_range(latency_spread);
      walking.push_back(item);
      if (id_busy.size() > max_outstanding) max_outstanding = id_busy.size();
    end
  endfunction
endclass

// Translation reference shared with the behavioral LSU
class sfl_tb_ideal_xlate;
  static sfl_tb_walker walker;

  // Physical address of every byte of an access and its fault cause (0 without a fault)
  static function int translate(logic [63:0] va, int unsigned bytes, mop_type_e mtype, cbo_op_e cbo_op,
                                output logic [47:0] pa, output logic [47:0] pa_high, output logic [63:0] tval);
    int unsigned first_bytes = bytes;
    int cause;
    logic [63:0] high_va;
    if (mtype != MOP_CBO && (va[2:0] + bytes) > 8) first_bytes = 8 - va[2:0];
    high_va = {va[63:3] + 61'd1, 3'b000};
    tval = va;
    if (walker == null) begin
      pa = va[47:0];
      pa_high = high_va[47:0];
      return 0;
    end
    cause = walker.part_outcome(va, first_bytes, mtype, cbo_op, pa);
    pa_high = pa + 48'(first_bytes);
    if (cause != 0 || first_bytes == bytes) return cause;
    tval = high_va;
    return walker.part_outcome(high_va, bytes - first_bytes, mtype, cbo_op, pa_high);
  endfunction
endclass
