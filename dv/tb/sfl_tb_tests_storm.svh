// Fill and coherence storm around forced snoops

// Hart 0 keeps store buffer entries of a few hot lines partly written and misses on many lines. The other
// harts write and read the hot lines and the other lines of their sets, so the L2 snoops hart 0.
class sfl_tb_storm_stimulus extends sfl_tb_stimulus;
  int hart;
  int unsigned ops_total = 1500;
  logic [41:0] hot_lines[$];
  logic [41:0] set_lines[$];
  logic [41:0] spread_base;
  int unsigned spread_used;
  int unsigned hot_sets[$];
  int unsigned set_misses;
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
    return {8'(hart + 1), 8'h77, 16'h0, 32'(counter)};
  endfunction

  function sfl_tb_op make(mop_type_e mtype, logic [63:0] va, mem_size_e size, logic [63:0] data = '0);
    sfl_tb_op op = new();
    op.mtype = mtype;
    op.va = va;
    op.size = size;
    op.data = data;
    queued.push_back(op);
    return op;
  endfunction

  // Words 0 to 3 of a hot line take only hart 0's partial stores, words 4 to 7 take every hart's doublewords
  function logic [63:0] shared_word(logic [41:0] line);
    return {16'h0, line, 1'b1, 2'($urandom()), 3'b000};
  endfunction

  function logic [41:0] pick(logic [41:0] lines[$]);
    return lines[$urandom_range(lines.size() - 1)];
  endfunction

  // Take a line that no hart has used, a quarter of them in a hot set and the rest spread over every set
  function logic [41:0] spread_line();
    if (sfl_tb_random::chance(25)) begin
      set_misses++;
      return spread_base + 42'h8000 + 42'((set_misses % 200) * 128) + 42'(hot_sets[$urandom_range(hot_sets.size() - 1)]);
    end
    spread_used++;
    return spread_base + 42'((spread_used % 6000) * 5);
  endfunction

  function void add_target_group();
    logic [41:0] line = pick(hot_lines);
    int unsigned draw = $urandom_range(99);
    if (draw < 40) begin
      int unsigned words = $urandom_range(3, 7);
      groups["partial entry"]++;
      for (int w = 0; w < int'(words); w++) begin
        mem_size_e size = mem_size_e'($urandom_range(2));
        int unsigned offset = $urandom_range(7) & ~((1 << int'(size)) - 1);
        void'(make(MOP_STORE, {16'h0, line, 1'b0, 2'(w), 3'(offset)}, size, unique_value()));
      end
      if (sfl_tb_random::chance(30)) void'(make(MOP_LOAD, shared_word(line), SIZE_D));
    end else if (draw < 65) begin
      groups["miss burst"]++;
      repeat ($urandom_range(6, 12)) void'(make(MOP_LOAD, {16'h0, spread_line(), 3'($urandom()), 3'b000}, SIZE_D));
    end else if (draw < 85) begin
      groups["set stores"]++;
      repeat ($urandom_range(2, 4))
        void'(make(MOP_STORE, {16'h0, pick(set_lines), 3'($urandom()), 3'b000}, SIZE_D, unique_value()));
    end else begin
      groups["hot doubleword"]++;
      void'(make(MOP_STORE, shared_word(line), SIZE_D, unique_value()));
    end
  endfunction

  function void add_other_group();
    int unsigned draw = $urandom_range(99);
    if (draw < 40) begin
      groups["hot store"]++;
      void'(make(MOP_STORE, shared_word(pick(hot_lines)), SIZE_D, unique_value()));
    end else if (draw < 60) begin
      groups["hot load"]++;
      void'(make(MOP_LOAD, shared_word(pick(hot_lines)), SIZE_D));
    end else if (draw < 90) begin
      logic [63:0] va = {16'h0, pick(set_lines), 3'($urandom()), 3'b000};
      groups["set line"]++;
      if (sfl_tb_random::chance(50)) void'(make(MOP_LOAD, va, SIZE_D));
      else void'(make(MOP_STORE, va, SIZE_D, unique_value()));
    end else begin
      groups["own miss"]++;
      void'(make(MOP_LOAD, {16'h0, spread_line(), 6'h0}, SIZE_D));
    end
  endfunction

  virtual function sfl_tb_op next_op(int hart);
    if (queued.size() == 0) begin
      if (generated >= ops_total) return null;
      if (this.hart == 0) add_target_group();
      else add_other_group();
    end
    generated++;
    return queued.pop_front();
  endfunction
endclass

class sfl_tb_storm_tests extends sfl_tb_snoop_tests;
  localparam int unsigned BUDGET_END = 23;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_storm();
    case (name)
      "snoop_fill_storm_mh": fill_storm_mh();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  task fill_storm_mh();
    logic [41:0] hot[$];
    logic [41:0] set_lines[$];
    logic [41:0] pool[$];
    sfl_tb_storm_stimulus programs[$];
    sfl_tb_snoop_wait_t worst;
    sfl_tb_snoop_wait_t worst_target;
    int unsigned snoops;
    int unsigned target_snoops = 0;
    int unsigned late = 0;
    int unsigned target_late = 0;
    int unsigned most_open = 0;
    int unsigned four_open_cycles = 0;
    int unsigned ops = 1500;
    int unsigned sets[2];
    longint unsigned begin_cycle;
    void'($value$plusargs("STORM_OPS=%d", ops));
    new_env(1);
    if (env.num_harts < 4) begin
      $display("TEST FAILED: snoop_fill_storm_mh needs the four-hart build");
      $finish;
    end
    env.refmodel.shared_words = 1;

    // Two hot sets from the seed, two hot lines and ten more lines in each
    sets[0] = (int'(seed) * 37) % 128;
    sets[1] = (sets[0] + 64) % 128;
    foreach (sets[s]) begin
      region(42'h3f0_0000 + 42'(sets[s]), 2, 128, hot);
      region(42'h3f1_0000 + 42'(sets[s]), 10, 128, set_lines);
    end
    pool = hot;
    foreach (set_lines[i]) pool.push_back(set_lines[i]);
    foreach (env.cores[h]) begin
      sfl_tb_storm_stimulus stimulus = new(h);
      stimulus.ops_total = ops;
      stimulus.hot_lines = hot;
      stimulus.set_lines = set_lines;
      stimulus.spread_base = 42'h3f8_0000 + 42'(h) * 42'h1_0000;
      foreach (sets[s]) stimulus.hot_sets.push_back(sets[s]);
      programs.push_back(stimulus);
      env.cores[h].knobs.kill_pct = 0;
      env.cores[h].knobs.issue_delay_max = 2;
    end
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.commit_idle_pct = 0;

    // Send fills in bursts of up to twelve responses, and some right behind a snoop of their line
    env.l2.line_pool = pool;
    env.l2.knobs.latency = 12;
    env.l2.knobs.ack_latency = 12;
    env.l2.knobs.fill_burst = 12;
    env.l2.knobs.fill_burst_wait = 40;
    env.l2.knobs.fill_after_snoop_pct = 30;
    env.l2.knobs.snoop_pct = 4;
    env.l2.knobs.snoop_after_fill_pct = 20;
    env.l2.knobs.snoop_writeback_weight = 1;
    env.l2.knobs.snoop_filling_weight = 3;
    env.l2.knobs.snp_rsp_stall_pct = 5;
    start();
    cfg_init();
    foreach (env.cores[h]) apply_model(h, (h + int'(seed)) % 2 == 0 ? MODEL_TSO : MODEL_RVWMO);
    sfl_tb_log::info($sformatf("storm: four harts, %0d ops each, hot sets %0d and %0d", ops, sets[0], sets[1]));
    foreach (env.cores[h]) begin
      env.cores[h].stimulus = programs[h];
      env.cores[h].stimulus_done = 0;
    end

    // Run until every hart is done, and note how many snoops hart 0 holds at once
    begin_cycle = sfl_tb_log::cycle;
    forever begin
      bit busy = 0;
      foreach (env.cores[h]) if (hart_busy(h)) busy = 1;
      if (!busy) break;
      tick();
      if (env.stopped) return;
      if (env.l2.ports[0].snoop_open.size() > most_open) most_open = env.l2.ports[0].snoop_open.size();
      if (env.l2.ports[0].snoop_open.size() == 4) four_open_cycles++;
      if (sfl_tb_log::cycle - begin_cycle > 400000) begin
        env.watchdog("the storm did not finish within 400000 cycles");
        return;
      end
    end

    // Count the answers past the end of a lone snoop's budget
    worst = worst_wait(0, snoops);
    worst_target = '{hart: 0, line: '0, op: SNP_TO_SHARED, presented: 0, held_off: 0, wait_cycles: 0};
    foreach (env.l2.waits[i]) begin
      if (env.l2.waits[i].wait_cycles > BUDGET_END) late++;
      if (env.l2.waits[i].hart != 0) continue;
      target_snoops++;
      if (env.l2.waits[i].wait_cycles > BUDGET_END) target_late++;
      if (env.l2.waits[i].wait_cycles > worst_target.wait_cycles) worst_target = env.l2.waits[i];
    end
    foreach (programs[h]) begin
      string text = "";
      int unsigned groups[string] = programs[h].groups;
      foreach (groups[g]) text = {text, $sformatf(" %s %0d,", g, groups[g])};
      sfl_tb_log::info($sformatf("storm: hart %0d groups:%s", h, text));
    end
    sfl_tb_log::info($sformatf("storm: hart 0 held up to %0d snoops at once, four in %0d cycles", most_open,
                               four_open_cycles));
    $display("MEASURE snoop answer in the fill and coherence storm, four-LSU bench: worst %0d cycles (bound %0d) over %0d snoops, %s",
             worst.wait_cycles, BOUND, snoops, describe_wait(worst));
    $display("MEASURE storm answers past cycle %0d: %0d of %0d on every hart, %0d of %0d on hart 0 (worst %0d)", BUDGET_END,
             late, snoops, target_late, target_snoops, worst_target.wait_cycles);
    $display("MEASURE storm response channel: %0d cycles held off by the L1s (%0d with a beat waiting), longest run of beats %0d, %0d fill bursts, %0d fills behind a snoop of their line (%0d of those snoops served first)",
             env.l2.rsp_held_cycles, env.l2.rsp_held_with_beat, env.l2.longest_burst, env.l2.bursts_sent,
             env.l2.fills_after_snoop, env.l2.crossings_before_fill);

    // Check that the stimulus reached what it aims at
    if (target_snoops < 200) sfl_tb_log::error($sformatf("storm: only %0d snoops of hart 0 were answered", target_snoops));
    if (env.l2.longest_burst < 16)
      sfl_tb_log::error($sformatf("storm: the longest run of response beats was %0d, fewer than 16", env.l2.longest_burst));
    if (env.l2.fills_after_snoop < 20)
      sfl_tb_log::error($sformatf("storm: only %0d fills followed a snoop of their line", env.l2.fills_after_snoop));
    if (most_open < 4) sfl_tb_log::error($sformatf("storm: hart 0 never held four snoops, at most %0d", most_open));
    finish_run();
  endtask
endclass
