// Coherence port fault cases

// One request of the watched line at the port of hart 0
typedef struct {
  l2_req_op_e      op;
  longint unsigned cycle;
} sfl_tb_line_request_t;

class sfl_tb_coh_fault_tests extends sfl_tb_mshr_tests;
  localparam int GAP_FIRST = -4;
  localparam int GAP_LAST = 40;
  localparam int unsigned COMMIT_WAIT = 400;

  // Requests of the watched line at the port of hart 0, by the cycle each was first presented
  logic [41:0] watched;
  bit request_waiting;
  longint unsigned release_at;
  l2_req_op_e release_kind;
  longint unsigned upgrade_at;
  l2_txn_t upgrade_txn;
  longint unsigned upgrade_done_at;
  bit upgrade_data;
  mesi_e upgrade_grant;
  bit upgrade_error;
  longint unsigned unique_at;
  sfl_tb_line_request_t line_requests[$];

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
    next_line = 42'h3b0_0000;
  endfunction

  task run_coh_faults();
    case (name)
      "release_after_snoop": release_after_snoop();
      "cbo_upgrade_race": cbo_upgrade_race();
      "write_under_way_merge": write_under_way_merge();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Port tracking
  // -------------------------------------------------------------------------

  virtual task tick();
    super.tick();
    watch_line();
  endtask

  function void watch_from(logic [41:0] line);
    watched = line;
    release_at = 0;
    release_kind = L2_EVICT;
    upgrade_at = 0;
    upgrade_txn = '0;
    upgrade_done_at = 0;
    upgrade_data = 0;
    upgrade_grant = MESI_I;
    upgrade_error = 0;
    unique_at = 0;
    line_requests.delete();
  endfunction

  function void watch_line();
    virtual sfl_lsu_if vif = harts[0];
    l2_req_t req = vif.l2_req;
    bit first = vif.l2_req_valid === 1'b1 && !request_waiting;
    request_waiting = vif.l2_req_valid === 1'b1 && vif.l2_req_ready !== 1'b1;
    if (vif.rst_n !== 1'b1) return;

    // Close the Upgrade at the last beat of its response
    if (upgrade_at != 0 && upgrade_done_at == 0 && vif.l2_rsp_valid === 1'b1 && vif.l2_rsp_ready === 1'b1 &&
        vif.l2_rsp.txn == upgrade_txn && vif.l2_rsp.last) begin
      upgrade_done_at = sfl_tb_log::cycle;
      upgrade_data = vif.l2_rsp.op == L2_RSP_DATA;
      upgrade_grant = vif.l2_rsp.grant;
      upgrade_error = vif.l2_rsp.error;
    end

    // Note every request of the line, and the first release, Upgrade and ReadUnique
    if (!first || req.addr != watched) return;
    if (!(req.op == L2_WRITEBACK && req.beat)) line_requests.push_back('{op: req.op, cycle: sfl_tb_log::cycle});
    if (release_at == 0 && (req.op == L2_EVICT || (req.op == L2_WRITEBACK && !req.beat))) begin
      release_at = sfl_tb_log::cycle;
      release_kind = req.op;
    end else if (upgrade_at == 0 && req.op == L2_UPGRADE) begin
      upgrade_at = sfl_tb_log::cycle;
      upgrade_txn = req.txn;
    end else if (unique_at == 0 && req.op == L2_READ_UNIQUE) begin
      unique_at = sfl_tb_log::cycle;
    end
  endfunction

  // -------------------------------------------------------------------------
  // Victim release against a snoop of the victim
  // -------------------------------------------------------------------------

  // One way is enabled and the L2 answers reads in 12 cycles. Line A is read
  // in E and is the only line of its set. A load of line B of the same set
  // misses, so A is the victim, and a SnpToShared or SnpToInvalid of A is
  // presented from 4 cycles before to 40 cycles after the load issues. The
  // L2 model fails the run when the Evict of A is presented while the snoop
  // is unanswered. A snoop that finds the release must be answered I without
  // data, and the test requires that case to be reached.
  task release_after_snoop();
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.latency = 12;
    start();
    cfg_init();
    apply_ways(0, 8'h01);
    for (int gap = GAP_FIRST; gap <= GAP_LAST; gap++) begin
      for (int kind = 0; kind < 2; kind++) begin
        l2_snp_op_e snoop_op = kind == 0 ? SNP_TO_SHARED : SNP_TO_INVALID;
        logic [41:0] a_line = fresh_line();
        logic [41:0] b_line = fresh_line(int'(a_line[6:0]));
        logic [41:0] own[$];
        sfl_tb_list_stimulus list = new();
        sfl_tb_op load;
        longint unsigned issue_at;
        longint unsigned snoop_at;
        longint unsigned began;
        int unsigned first = env.l2.answers.size();
        int index;
        bit sent = 0;
        string label = $sformatf("release after snoop: %s of A %0d cycles after the load of B issues, A %h, B %h",
                                 snoop_op.name(), gap, a_line, b_line);
        rounds++;

        // Read A in E
        own.push_back(a_line);
        warm_lines(0, own, 0);
        if (env.l2.dir(a_line).owner != 0)
          sfl_tb_log::error($sformatf("%s: A is not held in E before the round (owner %0d, sharers %b)", label,
                                      env.l2.dir(a_line).owner, env.l2.dir(a_line).sharers));

        // Miss on B, and snoop A around the miss
        watch_from(a_line);
        load = list.load({16'h0, b_line, 3'($urandom()), 3'b000}, SIZE_D, hold);
        start_list(0, list);
        issue_at = sfl_tb_log::cycle + 8;
        snoop_at = longint'(int'(issue_at) + gap);
        release_op(0, load, issue_at);
        began = sfl_tb_log::cycle;
        while (hart_busy(0) || !sent) begin
          if (!sent && sfl_tb_log::cycle >= snoop_at) sent = env.l2.inject(0, a_line, snoop_op, "victim line");
          tick();
          if (env.stopped) return;
          if (sfl_tb_log::cycle - began > ROUND_LIMIT) begin
            sfl_tb_log::error($sformatf("%s: the round did not finish within %0d cycles", label, ROUND_LIMIT));
            env.watchdog("a round did not finish");
            return;
          end
        end
        quiet();

        // Sort the round by the answer and the release
        index = answer_of(first, a_line);
        if (index < 0) begin
          sfl_tb_log::error($sformatf("%s: the snoop of A was not answered", label));
          continue;
        end
        begin
          sfl_tb_snoop_answer_t answer = env.l2.answers[index];
          longint unsigned presented = presented_at(0, a_line, began);
          string with_data = answer.has_data ? " with data" : "";
          string seen = {"answered ", answer.state.name(), with_data};
          string released = "no release of A";
          if (release_at != 0) released = $sformatf("%s of A presented in cycle %0d", release_kind.name(), release_at);
          if (release_at != 0 && release_at <= presented) begin
            events[$sformatf("snoop presented after the release of A, %s", seen)]++;
          end else if (release_at != 0 && release_at <= answer.cycle) begin
            events[$sformatf("release of A presented while the snoop was unanswered, %s", seen)]++;
          end else if (answer.state == MESI_I && !answer.has_data) begin
            if (release_at == 0)
              sfl_tb_log::error($sformatf("%s: answered I without data, and no WriteBack or Evict of A followed",
                                          label));
            else events["snoop of A answered I without data, release of A presented after the answer"]++;
          end else if (release_at != 0) begin
            events[$sformatf("%s, then %s of A", seen, release_kind.name())]++;
          end else begin
            events[$sformatf("%s, A not released", seen)]++;
          end
          sfl_tb_log::info($sformatf("%s: snoop presented in cycle %0d, %s in cycle %0d, %s", label, presented, seen,
                                     answer.cycle, released));
        end
      end
    end
    report_events("release after snoop");
    require("snoop of A answered I without data, release of A presented after the answer", "release after snoop");
    $display("MEASURE release after snoop: %0d releases presented before the answer of a snoop of their line",
             env.l2.release_order_violations);
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // CBO line operation against an Upgrade of its line
  // -------------------------------------------------------------------------

  // Line A is held in S. A store to line X, a CBO.FLUSH or CBO.INVAL of A and
  // a store to A are committed in that order. X is either owned, so that the
  // CBO starts at once, or in I, so that the CBO starts after the ReadUnique
  // of X (12 cycles in the L2). The data of the store to A is held and given
  // 0 to 10 or 0 to 32 cycles after the CBO commits, which moves the
  // ownership request of A across the start of the line operation. In half
  // of the rounds SnpToShared snoops of three other S lines come with that
  // data, which keeps the coherence port busy. The store to A asks with an
  // Upgrade when it finds A in S, and the line operation must then wait for
  // the Upgrade's response and release A from the granted state (WriteBack
  // for M, Evict for E). The requests of A must therefore be an Upgrade, the
  // release and a ReadUnique, or an Evict and a ReadUnique, and any other
  // order fails the round, among them an Upgrade sent after the release,
  // when A is in I. After the round the directory must record the L1 as
  // owner of A and a SnpToInvalid of A must return the data.
  task cbo_upgrade_race();
    logic [41:0] busy_lines[$];
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.latency = 12;
    start();
    cfg_init();
    apply_model(0, MODEL_TSO);
    for (int i = 0; i < 3; i++) begin
      busy_lines.push_back(fresh_line());
      share_line(busy_lines[i]);
    end
    for (int x_owned = 1; x_owned >= 0; x_owned--) begin
      for (int snooped = 0; snooped < 2; snooped++) begin
        for (int flush = 1; flush >= 0; flush--) begin
          for (int delay = 0; delay <= (x_owned != 0 ? 10 : 32); delay++) begin
            cbo_op_e cbo = flush != 0 ? CBO_FLUSH : CBO_INVAL;
            logic [41:0] a_line = fresh_line();
            logic [41:0] x_line = fresh_line();
            logic [41:0] own[$];
            logic [63:0] a_base = {16'h0, a_line, 6'h0};
            sfl_tb_list_stimulus list = new();
            sfl_tb_op a_store;
            int unsigned cbos_before = env.cores[0].cbos_done;
            int unsigned first;
            longint unsigned began;
            longint unsigned committed_at = 0;
            string x_state = "in I";
            string busy_port = "";
            string label;
            if (x_owned != 0) x_state = "owned";
            if (snooped != 0) busy_port = ", other lines snooped";
            label = $sformatf("cbo upgrade: X %s, %s of A, store data %0d cycles after the CBO commit%s, A %h, X %h",
                              x_state, cbo.name(), delay, busy_port, a_line, x_line);
            rounds++;

            // Hold A in S and, when asked, X in M
            share_line(a_line);
            if (x_owned != 0) begin
              own.push_back(x_line);
              warm_lines(0, own, 1);
            end

            // Commit the store to X, the CBO and the store to A, whose data waits
            watch_from(a_line);
            void'(list.store({16'h0, x_line, 3'($urandom()), 3'b000}, SIZE_D, 0, 0));
            void'(add_cbo(list, cbo, a_base + 64'($urandom_range(7) * 8), 0));
            a_store = list.store(a_base + 64'($urandom_range(7) * 8), SIZE_D, 0, hold);
            start_list(0, list);
            began = sfl_tb_log::cycle;
            while (committed_at == 0) begin
              tick();
              if (env.stopped) return;
              if (env.cores[0].cbos_done != cbos_before) committed_at = sfl_tb_log::cycle;
              else if (sfl_tb_log::cycle - began > COMMIT_WAIT) begin
                sfl_tb_log::error($sformatf("%s: the CBO did not commit within %0d cycles", label, COMMIT_WAIT));
                env.watchdog("a CBO did not commit");
                return;
              end
            end
            release_data(0, a_store, committed_at + longint'(delay));
            while (sfl_tb_log::cycle < committed_at + longint'(delay)) begin
              tick();
              if (env.stopped) return;
            end
            if (snooped != 0) foreach (busy_lines[i]) void'(env.l2.inject(0, busy_lines[i], SNP_TO_SHARED, "busy port"));
            finish_round(began, label);
            if (env.stopped) return;
            quiet();
            judge_cbo_round(a_line, label);

            // Take A back and check its owner
            first = env.l2.answers.size();
            if (env.l2.dir(a_line).owner != 0)
              sfl_tb_log::error($sformatf("%s: after the store to A the directory records owner %0d and sharers %b for A, not the L1",
                                          label, env.l2.dir(a_line).owner, env.l2.dir(a_line).sharers));
            began = sfl_tb_log::cycle;
            while (!env.l2.inject(0, a_line, SNP_TO_INVALID, "owner check")) tick();
            while (answer_of(first, a_line) < 0 && sfl_tb_log::cycle - began < 2000) tick();
            if (answer_of(first, a_line) < 0) begin
              sfl_tb_log::error($sformatf("%s: the SnpToInvalid of A was not answered", label));
            end else if (!env.l2.answers[answer_of(first, a_line)].has_data) begin
              sfl_tb_log::error($sformatf("%s: the SnpToInvalid of A after the store to A was answered without data",
                                          label));
            end
            quiet();
          end
        end
      end
    end
    report_events("cbo upgrade");
    require("Upgrade of A, then the release of A after its response", "cbo upgrade");
    require("release of A, then a ReadUnique of A", "cbo upgrade");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Writes under way beside the merges of other entries
  // -------------------------------------------------------------------------

  // TSO with one way enabled, WriteBack and Evict acknowledged after 150 to
  // 400 cycles and the request channel ready in 60% of cycles. Each round
  // pairs two entries in one drain offer. Entry E1 holds one partial word of
  // line P in bank b, in row 0 or 1, and entry E2 of line Q, another set of
  // the same way, holds a full word in bank b+1 and partial words in bank b
  // of both rows. The ReadUnique of P is kept in the L2 until the four
  // stores have been committed and then answered 0 to 7 cycles later, so
  // that E1 and E2 are offered together after the fill. The data cache
  // checks the end of every write under way with its own assertion, which
  // fails the run. No snoops are sent, so that only the drain is tested.
  task write_under_way_merge();
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.cores[0].keep_retired = 0;
    env.l2.knobs.req_stall_pct = 40;
    start();
    cfg_init();
    apply_model(0, MODEL_TSO);
    apply_ways(0, 8'h01);
    random_acks = 1;
    ack_min = 150;
    ack_max = 400;
    for (int row = 0; row < 2; row++) begin
      for (int bank = 0; bank < 4; bank++) begin
        for (int delay = 0; delay < 8; delay++) begin
          logic [41:0] p_line = fresh_line();
          logic [41:0] q_line = fresh_line();
          logic [41:0] own[$];
          logic [63:0] p_base = {16'h0, p_line, 6'h0};
          logic [63:0] q_base = {16'h0, q_line, 6'h0};
          int unsigned p_word = bank + 4 * row;
          sfl_tb_list_stimulus list = new();
          sfl_tb_l2_txn fill;
          int unsigned stores_before;
          longint unsigned began;
          longint unsigned committed_at = 0;
          string label = $sformatf("write under way: E1 word %0d of P %h, E2 words %0d, %0d and %0d of Q %h, fill of P %0d cycles after the stores",
                                   p_word, p_line, (bank + 1) % 4, bank, bank + 4, q_line, delay);
          rounds++;
          sfl_tb_log::info(label);

          // Own Q, then commit a partial word of P and three words of Q
          own.push_back(q_line);
          warm_lines(0, own, 1);
          stores_before = env.cores[0].committed_stores;
          void'(list.store(p_base + 64'(8 * p_word + 4), SIZE_W, 0, 0));
          void'(list.store(q_base + 64'(8 * ((bank + 1) % 4)), SIZE_D, 0, 0));
          void'(list.store(q_base + 64'(8 * bank + 4), SIZE_W, 0, 0));
          void'(list.store(q_base + 64'(8 * (bank + 4) + 4), SIZE_W, 0, 0));
          start_list(0, list);
          began = sfl_tb_log::cycle;

          // Keep the fill of P until every store is committed, then let it go
          hold_fill(0, p_line, label, fill);
          if (env.stopped) return;
          while (committed_at == 0) begin
            if (env.cores[0].committed_stores - stores_before == 4) begin
              committed_at = sfl_tb_log::cycle;
              break;
            end
            tick();
            if (env.stopped) return;
            if (sfl_tb_log::cycle - began > COMMIT_WAIT) begin
              sfl_tb_log::error($sformatf("%s: the stores did not commit within %0d cycles", label, COMMIT_WAIT));
              env.watchdog("the stores did not commit");
              return;
            end
          end
          if (fill != null) fill.eligible = committed_at + longint'(delay);
          finish_round(began, label);
          if (env.stopped) return;
          quiet();
        end
      end
    end
    sfl_tb_log::info($sformatf("write under way: %0d rounds done in cycle %0d", rounds, sfl_tb_log::cycle));
    random_acks = 0;
    env.l2.knobs.ack_latency = 30;
    finish_run();
  endtask

  // Check the requests of A against the orders that the line operation allows
  function void judge_cbo_round(logic [41:0] a_line, string label);
    string released = "none";
    string upgrade = "none";
    string read_unique = "none";
    string request_list = "";
    string seen;
    int release_index = -1;
    int unique_index = -1;
    int upgrades = 0;
    mesi_e held = MESI_S;
    l2_req_op_e expected_release;
    foreach (line_requests[i]) begin
      request_list = {request_list, i == 0 ? "" : ", ", $sformatf("%s in cycle %0d", line_requests[i].op.name(),
                                                         line_requests[i].cycle)};
      if (release_index < 0 && line_requests[i].op inside {L2_WRITEBACK, L2_EVICT}) release_index = i;
      if (release_index >= 0 && unique_index < 0 && line_requests[i].op == L2_READ_UNIQUE) unique_index = i;
      if (line_requests[i].op == L2_UPGRADE) upgrades++;
    end
    if (request_list == "") request_list = "none";
    if (release_at != 0) released = $sformatf("%s in cycle %0d", release_kind.name(), release_at);
    if (upgrade_at != 0) begin
      string answer = upgrade_data ? "data" : "a grant";
      upgrade = $sformatf("in cycle %0d, answered in cycle %0d with %s %s", upgrade_at, upgrade_done_at, answer,
                          upgrade_grant.name());
    end
    if (unique_at != 0) read_unique = $sformatf("in cycle %0d", unique_at);
    seen = $sformatf("release %s, Upgrade %s, ReadUnique %s", released, upgrade, read_unique);
    sfl_tb_log::info($sformatf("%s: %s; requests of A: %s", label, seen, request_list));
    if (release_index < 0) begin
      sfl_tb_log::error($sformatf("%s: the CBO of A, which was held in S, sent no WriteBack or Evict", label));
      return;
    end

    // Allow at most one Upgrade, and only while A is still in S ahead of the release
    if (upgrade_at != 0 && upgrade_at > release_at) begin
      sfl_tb_log::error($sformatf("%s: Upgrade of A presented in cycle %0d after the %s of A in cycle %0d, while the L1 held A in I (requests of A: %s)",
                                  label, upgrade_at, release_kind.name(), release_at, request_list));
      events["Upgrade of A after the release of A"]++;
      return;
    end
    if (upgrades > 1) begin
      sfl_tb_log::error($sformatf("%s: %0d Upgrades of A (requests of A: %s)", label, upgrades, request_list));
      return;
    end
    if (release_index > (upgrade_at != 0 ? 1 : 0)) begin
      sfl_tb_log::error($sformatf("%s: A, held in S, was asked for with another request ahead of the release (requests of A: %s)",
                                  label, request_list));
      return;
    end

    // Release only after the Upgrade's response, from the state it left
    if (upgrade_at != 0) begin
      if (upgrade_done_at == 0 || release_at <= upgrade_done_at) begin
        sfl_tb_log::error($sformatf("%s: the line operation released A while the Upgrade of A was outstanding (%s)",
                                    label, seen));
        events["release of A while its Upgrade was outstanding"]++;
        return;
      end
      if (!upgrade_error) held = upgrade_grant;
    end
    expected_release = held == MESI_M ? L2_WRITEBACK : L2_EVICT;
    if (!(held inside {MESI_M, MESI_E, MESI_S}) || release_kind != expected_release)
      sfl_tb_log::error($sformatf("%s: the line operation did not act on the state %s that the L1 held (%s)", label,
                                  held.name(), seen));

    // The store to A writes after the line operation, so it asks for A again from I
    if (unique_index != release_index + 1) begin
      sfl_tb_log::error($sformatf("%s: no ReadUnique of A followed the release as the next request of A (requests of A: %s)",
                                  label, request_list));
      return;
    end
    if (upgrade_at != 0) events["Upgrade of A, then the release of A after its response"]++;
    else events["release of A, then a ReadUnique of A"]++;
  endfunction
endclass
