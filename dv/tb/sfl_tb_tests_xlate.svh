  // -------------------------------------------------------------------------
  // Translation and protection tests
  // -------------------------------------------------------------------------

  function pte_flags_t pte_flags(bit r, bit w, bit x = 0, bit u = 0, bit g = 0, bit a = 1, bit d = 1);
    return '{d: d, a: a, g: g, u: u, x: x, w: w, r: r, v: 1'b1};
  endfunction

  // Drive translation from the walker model and give S and U mode one PMP entry over all memory
  function sfl_tb_walker xlate_setup(int h, satp_mode_e mode, priv_e priv, asid_t asid = '0);
    sfl_tb_walker walker = env.walkers[h];
    walker.hart = h;
    walker.drive_xlate = 1;
    walker.core = env.cores[h];
    walker.l2 = env.l2;
    walker.cfg = '{mode: mode, asid: asid, priv: priv, sum: 1'b0, mxr: 1'b0};
    walker.pmp_cfg[PMP_ENTRIES-1] = '{lock: 1'b0, reserved: 2'b00, match_mode: PMP_NAPOT, x: 1'b1, w: 1'b1, r: 1'b1};
    walker.pmp_addr[PMP_ENTRIES-1] = '1;
    env.cores[h].translator = walker;
    if (ideal) sfl_tb_ideal_xlate::walker = walker;
    return walker;
  endfunction

  // Page tables in the L2 image, so that the walker reads what the hart wrote
  function void coherent_tables(int h, logic [43:0] root);
    sfl_tb_walker walker = env.walkers[h];
    walker.use_memory(env.l2_memory, env.initial_image, root);
    walker.coherent = 1;
    walker.view = new();
    walker.view.lines = env.l2_memory.lines;
  endfunction

  task wait_sfence(int h, bit by_addr, logic [63:0] va, bit by_asid, asid_t asid);
    sfl_tb_walker walker = env.walkers[h];
    int unsigned count_before = walker.sfences_done;
    longint unsigned begin_cycle = sfl_tb_log::cycle;
    walker.sfence(by_addr, va, by_asid, asid);
    while (walker.sfences_done == count_before) begin
      env.step();
      if (sfl_tb_log::cycle - begin_cycle > 2000) begin
        sfl_tb_log::error($sformatf("SFENCE.VMA (addr %0d %h, asid %0d %h) not accepted within 2000 cycles", by_addr,
                                    va, by_asid, asid));
        void'(walker.sfence_queue.pop_front());
        return;
      end
    end
    sfl_tb_log::info($sformatf("SFENCE.VMA (addr %0d %h, asid %0d %h) accepted after %0d cycles", by_addr, va,
                               by_asid, asid, sfl_tb_log::cycle - begin_cycle));
  endtask

  // Check the number of ops that trapped, so that a wrong mapping cannot pass as expected faults
  function void check_traps(int h, int unsigned low, int unsigned high, string label);
    int unsigned count = env.cores[h].trapped_ops.size();
    sfl_tb_log::info($sformatf("%s: %0d ops trapped", label, count));
    if (count < low || count > high)
      sfl_tb_log::error($sformatf("%s: %0d ops trapped, expected %0d to %0d", label, count, low, high));
  endfunction

  task run_list(int h, sfl_tb_list_stimulus list);
    start_list(h, list);
    env.run_until_idle();
  endtask

  // Walks of one page in the walker log from a point on
  function int unsigned walks_of(int h, logic [63:0] va, int unsigned from = 0);
    int unsigned count = 0;
    for (int i = from; i < env.walkers[h].log.size(); i++)
      if (env.walkers[h].log[i].req.vpn == va[47:12]) count++;
    return count;
  endfunction

  // Lines inside a page away from both ends, because a random load may start a few bytes below its store
  static function void page_lines(logic [63:0] va, int unsigned count, ref logic [41:0] lines[$]);
    for (int i = 1; i <= count; i++) lines.push_back(va[47:6] + 42'(i));
  endfunction

  // Random traffic over 4 KiB, 2 MiB and 1 GiB pages, with an alias of one frame
  task xlate_pages(satp_mode_e mode);
    sfl_tb_walker walker;
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    logic [63:0] high = mode == SATP_SV48 ? 64'h0000_4000_0000_0000 : 64'h0;
    new_env();
    walker = xlate_setup(0, mode, PRIV_S, 16'h0005);
    walker.latency_spread = 30;

    // Eight 4 KiB pages on reversed frames, a 2 MiB page, a 1 GiB page and an alias
    for (int k = 0; k < 8; k++) begin
      walker.map(high + 64'h10_0000_0000 + 64'(k) * 64'h1000, 44'h8_1000 + 44'(7 - k), 0, pte_flags(1, 1), mode);
      page_lines(high + 64'h10_0000_0000 + 64'(k) * 64'h1000, 16, lines);
    end
    walker.map(high + 64'h10_4000_0000, 44'h8_0400, 1, pte_flags(1, 1), mode);
    walker.map(high + 64'h20_0000_0000, 44'hc_0000, 2, pte_flags(1, 1), mode);
    walker.map(high + 64'h10_0001_0000, 44'h8_1007, 0, pte_flags(1, 1), mode);
    for (int k = 0; k < 8; k++) lines.push_back(42'((high + 64'h10_4000_0000 + 64'(k) * 64'h4_0000 + 64'h140) >> 6));
    for (int k = 0; k < 8; k++) lines.push_back(42'((high + 64'h20_0000_0000 + 64'(k) * 64'h100_0000 + 64'hc0) >> 6));
    page_lines(high + 64'h10_0001_0000, 8, lines);
    stimulus = random_source(lines, 5000);
    stimulus.page_cross_pct = 0;
    stimulus.line_cross_pct = 0;
    stimulus.fence_pct = 1;
    env.cores[0].knobs.kill_pct = 1;
    env.l2.line_pool.delete();
    start();
    run_stimulus(0, stimulus);
    sfl_tb_log::info($sformatf("xlate %s: %0d walks, at most %0d outstanding, %0d A and %0d D update requests",
                               mode.name(), walker.walks, walker.max_outstanding, walker.accessed_requests,
                               walker.dirty_requests));
    if (walker.walks == 0 && !ideal) sfl_tb_log::error("xlate: no walk was requested");
    check_traps(0, 0, 0, "xlate");
    finish_run();
  endtask

  // Permissions by access type, privilege, SUM and MXR, with the faults and tval they give
  task xlate_permissions();
    sfl_tb_walker walker;
    pte_flags_t pages[$];
    mop_type_e kinds[] = '{MOP_LOAD, MOP_STORE, MOP_AMO, MOP_LR, MOP_SC, MOP_CBO, MOP_PREFETCH};
    int unsigned faults_before;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    // Read-only, read-write, execute-only, user, RWX, the reserved W-only encoding, and invalid
    pages.push_back(pte_flags(1, 0));
    pages.push_back(pte_flags(1, 1));
    pages.push_back(pte_flags(0, 0, 1));
    pages.push_back(pte_flags(1, 1, 0, 1));
    pages.push_back(pte_flags(1, 1, 1, 0));
    pages.push_back('{d: 1'b0, a: 1'b0, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b1, r: 1'b0, v: 1'b1});
    pages.push_back('{d: 1'b1, a: 1'b1, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b1, r: 1'b1, v: 1'b0});
    foreach (pages[p]) walker.map(64'h30_0000_0000 + 64'(p) * 64'h1000, 44'h9_0000 + 44'(p), 0, pages[p], SATP_SV39);
    start();

    // Every access type on every page, under S without and with SUM and MXR, then under U
    for (int mode_step = 0; mode_step < 4; mode_step++) begin
      sfl_tb_list_stimulus list = new();
      walker.cfg.priv = mode_step == 3 ? PRIV_U : PRIV_S;
      walker.cfg.sum = mode_step == 1;
      walker.cfg.mxr = mode_step == 2;
      foreach (pages[p]) begin
        foreach (kinds[k]) begin
          logic [63:0] va = 64'h30_0000_0000 + 64'(p) * 64'h1000 + 64'(k * 64 + mode_step * 512);
          sfl_tb_op op = list.add(kinds[k], va, SIZE_D, sfl_tb_random::word(), -1, -1);
          op.amo_op = amo_op_e'($urandom_range(8));
          op.cbo_op = cbo_op_e'($urandom_range(1));
        end
      end
      faults_before = sfl_tb_log::errors;
      run_list(0, list);
      sfl_tb_log::info($sformatf("permissions: priv %s SUM %0d MXR %0d done, %0d ops trapped so far", walker.cfg.priv.name(),
                                 walker.cfg.sum, walker.cfg.mxr, env.cores[0].trapped_ops.size()));
    end
    foreach (env.cores[0].faults_seen[c])
      sfl_tb_log::info($sformatf("permissions: cause %0d seen %0d times", c, env.cores[0].faults_seen[c]));
    if (env.cores[0].trapped_ops.size() == 0) sfl_tb_log::error("permissions: no access faulted");
    finish_run();
  endtask

  // A faulting access leaves A clear in its leaf, and a permitted one sets it
  task xlate_accessed_on_fault();
    typedef struct {
      string      what;
      pte_flags_t flags;
      mop_type_e  mtype;
      priv_e      priv;
      bit         sum;
      bit         mxr;
      bit         permitted;
    } access_case_t;
    access_case_t cases[$];
    sfl_tb_walker walker;
    logic [63:0] base = 64'h34_0000_0000;
    int unsigned wrong = 0;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S);

    // List each access with a page of its own whose A and D bits are clear
    cases.push_back('{"load of a read-only page", pte_flags(1, 0, 0, 0, 0, 0, 0), MOP_LOAD, PRIV_S, 0, 0, 1});
    cases.push_back('{"store to a read-only page", pte_flags(1, 0, 0, 0, 0, 0, 0), MOP_STORE, PRIV_S, 0, 0, 0});
    cases.push_back('{"AMO on a read-only page", pte_flags(1, 0, 0, 0, 0, 0, 0), MOP_AMO, PRIV_S, 0, 0, 0});
    cases.push_back('{"SC on a read-only page", pte_flags(1, 0, 0, 0, 0, 0, 0), MOP_SC, PRIV_S, 0, 0, 0});
    cases.push_back('{"store to a read-write page", pte_flags(1, 1, 0, 0, 0, 0, 0), MOP_STORE, PRIV_S, 0, 0, 1});
    cases.push_back('{"load of an execute-only page", pte_flags(0, 0, 1, 0, 0, 0, 0), MOP_LOAD, PRIV_S, 0, 0, 0});
    cases.push_back('{"LR on an execute-only page", pte_flags(0, 0, 1, 0, 0, 0, 0), MOP_LR, PRIV_S, 0, 0, 0});
    cases.push_back('{"load of an execute-only page with MXR", pte_flags(0, 0, 1, 0, 0, 0, 0), MOP_LOAD, PRIV_S, 0, 1,
                      1});
    cases.push_back('{"S load of a user page", pte_flags(1, 1, 0, 1, 0, 0, 0), MOP_LOAD, PRIV_S, 0, 0, 0});
    cases.push_back('{"S store to a user page", pte_flags(1, 1, 0, 1, 0, 0, 0), MOP_STORE, PRIV_S, 0, 0, 0});
    cases.push_back('{"S load of a user page with SUM", pte_flags(1, 1, 0, 1, 0, 0, 0), MOP_LOAD, PRIV_S, 1, 0, 1});
    cases.push_back('{"U load of a supervisor page", pte_flags(1, 1, 0, 0, 0, 0, 0), MOP_LOAD, PRIV_U, 0, 0, 0});
    cases.push_back('{"U store to a user page", pte_flags(1, 1, 0, 1, 0, 0, 0), MOP_STORE, PRIV_U, 0, 0, 1});
    cases.push_back('{"U AMO on a read-only user page", pte_flags(1, 0, 0, 1, 0, 0, 0), MOP_AMO, PRIV_U, 0, 0, 0});
    foreach (cases[i]) walker.map(base + 64'(i) * 64'h1000, 44'h9_4000 + 44'(i), 0, cases[i].flags, SATP_SV39);
    start();

    // Run each access alone, then read its leaf back
    foreach (cases[i]) begin
      sfl_tb_list_stimulus list = new();
      sfl_tb_op op;
      logic [63:0] va = base + 64'(i) * 64'h1000 + 64'($urandom_range(63) * 8);
      logic [47:0] leaf_at;
      pte_flags_t flags;
      walker.cfg.priv = cases[i].priv;
      walker.cfg.sum = cases[i].sum;
      walker.cfg.mxr = cases[i].mxr;
      op = list.add(cases[i].mtype, va, SIZE_D, sfl_tb_random::word(), -1, -1);
      op.amo_op = AMO_ADD;
      run_list(0, list);
      env.wait_quiet(20, 5000);
      leaf_at = walker.leaf_addr(va, SATP_SV39);
      flags = walker.memory.read_bytes(leaf_at, 8);
      sfl_tb_log::info($sformatf("accessed: %s: %s, A %0d D %0d", cases[i].what,
                                 cases[i].permitted ? string'("permitted") : string'("faults"), flags.a, flags.d));
      if (flags.a != cases[i].permitted) begin
        wrong++;
        sfl_tb_log::error($sformatf("accessed: %s at %h (priv %s, SUM %0d, MXR %0d) %s, but its leaf at %h has A %0d",
                                    cases[i].what, va, cases[i].priv.name(), cases[i].sum, cases[i].mxr,
                                    cases[i].permitted ? string'("is permitted") : string'("faults"), leaf_at, flags.a));
      end
    end
    sfl_tb_log::info($sformatf("accessed: %0d of %0d leaves with the wrong A bit, %0d ops trapped", wrong, cases.size(),
                               env.cores[0].trapped_ops.size()));
    finish_run();
  endtask

  // A split load forwards its first half and its second half takes a page fault
  task xlate_split_fault();
    sfl_tb_walker walker;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    for (int p = 0; p < 8; p++) begin
      walker.map(64'h31_0000_0000 + 64'(p) * 64'h2000, 44'h9_1000 + 44'(2 * p), 0, pte_flags(1, 1), SATP_SV39);
      walker.map(64'h31_0000_0000 + 64'(p) * 64'h2000 + 64'h1000, 44'h9_1000 + 44'(2 * p + 1), 0,
                 '{d: 1'b1, a: 1'b1, g: 1'b0, u: 1'b0, x: 1'b0, w: 1'b0, r: 1'b1, v: p % 2 == 0 ? 1'b0 : 1'b1}, SATP_SV39);
    end
    walker.map(64'h32_0000_0000, 44'h9_3000, 1, pte_flags(1, 1), SATP_SV39);
    start();
    for (int round = 0; round < 48; round++) begin
      sfl_tb_list_stimulus list = new();
      int p = round % 8;
      logic [63:0] page_end = 64'h31_0000_0000 + 64'(p) * 64'h2000 + 64'h1000;
      int unsigned first_bytes = $urandom_range(1, 7);
      mem_size_e size = first_bytes > 3 || round % 3 == 0 ? SIZE_D : SIZE_W;
      logic [63:0] va = page_end - 64'(first_bytes);
      sfl_tb_op load_op;
      if (size == SIZE_W && first_bytes > 3) va = page_end - 2;

      // A cold miss at the head keeps the older store in the SQ while the load runs
      void'(list.load(64'h32_0000_0000 + 64'(round) * 64, SIZE_D, 0));
      void'(list.store(page_end - 8, SIZE_D, 0, 0));
      load_op = list.load(va, size, 4);
      // A split store into a read-only or unmapped page faults on its second part and writes nothing
      if (round % 4 == 1) void'(list.store(page_end - 4, SIZE_D, 8, 0));
      void'(list.load(page_end - 8, SIZE_D, 12));
      run_list(0, list);
    end
    sfl_tb_log::info($sformatf("split fault: %0d ops trapped", env.cores[0].trapped_ops.size()));
    foreach (env.cores[0].trapped_ops[i]) begin
      sfl_tb_op op = env.cores[0].trapped_ops[i];
      if (op.seen_tval[11:0] != 12'h000 || op.va[11:0] == 12'h000)
        sfl_tb_log::error($sformatf("split fault: %s trapped with tval %h, expected the first byte of the next page",
                                    op.describe(), op.seen_tval));
    end
    // 24 loads into unmapped pages and 12 split stores into read-only pages fault
    if (env.cores[0].trapped_ops.size() != 36)
      sfl_tb_log::error($sformatf("split fault: %0d ops trapped, expected 36", env.cores[0].trapped_ops.size()));
    finish_run();
  endtask

  // PMP modes, the L bit under M mode, PMA attributes, a PMP boundary in a superpage and PMP changes
  task xlate_pmp_pma();
    sfl_tb_walker walker;
    sfl_tb_list_stimulus list;
    pmp_cfg_t rw = '{lock: 1'b0, reserved: 2'b00, match_mode: PMP_TOR, x: 1'b0, w: 1'b1, r: 1'b1};
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_BARE, PRIV_M);

    // PMA without overlaps: 0xA000_0000 uncached, 0xA010_0000 read-only, 0xA020_0000 without atomics
    walker.pma[0] = '{valid: 1'b1, base: 36'h0, mask: 36'hf_fff8_0000, readable: 1'b1, writable: 1'b1,
                      cacheable: 1'b1, atomic: 1'b1};
    walker.pma[1] = '{valid: 1'b1, base: 36'h0_000a_0000, mask: 36'hf_ffff_ff00, readable: 1'b1, writable: 1'b1,
                      cacheable: 1'b0, atomic: 1'b1};
    walker.pma[2] = '{valid: 1'b1, base: 36'h0_000a_0100, mask: 36'hf_ffff_ff00, readable: 1'b1, writable: 1'b0,
                      cacheable: 1'b1, atomic: 1'b1};
    walker.pma[3] = '{valid: 1'b1, base: 36'h0_000a_0200, mask: 36'hf_ffff_ff00, readable: 1'b1, writable: 1'b1,
                      cacheable: 1'b1, atomic: 1'b0};
    walker.pma[4] = '{valid: 1'b1, base: 36'h0_0008_0000, mask: 36'hf_fffe_0000, readable: 1'b1, writable: 1'b1,
                      cacheable: 1'b1, atomic: 1'b1};
    walker.pma[5] = '{valid: 1'b1, base: 36'h0_000b_0000, mask: 36'hf_ffff_0000, readable: 1'b1, writable: 1'b1,
                      cacheable: 1'b1, atomic: 1'b1};
    walker.pma[6] = '{valid: 1'b1, base: 36'h0_000c_0000, mask: 36'hf_fffc_0000, readable: 1'b1, writable: 1'b1,
                      cacheable: 1'b1, atomic: 1'b1};

    // PMP: a locked read-only NAPOT region of 16 KiB binds M mode, an unlocked one does not
    walker.pmp_cfg[0] = '{lock: 1'b1, reserved: 2'b00, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b0, r: 1'b1};
    walker.pmp_addr[0] = 46'(48'hb000_0000 >> 2) | 46'h7ff;
    walker.pmp_cfg[1] = '{lock: 1'b0, reserved: 2'b00, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b0, r: 1'b0};
    walker.pmp_addr[1] = 46'(48'hb010_0000 >> 2) | 46'h7ff;
    start();

    // M mode under Bare
    list = new();
    for (int k = 0; k < 4; k++) begin
      void'(list.load(64'ha000_0000 + 64'(k * 64), SIZE_D));
      void'(list.store(64'ha010_0000 + 64'(k * 64), SIZE_D));
      void'(list.load(64'ha010_0000 + 64'(k * 64) + 8, SIZE_D));
      void'(list.add(MOP_AMO, 64'ha020_0000 + 64'(k * 64), SIZE_D, 64'(k)));
      void'(list.load(64'ha020_0000 + 64'(k * 64) + 8, SIZE_D));
      void'(list.store(64'hb000_0000 + 64'(k * 1024), SIZE_D));
      void'(list.load(64'hb000_0000 + 64'(k * 1024) + 8, SIZE_D));
      void'(list.store(64'hb010_0000 + 64'(k * 1024), SIZE_D));
      void'(list.load(64'h0001_0000_b010_0000 + 64'(k * 1024), SIZE_D));
    end
    run_list(0, list);
    sfl_tb_log::info($sformatf("pmp: M mode rounds done, %0d ops trapped", env.cores[0].trapped_ops.size()));

    // S mode under Sv39: TOR regions split a 2 MiB page at 0x8040_4000, the upper part read-only
    walker.cfg = '{mode: SATP_SV39, asid: '0, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    walker.map(64'h24_0000_0000, 44'h8_0400, 1, pte_flags(1, 1), SATP_SV39);
    walker.pmp_cfg[2] = rw;
    walker.pmp_addr[2] = 46'(48'h8040_4000 >> 2);
    walker.pmp_cfg[3] = '{lock: 1'b0, reserved: 2'b00, match_mode: PMP_TOR, x: 1'b0, w: 1'b0, r: 1'b1};
    walker.pmp_addr[3] = 46'(48'h8060_0000 >> 2);
    walker.pmp_cfg[0].match_mode = PMP_OFF;
    walker.pmp_cfg[0].lock = 1'b0;
    walker.pmp_cfg[1].match_mode = PMP_OFF;
    walker.pmp_addr[1] = 46'(48'h8040_0000 >> 2);
    wait_sfence(0, 0, '0, 0, '0);
    list = new();
    for (int k = 0; k < 12; k++) begin
      logic [63:0] va = 64'h24_0000_0000 + 64'(k) * 64'h1000 + 64'(k * 8);
      void'(list.store(va, SIZE_D));
      void'(list.load(va, SIZE_D));
    end
    run_list(0, list);

    // Make the whole superpage writable: the PMP change is followed by SFENCE.VMA
    walker.pmp_cfg[3] = rw;
    wait_sfence(0, 0, '0, 0, '0);
    list = new();
    for (int k = 0; k < 12; k++) begin
      logic [63:0] va = 64'h24_0000_0000 + 64'(k) * 64'h1000 + 64'(k * 8 + 128);
      void'(list.store(va, SIZE_D));
      void'(list.load(va, SIZE_D));
    end
    run_list(0, list);

    // And read-only again
    walker.pmp_cfg[2].w = 1'b0;
    walker.pmp_cfg[3].w = 1'b0;
    wait_sfence(0, 0, '0, 0, '0);
    list = new();
    for (int k = 0; k < 12; k++) begin
      logic [63:0] va = 64'h24_0000_0000 + 64'(k) * 64'h1000 + 64'(k * 8 + 256);
      void'(list.store(va, SIZE_D));
      void'(list.load(va, SIZE_D));
    end
    run_list(0, list);
    sfl_tb_log::info($sformatf("pmp: %0d ops trapped in all", env.cores[0].trapped_ops.size()));
    foreach (env.cores[0].faults_seen[c])
      sfl_tb_log::info($sformatf("pmp: cause %0d seen %0d times", c, env.cores[0].faults_seen[c]));
    check_traps(0, 40, 40, "pmp");
    finish_run();
  endtask

  // Four outstanding walks, merging, a full walk table and more pages than DTLB entries
  task xlate_walks();
    sfl_tb_walker walker;
    sfl_tb_list_stimulus list = new();
    int unsigned count_before;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    walker.latency = 40;
    walker.latency_spread = 40;
    walker.ready_stall_pct = 0;
    for (int p = 0; p < 80; p++)
      walker.map(64'h25_0000_0000 + 64'(p) * 64'h1000, 44'ha_0000 + 44'((p * 37) % 80), 0, pte_flags(1, 1),
                 SATP_SV39);
    start();

    // Eight loads to one new page merge into one walk
    count_before = walker.log.size();
    for (int k = 0; k < 8; k++) void'(list.load(64'h25_0000_0000 + 64'(k * 8), SIZE_D, 0));
    run_list(0, list);
    if (!ideal && walks_of(0, 64'h25_0000_0000, count_before) != 1)
      sfl_tb_log::error($sformatf("walks: eight loads of one page made %0d walks, expected 1",
                                  walks_of(0, 64'h25_0000_0000, count_before)));

    // Sixteen new pages at once fill the walk table
    list = new();
    for (int p = 1; p <= 16; p++) void'(list.load(64'h25_0000_0000 + 64'(p) * 64'h1000 + 64'(p * 8), SIZE_D, 0));
    env.cores[0].knobs.full_width = 1;
    run_list(0, list);
    sfl_tb_log::info($sformatf("walks: at most %0d walks outstanding", walker.max_outstanding));
    if (!ideal && walker.max_outstanding != WALK_SLOTS)
      sfl_tb_log::error($sformatf("walks: at most %0d walks were outstanding, expected %0d", walker.max_outstanding,
                                  WALK_SLOTS));

    // Random traffic over 80 pages, more than the DTLB holds
    begin
      logic [41:0] lines[$];
      sfl_tb_random_stimulus stimulus;
      for (int p = 0; p < 80; p++) lines.push_back((64'h25_0000_0000 >> 6) + 42'(p * 64 + 1 + (p % 32)));
      stimulus = random_source(lines, 4000);
      stimulus.page_cross_pct = 0;
      stimulus.line_cross_pct = 0;
      env.cores[0].knobs.kill_pct = 1;
      run_stimulus(0, stimulus);
    end
    sfl_tb_log::info($sformatf("walks: %0d walks in all, at most %0d outstanding", walker.walks,
                               walker.max_outstanding));
    check_traps(0, 0, 0, "walks");
    finish_run();
  endtask

  // ASID-tagged entries, global entries and SFENCE.VMA by address, ASID, both and all
  task xlate_sfence_asid();
    sfl_tb_walker walker;
    logic [63:0] private_va = 64'h26_0000_0000;
    logic [63:0] global_va = 64'h26_0010_0000;
    int unsigned mark;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S, 16'h0001);
    walker.new_root(16'h0001);
    walker.new_root(16'h0002);
    walker.map(private_va, 44'hb_0001, 0, pte_flags(1, 1), SATP_SV39, 16'h0001);
    walker.map(private_va, 44'hb_0002, 0, pte_flags(1, 1), SATP_SV39, 16'h0002);
    walker.map(global_va, 44'hb_0010, 0, pte_flags(1, 1, 0, 0, 1), SATP_SV39, 16'h0001);
    walker.map(global_va, 44'hb_0010, 0, pte_flags(1, 1, 0, 0, 1), SATP_SV39, 16'h0002);
    start();

    // Same VA in two address spaces
    for (int round = 0; round < 6; round++) begin
      sfl_tb_list_stimulus list = new();
      walker.cfg.asid = round % 2 == 0 ? 16'h0001 : 16'h0002;
      for (int k = 0; k < 4; k++) begin
        void'(list.store(private_va + 64'(k * 8 + round * 64), SIZE_D));
        void'(list.load(private_va + 64'(k * 8), SIZE_D));
        void'(list.load(global_va + 64'(k * 8), SIZE_D));
      end
      run_list(0, list);
    end

    // An ASID fence keeps the global entry
    walker.cfg.asid = 16'h0001;
    wait_sfence(0, 0, '0, 1, 16'h0001);
    mark = walker.log.size();
    begin
      sfl_tb_list_stimulus list = new();
      void'(list.load(private_va, SIZE_D));
      void'(list.load(global_va, SIZE_D));
      run_list(0, list);
    end
    if (!ideal && walks_of(0, private_va, mark) != 1)
      sfl_tb_log::error($sformatf("sfence: ASID fence left the private entry (%0d walks after it)",
                                  walks_of(0, private_va, mark)));
    if (!ideal && walks_of(0, global_va, mark) != 0)
      sfl_tb_log::error("sfence: ASID fence removed a global entry");

    // Remap the private page, fence by address and ASID, then by address only
    for (int round = 0; round < 4; round++) begin
      sfl_tb_list_stimulus list = new();
      walker.map(private_va, 44'hb_0100 + 44'(round), 0, pte_flags(1, 1), SATP_SV39, 16'h0001);
      if (round % 2 == 0) wait_sfence(0, 1, private_va + 64'h18, 1, 16'h0001);
      else wait_sfence(0, 1, private_va, 0, '0);
      for (int k = 0; k < 4; k++) begin
        void'(list.load(private_va + 64'(k * 8), SIZE_D));
        void'(list.store(private_va + 64'(k * 8 + 256), SIZE_D));
      end
      run_list(0, list);
    end

    // A full fence removes the global entry too
    wait_sfence(0, 0, '0, 0, '0);
    mark = walker.log.size();
    begin
      sfl_tb_list_stimulus list = new();
      void'(list.load(global_va, SIZE_D));
      run_list(0, list);
    end
    if (!ideal && walks_of(0, global_va, mark) != 1) sfl_tb_log::error("sfence: a full fence kept the global entry");
    check_traps(0, 0, 0, "sfence");
    finish_run();
  endtask

  // The OS writes a PTE, runs SFENCE.VMA and loads through the new mapping
  task dr10_remap();
    sfl_tb_walker walker;
    logic [63:0] table_va = 64'h27_0800_0000;
    logic [63:0] data_va = 64'h27_0000_0000;
    logic [47:0] pte_at;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    coherent_tables(0, 44'h3_0000);
    walker.map(data_va, 44'hc_1000, 0, pte_flags(1, 1), SATP_SV39);
    pte_at = walker.leaf_addr(data_va, SATP_SV39);
    walker.map(table_va, 44'(pte_at[47:12]), 0, pte_flags(1, 1), SATP_SV39);
    walker.view.lines = env.l2_memory.lines;
    env.initial_image.lines = env.l2_memory.lines;
    start();
    for (int round = 0; round < 10; round++) begin
      sfl_tb_list_stimulus list = new();
      logic [63:0] new_pte = {10'h0, 44'hc_1100 + 44'(round), 2'b00, pte_flags(1, 1)};

      // Use the old mapping, then store the new PTE through the table mapping
      void'(list.load(data_va + 64'(round * 8), SIZE_D));
      void'(list.add(MOP_STORE, table_va + 64'(pte_at[11:0]), SIZE_D, new_pte, 0, 0));
      run_list(0, list);
      walker.view.write_bytes(pte_at, 8, new_pte);
      case (round % 3)
        0: wait_sfence(0, 1, data_va, 0, '0);
        1: wait_sfence(0, 0, '0, 1, walker.cfg.asid);
        default: wait_sfence(0, 0, '0, 0, '0);
      endcase

      // The load must use the new frame
      list = new();
      void'(list.load(data_va + 64'(round * 8), SIZE_D, 0));
      void'(list.store(data_va + 64'(round * 8 + 512), SIZE_D, 0, 0));
      run_list(0, list);
    end
    sfl_tb_log::info($sformatf("dr10: %0d walks, %0d snoops taken back PTE lines", walker.walks,
                               walker.snoops_for_walks));
    check_traps(0, 0, 0, "dr10");
    finish_run();
  endtask

  // A PMP boundary inside a 2 MiB page, the PTE changed, SFENCE.VMA by the page's first address
  task sr5_sfence_split_superpage();
    sfl_tb_walker walker;
    logic [63:0] table_va = 64'h5000_0000;
    logic [47:0] pte_at;
    logic [63:0] new_pte = {10'h0, 44'h8_0600, 2'b00, pte_flags(1, 1)};
    logic [63:0] old_word;
    sfl_tb_list_stimulus list = new();
    sfl_tb_op store_op;
    sfl_tb_memory memory;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    coherent_tables(0, 44'h3_0000);
    walker.map(64'h4000_0000, 44'h8_0000, 1, pte_flags(1, 1), SATP_SV39);
    pte_at = walker.leaf_addr(64'h4000_0000, SATP_SV39);
    walker.map(table_va, 44'(pte_at[47:12]), 0, pte_flags(1, 1), SATP_SV39);
    walker.view.lines = env.l2_memory.lines;
    env.initial_image.lines = env.l2_memory.lines;

    // TOR boundary at PA 0x8000_4000, inside the superpage; both sides allow RW
    walker.pmp_cfg[0] = '{lock: 1'b0, reserved: 2'b00, match_mode: PMP_TOR, x: 1'b0, w: 1'b1, r: 1'b1};
    walker.pmp_addr[0] = 46'(48'h8000_4000 >> 2);
    walker.pmp_cfg[1] = '{lock: 1'b0, reserved: 2'b00, match_mode: PMP_TOR, x: 1'b0, w: 1'b1, r: 1'b1};
    walker.pmp_addr[1] = 46'(48'h8020_0000 >> 2);
    old_word = env.l2_memory.read_bytes(48'h8000_5000, 8);
    start();

    void'(list.load(64'h4000_0000, SIZE_D, 0));
    void'(list.load(64'h4000_5000, SIZE_D, 0));
    run_list(0, list);
    list = new();
    void'(list.add(MOP_STORE, table_va + 64'(pte_at[11:0]), SIZE_D, new_pte, 0, 0));
    run_list(0, list);
    walker.view.write_bytes(pte_at, 8, new_pte);
    wait_sfence(0, 1, 64'h4000_0000, 0, '0);
    list = new();
    store_op = list.store(64'h4000_5000, SIZE_D, 0, 0);
    void'(list.load(64'h4000_5000, SIZE_D, 6));
    void'(list.load(64'h4000_0000, SIZE_D, 6));
    run_list(0, list);
    sfl_tb_log::info($sformatf("sr5: store to 0x40005000 dispatched with PA %h (new frame 0x80600000)",
                               live(0, store_op) == null ? store_op.pa : live(0, store_op).pa));
    check_traps(0, 0, 0, "sr5");
    env.drain_and_compare();
    memory = ideal ? sfl_tb_ideal_image::memory : env.l2_memory;
    if (memory.read_bytes(48'h8000_5000, 8) != old_word)
      sfl_tb_log::error($sformatf("sr5: the store reached the old frame, PA 0x80005000 holds %h (was %h)",
                                  memory.read_bytes(48'h8000_5000, 8), old_word));
    if (memory.read_bytes(48'h8060_5000, 8) != store_op.data)
      sfl_tb_log::error($sformatf("sr5: PA 0x80605000 holds %h, the store wrote %h",
                                  memory.read_bytes(48'h8060_5000, 8), store_op.data));
    env.finish();
  endtask

  // A wrong-path store to a clean writable page never sets D; a committed one sets it once
  task sr6_speculative_dirty();
    sfl_tb_walker walker;
    logic [63:0] clean_va = 64'h6100_0000;
    logic [63:0] commit_va = 64'h6200_0000;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    walker.latency = 8;
    for (int round = 0; round < 8; round++) begin
      walker.map(clean_va + 64'(round) * 64'h1000, 44'hd_0000 + 44'(round), 0, pte_flags(1, 1, 0, 0, 0, round % 2, 0),
                 SATP_SV39);
      walker.map(commit_va + 64'(round) * 64'h1000, 44'hd_1000 + 44'(round), 0, pte_flags(1, 1, 0, 0, 0, 1, 0),
                 SATP_SV39);
    end
    walker.map(64'h6300_0000, 44'hd_2000, 1, pte_flags(1, 1), SATP_SV39);
    start();
    for (int round = 0; round < 8; round++) begin
      sfl_tb_list_stimulus list = new();
      sfl_tb_op blocker;
      sfl_tb_op wrong;
      longint unsigned begin_cycle;

      // A held cold miss at the head, the store behind it on the wrong path
      blocker = list.load(64'h6300_0000 + 64'(round) * 64'h1000, SIZE_D, 150);
      wrong = list.store(clean_va + 64'(round) * 64'h1000 + 64'(round * 8), SIZE_D, 0, 0);
      void'(list.load(clean_va + 64'(round) * 64'h1000 + 64'(round * 8), SIZE_D, 0));
      start_list(0, list);
      begin_cycle = sfl_tb_log::cycle;
      while (sfl_tb_log::cycle - begin_cycle < 60 + round * 10) env.step();
      if (live(0, wrong) == null || !live(0, wrong).dispatched)
        sfl_tb_log::error($sformatf("sr6 round %0d: the wrong-path store was not in flight", round));
      else env.cores[0].forced_kill_order = wrong.order;
      env.run_until_idle();

      // A committed store to another clean page sets D
      list = new();
      void'(list.store(commit_va + 64'(round) * 64'h1000, SIZE_D, 0, 0));
      run_list(0, list);
    end
    env.wait_quiet(50, 20000);
    for (int round = 0; round < 8; round++) begin
      logic [47:0] clean_pte = walker.leaf_addr(clean_va + 64'(round) * 64'h1000, SATP_SV39);
      logic [47:0] commit_pte = walker.leaf_addr(commit_va + 64'(round) * 64'h1000, SATP_SV39);
      pte_flags_t clean_flags = walker.memory.read_byte(clean_pte);
      pte_flags_t commit_flags = walker.memory.read_byte(commit_pte);
      if (clean_flags.d)
        sfl_tb_log::error($sformatf("sr6 round %0d: D set in memory for page %h by a killed store", round,
                                    clean_va + 64'(round) * 64'h1000));
      if (!commit_flags.d && !ideal)
        sfl_tb_log::error($sformatf("sr6 round %0d: D not set for page %h after a committed store", round,
                                    commit_va + 64'(round) * 64'h1000));
    end
    sfl_tb_log::info($sformatf("sr6: %0d D and %0d A update requests, %0d kills", walker.dirty_requests,
                               walker.accessed_requests, env.cores[0].kills));
    check_traps(0, 0, 0, "sr6");
    finish_run();
  endtask
