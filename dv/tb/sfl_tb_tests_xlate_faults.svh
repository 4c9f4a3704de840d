// Walk ID and CBO permission tests

class sfl_tb_xlate_fault_tests extends sfl_tb_tests;
  localparam int unsigned ROUND_LIMIT = 2000;
  localparam logic [63:0] HEAD_BASE = 64'h38_0000_0000;
  localparam logic [63:0] CBO_BASE = 64'h39_0000_0000;
  localparam logic [63:0] ALIAS_BASE = 64'h39_0010_0000;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_xlate_faults();
    case (name)
      "xl_walk_id_head": walk_id_head();
      "xl_cbo_perm_mix": cbo_perm_mix();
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
endclass
