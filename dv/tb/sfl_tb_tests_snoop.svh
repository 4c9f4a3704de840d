// Snoop hold, LR/SC progress and load replay tests

// Random groups of ops that each open a snoop hold on one of a few shared lines
class sfl_tb_stack_stimulus extends sfl_tb_stimulus;
  int hart;
  int unsigned ops_total = 1200;
  logic [41:0] hot_lines[$];
  logic [41:0] cold_lines[$];
  int unsigned generated;
  int unsigned counter;
  int unsigned groups[string];
  sfl_tb_op queued[$];

  function new(int index);
    hart = index;
  endfunction

  // Give every write a value no other write of the run has
  function logic [63:0] unique_value();
    counter++;
    return {8'(hart + 1), 8'h5a, 16'h0, 32'(counter)};
  endfunction

  function logic [63:0] word_of(logic [41:0] line);
    return {16'h0, line, 3'($urandom()), 3'b000};
  endfunction

  function logic [63:0] hot_word();
    return word_of(hot_lines[$urandom_range(hot_lines.size() - 1)]);
  endfunction

  function logic [63:0] cold_word();
    return word_of(cold_lines[$urandom_range(cold_lines.size() - 1)]);
  endfunction

  function sfl_tb_op make(mop_type_e mtype, logic [63:0] va, logic [63:0] data = '0);
    sfl_tb_op op = new();
    op.mtype = mtype;
    op.va = va;
    op.size = SIZE_D;
    op.data = data;
    op.amo_op = AMO_ADD;
    queued.push_back(op);
    return op;
  endfunction

  // Queue one group on a hot line
  function void add_group();
    logic [41:0] line = hot_lines[$urandom_range(hot_lines.size() - 1)];
    int unsigned draw = $urandom_range(99);
    if (draw < 25) begin
      groups["merged loads"]++;
      repeat ($urandom_range(2, 6)) void'(make(MOP_LOAD, word_of(line)));
      if (sfl_tb_random::chance(50)) void'(make(MOP_STORE, word_of(line), unique_value()));
    end else if (draw < 50) begin
      groups["stores"]++;
      repeat ($urandom_range(1, 4)) void'(make(MOP_STORE, word_of(line), unique_value()));
      if (sfl_tb_random::chance(40)) void'(make(MOP_LOAD, word_of(line)));
    end else if (draw < 70) begin
      logic [63:0] va = word_of(line);
      groups["LR and SC"]++;
      void'(make(MOP_LR, va));

      // A store to a cold line keeps the SC waiting, so the reservation must hold the snoop
      case ($urandom_range(2))
        0: void'(make(MOP_STORE, cold_word(), unique_value()));
        1: void'(make(MOP_LOAD, word_of(line)));
        default: ;
      endcase
      void'(make(MOP_SC, va, unique_value()));
    end else if (draw < 85) begin
      sfl_tb_op amo = make(MOP_AMO, word_of(line), unique_value());
      groups["AMO"]++;

      // A sum of two tagged values can repeat, so an add takes a random word
      amo.amo_op = AMO_SWAP;
      if (sfl_tb_random::chance(50)) begin
        amo.amo_op = AMO_ADD;
        amo.data = sfl_tb_random::word();
      end
      amo.aq = $urandom_range(1);
      amo.rl = $urandom_range(1);
      if (sfl_tb_random::chance(50)) void'(make(MOP_LOAD, word_of(line)));
    end else begin
      groups["cold miss"]++;
      if (sfl_tb_random::chance(50)) void'(make(MOP_LOAD, cold_word()));
      else void'(make(MOP_STORE, cold_word(), unique_value()));
      void'(make(MOP_LOAD, word_of(line)));
    end
  endfunction

  virtual function sfl_tb_op next_op(int hart);
    if (queued.size() == 0) begin
      if (generated >= ops_total) return null;
      add_group();
    end
    generated++;
    return queued.pop_front();
  endfunction
endclass

// Constrained LR/SC increment loops on a shared counter, with stores to the counter's line between them
class sfl_tb_lrsc_loop extends sfl_tb_stimulus;
  localparam int unsigned RETRY_LIMIT = 2000;

  int hart;
  int unsigned loops;
  logic [47:0] counter;
  logic [47:0] own_word;
  int unsigned done_loops;
  int unsigned sc_success;
  int unsigned sc_failure;
  int unsigned worst_retries;
  int unsigned retries;
  int unsigned stores;
  bit gave_up;
  int step;
  sfl_tb_op pending;
  sfl_tb_op result;

  function new(int index, int unsigned loop_count, logic [47:0] counter_addr, logic [47:0] store_addr);
    hart = index;
    loops = loop_count;
    counter = counter_addr;
    own_word = store_addr;
  endfunction

  function sfl_tb_op make(mop_type_e mtype, logic [47:0] addr, logic [63:0] data, bit wait_result, int delay = 0);
    sfl_tb_op op = new();
    op.mtype = mtype;
    op.va = {16'h0, addr};
    op.size = SIZE_D;
    op.data = data;
    if (delay != 0) op.dispatch_at = sfl_tb_log::cycle + longint'(delay);
    pending = wait_result ? op : null;
    result = null;
    return op;
  endfunction

  virtual function bit waiting(int hart);
    return pending != null && result == null;
  endfunction

  virtual function void retired(int hart, sfl_tb_op op);
    if (pending != null && op.order == pending.order) result = op;
  endfunction

  virtual function sfl_tb_op next_op(int hart);
    forever begin
      case (step)
        // Load-reserve, after a short back-off when the last SC failed
        0: begin
          if (done_loops == loops || gave_up) return null;
          step = 1;
          return make(MOP_LR, counter, '0, 1, retries == 0 ? 0 : $urandom_range(1, 8));
        end

        // Store-conditional of the value read plus one
        1: begin
          step = 2;
          return make(MOP_SC, counter, result.seen + 64'd1, 1);
        end

        // Count the SC result and retry a failed one
        2: begin
          if (result.seen == 0) begin
            sc_success++;
            done_loops++;
            if (retries > worst_retries) worst_retries = retries;
            retries = 0;
            step = 3;
          end else begin
            sc_failure++;
            retries++;
            step = 0;
            if (retries == RETRY_LIMIT) begin
              sfl_tb_log::error($sformatf("lrsc: hart %0d loop %0d did not finish after %0d failed SCs", hart,
                                          done_loops, RETRY_LIMIT));
              gave_up = 1;
            end
          end
          pending = null;
        end

        // Store to the own word of the counter's line between loops
        default: begin
          stores++;
          step = $urandom_range(1) == 0 ? 0 : 3;
          return make(MOP_STORE, own_word, {8'(hart + 1), 8'h3c, 16'h0, 32'(stores)}, 0);
        end
      endcase
    end
  endfunction
endclass

class sfl_tb_snoop_tests extends sfl_tb_order_tests;
  localparam int unsigned BOUND = 40;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_snoop();
    case (name)
      "snoop_stack_random_mh": stack_random_mh();
      "snoop_two_sb_lines": two_sb_lines();
      "lrsc_progress_mh": lrsc_progress_mh();
      "lq_snoop_older_result": snoop_older_result();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // Largest answer among the snoops timed since a point in the run
  function sfl_tb_snoop_wait_t worst_wait(int unsigned first, output int unsigned count);
    sfl_tb_snoop_wait_t worst = '{hart: 0, line: '0, op: SNP_TO_SHARED, presented: 0, held_off: 0, wait_cycles: 0};
    count = 0;
    for (int i = first; i < env.l2.waits.size(); i++) begin
      count++;
      if (env.l2.waits[i].wait_cycles > worst.wait_cycles) worst = env.l2.waits[i];
    end
    return worst;
  endfunction

  static function string describe_wait(sfl_tb_snoop_wait_t item);
    return $sformatf("%s of line %h to hart %0d presented in cycle %0d (%0d cycles held off)", item.op.name(),
                     item.line, item.hart, item.presented, item.held_off);
  endfunction

  // -------------------------------------------------------------------------
  // Every hold stacked on a few lines of four harts
  // -------------------------------------------------------------------------

  task stack_random_mh();
    logic [41:0] hot[$];
    logic [41:0] cold[$];
    logic [41:0] pool[$];
    sfl_tb_stack_stimulus programs[$];
    sfl_tb_snoop_wait_t worst;
    int unsigned snoops;
    int unsigned ops = 1200;
    int unsigned flushes = 0;
    int flusher;
    longint unsigned next_flush;
    longint unsigned begin_cycle;
    void'($value$plusargs("STACK_OPS=%d", ops));
    new_env(1);
    if (env.num_harts < 4) begin
      $display("TEST FAILED: snoop_stack_random_mh needs the four-hart build");
      $finish;
    end
    env.refmodel.shared_words = 1;

    // Three hot lines, cold lines in the same sets, and a few more cold lines
    region(42'h3d0_0000, 3, 1, hot);
    region(42'h3d0_0000 + 42'd128, 6, 128, cold);
    region(42'h3d2_0040, 6, 1, cold);
    pool = hot;
    foreach (cold[i]) pool.push_back(cold[i]);
    foreach (env.cores[h]) begin
      sfl_tb_stack_stimulus stimulus = new(h);
      stimulus.ops_total = ops;
      stimulus.hot_lines = hot;
      stimulus.cold_lines = cold;
      programs.push_back(stimulus);
      env.cores[h].knobs.kill_pct = 1;
      env.cores[h].knobs.kill_discard_pct = 0;
      env.cores[h].knobs.issue_delay_max = 3;
    end
    env.l2.line_pool = pool;
    env.l2.knobs.snoop_pct = 3;
    env.l2.knobs.snoop_after_fill_pct = 25;
    start();
    cfg_init();

    // Run every hart at the lowest MSHR limit, half of them in TSO
    foreach (env.cores[h]) begin
      lsu_cfg_t value = cfg[h].active();
      value.mshr_limit = 1;
      value.model = (h + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply(h, value);
    end
    sfl_tb_log::info($sformatf("stack: four harts, %0d ops each, MSHR limit 1", ops));
    foreach (env.cores[h]) begin
      env.cores[h].stimulus = programs[h];
      env.cores[h].stimulus_done = 0;
    end

    // Disable and enable ways on one hart after another while the traffic runs
    flusher = int'(seed) % env.num_harts;
    begin_cycle = sfl_tb_log::cycle;
    next_flush = sfl_tb_log::cycle + sfl_tb_random::range(150, 400);
    forever begin
      bit busy = 0;
      foreach (env.cores[h]) if (hart_busy(h) || cfg[h].busy || env.cfg_apply[h]) busy = 1;
      if (!busy) break;
      tick();
      if (env.stopped) return;
      if (sfl_tb_log::cycle >= next_flush && !cfg[flusher].busy && !env.cfg_apply[flusher] && hart_busy(flusher)) begin
        lsu_cfg_t value = cfg[flusher].active();
        logic [7:0] all_ways = cfg[flusher].ways_mask();
        if (value.way_enable != all_ways) value.way_enable = all_ways;
        else do value.way_enable = 8'($urandom()) & all_ways; while (value.way_enable == '0 || value.way_enable == all_ways);
        write_cfg(flusher, value);
        start_apply(flusher);
        flushes++;
        flusher = (flusher + 1) % env.num_harts;
        next_flush = sfl_tb_log::cycle + sfl_tb_random::range(250, 600);
      end
      if (sfl_tb_log::cycle - begin_cycle > 300000) begin
        env.watchdog("the stacked traffic did not finish within 300000 cycles");
        return;
      end
    end

    // Report the largest answer and what the harts did
    worst = worst_wait(0, snoops);
    foreach (programs[h]) begin
      string text = "";
      int unsigned groups[string] = programs[h].groups;
      foreach (groups[g]) text = {text, $sformatf(" %s %0d,", g, groups[g])};
      sfl_tb_log::info($sformatf("stack: hart %0d groups:%s SC %0d success, %0d failure, %0d applies", h, text,
                                 env.cores[h].sc_results[0], env.cores[h].sc_results[1], cfg[h].accepted));
    end
    $display("MEASURE snoop answer with the holds stacked on shared lines, four-LSU bench: worst %0d cycles (bound %0d) over %0d snoops, %s",
             worst.wait_cycles, BOUND, snoops, describe_wait(worst));
    if (flushes < 3) sfl_tb_log::error($sformatf("stack: only %0d way changes were applied", flushes));
    if (snoops < 200) sfl_tb_log::error($sformatf("stack: only %0d snoops were answered", snoops));
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Two snoops held at once on two store buffer lines
  // -------------------------------------------------------------------------

  function bit both_open(logic [41:0] first, logic [41:0] second);
    bit seen_first = 0;
    bit seen_second = 0;
    foreach (env.l2.ports[0].snoop_open[id]) begin
      if (env.l2.ports[0].snoop_open[id].snoop.addr == first) seen_first = 1;
      if (env.l2.ports[0].snoop_open[id].snoop.addr == second) seen_second = 1;
    end
    return seen_first && seen_second;
  endfunction

  task two_sb_lines();
    int unsigned overlapped = 0;
    int unsigned rounds = 0;
    int unsigned timed = 0;
    sfl_tb_snoop_wait_t worst = '{hart: 0, line: '0, op: SNP_TO_SHARED, presented: 0, held_off: 0, wait_cycles: 0};
    string worst_case = "none";
    new_env();
    env.cores[0].knobs.commit_idle_pct = 0;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.issue_delay_max = 2;
    start();
    cfg_init();
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = (pass + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO;
      apply_model(0, model);
      for (int delay = 0; delay < 24; delay++) begin
        logic [41:0] line_a = 42'h3e8_0000 + 42'(rounds * 4);
        logic [41:0] line_b = line_a + 1;
        logic [41:0] both[$];
        bit owned = (delay + int'(seed)) % 3 == 0;
        bit interleaved = (delay / 3 + int'(seed)) % 2 == 0;
        l2_snp_op_e op = (delay + int'(seed) / 2) % 2 == 0 ? SNP_TO_INVALID : SNP_TO_SHARED;
        sfl_tb_list_stimulus list = new();
        int unsigned waits_seen;
        int unsigned committed_before;
        longint unsigned begin_cycle;
        longint unsigned ready_cycle = 0;
        longint unsigned inject_cycle = 0;
        bit sent_a = 0;
        bit sent_b = 0;
        bit overlap = 0;
        int unsigned answered = 0;
        rounds++;

        // Own both lines first in a third of the rounds, so the stores hit and the entries write at once
        both.push_back(line_a);
        both.push_back(line_b);
        if (owned) warm_lines(0, both, 1);

        // Fill both lines with stores, one entry per line or alternating entries
        for (int w = 0; w < 8; w++) begin
          if (interleaved) begin
            void'(list.store({16'h0, line_a, 3'(w), 3'b000}, SIZE_D, 0, 0));
            void'(list.store({16'h0, line_b, 3'(w), 3'b000}, SIZE_D, 0, 0));
          end else begin
            void'(list.store({16'h0, line_a, 3'(w), 3'b000}, SIZE_D, 0, 0));
          end
        end
        if (!interleaved) for (int w = 0; w < 8; w++) void'(list.store({16'h0, line_b, 3'(w), 3'b000}, SIZE_D, 0, 0));
        committed_before = env.cores[0].committed_stores;
        waits_seen = env.l2.waits.size();
        start_list(0, list);
        begin_cycle = sfl_tb_log::cycle;

        // Snoop both lines a set delay after both fills, or after the first commit of an owned line
        while (answered < 2 || hart_busy(0)) begin
          tick();
          if (env.stopped) return;
          if (ready_cycle == 0) begin
            if (owned && env.cores[0].committed_stores != committed_before) ready_cycle = sfl_tb_log::cycle;
            if (!owned && env.l2.fill_done_cycle.exists(line_a) && env.l2.fill_done_cycle.exists(line_b) &&
                env.l2.fill_done_cycle[line_a] > begin_cycle && env.l2.fill_done_cycle[line_b] > begin_cycle)
              ready_cycle = sfl_tb_log::cycle;
          end
          if (ready_cycle != 0 && sfl_tb_log::cycle >= ready_cycle + longint'(delay)) begin
            if (!sent_a) sent_a = env.l2.inject(0, line_a, op, "two lines");
            if (!sent_b) sent_b = env.l2.inject(0, line_b, op, "two lines");
            if (inject_cycle == 0 && sent_a && sent_b) inject_cycle = sfl_tb_log::cycle;
          end
          if (both_open(line_a, line_b)) overlap = 1;
          answered = 0;
          for (int i = waits_seen; i < env.l2.waits.size(); i++)
            if (inject_cycle != 0 && env.l2.waits[i].presented >= begin_cycle &&
                (env.l2.waits[i].line == line_a || env.l2.waits[i].line == line_b))
              answered++;
          if (sfl_tb_log::cycle - begin_cycle > 3000) begin
            sfl_tb_log::error($sformatf("two lines: %s round, delay %0d: snoops of lines %h and %h not both answered within 3000 cycles (sent %0d %0d, %0d answered)",
                                        model.name(), delay, line_a, line_b, sent_a, sent_b, answered));
            env.watchdog("a round of two held snoops did not finish");
            return;
          end
        end

        // Keep the worst answer with its case
        for (int i = waits_seen; i < env.l2.waits.size(); i++) begin
          sfl_tb_snoop_wait_t item = env.l2.waits[i];
          if ((item.line != line_a && item.line != line_b) || item.presented < inject_cycle - 1) continue;
          timed++;
          if (item.wait_cycles > worst.wait_cycles) begin
            worst = item;
            worst_case = $sformatf("%s, %s lines, %s entries, %0d cycles after %s", model.name(),
                                   owned ? string'("owned") : string'("cold"),
                                   interleaved ? string'("alternating") : string'("one per line"), delay,
                                   owned ? string'("the first commit") : string'("both fills"));
          end
        end
        if (overlap) overlapped++;
        sfl_tb_log::info($sformatf("two lines: %s, delay %0d, %s lines, %s entries, %s: both open at once %0d",
                                   model.name(), delay, owned ? string'("owned") : string'("cold"),
                                   interleaved ? string'("alternating") : string'("one per line"), op.name(), overlap));
        quiet();
      end
    end
    $display("MEASURE snoop answer with two store buffer lines held: worst %0d cycles (bound %0d) over %0d snoops in %0d rounds, %s (%s)",
             worst.wait_cycles, BOUND, timed, rounds, describe_wait(worst), worst_case);
    sfl_tb_log::info($sformatf("two lines: both snoops open at once in %0d of %0d rounds", overlapped, rounds));
    if (overlapped < rounds / 2)
      sfl_tb_log::error($sformatf("two lines: both snoops were open at once in only %0d of %0d rounds", overlapped,
                                  rounds));
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // LR/SC increment loops on one line of four harts
  // -------------------------------------------------------------------------

  task lrsc_progress_mh();
    logic [41:0] line = 42'h3f0_0000;
    logic [47:0] counter = {line, 6'h0};
    logic [63:0] initial_value;
    logic [63:0] final_value;
    sfl_tb_lrsc_loop programs[$];
    int unsigned loops = 40;
    int unsigned success = 0;
    int unsigned failure = 0;
    int unsigned total_loops = 0;
    longint unsigned begin_cycle;
    void'($value$plusargs("LRSC_LOOPS=%d", loops));
    new_env(1);
    if (env.num_harts < 4) begin
      $display("TEST FAILED: lrsc_progress_mh needs the four-hart build");
      $finish;
    end
    env.refmodel.shared_words = 1;
    foreach (env.cores[h]) begin
      sfl_tb_lrsc_loop loop = new(h, loops, counter, {line, 3'(h + 1), 3'b000});
      programs.push_back(loop);
      env.cores[h].knobs.kill_pct = 1;
      env.cores[h].knobs.kill_discard_pct = 0;
    end
    start();
    cfg_init();
    foreach (env.cores[h]) apply_model(h, (h + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO);
    initial_value = env.l2_memory.read_bytes(counter, 8);
    sfl_tb_log::info($sformatf("lrsc: four harts, %0d loops each on counter %h", loops, counter));
    foreach (env.cores[h]) begin
      env.cores[h].stimulus = programs[h];
      env.cores[h].stimulus_done = 0;
    end
    begin_cycle = sfl_tb_log::cycle;
    run_idle(400000);
    if (env.stopped) return;
    env.drain_and_compare();

    // Every loop must have finished and added exactly one
    final_value = env.l2_memory.read_bytes(counter, 8);
    foreach (programs[h]) begin
      success += programs[h].sc_success;
      failure += programs[h].sc_failure;
      total_loops += programs[h].done_loops;
      if (programs[h].done_loops != loops)
        sfl_tb_log::error($sformatf("lrsc: hart %0d finished %0d of %0d loops", h, programs[h].done_loops, loops));
      sfl_tb_log::info($sformatf("lrsc: hart %0d: %0d loops, %0d SCs failed, at most %0d retries in one loop, %0d stores",
                                 h, programs[h].done_loops, programs[h].sc_failure, programs[h].worst_retries,
                                 programs[h].stores));
    end
    if (final_value != initial_value + 64'(total_loops))
      sfl_tb_log::error($sformatf("lrsc: counter %h ends at %h, expected %h plus %0d loops (%h)", counter, final_value,
                                  initial_value, total_loops, initial_value + 64'(total_loops)));
    $display("MEASURE SC failure rate of four-hart LR/SC increment loops on one stored line: %0d of %0d SCs failed (%0.1f%%), %0d loops in %0d cycles",
             failure, success + failure, success + failure == 0 ? 0.0 : 100.0 * real'(failure) / real'(success + failure),
             total_loops, sfl_tb_log::cycle - begin_cycle);
    env.finish();
  endtask

  // -------------------------------------------------------------------------
  // Snoop swept around an older same-line load's result
  // -------------------------------------------------------------------------

  task snoop_older_result();
    int unsigned outcomes[string];
    int unsigned offsets[int];
    int unsigned must_replay = 0;
    int unsigned named_rounds = 0;
    int unsigned rounds = 0;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    start();
    cfg_init();
    for (int pass = 0; pass < 2; pass++) begin
      mem_model_e model = pass == 0 ? MODEL_RVWMO : MODEL_TSO;
      apply_model(0, model);
      for (int shape = 0; shape < 3; shape++) begin
        for (int planned = -12; planned <= 6; planned++) begin
          logic [41:0] line = 42'h3f8_0000 + 42'(rounds * 2);
          logic [41:0] own[$];
          logic [63:0] addr = {16'h0, line, 3'(rounds), 3'b000};
          logic [63:0] other = {16'h0, line, 3'(rounds + 3), 3'b000};
          logic [63:0] old_value;
          logic [63:0] new_value;
          logic [63:0] other_value;
          sfl_tb_list_stimulus list = new();
          sfl_tb_op older;
          sfl_tb_op youngers[$];
          sfl_tb_op current;
          sfl_tb_op older_done;
          rob_idx_t rob_of[$];
          longint unsigned left_at[$];
          bit named[$];
          longint unsigned issue_at;
          longint unsigned snoop_at;
          longint unsigned presented = 0;
          longint unsigned answered = 0;
          longint unsigned older_wb = 0;
          longint unsigned begin_cycle;
          int unsigned answers_before;
          bit sent = 0;
          bit performed;
          bit replayed;
          string outcome;
          rounds++;

          // Hold the line clean and give another agent a new value behind the snoop
          own.push_back(line);
          warm_lines(0, own, 0);
          old_value = env.l2_memory.read_bytes(addr[47:0], 8);
          other_value = env.l2_memory.read_bytes(other[47:0], 8);
          new_value = ~old_value ^ 64'(rounds);
          env.refmodel.mark_unknown(0, line);
          env.l2.write_after_snoop[line] = with_word(line, addr[5:3], new_value);

          // Let the younger loads of the same word, another word or both perform while the older one waits
          older = list.load(addr, SIZE_D, hold);
          if (shape != 1) youngers.push_back(list.load(addr, SIZE_D, 0));
          if (shape != 0) youngers.push_back(list.load(other, SIZE_D, 0));
          watch(older);
          foreach (youngers[y]) begin
            watch(youngers[y]);
            rob_of.push_back('0);
            left_at.push_back(0);
            named.push_back(0);
          end
          start_list(0, list);
          begin_cycle = sfl_tb_log::cycle;
          do begin
            tick();
            performed = 1;
            foreach (youngers[y]) begin
              current = live(0, youngers[y]);
              if (current == null || !current.done) performed = 0;
              else rob_of[y] = current.rob;
            end
            if (sfl_tb_log::cycle - begin_cycle > 2000) begin
              sfl_tb_log::error($sformatf("older result round %0d: the younger loads of line %h did not perform", rounds,
                                          line));
              break;
            end
          end while (!performed);

          // Release the older load, which hits and writes back four cycles after its issue
          issue_at = sfl_tb_log::cycle + 20;
          release_op(0, older, issue_at);
          snoop_at = longint'(int'(issue_at) + 4 + planned);
          answers_before = env.l2.answers.size();
          while (!env.cores[0].idle() || !sent) begin
            if (!sent && sfl_tb_log::cycle + 1 >= snoop_at) sent = env.l2.inject(0, line, SNP_TO_INVALID, "older result");
            tick();
            if (presented == 0 && harts[0].l2_snp_valid === 1'b1 && harts[0].l2_snp.addr == line)
              presented = sfl_tb_log::cycle;
            if (answered == 0 && env.l2.answers.size() > answers_before) answered = env.l2.answers[answers_before].cycle;
            if (older_wb == 0 && first_writeback.exists(older.order)) older_wb = first_writeback[older.order];
            foreach (youngers[y]) begin
              if (left_at[y] == 0 && left_cycle.exists(youngers[y].order)) left_at[y] = left_cycle[youngers[y].order];
              current = live(0, youngers[y]);
              if (harts[0].replay_valid === 1'b1 && harts[0].replay_rob == rob_of[y] && current != null &&
                  current.dispatched)
                named[y] = 1;
            end
            check_replay_retired(rounds, model, rob_of, left_at);
            if (sfl_tb_log::cycle - begin_cycle > 20000) begin
              sfl_tb_log::error($sformatf("older result round %0d: the round did not finish", rounds));
              break;
            end
          end

          // Watch the replay output a few cycles past the retire, then wait for the answer
          repeat (8) begin
            tick();
            check_replay_retired(rounds, model, rob_of, left_at);
          end
          while (env.l2.answers.size() == answers_before && sfl_tb_log::cycle - begin_cycle < 20000) tick();
          if (env.l2.answers.size() > answers_before) answered = env.l2.answers[answers_before].cycle;
          quiet();
          older_done = retired_op(0, older);
          if (older_done == null || older_wb == 0 || presented == 0 || answered == 0) begin
            sfl_tb_log::error($sformatf("older result round %0d: incomplete (older written back %0d, snoop presented %0d, answered %0d)",
                                        rounds, older_wb, presented, answered));
            continue;
          end
          outcome = $sformatf("older %s", value_name(older_done.seen, old_value, new_value));
          if (older_done.seen != old_value && older_done.seen != new_value)
            sfl_tb_log::error($sformatf("older result round %0d (%s): older load of %h returned %h, allowed %h or %h",
                                        rounds, model.name(), addr, older_done.seen, old_value, new_value));

          // Check each younger load's value, its order against the older load and its replay
          foreach (youngers[y]) begin
            sfl_tb_op younger_done = retired_op(0, youngers[y]);
            bit same_word = youngers[y].va == addr;
            logic [63:0] expected_first = same_word ? old_value : other_value;
            if (younger_done == null) begin
              sfl_tb_log::error($sformatf("older result round %0d: younger load of %h did not retire", rounds,
                                          youngers[y].va));
              continue;
            end
            outcome = {outcome, $sformatf(", younger %s %s%s", same_word ? string'("same word") : string'("other word"),
                                          same_word ? value_name(younger_done.seen, old_value, new_value) :
                                          younger_done.seen == other_value ? string'("old") : string'("other"),
                                          named[y] ? string'(" after a replay") : string'(""))};
            if (same_word && younger_done.seen != old_value && younger_done.seen != new_value ||
                !same_word && younger_done.seen != other_value)
              sfl_tb_log::error($sformatf("older result round %0d (%s): younger load of %h returned %h, allowed %h%s",
                                          rounds, model.name(), youngers[y].va, younger_done.seen, expected_first,
                                          same_word ? $sformatf(" or %h", new_value) : string'("")));
            else if (same_word && older_done.seen == new_value && younger_done.seen == old_value)
              sfl_tb_log::error($sformatf("older result round %0d (%s): the older load of %h read the new value %h and the younger one the old value %h; snoop presented in cycle %0d, older load written back in cycle %0d",
                                          rounds, model.name(), addr, new_value, old_value, presented, older_wb));
            // A replay that names an older one of the younger loads re-executes this one as well
            replayed = 0;
            for (int k = 0; k <= y; k++) if (named[k]) replayed = 1;
            if (answered + 2 <= older_wb) begin
              must_replay++;
              if (!replayed || same_word && younger_done.seen != new_value)
                sfl_tb_log::error($sformatf("older result round %0d (%s): SnpToInvalid of line %h answered in cycle %0d, before the older load wrote back in cycle %0d; the younger load of %h retired with %h and was %sreplayed",
                                            rounds, model.name(), line, answered, older_wb, youngers[y].va,
                                            younger_done.seen, replayed ? string'("") : string'("not ")));
            end
            if (named[y]) named_rounds++;
          end
          offsets[int'(presented) - int'(older_wb)]++;
          outcomes[{model.name(), ": ", outcome}]++;
          sfl_tb_log::info($sformatf("older result round %0d (%s): snoop presented %0d cycles from the older writeback, answered %0d: %s",
                                     rounds, model.name(), int'(presented) - int'(older_wb),
                                     int'(answered) - int'(older_wb), outcome));
        end
      end
    end
    foreach (outcomes[o]) sfl_tb_log::info($sformatf("older result: %s in %0d rounds", o, outcomes[o]));
    for (int o = -3; o <= 3; o++)
      if (!offsets.exists(o))
        sfl_tb_log::error($sformatf("older result: offset %0d from the older writeback was never reached", o));
    sfl_tb_log::info($sformatf("older result: %0d younger loads had to replay, %0d were named", must_replay,
                               named_rounds));
    if (must_replay == 0) sfl_tb_log::error("older result: no round took the line before the older load performed");
    finish_run();
  endtask

  // Fail a replay that names a younger load once it has retired and its ROB index is free
  function void check_replay_retired(int unsigned round, mem_model_e model, rob_idx_t rob_of[$],
                                     longint unsigned left_at[$]);
    if (harts[0].replay_valid !== 1'b1) return;
    foreach (rob_of[y])
      if (left_at[y] != 0 && harts[0].replay_rob == rob_of[y] && live_rob(rob_of[y]) == null)
        sfl_tb_log::error($sformatf("older result round %0d (%s): replay names rob %0d.%0d in cycle %0d, after its load retired in cycle %0d",
                                    round, model.name(), rob_of[y].wrap, rob_of[y].idx, sfl_tb_log::cycle,
                                    left_at[y]));
  endfunction

  function sfl_tb_op live_rob(rob_idx_t rob);
    return env.cores[0].by_rob.exists(int'(rob)) ? env.cores[0].by_rob[int'(rob)] : null;
  endfunction

  static function string value_name(logic [63:0] seen, logic [63:0] old_value, logic [63:0] new_value);
    if (seen == new_value) return "new";
    if (seen == old_value) return "old";
    return "other";
  endfunction
endclass
