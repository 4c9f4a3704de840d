// Walk ID and CBO permission tests

class sfl_tb_xlate_fault_tests extends sfl_tb_tests;
  localparam int unsigned ROUND_LIMIT = 2000;
  localparam logic [63:0] HEAD_BASE = 64'h38_0000_0000;
  localparam logic [63:0] CBO_BASE = 64'h39_0000_0000;
  localparam logic [63:0] ALIAS_BASE = 64'h39_0010_0000;
  localparam logic [63:0] TAKEOVER_BASE = 64'h3a_0000_0000;
  localparam int unsigned TAKEOVER_ROUNDS = 16;
  localparam int unsigned PROBE_WAIT = 64;
  localparam int unsigned HEAD_WAIT = 64;
  localparam longint unsigned HELD = 64'h7fff_ffff_ffff;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_xlate_faults();
    case (name)
      "xl_walk_id_head": walk_id_head();
      "xl_cbo_perm_mix": cbo_perm_mix();
      "xl_walk_id_takeover": walk_id_takeover();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  function logic [63:0] head_page(int round, int k);
    return HEAD_BASE + 64'(round) * 64'h10_0000 + 64'(k) * 64'h1000;
  endfunction

  // The oldest store issues last, behind four or five younger stores and AMOs that each hold
  // a walk ID for their D update. It must take an ID, have its D update presented while it is
  // the ROB head, and let every op complete.
  task walk_id_head();
    sfl_tb_walker walker;
    int amo_pipes[4][2] = '{'{0, 0}, '{1, 1}, '{0, 1}, '{1, 0}};
    int unsigned rounds_done = 0;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.full_width = 1;
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    walker.ready_stall_pct = 0;

    // Map clean pages with V, R, W and A set, six for each round
    for (int round = 0; round < 8; round++)
      for (int k = 0; k < 6; k++)
        walker.map(head_page(round, k), 44'h9_8000 + 44'(round * 16 + k), 0, pte_flags(1, 1, 0, 0, 0, 1, 0),
                   SATP_SV39);
    start();

    for (int round = 0; round < 8; round++) begin
      sfl_tb_list_stimulus list = new();
      int unsigned holders = round < 4 ? 4 : 5;
      int pipes[2] = amo_pipes[round % 4];
      sfl_tb_op oldest;
      sfl_tb_op younger[$];
      int unsigned mark;
      longint unsigned began;
      string shape;

      // Load each page once, so that every op of the round hits the DTLB with D clear
      for (int k = 0; k <= holders; k++) void'(list.load(head_page(round, k) + 64'h100, SIZE_D, 0));
      run_list(0, list);
      env.wait_quiet(20, 5000);

      // Build the round: S0, then the younger holders, stores on odd pages and AMOs on even ones
      list = new();
      oldest = list.store(head_page(round, 0) + 64'h108, SIZE_D, 12, 0);
      for (int k = 1; k <= holders; k++) begin
        sfl_tb_op op;
        if (k % 2 == 1 && !(k == 5 && round >= 6)) begin
          op = list.store(head_page(round, k) + 64'h110, SIZE_D, 0, 0);
        end else begin
          op = add_amo(list, AMO_ADD, head_page(round, k) + 64'h118, SIZE_D, sfl_tb_random::word(), 0, 0, 0);
          op.load_pipe = k == 2 ? pipes[0] : pipes[1];
        end
        younger.push_back(op);
      end
      shape = "";
      foreach (younger[i])
        shape = {shape, younger[i].mtype == MOP_STORE ? string'(" store") : $sformatf(" AMO(pipe %0d)", younger[i].load_pipe)};
      sfl_tb_log::info($sformatf("walk id head round %0d: S0 issues 12 cycles after dispatch, younger holders:%s",
                                 round, shape));

      // Run until every op retires, and stop the hang at the round limit
      mark = walker.log.size();
      began = sfl_tb_log::cycle;
      start_list(0, list);
      while (!env.cores[0].idle()) begin
        env.step();
        if (sfl_tb_log::cycle - began > ROUND_LIMIT) begin
          int unsigned dirty = 0;
          int unsigned own = 0;
          for (int i = mark; i < walker.log.size(); i++) begin
            if (!walker.log[i].req.set_dirty) continue;
            dirty++;
            if (walker.log[i].req.vpn == oldest.va[47:12]) own++;
          end
          sfl_tb_log::error($sformatf("walk id head round %0d: %s %s %0d cycles after the round began, %0d D updates presented, %0d of them for its page",
                                      round, oldest.describe(), oldest.done ? string'("completed, but younger ops are left") :
                                      string'("has no st_done"), ROUND_LIMIT, dirty, own));
          env.watchdog($sformatf("walk id head round %0d: ops of the round left after %0d cycles", round, ROUND_LIMIT));
          return;
        end
      end

      // Check that the D update of S0 came while S0 was the ROB head
      if (!ideal) begin
        bit found = 0;
        int unsigned dirty_pages[logic [35:0]];
        for (int i = mark; i < walker.log.size(); i++) begin
          if (!walker.log[i].req.set_dirty) continue;
          dirty_pages[walker.log[i].req.vpn]++;
          if (walker.log[i].req.vpn == oldest.va[47:12] && walker.log[i].head == oldest.rob) found = 1;
        end
        if (!found)
          sfl_tb_log::error($sformatf("walk id head round %0d: no D update of %h was presented while %s was the ROB head",
                                      round, oldest.va[47:12], oldest.describe()));
        for (int k = 0; k <= holders; k++) begin
          logic [63:0] va = head_page(round, k);
          pte_flags_t flags = walker.memory.read_byte(walker.leaf_addr(va, SATP_SV39));
          if (!flags.d)
            sfl_tb_log::error($sformatf("walk id head round %0d: page %h has D clear after its store or AMO retired",
                                        round, va));
          if (!dirty_pages.exists(va[47:12]))
            sfl_tb_log::error($sformatf("walk id head round %0d: no D update of page %h was presented", round, va));
        end
      end
      rounds_done++;
      sfl_tb_log::info($sformatf("walk id head round %0d: done in %0d cycles, S0 completed in cycle %0d", round,
                                 sfl_tb_log::cycle - began, oldest.done_cycle));
    end
    sfl_tb_log::info($sformatf("walk id head: %0d rounds, %0d D update requests", rounds_done,
                               walker.dirty_requests));
    check_traps(0, 0, 0, "walk id head");
    finish_run();
  endtask

  // CBO.CLEAN, CBO.FLUSH and CBO.INVAL on a dirty line under page and PMP permissions that
  // allow a load only, a store only, both or neither. PMP entry 0 covers the page of the case
  // and entry 1 grants RWX everywhere. A writable alias of the same frame dirties the line first.
  task cbo_perm_mix();
    typedef struct {
      string      what;
      pte_flags_t flags;
      bit         pmp_r;
      bit         pmp_w;
      int         cause;
    } cbo_case_t;
    cbo_case_t cases[$];
    cbo_op_e operations[] = '{CBO_CLEAN, CBO_FLUSH, CBO_INVAL};
    sfl_tb_walker walker;
    int unsigned wrong = 0;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    walker.pmp_cfg[1] = '{lock: 1'b0, reserved: 2'b00, match_mode: PMP_NAPOT, x: 1'b1, w: 1'b1, r: 1'b1};
    walker.pmp_addr[1] = '1;

    // List the cases with the outcome that Faults and permissions gives (0 performs)
    cases.push_back('{"page R over PMP W", pte_flags(1, 0), 0, 1, EXC_STORE_ACCESS});
    cases.push_back('{"page R over PMP without R or W", pte_flags(1, 0), 0, 0, EXC_STORE_ACCESS});
    cases.push_back('{"page X only over PMP R and W", pte_flags(0, 0, 1), 1, 1, EXC_STORE_PAGE});
    cases.push_back('{"page X only over PMP W", pte_flags(0, 0, 1), 0, 1, EXC_STORE_PAGE});
    cases.push_back('{"page R and W over PMP R", pte_flags(1, 1), 1, 0, 0});
    cases.push_back('{"page R over PMP R", pte_flags(1, 0), 1, 0, 0});
    cases.push_back('{"page R and W over PMP W", pte_flags(1, 1), 0, 1, 0});
    foreach (cases[i]) begin
      walker.map(CBO_BASE + 64'(i) * 64'h1000, 44'h9_9000 + 44'(i), 0, cases[i].flags, SATP_SV39);
      walker.map(ALIAS_BASE + 64'(i) * 64'h1000, 44'h9_9000 + 44'(i), 0, pte_flags(1, 1), SATP_SV39);
    end
    start();

    foreach (cases[i]) begin
      foreach (operations[j]) begin
        sfl_tb_list_stimulus list = new();
        logic [63:0] offset = 64'h200 + 64'(j) * 64'h40;
        logic [63:0] va = CBO_BASE + 64'(i) * 64'h1000 + offset + 64'h18;
        logic [47:0] frame = {36'h9_9000 + 36'(i), 12'h0};
        logic [41:0] line = 42'((frame + 48'(offset)) >> 6);
        sfl_tb_op cbo;
        string label = $sformatf("cbo %s on %s", operations[j].name(), cases[i].what);
        bit held;
        bit performed;

        // Dirty the line through the alias with PMP entry 0 off
        walker.pmp_cfg[0] = '0;
        repeat (4) env.step();
        void'(list.store(ALIAS_BASE + 64'(i) * 64'h1000 + offset, SIZE_D, 0, 0));
        run_list(0, list);
        if (!ideal) begin
          longint unsigned stored = sfl_tb_log::cycle;
          while (env.l2.dir(line).owner != 0 && sfl_tb_log::cycle - stored < 1000) env.step();
          if (env.l2.dir(line).owner != 0)
            sfl_tb_log::error($sformatf("%s: line %h is not owned by the hart 1000 cycles after the alias store", label,
                                        line));
        end
        env.wait_quiet(20, 5000);

        // Narrow PMP entry 0 to the frame, then run the CBO alone
        walker.pmp_cfg[0] = '{lock: 1'b0, reserved: 2'b00, match_mode: PMP_NAPOT, x: 1'b0, w: cases[i].pmp_w,
                              r: cases[i].pmp_r};
        walker.pmp_addr[0] = pmp_addr_t'({frame[47:12], 10'h1ff});
        repeat (4) env.step();
        list = new();
        cbo = add_cbo(list, operations[j], va, 0);
        run_list(0, list);
        env.wait_quiet(30, 5000);

        // Check the reference, the reported outcome and the line
        if (int'(cbo.expect_fault.valid ? cbo.expect_fault.cause : 0) != cases[i].cause)
          sfl_tb_log::error($sformatf("%s: the reference model expects cause %0d, the case list %0d", label,
                                      cbo.expect_fault.valid ? int'(cbo.expect_fault.cause) : 0, cases[i].cause));
        performed = cbo.done && !cbo.seen_fault.valid;
        if (cases[i].cause == 0 && !performed) begin
          wrong++;
          sfl_tb_log::error($sformatf("%s at %h: faulted with cause %0d, expected to perform", label, va,
                                      cbo.seen_fault.cause));
        end else if (cases[i].cause != 0 && (!cbo.seen_fault.valid || int'(cbo.seen_fault.cause) != cases[i].cause ||
                                             cbo.seen_tval != va)) begin
          wrong++;
          sfl_tb_log::error($sformatf("%s at %h: %s, expected cause %0d with tval %h", label, va,
                                      cbo.seen_fault.valid ? $sformatf("cause %0d with tval %h", cbo.seen_fault.cause,
                                                                       cbo.seen_tval) : string'("completed without a fault"),
                                      cases[i].cause, va));
        end
        if (!ideal) begin
          held = env.l2.dir(line).owner == 0 || env.l2.dir(line).sharers[0];
          if (cases[i].cause == 0 && held)
            sfl_tb_log::error($sformatf("%s: line %h is still held after the line operation", label, line));
          if (cases[i].cause != 0 && !held)
            sfl_tb_log::error($sformatf("%s: line %h left the cache, so the refused operation was performed", label,
                                        line));
        end
        sfl_tb_log::info($sformatf("%s: %s, line %s", label, cbo.seen_fault.valid ?
                                   $sformatf("cause %0d", cbo.seen_fault.cause) : string'("performed"),
                                   ideal ? string'("not checked") : held ? string'("held") : string'("released")));
      end
    end
    walker.pmp_cfg[0] = '0;
    repeat (4) env.step();
    sfl_tb_log::info($sformatf("cbo permissions: %0d of %0d CBOs with the wrong outcome", wrong,
                               cases.size() * operations.size()));
    finish_run();
  endtask

  // Pages of the takeover test: a 2 MiB page for S0, three pages for the younger holders, four
  // pages for the walk ID probe and one page for the held head load and the filler loads
  function logic [63:0] takeover_superpage(int round);
    return TAKEOVER_BASE + 64'(round) * 64'h20_0000;
  endfunction

  function logic [63:0] takeover_holder_page(int round, int k);
    return TAKEOVER_BASE + 64'h1000_0000 + 64'(round) * 64'h1_0000 + 64'(k) * 64'h1000;
  endfunction

  function logic [63:0] takeover_probe_page(int round, int k);
    return TAKEOVER_BASE + 64'h2000_0000 + 64'(round) * 64'h1_0000 + 64'(k) * 64'h1000;
  endfunction

  function logic [63:0] takeover_head_page();
    return TAKEOVER_BASE + 64'h3000_0000;
  endfunction

  // Step until every op is dispatched, and report a hang at the limit
  task step_until_dispatched(sfl_tb_op ops[$], string label);
    longint unsigned began = sfl_tb_log::cycle;
    foreach (ops[i]) begin
      while (!ops[i].dispatched) begin
        env.step();
        if (sfl_tb_log::cycle - began > 500) begin
          env.watchdog($sformatf("%s: %s not dispatched within 500 cycles", label, ops[i].describe()));
          return;
        end
      end
    end
  endtask

  task step_until_idle(string label);
    longint unsigned began = sfl_tb_log::cycle;
    while (!env.cores[0].idle()) begin
      env.step();
      if (sfl_tb_log::cycle - began > ROUND_LIMIT) begin
        env.watchdog($sformatf("%s: ops left after %0d cycles, oldest %s", label, ROUND_LIMIT,
                               env.cores[0].stream[0].describe()));
        return;
      end
    end
  endtask

  // Send four misses to new pages while every fill is held. No op is in flight and no walk is
  // outstanding, so no walk ID may be reserved and all four must be requested within PROBE_WAIT
  // cycles of the issue.
  task probe_walk_ids(int round, output int unsigned ids_seen);
    sfl_tb_walker walker = env.walkers[0];
    sfl_tb_list_stimulus list = new();
    sfl_tb_op probes[$];
    bit ids[int];
    int unsigned mark = walker.log.size();
    longint unsigned began;
    if (walker.id_busy.size() != 0 || walker.walking.size() != 0 || walker.fill_queue.size() != 0)
      sfl_tb_log::error($sformatf("walk id probe round %0d: %0d walks outstanding with the core idle", round,
                                  walker.id_busy.size()));

    // Dispatch the four loads held, then issue them together
    walker.hold_all = 1;
    for (int k = 0; k < 4; k++) begin
      sfl_tb_op op = list.load(takeover_probe_page(round, k) + 64'h40, SIZE_D);
      op.issue_at = HELD;
      probes.push_back(op);
    end
    start_list(0, list);
    step_until_dispatched(probes, $sformatf("walk id probe round %0d", round));
    began = sfl_tb_log::cycle;
    foreach (probes[k]) release_op(0, probes[k], began + 1);
    while (sfl_tb_log::cycle - began <= PROBE_WAIT) env.step();

    // Count the walk IDs requested, then let the walks finish
    for (int i = mark; i < walker.log.size(); i++) ids[int'(walker.log[i].req.id)] = 1;
    ids_seen = ids.size();
    walker.hold_all = 0;
    step_until_idle($sformatf("walk id probe round %0d", round));
  endtask

  // The oldest store S0 hits a 2 MiB page with D clear while an older held load is the ROB head.
  // Three younger stores hold walk IDs for their D updates and a walk of another 4 KiB piece of
  // the same page holds the fourth, so S0 takes over a released ID. Memory gets D set in the
  // leaf, as another hart would do, and the held walk fills the page again with D set at a
  // swept cycle around S0's issue. S0 then needs no D update, and its ID must not stay reserved.
  task walk_id_takeover();
    sfl_tb_walker walker;
    sfl_tb_op without_update[logic [35:0]];
    int unsigned reached = 0;
    int unsigned presented_own = 0;
    new_env();
    quiet_core(0);
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    walker.ready_stall_pct = 0;

    // Map S0's 2 MiB pages and the 4 KiB pages clean, with R, W and A set
    for (int round = 0; round < TAKEOVER_ROUNDS; round++) begin
      walker.map(takeover_superpage(round), 44'hA_0000 + 44'(round * 512), 1, pte_flags(1, 1, 0, 0, 0, 1, 0),
                 SATP_SV39);
      for (int k = 0; k < 3; k++)
        walker.map(takeover_holder_page(round, k), 44'hB_0000 + 44'(round * 16 + k), 0,
                   pte_flags(1, 1, 0, 0, 0, 1, 0), SATP_SV39);
      for (int k = 0; k < 4; k++)
        walker.map(takeover_probe_page(round, k), 44'hB_1000 + 44'(round * 16 + k), 0, pte_flags(1, 1),
                   SATP_SV39);
    end
    walker.map(takeover_head_page(), 44'hB_2000, 0, pte_flags(1, 1), SATP_SV39);
    start();

    for (int round = 0; round < TAKEOVER_ROUNDS; round++) begin
      int offset = round - 2;
      logic [63:0] piece_a = takeover_superpage(round);
      logic [63:0] piece_b = takeover_superpage(round) + 64'h1000;
      sfl_tb_list_stimulus list = new();
      sfl_tb_op head_load;
      sfl_tb_op load_a;
      sfl_tb_op load_b;
      sfl_tb_op oldest;
      sfl_tb_op holders[$];
      sfl_tb_op all_ops[$];
      int unsigned mark;
      int unsigned ids_seen;
      longint unsigned release_cycle;
      longint unsigned fill_cycle = 0;
      logic [47:0] leaf_at;
      bit walked_b = 0;
      bit own_update = 0;

      // Load each holder page once, so that the holders hit with D clear
      for (int k = 0; k < 3; k++) void'(list.load(takeover_holder_page(round, k) + 64'h100, SIZE_D));
      void'(list.load(takeover_head_page() + 64'h100, SIZE_D));
      run_list(0, list);
      env.wait_quiet(20, 5000);

      // Dispatch the round with every address held: the head load, LA, LB, S0, then the holders
      list = new();
      head_load = list.load(takeover_head_page() + 64'h200 + 64'(round) * 8, SIZE_D);
      load_a = list.load(piece_a + 64'h100, SIZE_D);
      load_b = list.load(piece_b + 64'h100, SIZE_D);
      oldest = list.store(piece_a + 64'h108, SIZE_D, -1, 0);
      for (int k = 0; k < 3; k++) holders.push_back(list.store(takeover_holder_page(round, k) + 64'h110, SIZE_D, -1, 0));
      all_ops = {head_load, load_a, load_b, oldest};
      foreach (holders[k]) all_ops.push_back(holders[k]);
      foreach (all_ops[i]) all_ops[i].issue_at = HELD;
      mark = walker.log.size();
      start_list(0, list);
      step_until_dispatched(all_ops, $sformatf("walk id takeover round %0d", round));

      // Walk both 4 KiB pieces together and keep the walk of LB from finishing
      walker.hold_vpn[piece_b[47:12]] = 1;
      release_op(0, load_a, sfl_tb_log::cycle + 1);
      release_op(0, load_b, sfl_tb_log::cycle + 1);
      while (!load_a.done && sfl_tb_log::cycle - load_a.dispatch_cycle < ROUND_LIMIT) env.step();
      for (int i = mark; i < walker.log.size(); i++) if (walker.log[i].req.vpn == piece_b[47:12]) walked_b = 1;

      // Set D in the leaf in memory, as another hart would
      leaf_at = walker.leaf_addr(piece_a, SATP_SV39);
      walker.memory.write_bytes(leaf_at, 1, 8'(pte_flags(1, 1)));

      // Let the holders reserve three walk IDs, then issue S0
      foreach (holders[k]) release_op(0, holders[k], sfl_tb_log::cycle + 1);
      repeat (16) env.step();
      release_cycle = sfl_tb_log::cycle + 4;
      release_op(0, oldest, release_cycle);

      // Free the held walk so that its fill is presented offset cycles after S0's release
      while (sfl_tb_log::cycle + 2 < release_cycle + longint'(offset)) env.step();
      walker.hold_vpn.delete(piece_b[47:12]);
      while (fill_cycle == 0 && sfl_tb_log::cycle < release_cycle + 64) begin
        env.step();
        if (walker.fill_driven && walker.vif.walk_fill_ready === 1'b1) fill_cycle = sfl_tb_log::cycle;
      end
      repeat (24) env.step();
      release_op(0, head_load, sfl_tb_log::cycle + 1);
      step_until_idle($sformatf("walk id takeover round %0d", round));

      // Check the D bits and S0's own update
      for (int i = mark; i < walker.log.size(); i++) begin
        if (walker.log[i].req.set_dirty && walker.log[i].req.vpn == piece_a[47:12]) own_update = 1;
      end
      if (own_update) presented_own++;
      else without_update[piece_a[47:12]] = oldest;
      foreach (holders[k]) begin
        pte_flags_t flags = walker.memory.read_byte(walker.leaf_addr(holders[k].va, SATP_SV39));
        if (!flags.d)
          sfl_tb_log::error($sformatf("walk id takeover round %0d: page %h has D clear after its store retired", round,
                                      holders[k].va));
      end
      sfl_tb_log::info($sformatf("walk id takeover round %0d: S0 %s issued in cycle %0d, done in cycle %0d, fill with D in cycle %0d (%0d from the issue), LB %s, S0 D update %s",
                                 round, oldest.describe(), oldest.addr_issue_cycle, oldest.done_cycle, fill_cycle,
                                 longint'(fill_cycle) - longint'(oldest.addr_issue_cycle),
                                 walked_b ? string'("walked") : string'("hit"),
                                 own_update ? string'("presented") : string'("not presented")));
      if (!walked_b) continue;
      reached++;

      // Check that no walk ID stayed reserved, and stop at the first that did
      probe_walk_ids(round, ids_seen);
      sfl_tb_log::info($sformatf("walk id probe round %0d: %0d of 4 walk IDs requested within %0d cycles", round,
                                 ids_seen, PROBE_WAIT));
      if (ids_seen < 4) begin
        sfl_tb_log::error($sformatf("walk id takeover round %0d: with no op in flight only %0d walk IDs were requested for four misses; S0 %s completed in cycle %0d without a D update, fill with D %0d cycles after its issue",
                                    round, ids_seen, oldest.describe(), oldest.done_cycle,
                                    longint'(fill_cycle) - longint'(oldest.addr_issue_cycle)));
        break;
      end
    end
    sfl_tb_log::info($sformatf("walk id takeover: %0d of %0d rounds walked both pieces, %0d D updates of S0 presented",
                               reached, TAKEOVER_ROUNDS, presented_own));
    if (reached == 0)
      sfl_tb_log::error("walk id takeover: no round walked both 4 KiB pieces of the 2 MiB page together");

    // Walk rob_head_i over all 512 ROB indices with one load in flight at a time. No op of the
    // sweep writes, so no D update may be presented.
    begin
      sfl_tb_list_stimulus list = new();
      int unsigned mark = walker.log.size();
      env.cores[0].knobs.rob_gap_max = 0;
      env.cores[0].knobs.window = 5;
      for (int i = 0; i < 520; i++) void'(list.load(takeover_head_page() + 64'(i % 64) * 8, SIZE_D));
      sfl_tb_log::info($sformatf("walk id takeover sweep: 520 loads one at a time from rob %0d.%0d",
                                 env.cores[0].rob_next[8], env.cores[0].rob_next[7:0]));
      run_list(0, list);
      for (int i = mark; i < walker.log.size(); i++) begin
        walk_req_t req = walker.log[i].req;
        if (!req.set_dirty) continue;
        sfl_tb_log::error($sformatf("walk id takeover sweep: D update of vpn %h accepted in cycle %0d with rob_head_i %0d.%0d, and no op in flight writes%s",
                                    req.vpn, walker.log[i].cycle, walker.log[i].head.wrap, walker.log[i].head.idx,
                                    without_update.exists(req.vpn) ?
                                    $sformatf("; S0 %s of that page completed in cycle %0d without a D update",
                                              without_update[req.vpn].describe(), without_update[req.vpn].done_cycle) :
                                    string'("")));
      end
      sfl_tb_log::info($sformatf("walk id takeover sweep: done in cycle %0d", sfl_tb_log::cycle));
    end
    check_traps(0, 0, 0, "walk id takeover");
    finish_run();
  endtask
endclass
