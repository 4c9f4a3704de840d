// Dependence predictor tests

// Random traffic from a small loop of instruction addresses, so store-load pairs recur
class sfl_tb_loop_stimulus extends sfl_tb_random_stimulus;
  int unsigned loop_length = 97;

  virtual function sfl_tb_op next_op(int hart);
    sfl_tb_op op = super.next_op(hart);
    if (op != null) op.pc = 64'h8004_0000 + 64'((generated % loop_length) * 4);
    return op;
  endfunction
endclass

class sfl_tb_mdp_tests extends sfl_tb_cfg_tests;
  localparam logic [63:0] STORE_PC = 64'h8001_2340;
  localparam logic [63:0] LOAD_PC = 64'h8002_5678;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_mdp();
    case (name)
      "mdp_pair_trains": pair_trains();
      "mdp_disable_traffic": disable_traffic();
      "mdp_clear": clear();
      "mdp_kill_reuse": kill_reuse();
      "mdp_replay_count": replay_count();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // Add one store-load pair: the store resolves its address late, the load issues at once
  function void add_pair(sfl_tb_list_stimulus list, logic [63:0] addr, longint unsigned at, int unsigned store_delay = 30,
                         output sfl_tb_op store, output sfl_tb_op load);
    store = list.add(MOP_STORE, addr, SIZE_D, sfl_tb_random::word(), store_delay, 0);
    store.pc = STORE_PC;
    store.dispatch_at = at;
    load = list.load(addr, SIZE_D, 1);
    load.pc = LOAD_PC;
  endfunction

  // Run pairs spaced apart and return the replays of each
  task run_pairs(int unsigned count, logic [63:0] addr, int unsigned spacing, ref int unsigned replays[$],
                 input bit filler = 0);
    sfl_tb_list_stimulus list = new();
    longint unsigned at = sfl_tb_log::cycle + 10;
    sfl_tb_op loads[$];
    int unsigned seen = env.cores[0].replays;
    replays.delete();
    for (int k = 0; k < count; k++) begin
      sfl_tb_op store;
      sfl_tb_op load;
      add_pair(list, addr, at + k * spacing, 30, store, load);
      loads.push_back(load);
      // Keep filler loads and stores on separate lines, so that only the pairs can replay
      if (filler)
        for (int f = 0; f < 6; f++) begin
          bit filler_store = f % 3 == 2;
          logic [63:0] other = {16'h0, 42'h2f8_0000 + 42'(filler_store ? 8 + $urandom_range(7) : $urandom_range(7)),
                                3'($urandom()), 3'b000};
          if (filler_store) void'(list.store(other, SIZE_D));
          else void'(list.load(other, SIZE_D));
        end
    end
    start_list(0, list);
    for (int k = 0; k < count; k++) begin
      longint unsigned window_end = at + (k + 1) * spacing;
      while (sfl_tb_log::cycle < window_end) tick();
      replays.push_back(env.cores[0].replays - seen);
      seen = env.cores[0].replays;
    end
    run_idle();
  endtask

  function string list_text(int unsigned values[$]);
    string text = "";
    foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
    return text;
  endfunction

  task warm_pair_line(logic [63:0] addr);
    logic [41:0] lines[$];
    lines.push_back(addr[47:6]);
    lines.push_back(42'h2f8_0000);
    warm_lines(0, lines, 1);
  endtask

  // A pair replays once, trains, and is held from then on
  task pair_trains();
    logic [63:0] addr = {16'h0, 42'h2f7_0000, 6'h10};
    int unsigned replays[$];
    new_env();
    quiet_core(0);
    start();
    cfg_init();
    warm_pair_line(addr);
    run_pairs(20, addr, 80, replays);
    sfl_tb_log::info($sformatf("mdp: replays per pair:%s", list_text(replays)));
    if (replays[0] == 0) sfl_tb_log::error("mdp: the first pair did not replay, so the case was not reached");
    if (!ideal) for (int k = 1; k < replays.size(); k++)
      if (replays[k] != 0)
        sfl_tb_log::error($sformatf("mdp: pair %0d replayed %0d times after the predictor was trained by pair 0", k,
                                    replays[k]));
    finish_run();
  endtask

  // Disable and enable the predictor under traffic
  task disable_traffic();
    logic [63:0] addr = {16'h0, 42'h2f7_0040, 6'h18};
    int unsigned replays[$];
    sfl_tb_list_stimulus list = new();
    sfl_tb_op store;
    sfl_tb_op load;
    sfl_tb_op current;
    lsu_cfg_t value;
    int unsigned seen;
    new_env();
    quiet_core(0);
    start();
    cfg_init();
    warm_pair_line(addr);

    // Train under traffic
    run_pairs(4, addr, 80, replays, 1);
    sfl_tb_log::info($sformatf("mdp enabled: replays per pair:%s", list_text(replays)));
    if (!ideal && (replays[0] == 0 || replays[1] + replays[2] + replays[3] != 0))
      sfl_tb_log::error($sformatf("mdp enabled: replays per pair%s, expected one for the first pair only",
                                  list_text(replays)));

    // A load dispatched before the disable keeps its wait
    seen = env.cores[0].replays;
    add_pair(list, addr, sfl_tb_log::cycle + 5, 120, store, load);
    start_list(0, list);
    do begin
      tick();
      current = live(0, load);
    end while (current == null || !current.dispatched);
    ticks(10);
    value = cfg[0].active();
    value.mdp_disable = 1;
    apply(0, value);
    run_idle();
    if (!ideal && env.cores[0].replays != seen)
      sfl_tb_log::error("mdp: a load dispatched before the disable lost its wait and replayed");

    // Disabled: every pair replays and nothing trains
    run_pairs(4, addr, 80, replays, 1);
    sfl_tb_log::info($sformatf("mdp disabled: replays per pair:%s", list_text(replays)));
    foreach (replays[k])
      if (replays[k] == 0)
        sfl_tb_log::error($sformatf("mdp disabled: pair %0d did not replay, so a prediction was used", k));

    // Enabled again: the predictor starts empty
    value = cfg[0].active();
    value.mdp_disable = 0;
    apply(0, value);
    run_pairs(4, addr, 80, replays, 1);
    sfl_tb_log::info($sformatf("mdp enabled again: replays per pair:%s", list_text(replays)));
    if (replays[0] == 0) sfl_tb_log::error("mdp enabled again: the first pair did not replay, so the tables were not empty");
    if (!ideal && replays[1] + replays[2] + replays[3] != 0)
      sfl_tb_log::error($sformatf("mdp enabled again: replays per pair%s, expected none after the first",
                                  list_text(replays)));
    finish_run();
  endtask

  // The SSIT is cleared every 65,536 cycles from the end of reset
  task clear();
    logic [63:0] addr = {16'h0, 42'h2f7_0080, 6'h20};
    int unsigned replays[$];
    longint unsigned reset_end;
    longint unsigned clear_cycle;
    int unsigned spacing = 500;
    longint unsigned first_at;
    int unsigned late = 0;
    new_env();
    quiet_core(0);
    start();
    reset_end = sfl_tb_log::cycle;
    clear_cycle = reset_end + 65536;
    cfg_init();
    warm_pair_line(addr);
    first_at = sfl_tb_log::cycle + 10;
    run_pairs(int'((clear_cycle + 3000 - first_at) / spacing), addr, spacing, replays);
    foreach (replays[k]) begin
      longint unsigned at = first_at + k * spacing;
      if (k == 0 || replays[k] == 0) continue;
      if (at + spacing > clear_cycle && at < clear_cycle + spacing) late++;
      else if (!ideal)
        sfl_tb_log::error($sformatf("mdp: pair %0d, dispatched in cycle %0d, replayed %0d times away from the clearing in cycle %0d",
                                    k, at, replays[k], clear_cycle));
    end
    sfl_tb_log::info($sformatf("mdp: %0d pairs, first replays %0d, %0d replays around the clearing in cycle %0d",
                               replays.size(), replays[0], late, clear_cycle));
    if (replays[0] == 0) sfl_tb_log::error("mdp: the first pair did not replay, so the case was not reached");
    if (!ideal && late != 1)
      sfl_tb_log::error($sformatf("mdp: %0d pairs replayed around the clearing, expected exactly one", late));
    finish_run();
  endtask

  // A kill of a predicted store, and a new store in its SQ slot that the load must not wait for
  task kill_reuse();
    logic [63:0] addr = {16'h0, 42'h2f7_00c0, 6'h28};
    int unsigned replays[$];
    new_env();
    quiet_core(0);
    start();
    cfg_init();
    warm_pair_line(addr);
    run_pairs(2, addr, 80, replays);
    for (int round = 0; round < 6; round++) begin
      sfl_tb_list_stimulus list = new();
      sfl_tb_op store;
      sfl_tb_op load;
      sfl_tb_op current;
      sfl_tb_op new_store;
      sfl_tb_op new_load;
      sq_ptr_t killed_slot;

      // A predicted pair whose store has no address yet
      add_pair(list, addr, sfl_tb_log::cycle + 5, hold, store, load);
      start_list(0, list);
      do begin
        tick();
        current = live(0, load);
      end while (current == null || !current.dispatched);
      ticks(4);
      current = live(0, store);
      killed_slot = current.sq_ptr;

      // Kill both, then reuse the slot with an unrelated store and load the same bytes again
      env.cores[0].forced_kill_order = longint'(current.order);
      do tick(); while (env.cores[0].forced_kill_order >= 0);
      new_store = list.add(MOP_STORE, {16'h0, 42'h2f8_0000 + 42'(round + 1), 6'h0}, SIZE_D, sfl_tb_random::word(), 150, 0);
      new_store.pc = 64'h8003_0000 + 64'(round * 64);
      new_load = list.load(addr, SIZE_D, 1);
      new_load.pc = LOAD_PC;
      env.cores[0].stimulus_done = 0;
      do begin
        tick();
        current = live(0, new_store);
      end while (current != null && !current.dispatched);
      if (current != null && current.sq_ptr != killed_slot)
        sfl_tb_log::error($sformatf("round %0d: the new store took SQ slot %0d.%0d, not the killed store's slot %0d.%0d",
                                    round, current.sq_ptr.wrap, current.sq_ptr.idx, killed_slot.wrap, killed_slot.idx));
      run_idle();
      current = retired_op(0, new_load);
      if (current == null) begin
        sfl_tb_log::error($sformatf("round %0d: the new load did not retire", round));
        continue;
      end
      begin
        sfl_tb_log::info($sformatf("round %0d: killed store in SQ slot %0d.%0d, new load written back in cycle %0d, issued in cycle %0d",
                                   round, killed_slot.wrap, killed_slot.idx, current.done_cycle,
                                   current.addr_issue_cycle));
        if (!ideal && current.done_cycle > current.addr_issue_cycle + 100)
          sfl_tb_log::error($sformatf("round %0d: the load waited %0d cycles, as if for the unrelated store that took the killed store's SQ slot",
                                      round, current.done_cycle - current.addr_issue_cycle));
      end
      quiet();
    end
    finish_run();
  endtask

  // The replay count of one random program with the predictor on and off
  task replay_count();
    logic [41:0] lines[$];
    sfl_tb_loop_stimulus source = new();
    sfl_tb_op ops[$];
    int unsigned counts[2];
    new_env();
    region(42'h2f9_0000, 24, 1, lines);
    source.use_lines(lines);
    source.ops_total = 5000;
    source.alias_pct = 45;
    source.load_pct = 55;
    while (1) begin
      sfl_tb_op op = source.next_op(0);
      if (op == null) break;
      ops.push_back(op);
    end
    env.cores[0].knobs.issue_delay_max = 10;
    start();
    cfg_init();
    for (int pass = 0; pass < 2; pass++) begin
      sfl_tb_list_stimulus list = new();
      int unsigned replays_before = env.cores[0].replays;
      lsu_cfg_t value = cfg[0].active();
      value.mdp_disable = pass == 1;
      apply(0, value);
      foreach (ops[i]) begin
        list.ops.push_back(ops[i].copy_static());
      end
      run_list(0, list);
      counts[pass] = env.cores[0].replays - replays_before;
      quiet();
    end
    $display("MEASURE replays of one 5000-op random program from a 97-instruction loop: %0d with the predictor on, %0d with it off",
             counts[0], counts[1]);
    finish_run();
  endtask
endclass
