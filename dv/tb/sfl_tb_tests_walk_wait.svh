// Walk ID waits of ops that need D

class sfl_tb_walk_wait_tests extends sfl_tb_tests;
  localparam int unsigned ROUND_LIMIT = 2000;
  localparam logic [63:0] WAIT_BASE = 64'h3c_0000_0000;
  localparam int unsigned WAIT_ROUNDS = 48;
  localparam logic [63:0] DIRTY_BASE = 64'h3d_0000_0000;
  localparam int unsigned DIRTY_ROUNDS = 16;
  localparam int unsigned DIRTY_OPS = 30;
  localparam int unsigned CLEAN_PAGES = 10;
  localparam int unsigned WALKED_PAGES = 3;
  localparam int unsigned STALL_LIMIT = 2000;

  typedef struct {
    int unsigned walk_latency;
    int unsigned l2_latency;
    int unsigned group_gap;
    int unsigned late_issue;
    int          skew;
    int          amo_pipe;
  } wait_round_t;

  typedef struct {
    int              id;
    longint unsigned cycle;
  } fill_seen_t;

  typedef enum int {
    WAIT_APART,
    WAIT_WALK,
    WAIT_AFTER_FILL
  } wait_case_e;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_walk_wait();
    case (name)
      "xl_walk_id_wait_younger": wait_younger();
      "xl_dirty_random": dirty_random();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  // Page k of a round: Q is page 0, P1 to P5 are pages 1 to 5
  function logic [63:0] wait_page(int round, int k);
    return WAIT_BASE + 64'(round) * 64'h10_0000 + 64'(k) * 64'h1000;
  endfunction

  // Clean pages first, then the pages with A and D set
  function logic [63:0] dirty_page(int round, int k);
    return DIRTY_BASE + 64'(round) * 64'h10_0000 + 64'(k) * 64'h1000;
  endfunction

  // First walk request of a page from a log position on, or -1
  function int find_request(int from, logic [63:0] va, bit dirty);
    sfl_tb_walker walker = env.walkers[0];
    for (int i = from; i < walker.log.size(); i++)
      if (walker.log[i].req.vpn == va[47:12] && walker.log[i].req.set_dirty == dirty) return i;
    return -1;
  endfunction

  // Walk requests from a log position on, one line each
  function void dump_requests(int from, string label);
    sfl_tb_walker walker = env.walkers[0];
    for (int i = from; i < walker.log.size(); i++)
      sfl_tb_log::info($sformatf("%s: walk request ID %0d vpn %h%s accepted in cycle %0d, rob_head_i %0d.%0d", label,
                                 walker.log[i].req.id, walker.log[i].req.vpn,
                                 walker.log[i].req.set_dirty ? string'(" (D update)") : string'(""),
                                 walker.log[i].cycle, walker.log[i].head.wrap, walker.log[i].head.idx));
  endfunction

  function pte_flags_t leaf_flags(logic [63:0] va);
    sfl_tb_walker walker = env.walkers[0];
    return walker.memory.read_byte(walker.leaf_addr(va, SATP_SV39));
  endfunction

  function logic [43:0] leaf_ppn(logic [63:0] va);
    sfl_tb_walker walker = env.walkers[0];
    logic [63:0] pte = walker.memory.read_bytes(walker.leaf_addr(va, SATP_SV39), 8);
    return pte[53:10];
  endfunction

  // Settings of one round of the sweep. Round 0 issues S4 and A5 together 16 cycles after the
  // first dispatch, with the walker at 20 cycles and the L2 at 120. The other rounds issue S4 8
  // to 30 cycles after it, so that some of them issue it after H's fill.
  function wait_round_t wait_settings(int round);
    wait_round_t settings = '{walk_latency: 20, l2_latency: 120, group_gap: 1, late_issue: 16, skew: 0, amo_pipe: 0};
    int variant = (round / 4) % 4;
    if (round == 0) return settings;
    settings.amo_pipe = round % 2;
    settings.late_issue = 8 + 2 * ((round / 2) % 12);
    case (variant)
      1: begin
        settings.walk_latency = 16;
        settings.l2_latency = 100;
      end
      2: begin
        settings.walk_latency = 24;
        settings.l2_latency = 140;
        settings.group_gap = 2;
      end
      3: settings.skew = round % 4 < 2 ? 1 : -1;
      default: ;
    endcase
    return settings;
  endfunction

  // Report where H's walk and the D updates of the writers went, and place S4 and A5 by their
  // E2 cycles, which are two cycles after the issue. While H's walk is on ID 0 and S1 to S3
  // hold the other IDs, S4 and A5 either reach E2 inside H's walk and wait on it (WAIT_WALK), or
  // reach E2 together after its fill (WAIT_AFTER_FILL).
  function wait_case_e wait_case(string label, int mark, sfl_tb_op head_load, sfl_tb_op writers[$],
                                 fill_seen_t fills[$]);
    sfl_tb_walker walker = env.walkers[0];
    int head_walk = find_request(mark, head_load.va, 0);
    longint unsigned walk_fill = 0;
    int update_ids[5];
    longint unsigned update_cycles[5];
    longint unsigned writer_e2[5];
    bit others_held;
    wait_case_e found = WAIT_APART;
    if (head_walk < 0) begin
      sfl_tb_log::error($sformatf("%s: no walk of page Q was requested for H", label));
      return WAIT_APART;
    end
    foreach (fills[i]) begin
      if (fills[i].id == int'(walker.log[head_walk].req.id) && fills[i].cycle > walker.log[head_walk].cycle) begin
        walk_fill = fills[i].cycle;
        break;
      end
    end
    foreach (writers[k]) begin
      int request = find_request(mark, writers[k].va, 1);
      writer_e2[k] = current(writers[k]).addr_issue_cycle + 2;
      update_ids[k] = request < 0 ? -1 : int'(walker.log[request].req.id);
      update_cycles[k] = request < 0 ? 0 : walker.log[request].cycle;
    end

    // Check that S1 to S3 held three IDs apart from H's walk on ID 0 until S1's D update
    others_held = walker.log[head_walk].req.id == 0 && walk_fill != 0;
    for (int k = 0; k < 3; k++) begin
      if (update_ids[k] <= 0) others_held = 0;
      for (int j = 0; j < k; j++) if (update_ids[k] == update_ids[j]) others_held = 0;
    end
    if (others_held && writer_e2[3] > writer_e2[2] && writer_e2[4] > writer_e2[2]) begin
      if (writer_e2[3] <= walk_fill + 1 && writer_e2[4] <= walk_fill + 1) found = WAIT_WALK;
      else if (writer_e2[3] == writer_e2[4] && writer_e2[3] > walk_fill + 1 && writer_e2[3] < update_cycles[0])
        found = WAIT_AFTER_FILL;
    end
    sfl_tb_log::info($sformatf("%s: H walk on ID %0d accepted in cycle %0d and filled in cycle %0d; S1 to S3 in E2 in cycles %0d, %0d, %0d with D updates on IDs %0d, %0d, %0d; S4 and A5 in E2 in cycles %0d and %0d: %s",
                               label, walker.log[head_walk].req.id, walker.log[head_walk].cycle, walk_fill,
                               writer_e2[0], writer_e2[1], writer_e2[2], update_ids[0], update_ids[1], update_ids[2],
                               writer_e2[3], writer_e2[4], found.name()));
    sfl_tb_log::info($sformatf("%s: D update of S4 on ID %0d in cycle %0d, of A5 on ID %0d in cycle %0d (-1: none)",
                               label, update_ids[3], update_cycles[3], update_ids[4], update_cycles[4]));
    return found;
  endfunction

  // The op as the core holds it now, or as it retired
  function sfl_tb_op current(sfl_tb_op op);
    sfl_tb_op found = live(0, op);
    if (found == null) found = retired_op(0, op);
    return found == null ? op : found;
  endfunction

  // -------------------------------------------------------------------------
  // Two younger ops that wait on one walk with every walk ID busy
  // -------------------------------------------------------------------------

  // A load H of a new line in page Q is the ROB head and waits for the L2. Stores S1 to S3
  // hit clean pages and hold three walk IDs for their D updates, and H's walk holds the
  // fourth. A younger store S4 (store pipe) and AMO A5 (load pipe) then hit clean pages,
  // find every ID busy and wait on H's walk, so its fill lets them execute again together.
  task wait_younger();
    sfl_tb_walker walker;
    string cases_met[3];
    int unsigned met_count[3];
    int unsigned rounds_done = 0;
    wait_case_e kind;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.full_width = 1;
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.req_stall_pct = 0;
    walker = xlate_setup(0, SATP_SV39, PRIV_S);
    walker.ready_stall_pct = 0;

    // Map Q with A and D set and P1 to P5 clean, with V, R, W and A set
    for (int round = 0; round < WAIT_ROUNDS; round++) begin
      walker.map(wait_page(round, 0), 44'hC_0000 + 44'(round * 8), 0, pte_flags(1, 1), SATP_SV39);
      for (int k = 1; k <= 5; k++)
        walker.map(wait_page(round, k), 44'hC_0000 + 44'(round * 8 + k), 0, pte_flags(1, 1, 0, 0, 0, 1, 0), SATP_SV39);
    end
    start();

    for (int round = 0; round < WAIT_ROUNDS; round++) begin
      wait_round_t settings = wait_settings(round);
      sfl_tb_list_stimulus list = new();
      sfl_tb_op head_load;
      sfl_tb_op stores[$];
      sfl_tb_op amo;
      sfl_tb_op writers[$];
      fill_seen_t fills[$];
      longint unsigned first_dispatch;
      longint unsigned began;
      int unsigned mark;
      wait_case_e placed;
      string label = $sformatf("walk id wait round %0d", round);

      // Empty the DTLB, then load P1 to P5 into it
      walker.latency = settings.walk_latency;
      env.l2.knobs.latency = settings.l2_latency;
      wait_sfence(0, 0, '0, 0, '0);
      for (int k = 1; k <= 5; k++) void'(list.load(wait_page(round, k) + 64'h100, SIZE_D, 0));
      run_list(0, list);
      env.wait_quiet(20, 5000);

      // Dispatch H, S1 and S2, then S3, S4 and A5, with every issue cycle set
      list = new();
      mark = walker.log.size();
      first_dispatch = sfl_tb_log::cycle + 4;
      head_load = list.load(wait_page(round, 0) + 64'h200, SIZE_D);
      for (int k = 1; k <= 4; k++) stores.push_back(list.store(wait_page(round, k) + 64'h108, SIZE_D, -1, 0));
      amo = add_amo(list, AMO_ADD, wait_page(round, 5) + 64'h118, SIZE_D, sfl_tb_random::word(), 0, 0, 0);
      amo.load_pipe = settings.amo_pipe;
      writers = {stores[0], stores[1], stores[2], stores[3], amo};
      head_load.dispatch_at = first_dispatch;
      stores[0].dispatch_at = first_dispatch;
      stores[1].dispatch_at = first_dispatch;
      for (int k = 2; k < 5; k++) writers[k].dispatch_at = first_dispatch + settings.group_gap;
      head_load.issue_at = first_dispatch + 1;
      for (int k = 0; k < 3; k++) stores[k].issue_at = first_dispatch + 4;
      stores[3].issue_at = first_dispatch + settings.late_issue;
      amo.issue_at = first_dispatch + longint'(int'(settings.late_issue) + settings.skew);
      sfl_tb_log::info($sformatf("%s: walker %0d cycles, L2 %0d cycles, dispatch in cycles %0d and %0d, S4 issue from %0d, A5 issue from %0d on load pipe %0d",
                                 label, settings.walk_latency, settings.l2_latency, first_dispatch,
                                 first_dispatch + settings.group_gap, stores[3].issue_at, amo.issue_at,
                                 settings.amo_pipe));

      // Run until every op retires, and stop the hang at the round limit
      began = sfl_tb_log::cycle;
      start_list(0, list);
      while (!env.cores[0].idle()) begin
        env.step();
        if (walker.fill_driven && walker.vif.walk_fill_ready === 1'b1)
          fills.push_back('{id: int'(walker.vif.walk_fill.id), cycle: sfl_tb_log::cycle});
        if (sfl_tb_log::cycle - began > ROUND_LIMIT) begin
          foreach (writers[k]) begin
            sfl_tb_op op = current(writers[k]);
            int request = find_request(mark, op.va, 1);
            sfl_tb_log::info($sformatf("%s: %s issued in cycle %0d, %s, D update %s", label, op.describe(),
                                       op.addr_issue_cycle, op.done ? $sformatf("done in cycle %0d", op.done_cycle) :
                                       string'("not done"), request < 0 ? string'("never presented") :
                                       $sformatf("on ID %0d in cycle %0d", walker.log[request].req.id,
                                                 walker.log[request].cycle)));
          end
          dump_requests(mark, label);
          void'(wait_case(label, mark, head_load, writers, fills));
          sfl_tb_log::error($sformatf("%s: ops left %0d cycles after the round began, oldest %s", label, ROUND_LIMIT,
                                      env.cores[0].stream[0].describe()));
          env.watchdog($sformatf("%s: the ops of the round did not complete", label));
          return;
        end
      end

      // Check each writer's D update at the ROB head, and that its page hit in the DTLB
      foreach (writers[k]) begin
        sfl_tb_op op = current(writers[k]);
        int request = find_request(mark, writers[k].va, 1);
        if (request < 0 || walker.log[request].head != op.rob)
          sfl_tb_log::error($sformatf("%s: no D update of page %h was accepted while %s was the ROB head", label,
                                      op.va[47:12], op.describe()));
        if (find_request(mark, writers[k].va, 0) >= 0)
          sfl_tb_log::error($sformatf("%s: page %h was walked in the round, so it was not in the DTLB", label,
                                      op.va[47:12]));
      end

      // Check the leaves: A and D set on every page, every frame unchanged
      for (int k = 0; k <= 5; k++) begin
        pte_flags_t flags = leaf_flags(wait_page(round, k));
        if (!flags.a || !flags.d)
          sfl_tb_log::error($sformatf("%s: page %h has A %0d and D %0d after the round, expected both set", label,
                                      wait_page(round, k), flags.a, flags.d));
        if (leaf_ppn(wait_page(round, k)) != 44'hC_0000 + 44'(round * 8 + k))
          sfl_tb_log::error($sformatf("%s: the leaf of page %h changed its PPN to %h", label, wait_page(round, k),
                                      leaf_ppn(wait_page(round, k))));
      end
      placed = wait_case(label, mark, head_load, writers, fills);
      cases_met[int'(placed)] = {cases_met[int'(placed)], $sformatf(" %0d", round)};
      met_count[int'(placed)]++;
      rounds_done++;
      sfl_tb_log::info($sformatf("%s: done in %0d cycles", label, sfl_tb_log::cycle - began));
    end
    sfl_tb_log::info($sformatf("walk id wait: %0d rounds done", rounds_done));
    kind = kind.first();
    repeat (kind.num()) begin
      sfl_tb_log::info($sformatf("walk id wait: %0d rounds %s:%s", met_count[int'(kind)], kind.name(),
                                 cases_met[int'(kind)]));
      kind = kind.next();
    end
    if (met_count[int'(WAIT_WALK)] == 0)
      sfl_tb_log::error("walk id wait: in no round did S4 and A5 wait on H's walk with every walk ID busy");
    check_traps(0, 0, 0, "walk id wait");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Random program over clean pages
  // -------------------------------------------------------------------------

  // Run a list until every op retires. When nothing retires for STALL_LIMIT cycles, report the
  // oldest op, the D updates of its page and the younger writers still waiting, then stop the
  // run with the cycle watchdog.
  task run_watched(sfl_tb_list_stimulus list, string label);
    sfl_tb_core core = env.cores[0];
    sfl_tb_walker walker = env.walkers[0];
    start_list(0, list);
    while (!core.idle()) begin
      env.step();
      if (core.inflight() != 0 && sfl_tb_log::cycle - core.last_progress_cycle > STALL_LIMIT) begin
        sfl_tb_op oldest = core.stream[0];
        string waiting = "";
        string busy = "";
        foreach (walker.id_busy[id]) busy = {busy, $sformatf(" %0d", id)};
        sfl_tb_log::info($sformatf("%s: nothing retired since cycle %0d; oldest %s issued in cycle %0d, done %0d, %0d D updates of its page presented; walk IDs busy at the walker:%s",
                                   label, core.last_progress_cycle, oldest.describe(), oldest.addr_issue_cycle,
                                   oldest.done, dirty_requests_of(oldest.va), busy));
        for (int i = 1; i < core.inflight(); i++) begin
          sfl_tb_op op = core.stream[i];
          if (op.writes() && !op.done && !op.faulted)
            waiting = {waiting, $sformatf("; %s, %0d D updates of its page", op.describe(),
                                          dirty_requests_of(op.va))};
        end
        sfl_tb_log::info($sformatf("%s: younger writers not done%s", label, waiting));
        dump_requests(walker.log.size() > 8 ? walker.log.size() - 8 : 0, label);
        sfl_tb_log::error($sformatf("%s: %s has not completed for %0d cycles", label, oldest.describe(),
                                    STALL_LIMIT));
        env.watchdog($sformatf("%s: no op retired for %0d cycles", label, STALL_LIMIT));
        return;
      end
    end
  endtask

  function int unsigned dirty_requests_of(logic [63:0] va);
    int unsigned count = 0;
    foreach (env.walkers[0].log[i])
      if (env.walkers[0].log[i].req.set_dirty && env.walkers[0].log[i].req.vpn == va[47:12]) count++;
    return count;
  endfunction

  // Stores, AMOs, LR and SC pairs, CBO.ZERO and loads over clean pages and over pages
  // that miss in the DTLB, with the walker and L2 latencies drawn each round
  task dirty_random();
    sfl_tb_walker walker;
    int unsigned written[logic [35:0]];
    int unsigned failed_sc[logic [35:0]];
    int unsigned retired_before = 0;
    int unsigned total_ops = 0;
    int unsigned wrong = 0;
    new_env();
    env.cores[0].keep_retired = 1;
    env.cores[0].knobs.issue_delay_max = 16;
    env.cores[0].knobs.sc_strict = 0;
    walker = xlate_setup(0, SATP_SV39, PRIV_S);

    // Map fresh pages for every round, so that each round starts with clean pages and DTLB misses
    for (int round = 0; round < DIRTY_ROUNDS; round++)
      for (int k = 0; k < CLEAN_PAGES + WALKED_PAGES; k++)
        walker.map(dirty_page(round, k), 44'hD_0000 + 44'(round * 16 + k), 0,
                   k < CLEAN_PAGES ? pte_flags(1, 1, 0, 0, 0, 1, 0) : pte_flags(1, 1), SATP_SV39);
    start();

    for (int round = 0; round < DIRTY_ROUNDS; round++) begin
      sfl_tb_list_stimulus list = new();
      int unsigned mark = walker.log.size();
      longint unsigned began = sfl_tb_log::cycle;
      int unsigned dirty_updates = 0;

      // Draw the latencies of the round
      walker.latency = $urandom_range(8, 40);
      walker.latency_spread = $urandom_range(0, 8);
      env.l2.knobs.latency = $urandom_range(30, 150);

      // Build the program
      for (int n = 0; n < DIRTY_OPS; n++) begin
        int k = $urandom_range(99) < 70 ? $urandom_range(CLEAN_PAGES - 1) :
            CLEAN_PAGES + $urandom_range(WALKED_PAGES - 1);
        logic [63:0] va = dirty_page(round, k) + 64'($urandom_range(15)) * 64 + 64'($urandom_range(7)) * 8;
        mem_size_e size = $urandom_range(1) ? SIZE_D : SIZE_W;
        int pick = $urandom_range(99);
        if (size == SIZE_W) va += 64'($urandom_range(1) * 4);
        if (pick < 25) void'(list.load(va, size));
        else if (pick < 50) void'(list.store(va, size));
        else if (pick < 65) void'(add_amo(list, amo_op_e'($urandom_range(8)), va, size, sfl_tb_random::word()));
        else if (pick < 82) begin
          void'(add_lr(list, va, size));
          if ($urandom_range(1)) void'(list.load(dirty_page(round, $urandom_range(CLEAN_PAGES - 1)) + 64'h800, SIZE_D));
          void'(add_sc(list, va, size, sfl_tb_random::word()));
        end
        else void'(add_cbo(list, CBO_ZERO, va));
      end
      total_ops += list.ops.size();
      sfl_tb_log::info($sformatf("dirty random round %0d: %0d ops, walker %0d to %0d cycles, L2 %0d cycles", round,
                                 list.ops.size(), walker.latency, walker.latency + walker.latency_spread,
                                 env.l2.knobs.latency));
      run_watched(list, $sformatf("dirty random round %0d", round));

      // Sort the pages of the retired ops by what they wrote
      for (int i = retired_before; i < env.cores[0].retired_ops.size(); i++) begin
        sfl_tb_op op = env.cores[0].retired_ops[i];
        logic [35:0] vpn = op.va[47:12];
        if (op.mtype == MOP_SC && op.seen != 0) failed_sc[vpn]++;
        else if (op.mtype != MOP_LOAD && op.mtype != MOP_LR) written[vpn]++;
      end
      retired_before = env.cores[0].retired_ops.size();
      for (int i = mark; i < walker.log.size(); i++) if (walker.log[i].req.set_dirty) dirty_updates++;
      sfl_tb_log::info($sformatf("dirty random round %0d: done in %0d cycles, %0d walk requests, %0d D updates, %0d ops retired in all",
                                 round, sfl_tb_log::cycle - began, walker.log.size() - mark, dirty_updates,
                                 retired_before));
    end

    // Check D in every clean leaf: set where a write retired, clear where none did
    env.wait_quiet(50, 20000);
    for (int round = 0; round < DIRTY_ROUNDS; round++) begin
      for (int k = 0; k < CLEAN_PAGES; k++) begin
        logic [63:0] va = dirty_page(round, k);
        pte_flags_t flags = leaf_flags(va);
        logic [35:0] vpn = va[47:12];
        if (written.exists(vpn) && !flags.d) begin
          wrong++;
          sfl_tb_log::error($sformatf("dirty random: page %h has D clear after %0d writes retired", va, written[vpn]));
        end
        if (!written.exists(vpn) && !failed_sc.exists(vpn) && flags.d) begin
          wrong++;
          sfl_tb_log::error($sformatf("dirty random: page %h has D set, and no store, AMO, SC or CBO.ZERO to it retired",
                                      va));
        end
      end
    end
    if (retired_before != total_ops)
      sfl_tb_log::error($sformatf("dirty random: %0d of %0d ops retired", retired_before, total_ops));
    sfl_tb_log::info($sformatf("dirty random: %0d ops retired, %0d D update requests, SC %0d succeeded and %0d failed, %0d leaves wrong",
                               retired_before, walker.dirty_requests, env.cores[0].sc_results[0],
                               env.cores[0].sc_results[1], wrong));
    check_traps(0, 0, 0, "dirty random");
    finish_run();
  endtask
endclass
