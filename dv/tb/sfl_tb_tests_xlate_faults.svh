// Walk ID and CBO permission tests

class sfl_tb_xlate_fault_tests extends sfl_tb_tests;
  localparam int unsigned ROUND_LIMIT = 2000;
  localparam logic [63:0] HEAD_BASE = 64'h38_0000_0000;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_xlate_faults();
    case (name)
      "xl_walk_id_head": walk_id_head();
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

endclass
