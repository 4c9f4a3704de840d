// Coherence port fault cases

class sfl_tb_coh_fault_tests extends sfl_tb_mshr_tests;
  localparam int GAP_FIRST = -4;
  localparam int GAP_LAST = 40;

  // Requests of the watched line at the port of hart 0, by the cycle each was first presented
  logic [41:0] watched;
  bit request_waiting;
  longint unsigned release_at;
  l2_req_op_e release_kind;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
    next_line = 42'h3b0_0000;
  endfunction

  task run_coh_faults();
    case (name)
      "release_after_snoop": release_after_snoop();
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
  endfunction

  function void watch_line();
    virtual sfl_lsu_if vif = harts[0];
    l2_req_t req = vif.l2_req;
    bit first = vif.l2_req_valid === 1'b1 && !request_waiting;
    request_waiting = vif.l2_req_valid === 1'b1 && vif.l2_req_ready !== 1'b1;
    if (vif.rst_n !== 1'b1 || !first || req.addr != watched) return;
    if (release_at == 0 && (req.op == L2_EVICT || (req.op == L2_WRITEBACK && !req.beat))) begin
      release_at = sfl_tb_log::cycle;
      release_kind = req.op;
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
endclass
