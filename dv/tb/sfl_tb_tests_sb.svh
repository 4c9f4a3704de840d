// Store buffer order tests

// One tracked doubleword store and the epoch it closes into
class sfl_tb_sb_record;
  int              hart;
  longint unsigned order;
  logic [47:0]     addr;
  logic [63:0]     value;
  int unsigned     epoch;
  int unsigned     index;
  longint unsigned commit_cycle;
  bit              visible;
endclass

class sfl_tb_sb_tests extends sfl_tb_cfg_tests;
  // Order checker state per hart
  int unsigned epoch[int];
  int unsigned last_setting[int];
  int unsigned visible_epoch[int];
  string visible_source[int];
  sfl_tb_sb_record by_value[logic [63:0]];
  sfl_tb_sb_record by_word[logic [44:0]][$];
  sfl_tb_sb_record pending[int][$];
  int unsigned answers_seen;
  int unsigned observations;
  int unsigned decided_checks;
  int unsigned epochs_closed[string];
  bit untracked[logic [41:0]];
  bit track_order;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_sb();
    case (name)
      "sb_epoch_fence": epoch_order("fence");
      "sb_epoch_fence_tso": epoch_order("fence_tso");
      "sb_epoch_mode_change": epoch_order("mode");
      "sb_tso_order": epoch_order("none");
      "sb_rvwmo_coalesce": rvwmo_coalesce();
      "sb_tso_order_mh": tso_order_mh();
      "dr05_sb_head_writer": sb_head_writer();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Visibility order checker
  // -------------------------------------------------------------------------

  task tick();
    super.tick();
    if (track_order) begin
      foreach (env.cores[h]) if (env.active[h] && harts[h].rst_n === 1'b1) track_commits(h);
      observe();
      check_frontier();
    end
  endtask

  function bit boundary(sfl_tb_op op);
    if (op.mtype == MOP_FENCE) return op.fence_pred.w;
    if (op.mtype inside {MOP_FENCE_TSO, MOP_AMO, MOP_LR, MOP_SC}) return 1;
    return op.mtype == MOP_CBO && op.cbo_op != CBO_ZERO;
  endfunction

  // Give each committed store its epoch; TSO puts every store in an epoch of its own
  function void track_commits(int h);
    sfl_tb_core core = env.cores[h];
    while (core.committed_ops.size() != 0) begin
      sfl_tb_op op = core.committed_ops.pop_front();
      int unsigned setting = cfg[h].setting_of.exists(op.order) ? cfg[h].setting_of[op.order] : 0;
      bit tso = cfg[h].settings[setting].model == MODEL_TSO;
      if (!epoch.exists(h)) begin
        epoch[h] = 1;
        last_setting[h] = setting;
        visible_epoch[h] = 0;
      end
      if (setting != last_setting[h] && cfg[h].settings[setting].model != cfg[h].settings[last_setting[h]].model) begin
        epoch[h]++;
        epochs_closed["mode change"]++;
      end
      last_setting[h] = setting;
      if (boundary(op)) begin
        epoch[h]++;
        epochs_closed[op.mtype == MOP_CBO ? op.cbo_op.name() : op.mtype.name()]++;
        continue;
      end
      if (op.mtype != MOP_STORE) continue;
      if (tso) epoch[h]++;
      if (op.size == SIZE_D && op.va[2:0] == 0 && !by_value.exists(op.data) && !untracked.exists(op.va[47:6])) begin
        sfl_tb_sb_record record = new();
        sfl_tb_sb_record list[$];
        record.hart = h;
        record.order = op.order;
        record.addr = op.va[47:0];
        record.value = op.data;
        record.epoch = epoch[h];
        record.commit_cycle = sfl_tb_log::cycle;
        if (by_word.exists(op.va[47:3])) list = by_word[op.va[47:3]];
        record.index = list.size();
        list.push_back(record);
        by_word[op.va[47:3]] = list;
        by_value[op.data] = record;
        begin
          sfl_tb_sb_record waiting[$];
          if (pending.exists(h)) waiting = pending[h];
          waiting.push_back(record);
          pending[h] = waiting;
        end
      end
      if (tso) epoch[h]++;
    end
  endfunction

  // Close the epoch for a boundary that is not an op in the stream (SFENCE.VMA)
  function void close_epoch(int h, string kind);
    if (!epoch.exists(h)) begin
      epoch[h] = 1;
      last_setting[h] = cfg[h].settings.size() - 1;
      visible_epoch[h] = 0;
    end
    epoch[h]++;
    epochs_closed[kind]++;
  endfunction

  // Find what the L2 holds after every snoop answer with data and every WriteBack
  function void observe();
    while (answers_seen < env.l2.answers.size()) begin
      sfl_tb_snoop_answer_t answer = env.l2.answers[answers_seen++];
      if (answer.has_data) observe_line(answer.line, $sformatf("snoop answer in cycle %0d", answer.cycle));
    end
    foreach (env.cores[h]) begin
      if (!env.active[h] || harts[h].rst_n !== 1'b1) continue;
      if (harts[h].l2_req_valid === 1'b1 && harts[h].l2_req_ready === 1'b1 && harts[h].l2_req.op == L2_WRITEBACK &&
          harts[h].l2_req.beat)
        observe_line(harts[h].l2_req.addr, $sformatf("WriteBack in cycle %0d", sfl_tb_log::cycle));
    end

    // The behavioral LSU writes memory at commit, so its image is observed every cycle
    if (ideal) begin
      foreach (by_word[word]) observe_word(word, sfl_tb_ideal_image::memory.read_bytes({word, 3'b000}, 8), "memory");
    end
  endfunction

  function void observe_line(logic [41:0] line, string source);
    observations++;
    for (int w = 0; w < 8; w++) begin
      logic [44:0] word = {line, 3'(w)};
      if (by_word.exists(word)) observe_word(word, env.l2_memory.read_bytes({word, 3'b000}, 8), source);
    end
  endfunction

  function void observe_word(logic [44:0] word, logic [63:0] value, string source);
    sfl_tb_sb_record record;
    if (!by_value.exists(value)) return;
    record = by_value[value];
    if (record.addr[47:3] != word) return;
    if (!visible_epoch.exists(record.hart) || record.epoch > visible_epoch[record.hart]) begin
      visible_epoch[record.hart] = record.epoch;
      visible_source[record.hart] = $sformatf("store of %h to %h (epoch %0d, committed in cycle %0d) seen in %s",
                                              record.value, record.addr, record.epoch, record.commit_cycle, source);
    end
  endfunction

  // Every store of an earlier epoch than a visible store must be visible wherever the L2 is the coherence point
  function void check_frontier();
    foreach (pending[h]) begin
      sfl_tb_sb_record keep[$];
      sfl_tb_sb_record waiting[$] = pending[h];
      foreach (waiting[i]) begin
        sfl_tb_sb_record record = waiting[i];
        logic [41:0] line = record.addr[47:6];
        sfl_tb_dir_line entry = env.l2.dir(line);
        logic [63:0] memory;
        sfl_tb_sb_record seen;
        bit held = entry.owner == h || entry.awaited[h] ||
                   (env.l2.ports[h].wb_open && env.l2.ports[h].wb_first.addr == line);

        // Decide only where the L2 is the coherence point for the line
        if (record.epoch >= visible_epoch[h] || (!ideal && held)) begin
          keep.push_back(record);
          continue;
        end
        decided_checks++;
        memory = ideal ? sfl_tb_ideal_image::memory.read_bytes(record.addr, 8) : env.l2_memory.read_bytes(record.addr, 8);
        if (by_value.exists(memory) && by_value[memory].addr == record.addr && by_value[memory].index >= record.index)
          continue;
        sfl_tb_log::error($sformatf("hart %0d: store of %h to %h (epoch %0d, committed in cycle %0d) is not visible, but a later epoch is: %s; the L2 holds %h",
                                    h, record.value, record.addr, record.epoch, record.commit_cycle, visible_source[h],
                                    memory));
      end
      pending[h] = keep;
    end
  endfunction

  function void report_order();
    foreach (epochs_closed[kind]) sfl_tb_log::info($sformatf("order: %0d epochs closed by %s", epochs_closed[kind], kind));
    sfl_tb_log::info($sformatf("order: %0d stores tracked, %0d observations of tracked lines, %0d visibility checks decided at the L2",
                               by_value.size(), observations, decided_checks));
  endfunction

  // -------------------------------------------------------------------------
  // Epoch boundaries in both modes
  // -------------------------------------------------------------------------

  // Stores to slow lines, a boundary, then stores to owned lines, while snoops expose what became visible
  task epoch_order(string kind);
    logic [41:0] slow_lines[$];
    logic [41:0] fast_lines[$];
    logic [41:0] all_lines[$];
    int unsigned counter = 0;
    new_env();
    quiet_core(0);
    env.cores[0].keep_retired = 0;
    env.cores[0].log_commits = 1;
    env.cores[0].knobs.dispatch_idle_pct = 10;
    env.cores[0].knobs.issue_delay_max = 3;
    region(42'h2f0_0000, 24, 1, slow_lines);
    region(42'h2f1_0000, 8, 1, fast_lines);
    all_lines = slow_lines;
    foreach (fast_lines[i]) all_lines.push_back(fast_lines[i]);
    env.l2.line_pool = all_lines;
    start();
    cfg_init();
    track_order = 1;
    for (int round = 0; round < 8; round++) begin
      sfl_tb_list_stimulus list = new();
      mem_model_e model = round % 2 == 0 ? MODEL_RVWMO : MODEL_TSO;
      if (kind == "none") model = MODEL_TSO;
      if (kind != "mode" && cfg[0].active().model != model) apply_model(0, model);
      sfl_tb_log::info($sformatf("round %0d: %s, boundary %s", round, model.name(), kind));

      // Own the fast lines and drop the slow ones, so the slow stores wait for ReadUnique
      env.l2.knobs.snoop_pct = 0;
      env.l2.knobs.latency = 30;
      warm_lines(0, fast_lines, 1);
      foreach (slow_lines[i])
        if (env.l2.dir(slow_lines[i]).owner == 0 || env.l2.dir(slow_lines[i]).sharers[0])
          while (!env.l2.inject(0, slow_lines[i], SNP_TO_INVALID, "drop")) tick();
      quiet();
      env.l2.knobs.latency = 60 + 20 * (round % 3);
      env.l2.knobs.snoop_pct = 6;
      env.l2.knobs.snoop_held_weight = 6;
      env.l2.knobs.snoop_absent_weight = 0;

      // Groups: slow stores, a boundary, fast stores
      for (int g = 0; g < 40; g++) begin
        int unsigned slow_count = $urandom_range(1, 3);
        int unsigned fast_count = $urandom_range(1, 3);
        for (int k = 0; k < slow_count; k++)
          void'(list.add(MOP_STORE, {16'h0, slow_lines[$urandom_range(slow_lines.size() - 1)], 3'($urandom()), 3'b000},
                         SIZE_D, {8'hb0, 24'(round), 32'(++counter)}, $urandom_range(2), $urandom_range(2)));
        if (kind == "fence") void'(list.add(MOP_FENCE, '0, SIZE_D));
        else if (kind == "fence_tso") void'(list.add(MOP_FENCE_TSO, '0, SIZE_D));
        for (int k = 0; k < fast_count; k++)
          void'(list.add(MOP_STORE, {16'h0, fast_lines[$urandom_range(fast_lines.size() - 1)], 3'($urandom()), 3'b000},
                         SIZE_D, {8'hb0, 24'(round), 32'(++counter)}, $urandom_range(2), $urandom_range(2)));
        if (sfl_tb_random::chance(30))
          void'(list.load({16'h0, fast_lines[$urandom_range(fast_lines.size() - 1)], 3'($urandom()), 3'b000}, SIZE_D));
      end
      start_list(0, list);

      // A mode change is the boundary: apply one every few groups while the stores flow
      while (hart_busy(0) || cfg[0].busy || env.cfg_apply[0]) begin
        tick();
        if (kind == "mode" && !cfg[0].busy && !env.cfg_apply[0] && sfl_tb_random::chance(2)) begin
          lsu_cfg_t value = cfg[0].active();
          value.model = value.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
          write_cfg(0, value);
          start_apply(0);
        end
      end
      env.l2.knobs.snoop_pct = 0;
      quiet();
    end
    report_order();
    if (!ideal && decided_checks == 0) sfl_tb_log::error("order: no visibility check could be decided at the L2");
    finish_run();
  endtask

  // RVWMO coalesces stores into any entry of the epoch; TSO only into the youngest
  task rvwmo_coalesce();
    logic [41:0] lines[$];
    int unsigned committed[2];
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    region(42'h2f2_0000, 4, 1, lines);
    start();
    cfg_init();
    for (int pass = 0; pass < 2; pass++) begin
      sfl_tb_list_stimulus list = new();
      mem_model_e model = pass == 0 ? MODEL_RVWMO : MODEL_TSO;
      int unsigned committed_before;
      logic [41:0] first_line;
      apply_model(0, model);
      env.l2.knobs.latency = 400;
      for (int k = 0; k < 150; k++)
        void'(list.store({16'h0, lines[k % 2] + 42'(pass * 2), 3'(k / 2), 3'b000}, SIZE_D, 0, 0));
      first_line = lines[0] + 42'(pass * 2);
      committed_before = env.cores[0].committed_stores;
      start_list(0, list);

      // Count the commits made before the first ownership response
      while (!env.l2.fill_done_cycle.exists(first_line) && !ideal && sfl_tb_log::cycle < 3000000) tick();
      if (ideal) ticks(400);
      committed[pass] = env.cores[0].committed_stores - committed_before;
      sfl_tb_log::info($sformatf("%s: %0d of 150 stores alternating between two missing lines committed before the first ReadUnique answer",
                                 model.name(), committed[pass]));
      run_idle();
      quiet();
    end
    $display("MEASURE stores committed while two lines wait for ownership: RVWMO %0d, TSO %0d of 150 (at most %0d without combining)",
             committed[0], committed[1], sq_depth + SB_DEPTH);
    if (!ideal && committed[0] <= sq_depth + SB_DEPTH)
      sfl_tb_log::error($sformatf("RVWMO committed only %0d stores, so stores did not combine into older entries of the epoch",
                                  committed[0]));
    if (!ideal && committed[1] > sq_depth + SB_DEPTH)
      sfl_tb_log::error($sformatf("TSO committed %0d stores, more than the SQ and one entry per store in the SB can hold",
                                  committed[1]));
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Multi-hart store order
  // -------------------------------------------------------------------------

  // TSO drain order seen by another hart's in-order loads, read in reverse
  task tso_order_mh();
    sfl_tb_list_stimulus writer = new();
    sfl_tb_list_stimulus reader = new();
    logic [63:0] addrs[8];
    int unsigned violations = 0;
    int unsigned newer_seen = 0;
    new_env(1);
    if (env.num_harts < 2) begin
      $display("TEST FAILED: sb_tso_order_mh needs the four-hart build");
      $finish;
    end
    for (int h = 2; h < env.num_harts; h++) env.active[h] = 0;
    env.refmodel.shared_words = 1;
    env.cores[1].keep_retired = 1;
    foreach (addrs[j]) addrs[j] = {16'h0, 42'h2f3_0000 + 42'(j * 3), 3'(j), 3'b000};
    start();
    cfg_init();
    apply_model(0, MODEL_TSO);
    apply_model(1, MODEL_TSO);
    for (int k = 1; k <= 60; k++)
      foreach (addrs[j]) begin
        sfl_tb_op op = writer.add(MOP_STORE, addrs[j], SIZE_D, {8'h1, 8'(j), 16'h0, 32'(k)}, $urandom_range(3),
                                  $urandom_range(3));
        op.dispatch_at = 40 * k;
      end
    for (int pass = 0; pass < 200; pass++)
      for (int j = 7; j >= 0; j--) void'(reader.load(addrs[j], SIZE_D, $urandom_range(3)));
    env.cores[0].stimulus = writer;
    env.cores[0].stimulus_done = 0;
    env.cores[1].stimulus = reader;
    env.cores[1].stimulus_done = 0;
    env.cores[1].knobs.dispatch_idle_pct = 40;
    run_idle();

    // Within each pass the iteration seen never drops from a later word to an earlier one
    for (int i = 0; i + 8 <= env.cores[1].retired_ops.size(); i += 8) begin
      int unsigned seen[8];
      for (int k = 0; k < 8; k++) begin
        sfl_tb_op op = env.cores[1].retired_ops[i + k];
        seen[7 - k] = op.seen[63:56] == 8'h1 ? int'(op.seen[31:0]) : 0;
      end
      for (int j = 7; j > 0; j--) begin
        if (seen[j] > seen[j - 1]) begin
          violations++;
          if (violations <= 5)
            sfl_tb_log::error($sformatf("TSO store order: hart 1 read iteration %0d at word %0d, then iteration %0d at word %0d, which hart 0 stored earlier",
                                        seen[j], j, seen[j - 1], j - 1));
        end
        if (seen[j] != seen[j - 1]) newer_seen++;
      end
    end
    sfl_tb_log::info($sformatf("TSO store order: %0d passes, %0d places where a pass crossed the writer, %0d violations",
                               env.cores[1].retired_ops.size() / 8, newer_seen, violations));
    if (newer_seen == 0) sfl_tb_log::error("the reader never overlapped the writer");
    finish_run();
  endtask

  // A writer on another hart against this hart's store-buffer head
  task sb_head_writer();
    sfl_tb_list_stimulus target = new();
    sfl_tb_list_stimulus writer = new();
    logic [63:0] word = {16'h0, 42'h2f4_0000, 6'h8};
    longint unsigned begin_cycle;
    new_env(1);
    if (env.num_harts < 2) begin
      $display("TEST FAILED: dr05_sb_head_writer needs the four-hart build");
      $finish;
    end
    for (int h = 2; h < env.num_harts; h++) env.active[h] = 0;
    env.refmodel.shared_words = 1;
    for (int k = 0; k < 300; k++) begin
      sfl_tb_op op = writer.add(MOP_STORE, word, SIZE_D, {8'h2, 24'h0, 32'(k + 1)}, 0, 0);
      op.dispatch_at = 20 + 35 * k;
    end
    for (int k = 0; k < 150; k++) begin
      void'(target.add(MOP_STORE, word, SIZE_D, {8'h1, 24'h0, 32'(k + 1)}, 0, 0));
      void'(target.add(MOP_FENCE, '0, SIZE_D));
      void'(target.load(word, SIZE_D, 0));
    end
    env.watchdog_cycles = 1000;
    env.cores[0].stimulus = target;
    env.cores[0].stimulus_done = 0;
    env.cores[1].stimulus = writer;
    env.cores[1].stimulus_done = 0;
    start();
    cfg_init();
    begin_cycle = sfl_tb_log::cycle;
    run_idle();
    $display("MEASURE dr05 store side: 150 store, fence, load groups on hart 0 against a store every 35 cycles on hart 1 took %0d cycles",
             sfl_tb_log::cycle - begin_cycle);
    finish_run();
  endtask
endclass
