// Testbench environment: models, cycle loop, reset, drain and reports

class sfl_tb_env;
  int num_harts;
  int unsigned lq_depth;
  int unsigned sq_depth;
  virtual sfl_lsu_if vifs[$];
  sfl_tb_memory initial_image;
  sfl_tb_memory l2_memory;
  sfl_tb_memory walk_memory;
  sfl_tb_refmodel refmodel;
  sfl_tb_core cores[];
  sfl_tb_l2 l2;
  sfl_tb_walker walkers[];
  bit active[];
  string test_name;
  int unsigned seed;

  int unsigned watchdog_cycles = 3000;
  longint unsigned cycle_limit = 400000;
  bit reset_noise;
  bit ideal;
  bit first_cycle_snoop;
  logic [41:0] first_cycle_snoop_line;
  bit stopped;
  mem_model_e expected_model = MODEL_TSO;
  bit cfg_valid[];
  cfg_req_t cfg_request[];
  bit cfg_apply[];

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size);
    foreach (port_list.harts[h]) vifs.push_back(port_list.harts[h]);
    num_harts = vifs.size();
    lq_depth = lq_size;
    sq_depth = sq_size;
    initial_image = new();
    l2_memory = new();
    walk_memory = new(64'h0);
    refmodel = new(num_harts, initial_image);
    l2 = new(port_list, 0, l2_memory, refmodel);
    cores = new[num_harts];
    walkers = new[num_harts];
    active = new[num_harts];
    cfg_valid = new[num_harts];
    cfg_request = new[num_harts];
    cfg_apply = new[num_harts];
    foreach (cores[h]) begin
      cores[h] = new(h, vifs[h], refmodel, lq_size, sq_size);
      walkers[h] = new(vifs[h], walk_memory, 44'h1_0000 + 44'(h) * 44'h100);
      active[h] = 1;
    end
    l2.cores = cores;
  endfunction

  // Hold the static inputs: Bare translation in M mode, no PMP, one cacheable region
  function void drive_static(int h);
    virtual sfl_lsu_if vif = vifs[h];
    vif.xlate_cfg = '{mode: SATP_BARE, asid: '0, priv: PRIV_M, sum: 1'b0, mxr: 1'b0};
    vif.pmp_cfg = '0;
    vif.pmp_addr = '0;
    vif.pma = '0;
    vif.pma[0] = '{valid: 1'b1, base: '0, mask: '0, readable: 1'b1, writable: 1'b1, cacheable: 1'b1,
                   atomic: 1'b1};
    vif.sfence_valid = 1'b0;
    vif.sfence = '0;
    vif.cfg_req_valid = vif.rst_n && cfg_valid[h];
    vif.cfg_req = cfg_request[h];
    vif.cfg_apply_req = vif.rst_n && cfg_apply[h];
  endfunction

  // Drive random valid inputs while the hart is in reset
  function void drive_noise(int h);
    virtual sfl_lsu_if vif = vifs[h];
    vif.dispatch_valid = 3'($urandom());
    vif.ld_issue_valid = 2'($urandom());
    vif.st_issue_valid = 1'($urandom());
    vif.std_valid = 1'($urandom());
    vif.kill_valid = 1'($urandom());
    vif.st_commit_count = 2'($urandom());
    vif.l2_rsp_valid = 1'($urandom());
    vif.l2_snp_valid = 1'($urandom());
    vif.walk_fill_valid = 1'($urandom());
    vif.sfence_valid = 1'($urandom());
    vif.cfg_req_valid = 1'($urandom());
    vif.l2_req_ready = 1'($urandom());
    vif.l2_snp_rsp_ready = 1'($urandom());
    vif.walk_req_ready = 1'($urandom());
  endfunction

  // Drive everything quiet
  function void drive_idle(int h);
    virtual sfl_lsu_if vif = vifs[h];
    vif.dispatch_valid = '0;
    vif.ld_issue_valid = '0;
    vif.st_issue_valid = 1'b0;
    vif.std_valid = 1'b0;
    vif.kill_valid = 1'b0;
    vif.kill = '0;
    vif.st_commit_count = '0;
    vif.ld_retire_ptr = '0;
    vif.rob_head = '0;
    vif.l2_rsp_valid = 1'b0;
    vif.l2_snp_valid = 1'b0;
    vif.walk_fill_valid = 1'b0;
    vif.l2_req_ready = 1'b1;
    vif.l2_snp_rsp_ready = 1'b1;
    vif.walk_req_ready = 1'b1;
  endfunction

  // Drive every model for the coming rising edge
  function void drive_all();
    foreach (cores[h]) begin
      drive_static(h);
      if (!vifs[h].rst_n) begin
        if (reset_noise) drive_noise(h);
        else drive_idle(h);
      end else if (!active[h]) begin
        drive_idle(h);
      end else begin
        cores[h].drive();
        walkers[h].drive();
      end
    end
    l2.drive();
    foreach (cores[h]) if (!vifs[h].rst_n && reset_noise) drive_noise(h);
  endfunction

  // Observe the transfers that the coming rising edge completes
  function void sample_all();
    foreach (cores[h]) begin
      if (vifs[h].rst_n && active[h]) cores[h].sample();
      if (vifs[h].rst_n) walkers[h].sample();
      else if (vifs[h].ld_wb_valid === 2'b11 || vifs[h].ld_wb_valid === 2'b01 || vifs[h].ld_wb_valid === 2'b10)
        sfl_tb_log::error($sformatf("hart %0d: load writeback during reset", h));
    end
    l2.sample();
    check_watchdog();
  endfunction

  // One cycle: drive after the falling edge, sample just prior the rising edge
  task step();
    @(negedge vifs[0].clk);
    sfl_tb_log::cycle++;
    drive_all();
    #4;
    sample_all();
  endtask

  // One cycle that starts by setting a hart's reset
  task step_reset(int h, bit value);
    @(negedge vifs[0].clk);
    vifs[h].rst_n = value;
    sfl_tb_log::cycle++;
    drive_all();
    #4;
    sample_all();
  endtask

  function void check_watchdog();
    foreach (cores[h]) begin
      sfl_tb_core core = cores[h];
      if (!active[h] || core.idle() || !vifs[h].rst_n) begin
        core.last_progress_cycle = sfl_tb_log::cycle;
        continue;
      end
      if (sfl_tb_log::cycle - core.last_progress_cycle > watchdog_cycles) begin
        string oldest = "none dispatched";
        if (core.inflight() != 0)
          oldest = $sformatf("%s (dispatched in cycle %0d, issue ready from %0d, issued %0d, data sent %0d, done %0d)",
                             core.stream[0].describe(), core.stream[0].dispatch_cycle, core.stream[0].addr_ready_cycle,
                             core.stream[0].addr_issued, core.stream[0].data_issued, core.stream[0].done);
        watchdog($sformatf("hart %0d made no progress from cycle %0d to cycle %0d; oldest op %s", h,
                           core.last_progress_cycle, sfl_tb_log::cycle, oldest));
      end
    end
  endfunction

  // Assert reset on every hart; the models offer traffic in the first cycle after it
  task reset_all(int unsigned cycles);
    foreach (vifs[h]) vifs[h].rst_n = 1'b0;
    repeat (cycles) step();
    foreach (vifs[h]) begin
      l2.hart_reset(h);
      cores[h].restart();
    end
    if (first_cycle_snoop) void'(l2.inject(0, first_cycle_snoop_line, SNP_TO_INVALID, "first cycle"));
    @(negedge vifs[0].clk);
    foreach (vifs[h]) vifs[h].rst_n = 1'b1;
    sfl_tb_log::cycle++;
    drive_all();
    #4;
    sample_all();
  endtask

  // Reset one hart in the middle of traffic and restart it from memory
  task reset_hart(int h, int unsigned cycles);
    sfl_tb_log::info($sformatf("hart %0d: reset for %0d cycles", h, cycles));
    l2.hart_reset(h);
    cores[h].restart();
    refmodel.resync(h, ideal ? sfl_tb_ideal_image::memory : l2_memory);
    step_reset(h, 1'b0);
    repeat (cycles - 1) step();
    l2.hart_reset(h);
    refmodel.resync(h, ideal ? sfl_tb_ideal_image::memory : l2_memory);
    cores[h].restart();
    step_reset(h, 1'b1);
  endtask

  // Write one configuration register and apply the shadow set
  task configure(int h, logic [CFG_ADDR_W-1:0] addr, logic [CFG_DATA_W-1:0] data, output bit ok);
    int unsigned waited = 0;
    ok = 0;
    cfg_request[h] = '{write: 1'b1, addr: addr, wdata: data};
    cfg_valid[h] = 1;
    do begin
      step();
      waited++;
    end while (vifs[h].cfg_req_ready !== 1'b1 && waited < 200);
    cfg_valid[h] = 0;
    cfg_request[h] = '0;
    if (waited >= 200) begin
      sfl_tb_log::error($sformatf("hart %0d: the register port refused a write to %h for 200 cycles", h, addr));
      return;
    end

    // Hold the apply request until the acknowledge
    step();
    cfg_apply[h] = 1;
    waited = 0;
    do begin
      step();
      waited++;
    end while (vifs[h].cfg_apply_ack !== 1'b1 && waited < 2000);
    cfg_apply[h] = 0;
    if (waited >= 2000) begin
      sfl_tb_log::error($sformatf("hart %0d: no apply acknowledge within 2000 cycles", h));
      return;
    end
    if (vifs[h].cfg_apply_status != APPLY_OK) begin
      sfl_tb_log::error($sformatf("hart %0d: apply of register %h = %h rejected", h, addr, data));
      return;
    end
    step();
    ok = 1;
  endtask

  // Read one configuration register
  task config_read(int h, logic [CFG_ADDR_W-1:0] addr, output logic [CFG_DATA_W-1:0] data, output bit ok);
    int unsigned waited = 0;
    ok = 0;
    data = '0;
    cfg_request[h] = '{write: 1'b0, addr: addr, wdata: '0};
    cfg_valid[h] = 1;
    do begin
      step();
      waited++;
    end while (vifs[h].cfg_req_ready !== 1'b1 && waited < 200);
    cfg_valid[h] = 0;
    cfg_request[h] = '0;
    if (waited >= 200) begin
      sfl_tb_log::error($sformatf("hart %0d: the register port refused a read of %h for 200 cycles", h, addr));
      return;
    end
    step();
    if (vifs[h].cfg_rsp_valid !== 1'b1) begin
      sfl_tb_log::error($sformatf("hart %0d: no read data for register %h in the cycle after the read", h, addr));
      return;
    end
    data = vifs[h].cfg_rsp_rdata;
    ok = 1;
  endtask

  task run_until_idle(longint unsigned limit = 0);
    longint unsigned stop_at = limit == 0 ? cycle_limit : sfl_tb_log::cycle + limit;
    int unsigned last_report = 0;
    forever begin
      bit busy = 0;
      foreach (cores[h]) if (active[h] && !cores[h].idle()) busy = 1;
      if (!busy) break;
      if (sfl_tb_log::cycle >= stop_at) begin
        watchdog($sformatf("cycle limit %0d reached with work left", stop_at));
      end
      step();
      if (sfl_tb_log::cycle / 5000 != last_report) begin
        last_report = sfl_tb_log::cycle / 5000;
        progress();
      end
    end
  endtask

  function void progress();
    string text = $sformatf("progress:");
    foreach (cores[h]) if (active[h])
      text = {text, $sformatf(" hart %0d retired %0d loads, committed %0d stores;", h, cores[h].retired_loads,
                              cores[h].committed_stores)};
    sfl_tb_log::info($sformatf("%s %0d errors", text, sfl_tb_log::errors));
  endfunction

  // Wait for the L2 channels to stay quiet for a number of cycles
  task wait_quiet(int unsigned quiet_cycles, int unsigned limit);
    longint unsigned start = sfl_tb_log::cycle;
    longint unsigned quiet_since = sfl_tb_log::cycle;
    while (sfl_tb_log::cycle - quiet_since < quiet_cycles) begin
      step();
      if (!l2.quiet() || l2.last_request_cycle == sfl_tb_log::cycle) quiet_since = sfl_tb_log::cycle;
      if (sfl_tb_log::cycle - start > limit) begin
        watchdog($sformatf("the L2 channels did not go quiet within %0d cycles (cycle %0d)", limit,
                           sfl_tb_log::cycle));
      end
    end
  endtask

  // Drain stores, recall every line and compare memory with the reference model
  task drain_and_compare(bit compare = 1);
    int unsigned rounds = 0;
    if (ideal) begin
      wait_quiet(50, 20000);
      if (refmodel.shared_words) begin
        refmodel.coherence_check();
        return;
      end
      foreach (cores[h]) begin
        int unsigned compared;
        int unsigned mismatches;
        refmodel.final_compare(h, sfl_tb_ideal_image::memory, compared, mismatches);
        sfl_tb_log::info($sformatf("drain: behavioral LSU memory compared on %0d bytes, %0d mismatches", compared,
                                   mismatches));
      end
      return;
    end
    sfl_tb_log::info("drain: waiting for the store buffer to empty");
    l2.knobs.snoop_pct = 0;
    l2.knobs.snoop_after_fill_pct = 0;
    wait_quiet(300, 20000);
    do begin
      logic [41:0] held[$];
      longint unsigned prior = l2.last_request_cycle;
      rounds++;
      foreach (l2.directory[line]) begin
        if (l2.directory[line].owner >= 0 || l2.directory[line].sharers != 0) held.push_back(line);
      end
      foreach (held[i]) begin
        sfl_tb_dir_line entry = l2.dir(held[i]);
        for (int h = 0; h < num_harts; h++) begin
          if (entry.owner != h && !entry.sharers[h]) continue;
          while (!l2.inject(h, held[i], SNP_TO_INVALID, "final recall")) step();
        end
      end
      wait_quiet(100, 20000);
      if (l2.last_request_cycle == prior) break;
    end while (rounds < 4);
    if (!compare) return;
    if (num_harts == 1 || refmodel.shared_words == 0) begin
      foreach (cores[h]) begin
        int unsigned compared;
        int unsigned mismatches;
        if (!active[h]) continue;
        refmodel.final_compare(h, l2_memory, compared, mismatches);
        sfl_tb_log::info($sformatf("drain: hart %0d final memory compared on %0d bytes, %0d mismatches", h, compared,
                                   mismatches));
      end
    end else begin
      refmodel.coherence_check();
    end
  endtask

  function void report();
    foreach (cores[h]) begin
      sfl_tb_core core = cores[h];
      if (!active[h]) continue;
      sfl_tb_log::info($sformatf("hart %0d: %0d loads retired, %0d stores committed, %0d kills, %0d replays", h,
                                 core.retired_loads, core.committed_stores, core.kills, core.replays));
    end
    sfl_tb_log::info($sformatf("l2: ReadShared %0d, ReadUnique %0d, Upgrade %0d, WriteBack %0d, Evict %0d, snoops %0d (%0d injected), errors %0d",
                               l2.requests[L2_READ_SHARED], l2.requests[L2_READ_UNIQUE], l2.requests[L2_UPGRADE],
                               l2.requests[L2_WRITEBACK], l2.requests[L2_EVICT], l2.snoops_sent,
                               l2.snoops_injected, l2.errors_sent));
    foreach (l2.snoop_categories[c])
      sfl_tb_log::info($sformatf("l2: injected snoops to lines %s: %0d", c, l2.snoop_categories[c]));
    if (l2.awaited_expired != 0)
      sfl_tb_log::info($sformatf("l2: %0d snoop answers of I without data from an owner were taken as a clean drop",
                                 l2.awaited_expired));
    if (l2.max_rsp_wait != 0 || l2.snoops_deferred != 0 || l2.beats_dropped != 0)
      sfl_tb_log::info($sformatf("l2: largest response wait %0d cycles (limit %0d), %0d cycles with a snoop deferred behind a waiting response, %0d response beats dropped by resets",
                                 l2.max_rsp_wait, l2.knobs.rsp_wait_limit, l2.snoops_deferred, l2.beats_dropped));
    if (l2.snoops_refused != 0)
      sfl_tb_log::info($sformatf("l2: %0d snoops were not accepted in the cycle they were first presented",
                                 l2.snoops_refused));
    if (l2.snoops_sent != 0)
      sfl_tb_log::info($sformatf("l2: response channel held off in %0d cycles (%0d with a beat waiting), open in %0d cycles that allowed a hold-off",
                                 l2.rsp_held_cycles, l2.rsp_held_with_beat, l2.rsp_open_when_allowed));
    if (l2.bursts_sent != 0 || l2.fills_after_snoop != 0)
      sfl_tb_log::info($sformatf("l2: %0d fill bursts, longest run of beats %0d, %0d fills sent behind a snoop of their line (%0d of those snoops served before the fill)",
                                 l2.bursts_sent, l2.longest_burst, l2.fills_after_snoop, l2.crossings_before_fill));
    if (l2.snoops_sent != 0)
      $display("MEASURE largest snoop response time: %0d cycles (budget 40)", l2.max_snoop_response);
    sfl_tb_log::info($sformatf("refmodel: %0d loads checked, %0d stores committed, %0d L2 bytes checked",
                               refmodel.loads_checked, refmodel.stores_committed, refmodel.l2_bytes_checked));
  endfunction

  function void latency_report(sfl_tb_tag_e tag, string label, int unsigned target, bit enforce);
    int unsigned histogram[int];
    int unsigned total = 0;
    int lowest = -1;
    int common = -1;
    foreach (cores[h]) if (cores[h].latency.exists(tag)) foreach (cores[h].latency[tag][l]) begin
      histogram[l] += cores[h].latency[tag][l];
      total += cores[h].latency[tag][l];
    end
    foreach (histogram[l]) begin
      if (lowest < 0 || l < lowest) lowest = l;
      if (common < 0 || histogram[l] > histogram[common]) common = l;
    end
    if (total == 0) begin
      sfl_tb_log::error($sformatf("no %s load completed, so its load-to-use was not measured", label));
      return;
    end
    $display("MEASURE load-to-use %s: lowest %0d, most common %0d cycles over %0d loads (target %0d)", label, lowest,
             common, total, target);
    if (enforce && lowest > int'(target))
      sfl_tb_log::error($sformatf("load-to-use %s is %0d cycles, target %0d", label, lowest, target));
  endfunction

  function void watchdog(string message);
    if (stopped) return;
    $display("WATCHDOG: %s", message);
    l2.dump();
    stopped = 1;
    finish();
  endfunction

  function void finish();
    report();
    if (sfl_tb_log::errors != 0) $display("TEST FAILED: %s: %0d errors, first at %s", test_name, sfl_tb_log::errors,
                                          sfl_tb_log::first_error);
    else if (stopped) $display("TEST FAILED: %s stopped early", test_name);
    else $display("TEST PASSED");
    $finish;
  endfunction
endclass
