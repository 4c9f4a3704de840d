// Misses beside releases and atomics

typedef struct {
  longint unsigned sent;
  longint unsigned acked;
} sfl_tb_release_window_t;

typedef struct {
  longint unsigned cycle;
  l2_req_op_e      op;
} sfl_tb_read_seen_t;

class sfl_tb_mshr_tests extends sfl_tb_holdoff_tests;
  localparam int unsigned ROUND_LIMIT = 5000;
  localparam int unsigned RELEASE_WAIT = 1500;
  localparam longint unsigned LOAD_LEAD = 12;
  // A read later than this after the acknowledge is taken as a new miss, not one that waited
  localparam longint unsigned READ_AFTER_ACK = 100;

  // Doubleword of the round's AMO, which the loads of its line leave alone
  int unsigned amo_word;

  // Acknowledge latency drawn for every release while random_acks is set
  bit random_acks;
  int unsigned ack_min = 1;
  int unsigned ack_max = 300;

  // Releases and reads seen at the L2 port of hart 0
  longint unsigned release_sent[int];
  logic [41:0] release_of[int];
  sfl_tb_release_window_t windows[logic [41:0]][$];
  sfl_tb_read_seen_t reads_seen[logic [41:0]][$];

  // Commit cycle of every op in the core's retired list, which stores do not record
  longint unsigned retire_cycles[$];

  // Case counts
  int unsigned events[string];
  int unsigned longest_read_wait;
  int unsigned longest_atomic;
  string longest_atomic_case = "none";

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
    next_line = 42'h3e0_0000;
  endfunction

  task run_mshr();
    case (name)
      "mshr_release_reuse": release_reuse();
      "mshr_amo_same_cycle": amo_same_cycle();
      "mshr_release_random": release_random();
      "mshr_sb_one_way": sb_one_way();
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
    if (random_acks) env.l2.knobs.ack_latency = $urandom_range(ack_min, ack_max);
    super.tick();
    track_port();
  endtask

  function void track_port();
    sfl_tb_l2_port port = env.l2.ports[0];
    virtual sfl_lsu_if vif = harts[0];
    int closed[$];

    // Open a window for every new release and close it at its acknowledge
    foreach (port.release_line[id]) begin
      if (release_sent.exists(id) && release_of[id] == port.release_line[id]) continue;
      release_sent[id] = sfl_tb_log::cycle;
      release_of[id] = port.release_line[id];
    end
    foreach (release_sent[id])
      if (!port.release_line.exists(id) || port.release_line[id] != release_of[id]) closed.push_back(id);
    foreach (closed[i]) begin
      sfl_tb_release_window_t window = '{sent: release_sent[closed[i]], acked: sfl_tb_log::cycle};
      windows[release_of[closed[i]]].push_back(window);
      release_sent.delete(closed[i]);
      release_of.delete(closed[i]);
    end

    // Stamp the ops retired in this cycle
    while (retire_cycles.size() < env.cores[0].retired_ops.size()) retire_cycles.push_back(sfl_tb_log::cycle);

    // Note every read request
    if (vif.rst_n === 1'b1 && vif.l2_req_valid === 1'b1 && vif.l2_req_ready === 1'b1 &&
        vif.l2_req.op inside {L2_READ_SHARED, L2_READ_UNIQUE, L2_UPGRADE}) begin
      sfl_tb_read_seen_t read = '{cycle: sfl_tb_log::cycle, op: vif.l2_req.op};
      reads_seen[vif.l2_req.addr].push_back(read);
    end
  endfunction

  // Window of the line's release that was outstanding in a cycle, as its index, or -1
  function int window_at(logic [41:0] line, longint unsigned cycle, output sfl_tb_release_window_t window);
    window = '{sent: 0, acked: 0};
    if (windows.exists(line))
      foreach (windows[line][i])
        if (windows[line][i].sent <= cycle && cycle < windows[line][i].acked) begin
          window = windows[line][i];
          return i;
        end
    foreach (release_sent[id])
      if (release_of[id] == line && release_sent[id] <= cycle) begin
        window = '{sent: release_sent[id], acked: 64'hffff_ffff_ffff};
        return 1 << 30;
      end
    return -1;
  endfunction

  // First read of a line at or after a cycle, or 0
  function longint unsigned read_after(logic [41:0] line, longint unsigned cycle);
    if (!reads_seen.exists(line)) return 0;
    foreach (reads_seen[line][i]) if (reads_seen[line][i].cycle >= cycle) return reads_seen[line][i].cycle;
    return 0;
  endfunction

  // Count the retired ops presented while their line's release was outstanding, then forget them
  function void score_ops();
    longint unsigned loads_at[string];
    int unsigned scored_windows[string];
    foreach (env.cores[0].retired_ops[i]) begin
      sfl_tb_op op = env.cores[0].retired_ops[i];
      logic [41:0] line = op.pa[47:6];
      longint unsigned presented;
      sfl_tb_release_window_t window;
      int index;
      string key;
      if (op.killed || op.faulted) continue;
      case (op.mtype)
        MOP_LOAD: presented = op.addr_issue_cycle;
        MOP_STORE: presented = i < retire_cycles.size() ? retire_cycles[i] : 0;
        MOP_AMO, MOP_LR, MOP_SC: presented = op.sq_commit_cycle;
        default: continue;
      endcase
      if (presented == 0) continue;
      index = window_at(line, presented, window);
      if (index < 0) continue;
      key = $sformatf("%h %0d", line, index);

      // Loads and atomics must have waited for the acknowledge, stores only committed
      case (op.mtype)
        MOP_LOAD: begin
          if (op.done_cycle < window.acked) continue;
          events["load issued during a release of its line, result after the acknowledge"]++;
          if (loads_at.exists(key) && loads_at[key] == presented)
            events["two loads of the line issued in one cycle during its release"]++;
          loads_at[key] = presented;
        end
        MOP_STORE: events["store committed during a release of its line"]++;
        default: begin
          if (op.done_cycle < window.acked) continue;
          events["AMO, LR or SC committed during a release of its line, result after the acknowledge"]++;
        end
      endcase

      // Time the line's next read from the acknowledge
      if (!scored_windows.exists(key)) begin
        longint unsigned read = read_after(line, window.sent);
        scored_windows[key] = 1;
        if (read != 0 && read >= window.acked && read - window.acked <= READ_AFTER_ACK) begin
          events["read of a line that waited for its release's acknowledge"]++;
          if (int'(read - window.acked) > int'(longest_read_wait)) longest_read_wait = int'(read - window.acked);
        end
      end
    end
    forget_retired();
  endfunction

  function void forget_retired();
    env.cores[0].retired_ops.delete();
    retire_cycles.delete();
  endfunction

  function void note_atomic(sfl_tb_op op, string label);
    int unsigned took;
    if (op == null || !op.done || !op.sq_committed) return;
    took = int'(op.done_cycle - op.sq_commit_cycle);
    if (took > longest_atomic) begin
      longest_atomic = took;
      longest_atomic_case = label;
    end
  endfunction

  function void require(string event_name, string what);
    if (!events.exists(event_name) || events[event_name] == 0)
      sfl_tb_log::error($sformatf("%s: the case was never reached: %s", what, event_name));
  endfunction

  function void report_events(string what);
    foreach (events[e]) sfl_tb_log::info($sformatf("%s: %0d x %s", what, events[e], e));
    $display("MEASURE %s: longest wait of a read after its line's release acknowledge %0d cycles, longest AMO commit to result %0d cycles (%s)",
             what, longest_read_wait, longest_atomic, longest_atomic_case);
  endfunction

  // Step until hart 0 is idle, within the round limit
  task finish_round(longint unsigned began, string label);
    while (hart_busy(0)) begin
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle - began > ROUND_LIMIT) begin
        sfl_tb_log::error($sformatf("%s: the round did not finish within %0d cycles", label, ROUND_LIMIT));
        env.watchdog("a round did not finish");
        return;
      end
    end
  endtask

  // -------------------------------------------------------------------------
  // Miss on a line at once after its release
  // -------------------------------------------------------------------------

  // A dirty line X leaves the L1 by CBO.FLUSH, CBO.CLEAN, a load or a store
  // that takes its way with one or two ways enabled. Two loads of X (one per
  // load pipe), a store and an AMO of X are held until the WriteBack reaches
  // the L2 and then issued 1 to 4 cycles later, so their misses meet the
  // outstanding release. On even rounds the AMO comes first in program
  // order, so it can commit during the release, and the store comes last.
  // On odd rounds the store comes first and commits during the release, and
  // the AMO follows the loads.
  // Acknowledges come after 150 to 400 cycles, at random per release, or
  // after one value of 1 to 16 cycles swept over the rounds, so that some
  // acknowledges meet the reuse misses as they arrive. In the rounds with
  // long acknowledges a snoop of X is presented 0 to 12 cycles after the
  // reuse ops issue, while their misses wait, and must be answered within
  // the bound. With one way and short acknowledges a load takes X out
  // instead of a store, because two store buffer lines in one way then
  // take the way from each other without end (mshr_sb_one_way).
  task release_reuse();
    int unsigned rounds_per_pass = 12;
    logic [7:0] way_masks[4] = '{8'h01, 8'h01, 8'h03, 8'h03};
    mem_model_e models[4] = '{MODEL_RVWMO, MODEL_TSO, MODEL_TSO, MODEL_RVWMO};
    void'($value$plusargs("MSHR_ROUNDS=%d", rounds_per_pass));
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    start();
    cfg_init();
    for (int pass = 0; pass < 4; pass++) begin
      int unsigned ways = way_masks[pass] == 8'h01 ? 1 : 2;
      apply_model(0, models[pass]);
      apply_ways(0, way_masks[pass]);
      sfl_tb_log::info($sformatf("release reuse: pass %0d, %s, %0d way(s) enabled", pass, models[pass].name(), ways));
      for (int round = 0; round < int'(rounds_per_pass); round++) begin
        int kind = (round + pass) % 4;
        logic [41:0] x_line = fresh_line();
        logic [41:0] conflicts[$];
        logic [41:0] own[$];
        sfl_tb_list_stimulus list = new();
        sfl_tb_op held[$];
        sfl_tb_op atomic;
        sfl_tb_op loads[$];
        logic [63:0] base = {16'h0, x_line, 6'h0};
        int unsigned offset = 1 + (round + int'(seed)) % 4;
        bit snoop_x = round % 3 != 1;
        int unsigned snoop_delay = 4 * ((round / 3 + pass) % 4);
        longint unsigned snoop_at = 0;
        bit amo_first = round % 2 == 0;
        longint unsigned began;
        longint unsigned seen_at = 0;
        string label;
        string kinds[4] = '{"CBO.FLUSH", "CBO.CLEAN", "load to its set", "store to its set"};
        rounds++;

        // Choose the acknowledge latency, long at random or one short value swept over the rounds
        random_acks = round % 3 != 1;
        ack_min = random_acks ? 150 : 1 + (round / 3 * 4 + pass * 3 + int'(seed)) % 16;
        ack_max = random_acks ? 400 : ack_min;
        env.l2.knobs.ack_latency = $urandom_range(ack_min, ack_max);
        label = $sformatf("release reuse pass %0d round %0d: %s of line %h, acknowledge after %0d to %0d cycles, reuse %0d cycles after the WriteBack, %s first",
                          pass, round, kinds[kind], x_line, ack_min, ack_max, offset,
                          amo_first ? "AMO" : "store");

        // Make X dirty, then queue what takes it out and the held reuse of X
        own.push_back(x_line);
        warm_lines(0, own, 1);
        for (int c = 0; c < int'(ways); c++) conflicts.push_back(fresh_line(int'(x_line[6:0])));
        if (kind == 3 && ways == 1 && !random_acks) kind = 2;
        case (kind)
          0: void'(add_cbo(list, CBO_FLUSH, base + 64'($urandom_range(7) * 8), 0));
          1: void'(add_cbo(list, CBO_CLEAN, base + 64'($urandom_range(7) * 8), 0));
          2: foreach (conflicts[c]) void'(list.load({16'h0, conflicts[c], 6'h0}, SIZE_D, 0));
          default: foreach (conflicts[c]) void'(list.store({16'h0, conflicts[c], 6'h8}, SIZE_D, 0, 0));
        endcase
        if (amo_first) begin
          atomic = add_amo(list, amo_op_e'($urandom_range(8)), base + 64'h10, SIZE_D, sfl_tb_random::word(), 0, 0,
                           hold);
          atomic.data_delay = 0;
          held.push_back(atomic);
        end else begin
          held.push_back(list.store(base + 64'h28, SIZE_W, hold, 0));
        end
        loads.push_back(list.load(base + 64'h10, SIZE_D, hold));
        loads.push_back(list.load(base + 64'h28, SIZE_W, hold));
        foreach (loads[i]) held.push_back(loads[i]);
        if (amo_first) begin
          held.push_back(list.store(base + 64'h28, SIZE_W, hold, 0));
        end else begin
          atomic = add_amo(list, amo_op_e'($urandom_range(8)), base + 64'h10, SIZE_D, sfl_tb_random::word(), 0, 0,
                           hold);
          atomic.data_delay = 0;
          held.push_back(atomic);
        end
        held.push_back(list.load(base + 64'h10, SIZE_D, hold));
        start_list(0, list);
        began = sfl_tb_log::cycle;

        // Issue the held ops once the release of X reaches the L2
        while (seen_at == 0) begin
          tick();
          if (env.stopped) return;
          if (env.l2.ports[0].releasing(x_line)) begin
            seen_at = sfl_tb_log::cycle;
            foreach (held[i]) release_op(0, held[i], seen_at + offset);
            if (snoop_x) snoop_at = seen_at + offset + snoop_delay;
          end else if (sfl_tb_log::cycle - began > RELEASE_WAIT) begin
            // Only the CBOs must release X, because the victim way of a miss is the cache's own choice
            if (kind < 2)
              sfl_tb_log::error($sformatf("%s: no WriteBack or Evict of X within %0d cycles", label, RELEASE_WAIT));
            else events["capacity round in which X stayed"]++;
            seen_at = sfl_tb_log::cycle;
            foreach (held[i]) release_op(0, held[i], seen_at + 1);
          end
        end

        // Snoop X while its reuse waits for the acknowledge
        while (snoop_at != 0 && hart_busy(0)) begin
          if (sfl_tb_log::cycle >= snoop_at && env.l2.ports[0].releasing(x_line)) begin
            if (env.l2.inject(0, x_line, round % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED, "line being released")) begin
              events["snoop of a line presented while its release was outstanding"]++;
              snoop_at = 0;
            end
          end else if (!env.l2.ports[0].releasing(x_line)) begin
            snoop_at = 0;
          end
          if (snoop_at != 0) tick();
          if (env.stopped) return;
        end
        finish_round(began, label);
        if (env.stopped) return;
        quiet();
        note_atomic(retired_op(0, atomic), label);
        score_ops();
        sfl_tb_log::info($sformatf("%s: done in %0d cycles", label, sfl_tb_log::cycle - began));
      end
    end
    random_acks = 0;
    report_events("release reuse");
    require("load issued during a release of its line, result after the acknowledge", "release reuse");
    require("two loads of the line issued in one cycle during its release", "release reuse");
    require("AMO, LR or SC committed during a release of its line, result after the acknowledge", "release reuse");
    require("store committed during a release of its line", "release reuse");
    require("read of a line that waited for its release's acknowledge", "release reuse");
    require("snoop of a line presented while its release was outstanding", "release reuse");
    begin
      int unsigned first = 0;
      void'(check_round(first, 0, "release reuse"));
    end
    report("snoops of lines being released");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // AMO and load misses of one line in one cycle
  // -------------------------------------------------------------------------

  function int unsigned other_word();
    return (amo_word + 1 + $urandom_range(6)) % 8;
  endfunction

  // Cycles from an op's address issue to its line's first read, in an idle L1
  task calibrate(bit atomic_op, output int unsigned delay);
    logic [41:0] line = fresh_line();
    sfl_tb_list_stimulus list = new();
    sfl_tb_op op;
    longint unsigned began = sfl_tb_log::cycle;
    longint unsigned read;
    if (atomic_op) op = add_amo(list, AMO_ADD, {16'h0, line, 6'h0}, SIZE_D, 64'h1, 0, 0, 0);
    else op = list.load({16'h0, line, 6'h0}, SIZE_D, 0);
    start_list(0, list);
    finish_round(began, "calibration");
    quiet();
    op = retired_op(0, op);
    read = read_after(line, began);
    delay = 0;
    if (op == null || read == 0) begin
      sfl_tb_log::error($sformatf("calibration: no %s read of line %h", atomic_op ? "AMO" : "load", line));
      return;
    end
    delay = int'(read) - int'(op.addr_issue_cycle);
    forget_retired();
  endtask

  // Line X is absent. Cold loads of other lines fill the MSHRs up to one or two
  // below the limit of 4 or 12, and their fills are held until X has been read.
  // Once they hold their MSHRs an AMO of X is issued, and one load of another
  // doubleword of X is issued so that its miss reaches the MSHRs from 12 cycles
  // before to 3 cycles after the AMO's miss, or two loads (both pipes) from 3
  // cycles before to 3 after, or a stream of eight loads one a cycle from 4
  // cycles before. That cycle is worked out from the calibrated delays from the
  // address issue of an AMO and of a load to their reads in an idle L1, because
  // the miss itself is not seen at the ports. The test also reports, by offset,
  // whether the first read of X was ReadShared or ReadUnique. In the last round
  // of each group the loads go to other cold lines on both pipes, so the AMO
  // competes for an MSHR. Under TSO an AMO holds younger loads, so the loads of
  // X miss only after it and the background loads hold no MSHR. Those rounds,
  // one per shape, check progress and data only.
  task amo_same_cycle();
    int unsigned amo_delay;
    int unsigned load_delay;
    int unsigned limits[2] = '{4, 12};
    mem_model_e models[2] = '{MODEL_RVWMO, MODEL_TSO};
    int unsigned reached[string];
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.req_stall_pct = 0;
    start();
    cfg_init();
    apply_model(0, MODEL_RVWMO);
    calibrate(1, amo_delay);
    calibrate(0, load_delay);
    sfl_tb_log::info($sformatf("same cycle: AMO address issue to read %0d cycles, load address issue to read %0d cycles", amo_delay,
                               load_delay));
    if (env.stopped) return;
    foreach (models[m]) begin
      apply_model(0, models[m]);
      foreach (limits[l]) begin
        lsu_cfg_t value = cfg[0].active();
        value.mshr_limit = MSHR_LIMIT_W'(limits[l] < cfg[0].build_mshr ? limits[l] : cfg[0].build_mshr);
        apply(0, value);
        for (int busy_gap = 1; busy_gap <= 2; busy_gap++) begin
          for (int shape = 0; shape < 4; shape++) begin
            for (int offset = -12; offset <= 3; offset++) begin
              logic [41:0] x_line = fresh_line();
              logic [41:0] background[$];
              logic [41:0] others[$];
              sfl_tb_list_stimulus list = new();
              sfl_tb_l2_txn fills[$];
              sfl_tb_op atomic;
              sfl_tb_op loads[$];
              logic [63:0] base = {16'h0, x_line, 6'h0};
              int unsigned busy = int'(value.mshr_limit) - busy_gap;
              longint unsigned amo_at;
              longint unsigned began;
              longint unsigned issue_at;
              bit own_line = shape != 3;
              string shapes[4] = '{"one load", "two loads", "eight loads", "loads of other lines"};
              string label = $sformatf("same cycle: %s, MSHR limit %0d with %0d busy, %s %0d cycles from the AMO miss",
                                       models[m].name(), value.mshr_limit, busy, shapes[shape], offset);
              if (offset != 0 && (m != 0 || shape >= 2 || (shape == 1 && offset < -3))) continue;
              rounds++;
              amo_word = $urandom_range(7);

              // AMO first, then the younger background misses, then the loads of X on other words
              atomic = add_amo(list, amo_op_e'($urandom_range(8)), base + 64'(8 * amo_word), SIZE_D,
                               sfl_tb_random::word(), 0, 0, hold);
              atomic.data_delay = 0;
              for (int b = 0; b < busy; b++) begin
                background.push_back(fresh_line());
                void'(list.load({16'h0, background[b], 6'h0}, SIZE_D, 0));
              end
              case (shape)
                0: loads.push_back(list.load(base + 64'(8 * other_word()), SIZE_D, hold));
                1: repeat (2) loads.push_back(list.load(base + 64'(8 * other_word()), SIZE_D, hold));
                2: repeat (8) loads.push_back(list.load(base + 64'(8 * other_word()), SIZE_D, hold));
                default: begin
                  repeat (8) others.push_back(fresh_line());
                  foreach (others[o]) loads.push_back(list.load({16'h0, others[o], 6'h0}, SIZE_D, hold));
                end
              endcase
              start_list(0, list);
              began = sfl_tb_log::cycle;

              // Hold the background fills in the L2 under RVWMO, where the loads are not held behind the AMO
              if (models[m] == MODEL_RVWMO && busy != 0) begin
                hold_fills(0, background, label, fills);
                if (env.stopped) return;
              end

              // Issue the AMO once the background misses hold their MSHRs, and the loads around its miss
              amo_at = sfl_tb_log::cycle + LOAD_LEAD;
              release_op(0, atomic, amo_at);
              issue_at = longint'(int'(amo_at) + int'(amo_delay) - int'(load_delay) + offset);
              if (shape == 2) issue_at -= 4;
              if (issue_at <= sfl_tb_log::cycle) issue_at = sfl_tb_log::cycle + 1;
              foreach (loads[i]) release_op(0, loads[i], shape == 2 ? issue_at + longint'(i) : issue_at);

              // Let the background fills go once X has been read, or after 200 cycles
              while (hart_busy(0)) begin
                tick();
                if (env.stopped) return;
                if (fills.size() != 0 && (read_after(x_line, began) != 0 || sfl_tb_log::cycle - began > 200)) begin
                  foreach (fills[f]) if (fills[f] != null) fills[f].eligible = sfl_tb_log::cycle;
                  fills.delete();
                end
                if (sfl_tb_log::cycle - began > ROUND_LIMIT) begin
                  sfl_tb_log::error($sformatf("%s: the round did not finish within %0d cycles", label, ROUND_LIMIT));
                  env.watchdog("a round did not finish");
                  return;
                end
              end
              foreach (fills[f]) if (fills[f] != null) fills[f].eligible = sfl_tb_log::cycle;
              quiet();

              // Work out when the load misses of X reached the MSHRs against the AMO's miss
              atomic = retired_op(0, atomic);
              if (atomic == null || !atomic.done) begin
                sfl_tb_log::error($sformatf("%s: the AMO gave no result", label));
              end else begin
                int amo_miss = int'(atomic.addr_issue_cycle) + int'(amo_delay);
                string first_read = "none";
                string mode = m == 0 ? "RVWMO" : "TSO";
                string key;
                note_atomic(atomic, label);
                if (reads_seen.exists(x_line) && reads_seen[x_line].size() != 0)
                  first_read = reads_seen[x_line][0].op.name();
                foreach (loads[i]) begin
                  sfl_tb_op load = retired_op(0, loads[i]);
                  int gap;
                  if (load == null || !own_line || m != 0) continue;
                  gap = int'(load.addr_issue_cycle) + int'(load_delay) - amo_miss;
                  key = $sformatf("%s: load miss %0d cycles from the AMO miss", mode, gap);
                  reached[key]++;
                  key = $sformatf("%s AMO and load miss of one line in one cycle", mode);
                  if (gap == 0) events[key]++;
                end
                key = m == 0 && own_line ? $sformatf("%s: first read of X %s with loads %0d cycles from the AMO miss", mode, first_read, offset) :
                      $sformatf("%s: first read of X %s", mode, first_read);
                reached[key]++;
                sfl_tb_log::info($sformatf("%s: AMO committed in cycle %0d, result %0d cycles later, first read %s, %0d reads of X",
                                           label, atomic.sq_commit_cycle, atomic.done_cycle - atomic.sq_commit_cycle,
                                           first_read, reads_seen.exists(x_line) ? reads_seen[x_line].size() : 0));
              end
              forget_retired();
            end
          end
        end
      end
    end
    foreach (reached[r]) sfl_tb_log::info($sformatf("same cycle: %s in %0d cases", r, reached[r]));
    report_events("AMO and loads of one line");
    require("RVWMO AMO and load miss of one line in one cycle", "same cycle");
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Random traffic on a few sets with long release acknowledges
  // -------------------------------------------------------------------------

  // Sixteen lines in four sets with two ways enabled and an MSHR limit of 4,
  // so most misses evict a line that another op then misses on. Every
  // release gets its own acknowledge latency of 1 to 400 cycles, and the
  // snoop injector aims mostly at lines being released.
  task release_random();
    logic [41:0] lines[$];
    int unsigned ops = 800;
    void'($value$plusargs("MSHR_OPS=%d", ops));
    new_env();
    for (int s = 0; s < 4; s++) for (int k = 0; k < 4; k++) lines.push_back(42'h3f0_0000 + 42'(s * 9 + k * 128));
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = 3;
    env.l2.knobs.snoop_writeback_weight = 6;
    env.cores[0].knobs.sc_strict = 0;
    env.cores[0].keep_retired = 1;
    start();
    cfg_init();
    begin
      lsu_cfg_t value = cfg[0].active();
      value.mshr_limit = MSHR_LIMIT_W'(4);
      value.way_enable = 8'h0c;
      apply(0, value);
    end
    random_acks = 1;
    ack_min = 1;
    ack_max = 400;
    for (int pass = 0; pass < 2; pass++) begin
      sfl_tb_list_stimulus list = new();
      longint unsigned began = sfl_tb_log::cycle;
      apply_model(0, pass == 0 ? MODEL_RVWMO : MODEL_TSO);
      for (int k = 0; k < int'(ops); k++) begin
        logic [63:0] word = {16'h0, lines[$urandom_range(lines.size() - 1)], 3'($urandom()), 3'b000};
        int pick = $urandom_range(99);
        if (pick < 45) void'(list.load(word, SIZE_D));
        else if (pick < 65) void'(list.store(word, mem_size_e'($urandom_range(3))));
        else if (pick < 77)
          void'(add_amo(list, amo_op_e'($urandom_range(8)), word, SIZE_D, sfl_tb_random::word(), $urandom_range(1),
                        $urandom_range(1)));
        else if (pick < 83) begin
          void'(add_lr(list, word, SIZE_D));
          void'(add_sc(list, word, SIZE_D, sfl_tb_random::word()));
        end
        else if (pick < 93) void'(add_cbo(list, cbo_op_e'($urandom_range(1)), word));
        else void'(add_prefetch(list, word, $urandom_range(1)));
      end
      start_list(0, list);
      while (hart_busy(0)) begin
        tick();
        if (env.stopped) return;
        if (env.cores[0].retired_ops.size() > 400) score_ops();
        if (sfl_tb_log::cycle - began > 100 * ops) begin
          env.watchdog($sformatf("pass %0d did not finish within %0d cycles", pass, 100 * ops));
          return;
        end
      end
      quiet();
      score_ops();
      sfl_tb_log::info($sformatf("release random: pass %0d done in cycle %0d, %0d AMO results, SC %0d succeeded and %0d failed, %0d CBOs",
                                 pass, sfl_tb_log::cycle, env.cores[0].amo_results, env.cores[0].sc_results[0],
                                 env.cores[0].sc_results[1], env.cores[0].cbos_done));
    end
    random_acks = 0;
    begin
      int unsigned first = 0;
      void'(check_round(first, 0, "release random"));
    end
    report_events("release random");
    require("load issued during a release of its line, result after the acknowledge", "release random");
    require("AMO, LR or SC committed during a release of its line, result after the acknowledge", "release random");
    require("read of a line that waited for its release's acknowledge", "release random");
    report("random traffic with long release acknowledges");
    finish_run();
  endtask
  // -------------------------------------------------------------------------
  // Two store buffer lines in one way
  // -------------------------------------------------------------------------

  // One way is enabled. Line A is dirty, and a store to line B of the same
  // set is committed, whose miss evicts A. A store to A follows, either
  // committed at once behind it or held until the WriteBack of A reaches
  // the L2 and issued in the next cycle, so that its miss meets the release.
  // Acknowledges come after 1 to 24 cycles by round. Both entries must
  // write their stores, so the L2 channels must go quiet within the round
  // limit, and the test reports the most owner requests of the two lines in
  // a round.
  task sb_one_way();
    int unsigned most_reads = 0;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    start();
    cfg_init();
    apply_ways(0, 8'h01);
    for (int pass = 0; pass < 2; pass++) begin
      apply_model(0, pass == 0 ? MODEL_RVWMO : MODEL_TSO);
      for (int step = 0; step < 48; step++) begin
        int unsigned latency = 1 + step / 2;
        bit after_release = step % 2 == 1;
        logic [41:0] a_line = fresh_line();
        logic [41:0] b_line = fresh_line(int'(a_line[6:0]));
        logic [41:0] own[$];
        sfl_tb_list_stimulus list = new();
        sfl_tb_op a_store;
        longint unsigned began;
        longint unsigned quiet_since;
        int unsigned reads;
        string label = $sformatf("one way: %s, acknowledge after %0d cycles, store to A %s, A %h, B %h",
                                 pass == 0 ? "RVWMO" : "TSO", latency,
                                 after_release ? "after its WriteBack" : "behind the store to B", a_line, b_line);
        rounds++;
        env.l2.knobs.ack_latency = latency;
        own.push_back(a_line);
        warm_lines(0, own, 1);
        began = sfl_tb_log::cycle;
        void'(list.store({16'h0, b_line, 6'h8}, SIZE_D, 0, 0));
        a_store = list.store({16'h0, a_line, 6'h10}, SIZE_D, after_release ? hold : 0, 0);
        start_list(0, list);

        // Issue the store to A once the WriteBack of A is seen
        while (after_release && hart_busy(0)) begin
          tick();
          if (env.stopped) return;
          if (env.l2.ports[0].releasing(a_line)) begin
            release_op(0, a_store, sfl_tb_log::cycle + 1);
            break;
          end
          if (sfl_tb_log::cycle - began > RELEASE_WAIT) begin
            sfl_tb_log::error($sformatf("%s: no WriteBack of A within %0d cycles", label, RELEASE_WAIT));
            release_op(0, a_store, sfl_tb_log::cycle + 1);
            break;
          end
        end
        finish_round(began, label);
        if (env.stopped) return;

        // Wait until both entries have written and the L2 channels are quiet
        quiet_since = sfl_tb_log::cycle;
        while (sfl_tb_log::cycle - quiet_since < 50) begin
          tick();
          if (env.stopped) return;
          if (!env.l2.quiet() || env.l2.last_request_cycle == sfl_tb_log::cycle) quiet_since = sfl_tb_log::cycle;
          if (sfl_tb_log::cycle - began > ROUND_LIMIT) begin
            reads = 0;
            if (reads_seen.exists(a_line)) foreach (reads_seen[a_line][i]) if (reads_seen[a_line][i].cycle >= began) reads++;
            if (reads_seen.exists(b_line)) foreach (reads_seen[b_line][i]) if (reads_seen[b_line][i].cycle >= began) reads++;
            sfl_tb_log::error($sformatf("%s: the stores were committed and the L2 channels were still busy %0d cycles after the round began, with %0d owner requests of A and B",
                                        label, ROUND_LIMIT, reads));
            env.watchdog("two store buffer lines in one way did not finish");
            return;
          end
        end
        score_ops();
        reads = 0;
        if (reads_seen.exists(a_line)) foreach (reads_seen[a_line][i]) if (reads_seen[a_line][i].cycle >= began) reads++;
        if (reads_seen.exists(b_line)) foreach (reads_seen[b_line][i]) if (reads_seen[b_line][i].cycle >= began) reads++;
        if (reads > most_reads) most_reads = reads;
        if (windows.exists(a_line))
          foreach (windows[a_line][i])
            if (windows[a_line][i].sent >= began && read_after(a_line, windows[a_line][i].sent) >= windows[a_line][i].acked) begin
              events["owner request of A after the acknowledge of its WriteBack"]++;
              break;
            end
        sfl_tb_log::info($sformatf("%s: %0d owner requests, done in %0d cycles", label, reads,
                                   sfl_tb_log::cycle - began));
      end
    end
    $display("MEASURE two store buffer lines in one way: at most %0d owner requests for the two lines in a round",
             most_reads);
    report_events("one way");
    require("owner request of A after the acknowledge of its WriteBack", "one way");
    finish_run();
  endtask
endclass
