// Reconfiguration tests

// Configuration of one hart as the testbench expects it
class sfl_tb_cfg_model;
  int hart;
  lsu_cfg_t reset_value;
  lsu_cfg_t shadow;
  lsu_cfg_t settings[$];
  int unsigned setting_of[longint unsigned];
  int unsigned build_lq;
  int unsigned build_sq;
  int unsigned build_mshr;
  int unsigned build_ways;

  // Apply in progress
  bit busy;
  longint unsigned apply_cycle;
  longint unsigned ack_cycle;
  lsu_cfg_t target;
  bit expect_reject;
  int unsigned accepted;
  int unsigned rejected;
  int unsigned last_wait;

  // Activity seen at the ports
  longint unsigned last_commit_cycle;
  longint unsigned last_retire_cycle;
  int unsigned retired_seen;
  int unsigned max_lq[int unsigned];
  int unsigned max_sq[int unsigned];
  int unsigned max_reads[int unsigned];

  function new(int index);
    hart = index;
  endfunction

  function lsu_cfg_t active();
    return settings[$];
  endfunction

  function void restart();
    settings.delete();
    settings.push_back(reset_value);
    shadow = reset_value;
    setting_of.delete();
    busy = 0;
  endfunction

  function logic [7:0] ways_mask();
    return 8'((1 << build_ways) - 1);
  endfunction

  function bit rejects(lsu_cfg_t value);
    return value.way_enable == '0 || value.lq_limit == 0 || value.lq_limit > build_lq || value.sq_limit == 0 ||
           value.sq_limit > build_sq || value.mshr_limit == 0 || value.mshr_limit > build_mshr;
  endfunction

  static function string describe(lsu_cfg_t value);
    return $sformatf("%s fwd_disable %0d mdp_disable %0d LQ %0d SQ %0d MSHR %0d ways %b", value.model.name(),
                     value.fwd_disable, value.mdp_disable, value.lq_limit, value.sq_limit, value.mshr_limit,
                     value.way_enable);
  endfunction

  static function string change(lsu_cfg_t old_set, lsu_cfg_t new_set);
    string text = "";
    if (old_set.model != new_set.model) text = {text, $sformatf(" model %s to %s", old_set.model.name(), new_set.model.name())};
    if (old_set.fwd_disable != new_set.fwd_disable) begin
      if (new_set.fwd_disable) text = {text, " forwarding disable"};
      else text = {text, " forwarding enable"};
    end
    if (old_set.mdp_disable != new_set.mdp_disable) begin
      if (new_set.mdp_disable) text = {text, " prediction disable"};
      else text = {text, " prediction enable"};
    end
    if (old_set.lq_limit != new_set.lq_limit) text = {text, $sformatf(" LQ %0d to %0d", old_set.lq_limit, new_set.lq_limit)};
    if (old_set.sq_limit != new_set.sq_limit) text = {text, $sformatf(" SQ %0d to %0d", old_set.sq_limit, new_set.sq_limit)};
    if (old_set.mshr_limit != new_set.mshr_limit)
      text = {text, $sformatf(" MSHR %0d to %0d", old_set.mshr_limit, new_set.mshr_limit)};
    if (old_set.way_enable != new_set.way_enable)
      text = {text, $sformatf(" ways %b to %b", old_set.way_enable, new_set.way_enable)};
    if (text == "") text = " no change";
    return text;
  endfunction
endclass

// One WriteBack or Evict seen on the request channel
typedef struct {
  l2_req_op_e      op;
  longint unsigned cycle;
} sfl_tb_release_t;

class sfl_tb_cfg_tests extends sfl_tb_tests;
  sfl_tb_cfg_model cfg[];
  sfl_tb_release_t releases[int][logic [41:0]][$];
  int unsigned reads_sent[int][logic [41:0]];
  int unsigned fwd_disabled_overlaps;
  int unsigned fwd_disabled_checked;
  int unsigned fwd_disabled_telling;
  longint unsigned last_progress_report;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_cfg();
    case (name)
      "dr07_way_disable_dirty": way_disable_dirty();
      "dr12_flush_during_upgrade": flush_during_upgrade();
      "cfg_mode_switch_time": mode_switch_time();
      "cfg_mode_random": random_applies("mode");
      "cfg_fwd_random": random_applies("fwd");
      "cfg_mdp_random": random_applies("mdp");
      "cfg_lq_limit_random": random_applies("lq");
      "cfg_sq_limit_random": random_applies("sq");
      "cfg_mshr_limit_random": random_applies("mshr");
      "cfg_way_random": random_applies("way");
      "cfg_all_random": random_applies("all");
      "cfg_reject": reject();
      "cfg_back_to_back": back_to_back();
      "cfg_reset_mid_apply": reset_mid_apply(0);
      "cfg_reset_mid_flush": reset_mid_apply(1);
      "cfg_flush_snoop_all": flush_snoop_all();
      "cfg_flush_sb_owner": flush_sb_owner();
      "cfg_way_disable_fill": way_disable_fill();
      "cfg_way_capacity": way_capacity();
      "cfg_fwd_disable_inflight": fwd_disable_inflight();
      "cfg_mode_switch_busy": mode_switch_busy();
      "cfg_mode_switch_busy_sc": mode_switch_busy_sc();
      "dr12_flush_upgrade_lrsc": flush_reservation(1);
      "cfg_way_disable_reservation": flush_reservation(0);
      "dr01_mode_switch_mp": mode_switch_mp();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Cycle loop with the configuration monitor
  // -------------------------------------------------------------------------

  virtual task tick();
    env.step();
    monitor();
    if (sfl_tb_log::cycle / 5000 != last_progress_report) begin
      last_progress_report = sfl_tb_log::cycle / 5000;
      env.progress();
    end
  endtask

  task ticks(int unsigned count);
    repeat (count) tick();
  endtask

  // An op has left the core's window once it was dispatched and is no longer in flight
  function bit left_core(int h, sfl_tb_op op);
    return op.dispatched && live(h, op) == null;
  endfunction

  function bit hart_busy(int h);
    return env.active[h] && !env.cores[h].idle();
  endfunction

  task run_idle(longint unsigned limit = 200000);
    longint unsigned stop_at = sfl_tb_log::cycle + limit;
    forever begin
      bit busy = 0;
      foreach (env.cores[h]) if (hart_busy(h) || cfg[h].busy || env.cfg_apply[h]) busy = 1;
      if (!busy) break;
      if (sfl_tb_log::cycle >= stop_at) env.watchdog($sformatf("cycle limit %0d reached with work left", stop_at));
      tick();
    end
  endtask

  task quiet(int unsigned cycles = 50);
    longint unsigned start_cycle = sfl_tb_log::cycle;
    longint unsigned quiet_since = sfl_tb_log::cycle;
    while (sfl_tb_log::cycle - quiet_since < cycles) begin
      tick();
      if (!env.l2.quiet() || env.l2.last_request_cycle == sfl_tb_log::cycle) quiet_since = sfl_tb_log::cycle;
      if (sfl_tb_log::cycle - start_cycle > 30000) env.watchdog("the L2 channels did not go quiet within 30000 cycles");
    end
  endtask

  task run_list(int h, sfl_tb_list_stimulus list);
    start_list(h, list);
    run_idle();
  endtask

  function void monitor();
    foreach (env.cores[h]) begin
      if (!env.active[h] || harts[h].rst_n !== 1'b1) continue;
      monitor_hart(h);
      monitor_requests(h);
    end
  endfunction

  function void monitor_hart(int h);
    sfl_tb_cfg_model model = cfg[h];
    virtual sfl_lsu_if vif = harts[h];
    sfl_tb_core core = env.cores[h];
    longint unsigned now = sfl_tb_log::cycle;
    bit dispatched_now = 0;
    int unsigned reads;
    int unsigned read_limit;

    // Find the apply point: the first cycle with the request high and no apply in progress
    if (env.cfg_apply[h] && !model.busy && now > model.ack_cycle + 1) begin
      model.busy = 1;
      model.apply_cycle = now;
      model.target = model.shadow;
      model.expect_reject = model.rejects(model.shadow);
      sfl_tb_log::info($sformatf("hart %0d: apply requested in cycle %0d:%s%s", h, now,
                                 sfl_tb_cfg_model::change(model.active(), model.target),
                                 model.expect_reject ? string'(" (invalid, expected to be rejected)") : string'("")));
    end
    if (vif.cfg_apply_ack === 1'b1) begin
      if (!model.busy) sfl_tb_log::error($sformatf("hart %0d: apply acknowledge in cycle %0d without a request", h, now));
      else finish_apply(h);
    end else if (vif.cfg_apply_ack !== 1'b0) begin
      sfl_tb_log::error($sformatf("hart %0d: cfg_apply_ack_o is unknown", h));
    end

    // Tag the ops accepted this cycle with the settings they run under
    for (int i = int'(core.dispatched_count) - 1; i >= 0; i--) begin
      sfl_tb_op op = core.stream[i];
      if (!op.dispatched || op.dispatch_cycle != now) break;
      if (model.busy && now > model.apply_cycle && !model.expect_reject)
        sfl_tb_log::error($sformatf("hart %0d: %s accepted on dispatch while the apply requested in cycle %0d is pending",
                                    h, op.describe(), model.apply_cycle));
      model.setting_of[op.order] = model.settings.size() - 1;
      dispatched_now = 1;
    end

    // Check the queue limits on every accepted dispatch
    if (dispatched_now) begin
      int unsigned index = model.settings.size() - 1;
      int unsigned lq = core.lq_used();
      int unsigned sq = core.sq_uncommitted();
      if (lq > model.active().lq_limit)
        sfl_tb_log::error($sformatf("hart %0d: dispatch accepted up to %0d LQ entries in use, LQ limit %0d", h, lq,
                                    model.active().lq_limit));
      if (sq > model.active().sq_limit)
        sfl_tb_log::error($sformatf("hart %0d: dispatch accepted up to %0d uncommitted SQ entries, SQ limit %0d", h,
                                    sq, model.active().sq_limit));
      if (!model.max_lq.exists(index) || lq > model.max_lq[index]) model.max_lq[index] = lq;
      if (!model.max_sq.exists(index) || sq > model.max_sq[index]) model.max_sq[index] = sq;
    end

    // Check the MSHR limit on reads and upgrades at the L2
    reads = env.l2.ports[h].read_open.size();
    read_limit = model.active().mshr_limit;
    if (model.busy && model.target.mshr_limit > read_limit) read_limit = model.target.mshr_limit;
    if (reads > read_limit)
      sfl_tb_log::error($sformatf("hart %0d: %0d reads and upgrades outstanding, MSHR limit %0d", h, reads, read_limit));
    if (!model.busy) begin
      int unsigned index = model.settings.size() - 1;
      if (!model.max_reads.exists(index) || reads > model.max_reads[index]) model.max_reads[index] = reads;
    end

    // Record the last commit and retirement for the mode switch time
    if (vif.st_commit_count != 0) model.last_commit_cycle = now;
    if (core.retired_loads != model.retired_seen) begin
      model.retired_seen = core.retired_loads;
      model.last_retire_cycle = now;
    end

    // Check loads dispatched with forwarding disabled at their writeback
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (vif.ld_wb_valid[p] !== 1'b1 || vif.ld_wb[p].fault.valid) continue;
      if (!core.by_rob.exists(int'(vif.ld_wb[p].rob))) continue;
      check_forward(h, core.by_rob[int'(vif.ld_wb[p].rob)], vif.ld_wb[p].data);
    end
  endfunction

  // Compare the acknowledged apply with what it had to wait for
  function void finish_apply(int h);
    sfl_tb_cfg_model model = cfg[h];
    sfl_tb_core core = env.cores[h];
    virtual sfl_lsu_if vif = harts[h];
    longint unsigned now = sfl_tb_log::cycle;
    lsu_cfg_t old_set = model.active();
    lsu_cfg_t new_set = model.target;
    int unsigned older_lq = 0;
    int unsigned older_sq = 0;
    int unsigned older_ops = 0;
    model.busy = 0;
    model.ack_cycle = now;
    model.last_wait = int'(now - model.apply_cycle);
    env.cfg_apply[h] = 0;
    if (model.expect_reject) begin
      model.rejected++;
      if (vif.cfg_apply_status != APPLY_REJECTED)
        sfl_tb_log::error($sformatf("hart %0d: invalid apply (%s) acknowledged with %s", h,
                                    sfl_tb_cfg_model::describe(new_set), vif.cfg_apply_status.name()));
      if (now != model.apply_cycle + 1)
        sfl_tb_log::error($sformatf("hart %0d: rejected apply requested in cycle %0d acknowledged in cycle %0d, expected the next cycle",
                                    h, model.apply_cycle, now));
      sfl_tb_log::info($sformatf("hart %0d: invalid apply rejected in cycle %0d", h, now));
      return;
    end
    if (vif.cfg_apply_status != APPLY_OK) begin
      sfl_tb_log::error($sformatf("hart %0d: valid apply (%s) acknowledged with %s", h,
                                  sfl_tb_cfg_model::describe(new_set), vif.cfg_apply_status.name()));
      return;
    end
    model.accepted++;

    // Count the older ops still in flight; ops accepted in this cycle are younger
    for (int i = 0; i < int'(core.dispatched_count); i++) begin
      sfl_tb_op op = core.stream[i];
      if (op.dispatch_cycle == now) continue;
      older_ops++;
      if (mop_uses_lq(op.mtype)) older_lq++;
      if (mop_uses_sq(op.mtype)) older_sq++;
    end
    if (new_set.model != old_set.model && older_ops != 0)
      sfl_tb_log::error($sformatf("hart %0d: memory model change acknowledged in cycle %0d with %0d older ops in flight (oldest %s)",
                                  h, now, older_ops, core.stream[0].describe()));
    if (new_set.lq_limit < old_set.lq_limit && older_lq > new_set.lq_limit)
      sfl_tb_log::error($sformatf("hart %0d: LQ limit %0d acknowledged with %0d older LQ entries in use", h,
                                  new_set.lq_limit, older_lq));
    if (new_set.sq_limit < old_set.sq_limit && older_sq > new_set.sq_limit)
      sfl_tb_log::error($sformatf("hart %0d: SQ limit %0d acknowledged with %0d older ops uncommitted", h,
                                  new_set.sq_limit, older_sq));
    if (new_set.mshr_limit < old_set.mshr_limit && env.l2.ports[h].read_open.size() > new_set.mshr_limit)
      sfl_tb_log::error($sformatf("hart %0d: MSHR limit %0d acknowledged with %0d reads outstanding", h,
                                  new_set.mshr_limit, env.l2.ports[h].read_open.size()));
    model.settings.push_back(new_set);
    sfl_tb_log::info($sformatf("hart %0d: apply acknowledged in cycle %0d, %0d cycles after the request", h, now,
                               model.last_wait));

    // A model change ends the reservation in the acknowledge cycle
    if (new_set.model != old_set.model && core.reservation != RES_NONE) begin
      core.reservation = RES_GONE;
      core.reservation_why = $sformatf(", cleared by the model change acknowledged in cycle %0d", now);
    end
  endfunction

  // A load dispatched with forwarding disabled takes no byte from a store that has not committed. A byte that
  // equals an uncommitted older store and none of the values that memory and the committed stores gave it
  // while the load executed can only have been forwarded. A byte for which the two agree cannot be told apart.
  function void check_forward(int h, sfl_tb_op op, logic [63:0] seen);
    sfl_tb_cfg_model model = cfg[h];
    sfl_tb_hart_ref ref_hart = env.refmodel.harts[h];
    longint unsigned now = sfl_tb_log::cycle;
    bit from_store = 0;
    bit waited = 0;
    bit telling = 0;
    string taken = "";
    if (op.mtype != MOP_LOAD || !model.setting_of.exists(op.order)) return;
    if (!model.settings[model.setting_of[op.order]].fwd_disable) return;
    if (env.refmodel.line_unknown(h, op.pa, op.bytes())) return;
    for (int b = 0; b < op.bytes(); b++) begin
      logic [47:0] addr = op.pa + 48'(b);
      logic [7:0] value = seen[b*8 +: 8];
      sfl_tb_byte_version_t versions[$];
      logic [7:0] values[$];
      longint unsigned cycles[$];
      logic [7:0] cached[$];
      bit differs = 0;
      if (!ref_hart.spec.exists(addr)) continue;
      versions = ref_hart.spec[addr];

      // Collect the values of the byte in memory from the load's issue to this cycle
      if (ref_hart.history.exists(addr)) begin
        values = ref_hart.history[addr];
        cycles = ref_hart.history_cycle[addr];
      end else begin
        values.push_back(env.refmodel.base.read_byte(addr));
        cycles.push_back(0);
      end
      foreach (values[k]) begin
        bit later = k + 1 < values.size();
        if (cycles[k] >= now && k != 0) continue;
        if (later && cycles[k + 1] < now && cycles[k + 1] <= op.addr_issue_cycle) continue;
        cached.push_back(values[k]);
      end

      // Compare the byte with each older store that has not committed before this cycle
      foreach (versions[k]) begin
        sfl_tb_store_t store;
        bit pending;
        if (versions[k].order >= op.order) continue;
        from_store = 1;
        if (!env.refmodel.store_by_id.exists(versions[k].store_id)) continue;
        store = env.refmodel.store_by_id[versions[k].store_id];
        if (!store.committed || store.commit_cycle >= op.addr_issue_cycle) waited = 1;
        pending = !store.committed || store.commit_cycle >= now;
        if (!pending) continue;
        differs = 1;
        foreach (cached[c]) if (cached[c] == versions[k].value) differs = 0;
        if (differs) telling = 1;
        if (differs && value == versions[k].value && taken == "")
          taken = $sformatf("byte %h is %h from uncommitted store %0d to %h, and memory and the committed stores gave %p",
                            addr, value, store.store_id, store.addr, cached);
      end
    end
    if (!from_store) return;
    fwd_disabled_checked++;
    if (waited) fwd_disabled_overlaps++;
    if (telling) fwd_disabled_telling++;
    if (taken != "")
      sfl_tb_log::error($sformatf("hart %0d: %s, dispatched with forwarding disabled, wrote back %h in cycle %0d, issued in cycle %0d: %s",
                                  h, op.describe(), seen, now, op.addr_issue_cycle, taken));
  endfunction

  // Record WriteBacks, Evicts and reads of each line, and check releases against open reads
  function void monitor_requests(int h);
    virtual sfl_lsu_if vif = harts[h];
    l2_req_t req;
    if (vif.l2_req_valid !== 1'b1 || vif.l2_req_ready !== 1'b1) return;
    req = vif.l2_req;
    if ((req.op == L2_WRITEBACK && !req.beat) || req.op == L2_EVICT) begin
      sfl_tb_release_t record = '{op: req.op, cycle: sfl_tb_log::cycle};
      sfl_tb_release_t list[$];
      if (releases.exists(h) && releases[h].exists(req.addr)) list = releases[h][req.addr];
      list.push_back(record);
      releases[h][req.addr] = list;
      foreach (env.l2.pending[i]) begin
        sfl_tb_l2_txn txn = env.l2.pending[i];
        if (!txn.injected && txn.hart == h && txn.line == req.addr && txn.state != TXN_DONE)
          sfl_tb_log::error($sformatf("hart %0d: %s of line %h while its own %s of that line is outstanding", h,
                                      req.op.name(), req.addr, txn.op.name()));
      end
    end else if (req.op inside {L2_READ_SHARED, L2_READ_UNIQUE, L2_UPGRADE}) begin
      reads_sent[h][req.addr]++;
    end
  endfunction

  function int unsigned release_count(int h, logic [41:0] line, longint unsigned since = 0);
    int unsigned count = 0;
    if (!releases.exists(h) || !releases[h].exists(line)) return 0;
    foreach (releases[h][line][i]) if (releases[h][line][i].cycle >= since) count++;
    return count;
  endfunction

  function int unsigned read_count(int h, logic [41:0] line);
    if (!reads_sent.exists(h) || !reads_sent[h].exists(line)) return 0;
    return reads_sent[h][line];
  endfunction

  // -------------------------------------------------------------------------
  // Register port
  // -------------------------------------------------------------------------

  task write_reg(int h, logic [CFG_ADDR_W-1:0] addr, logic [CFG_DATA_W-1:0] data);
    int unsigned waited = 0;
    env.cfg_request[h] = '{write: 1'b1, addr: addr, wdata: data};
    env.cfg_valid[h] = 1;
    do begin
      tick();
      waited++;
    end while (harts[h].cfg_req_ready !== 1'b1 && waited < 200);
    env.cfg_valid[h] = 0;
    env.cfg_request[h] = '0;
    if (waited >= 200) begin
      sfl_tb_log::error($sformatf("hart %0d: the register port refused a write to %h for 200 cycles", h, addr));
      return;
    end
    case (addr)
      REG_MODEL: cfg[h].shadow.model = mem_model_e'(data[0]);
      REG_CTRL: begin
        cfg[h].shadow.fwd_disable = data[CTRL_FWD_DISABLE_BIT];
        cfg[h].shadow.mdp_disable = data[CTRL_MDP_DISABLE_BIT];
      end
      REG_LQ_LIMIT: cfg[h].shadow.lq_limit = data[LQ_LIMIT_W-1:0];
      REG_SQ_LIMIT: cfg[h].shadow.sq_limit = data[SQ_LIMIT_W-1:0];
      REG_MSHR_LIMIT: cfg[h].shadow.mshr_limit = data[MSHR_LIMIT_W-1:0];
      REG_WAY_ENABLE: cfg[h].shadow.way_enable = data[7:0] & cfg[h].ways_mask();
      default: ;
    endcase
  endtask

  task read_reg(int h, logic [CFG_ADDR_W-1:0] addr, output logic [CFG_DATA_W-1:0] data);
    int unsigned waited = 0;
    data = '0;
    env.cfg_request[h] = '{write: 1'b0, addr: addr, wdata: '0};
    env.cfg_valid[h] = 1;
    do begin
      tick();
      waited++;
    end while (harts[h].cfg_req_ready !== 1'b1 && waited < 200);
    env.cfg_valid[h] = 0;
    env.cfg_request[h] = '0;
    if (waited >= 200) begin
      sfl_tb_log::error($sformatf("hart %0d: the register port refused a read of %h for 200 cycles", h, addr));
      return;
    end
    tick();
    if (harts[h].cfg_rsp_valid !== 1'b1) begin
      sfl_tb_log::error($sformatf("hart %0d: no read data for register %h in the cycle after the read", h, addr));
      return;
    end
    data = harts[h].cfg_rsp_rdata;
  endtask

  // Write every register of the shadow set that differs from the model's shadow copy
  task write_cfg(int h, lsu_cfg_t value, bit all = 0);
    lsu_cfg_t now = cfg[h].shadow;
    if (all || value.model != now.model) write_reg(h, REG_MODEL, CFG_DATA_W'(value.model));
    if (all || value.fwd_disable != now.fwd_disable || value.mdp_disable != now.mdp_disable)
      write_reg(h, REG_CTRL, CFG_DATA_W'({value.mdp_disable, value.fwd_disable}));
    if (all || value.lq_limit != now.lq_limit) write_reg(h, REG_LQ_LIMIT, CFG_DATA_W'(value.lq_limit));
    if (all || value.sq_limit != now.sq_limit) write_reg(h, REG_SQ_LIMIT, CFG_DATA_W'(value.sq_limit));
    if (all || value.mshr_limit != now.mshr_limit) write_reg(h, REG_MSHR_LIMIT, CFG_DATA_W'(value.mshr_limit));
    if (all || value.way_enable != now.way_enable) write_reg(h, REG_WAY_ENABLE, CFG_DATA_W'(value.way_enable));
  endtask

  // Keep the request low for a cycle after the previous acknowledge
  task start_apply(int h);
    if (cfg[h].ack_cycle == sfl_tb_log::cycle) tick();
    env.cfg_apply[h] = 1;
  endtask

  task wait_apply(int h, int unsigned limit = 5000);
    longint unsigned begin_cycle = sfl_tb_log::cycle;
    while (env.cfg_apply[h]) begin
      tick();
      if (sfl_tb_log::cycle - begin_cycle > limit) begin
        sfl_tb_log::error($sformatf("hart %0d: no apply acknowledge within %0d cycles of cycle %0d", h, limit,
                                    begin_cycle));
        env.cfg_apply[h] = 0;
        return;
      end
    end
  endtask

  // Write a set, apply it and wait for the acknowledge
  task apply(int h, lsu_cfg_t value, int unsigned limit = 5000);
    write_cfg(h, value);
    start_apply(h);
    wait_apply(h, limit);
  endtask

  task apply_model(int h, mem_model_e model);
    lsu_cfg_t value = cfg[h].active();
    value.model = model;
    apply(h, value);
  endtask

  task apply_ways(int h, logic [7:0] ways);
    lsu_cfg_t value = cfg[h].active();
    value.way_enable = ways;
    apply(h, value);
  endtask

  // Read the build and the active set after reset and check them
  task cfg_init();
    cfg = new[env.num_harts];
    foreach (cfg[h]) begin
      cfg[h] = new(h);
      cfg[h].build_lq = lq_depth;
      cfg[h].build_sq = sq_depth;
      cfg[h].build_mshr = MSHR_COUNT_MAX;
      cfg[h].build_ways = WAYS_MAX;
      set_reset_value(h);
    end
    foreach (cfg[h]) begin
      logic [CFG_DATA_W-1:0] build;
      if (!env.active[h]) continue;
      read_reg(h, REG_BUILD, build);
      cfg[h].build_lq = build[BUILD_LQ_DEPTH_LSB+:BUILD_FIELD_W];
      cfg[h].build_sq = build[BUILD_SQ_DEPTH_LSB+:BUILD_FIELD_W];
      cfg[h].build_mshr = build[BUILD_MSHR_COUNT_LSB+:BUILD_FIELD_W];
      cfg[h].build_ways = build[BUILD_NUM_WAYS_LSB+:BUILD_FIELD_W];
      if (cfg[h].build_lq != lq_depth || cfg[h].build_sq != sq_depth || cfg[h].build_mshr < 4 ||
          cfg[h].build_mshr > MSHR_COUNT_MAX || cfg[h].build_ways < 4 || cfg[h].build_ways > WAYS_MAX)
        sfl_tb_log::error($sformatf("hart %0d: BUILD reads %h, build is LQ %0d SQ %0d", h, build, lq_depth,
                                    sq_depth));
      set_reset_value(h);
      check_active(h);
    end
  endtask

  function void set_reset_value(int h);
    cfg[h].reset_value = '{model: MODEL_RVWMO, fwd_disable: 1'b0, mdp_disable: 1'b0,
                           lq_limit: LQ_LIMIT_W'(cfg[h].build_lq), sq_limit: SQ_LIMIT_W'(cfg[h].build_sq),
                           mshr_limit: MSHR_LIMIT_W'(cfg[h].build_mshr), way_enable: cfg[h].ways_mask()};
    cfg[h].restart();
  endfunction

  // Read ACTIVE_* and STATUS back and compare with the model
  task check_active(int h, bit rejected_last = 0);
    logic [CFG_DATA_W-1:0] data;
    lsu_cfg_t expect_set = cfg[h].active();
    logic [CFG_DATA_W-1:0] expected[6];
    expected[0] = CFG_DATA_W'(expect_set.model);
    expected[1] = CFG_DATA_W'({expect_set.mdp_disable, expect_set.fwd_disable});
    expected[2] = CFG_DATA_W'(expect_set.lq_limit);
    expected[3] = CFG_DATA_W'(expect_set.sq_limit);
    expected[4] = CFG_DATA_W'(expect_set.mshr_limit);
    expected[5] = CFG_DATA_W'(expect_set.way_enable);
    for (int r = 0; r < 6; r++) begin
      read_reg(h, REG_ACTIVE_OFFSET + CFG_ADDR_W'(4 * r), data);
      if (data != expected[r])
        sfl_tb_log::error($sformatf("hart %0d: ACTIVE register %h reads %h, expected %h (%s)", h,
                                    REG_ACTIVE_OFFSET + CFG_ADDR_W'(4 * r), data, expected[r],
                                    sfl_tb_cfg_model::describe(expect_set)));
    end
    read_reg(h, REG_STATUS, data);
    if (data[STATUS_BUSY_BIT] != 1'b0 || data[STATUS_REJECTED_BIT] != rejected_last)
      sfl_tb_log::error($sformatf("hart %0d: STATUS reads %h, expected busy 0 and rejected %0d", h, data,
                                  rejected_last));
  endtask

  // Forget the settings of a hart that was reset
  function void cfg_reset(int h);
    env.cfg_apply[h] = 0;
    env.cfg_valid[h] = 0;
    cfg[h].restart();
    cfg[h].ack_cycle = sfl_tb_log::cycle;
  endfunction

  // Settings for the next random apply of one field, or of several
  function lsu_cfg_t random_change(int h, string field);
    sfl_tb_cfg_model model = cfg[h];
    lsu_cfg_t value = model.active();
    string pick = field;
    if (field == "all") begin
      string fields[$] = '{"mode", "fwd", "mdp", "lq", "sq", "mshr", "way"};
      value = random_change(h, fields[$urandom_range(fields.size() - 1)]);
      for (int k = 0; k < 2; k++) begin
        lsu_cfg_t extra;
        model.settings.push_back(value);
        extra = random_change(h, fields[$urandom_range(fields.size() - 1)]);
        void'(model.settings.pop_back());
        value = extra;
      end
      return value;
    end
    case (pick)
      "mode": value.model = value.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
      "fwd": value.fwd_disable = !value.fwd_disable;
      "mdp": value.mdp_disable = !value.mdp_disable;
      "lq": value.lq_limit = LQ_LIMIT_W'(sfl_tb_random::chance(30) ? model.build_lq : $urandom_range(2, model.build_lq));
      "sq": value.sq_limit = SQ_LIMIT_W'(sfl_tb_random::chance(30) ? model.build_sq : $urandom_range(2, model.build_sq));
      "mshr": value.mshr_limit = MSHR_LIMIT_W'($urandom_range(1, model.build_mshr));
      "way": begin
        do value.way_enable = 8'($urandom()) & model.ways_mask(); while (value.way_enable == '0);
        if (sfl_tb_random::chance(25)) value.way_enable = model.ways_mask();
      end
      default: ;
    endcase
    return value;
  endfunction

  // -------------------------------------------------------------------------
  // Random traffic with applies of one field
  // -------------------------------------------------------------------------

  task random_applies(string field);
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    longint unsigned next_apply;
    int unsigned applies = 0;
    new_env();
    region(42'h2c0_0000, 40, 1, lines);
    region(42'h2c0_0000 + 42'd40, 12, 128, lines);
    stimulus = random_source(lines, 7000);
    stimulus.fence_pct = 1;
    stimulus.alias_pct = field == "fwd" ? 45 : 25;
    env.cores[0].knobs.kill_pct = 1;
    env.cores[0].knobs.issue_delay_max = field inside {"lq", "sq"} ? 20 : 6;
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = 2;
    start();
    cfg_init();
    env.cores[0].stimulus = stimulus;
    env.cores[0].stimulus_done = 0;
    next_apply = sfl_tb_log::cycle + sfl_tb_random::range(100, 400);
    while (hart_busy(0) || cfg[0].busy || env.cfg_apply[0]) begin
      tick();
      if (!cfg[0].busy && !env.cfg_apply[0] && sfl_tb_log::cycle >= next_apply && hart_busy(0)) begin
        write_cfg(0, random_change(0, field));
        start_apply(0);
        applies++;
        next_apply = sfl_tb_log::cycle + sfl_tb_random::range(150, 700);
      end
    end
    report_applies(0);
    if (cfg[0].accepted < 4)
      sfl_tb_log::error($sformatf("only %0d applies of %s were accepted", cfg[0].accepted, field));
    if (field == "fwd") begin
      sfl_tb_log::info($sformatf("forwarding: %0d loads dispatched with forwarding disabled read an older store, %0d of them issued before it committed, %0d written back before a store whose byte differed from memory",
                                 fwd_disabled_checked, fwd_disabled_overlaps, fwd_disabled_telling));
      if (fwd_disabled_overlaps == 0)
        sfl_tb_log::error("no load dispatched with forwarding disabled met an uncommitted older store");
    end
    check_active(0);
    finish_run();
  endtask

  function void report_applies(int h);
    sfl_tb_cfg_model model = cfg[h];
    sfl_tb_log::info($sformatf("hart %0d: %0d applies accepted, %0d rejected", h, model.accepted, model.rejected));
    foreach (model.settings[i])
      sfl_tb_log::info($sformatf("hart %0d: set %0d (%s): most LQ entries in use at dispatch %0d, uncommitted SQ entries %0d, reads outstanding %0d",
                                 h, i, sfl_tb_cfg_model::describe(model.settings[i]),
                                 model.max_lq.exists(i) ? model.max_lq[i] : 0,
                                 model.max_sq.exists(i) ? model.max_sq[i] : 0,
                                 model.max_reads.exists(i) ? model.max_reads[i] : 0));
  endfunction

  // -------------------------------------------------------------------------
  // Directed applies
  // -------------------------------------------------------------------------

  // Invalid sets are rejected in the next cycle without any change
  task reject();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    logic [CFG_DATA_W-1:0] data;
    lsu_cfg_t bad[$];
    new_env();
    region(42'h2c1_0000, 24, 1, lines);
    stimulus = random_source(lines, 3000);
    start();
    cfg_init();
    env.cores[0].stimulus = stimulus;
    env.cores[0].stimulus_done = 0;
    for (int k = 0; k < 7; k++) begin
      lsu_cfg_t value = cfg[0].active();
      if (k != 6) value.model = cfg[0].active().model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
      case (k)
        0: value.way_enable = '0;
        1: value.lq_limit = '0;
        2: value.lq_limit = LQ_LIMIT_W'(cfg[0].build_lq + 1);
        3: value.sq_limit = '0;
        4: value.sq_limit = SQ_LIMIT_W'(cfg[0].build_sq + 1);
        5: value.mshr_limit = '0;
        default: value.mshr_limit = MSHR_LIMIT_W'(cfg[0].build_mshr + 1);
      endcase
      bad.push_back(value);
    end
    ticks(200);
    foreach (bad[k]) begin
      write_cfg(0, bad[k], 1);
      start_apply(0);
      wait_apply(0, 100);
      check_active(0, 1);
      read_reg(0, k == 0 ? REG_WAY_ENABLE : k <= 2 ? REG_LQ_LIMIT : k <= 4 ? REG_SQ_LIMIT : REG_MSHR_LIMIT, data);
      if (data != (k == 0 ? 0 : k <= 2 ? bad[k].lq_limit : k <= 4 ? bad[k].sq_limit : bad[k].mshr_limit))
        sfl_tb_log::error($sformatf("reject %0d: the shadow register reads %h after the rejected apply, not the value written",
                                    k, data));
      ticks(sfl_tb_random::range(20, 100));
    end

    // Bits above the built ways are dropped when written
    write_reg(0, REG_WAY_ENABLE, CFG_DATA_W'(8'hff & ~cfg[0].ways_mask()));
    read_reg(0, REG_WAY_ENABLE, data);
    if (data != 0) sfl_tb_log::error($sformatf("WAY_ENABLE reads %h after a write of unbuilt ways only", data));
    start_apply(0);
    wait_apply(0, 100);
    check_active(0, 1);

    // A valid apply clears the rejected bit
    begin
      lsu_cfg_t good = cfg[0].active();
      good.model = MODEL_TSO;
      write_cfg(0, good, 1);
      start_apply(0);
      wait_apply(0);
      check_active(0, 0);
    end
    run_idle();
    if (cfg[0].rejected != 8) sfl_tb_log::error($sformatf("%0d applies rejected, expected 8", cfg[0].rejected));
    finish_run();
  endtask

  // Two applies with the request low for one cycle between them
  task back_to_back();
    logic [41:0] lines[$];
    sfl_tb_random_stimulus stimulus;
    new_env();
    region(42'h2c2_0000, 32, 1, lines);
    stimulus = random_source(lines, 4000);
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = 2;
    start();
    cfg_init();
    env.cores[0].stimulus = stimulus;
    env.cores[0].stimulus_done = 0;
    for (int round = 0; round < 12; round++) begin
      lsu_cfg_t first;
      lsu_cfg_t second;
      ticks(sfl_tb_random::range(50, 300));
      first = random_change(0, "all");
      write_cfg(0, first);
      start_apply(0);
      wait_apply(0);

      // Write the next set after the acknowledge, because writes accepted before the apply point would join the first
      cfg[0].settings.push_back(first);
      second = random_change(0, "all");
      void'(cfg[0].settings.pop_back());
      write_cfg(0, second);
      if (env.cfg_apply[0]) wait_apply(0);
      start_apply(0);
      wait_apply(0);
    end
    begin
      lsu_cfg_t first = cfg[0].active();
      lsu_cfg_t second;
      // End with an apply that changes nothing, requested two cycles after the acknowledge
      first.model = first.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
      write_cfg(0, first);
      start_apply(0);
      wait_apply(0);
      second = first;
      second.model = first.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
      second.lq_limit = LQ_LIMIT_W'(cfg[0].build_lq / 2);
      write_cfg(0, second);
      start_apply(0);
      wait_apply(0);
      start_apply(0);
      wait_apply(0);
    end
    run_idle();
    check_active(0);
    finish_run();
  endtask

  // Reset during an apply that waits, or during a way flush
  task reset_mid_apply(bit flush);
    logic [41:0] lines[$];
    logic [41:0] way_lines[$];
    sfl_tb_random_stimulus stimulus;
    new_env();
    region(42'h2c3_0000, 32, 1, lines);
    start();
    cfg_init();
    for (int round = 0; round < 3; round++) begin
      lsu_cfg_t change_to = cfg[0].active();
      int unsigned delay;
      if (flush) begin
        // Fill way 0 with dirty lines, then disable it and reset while it flushes
        way_lines.delete();
        region(42'h2c4_0000 + 42'(round * 4096), 128, 1, way_lines);
        apply_ways(0, 8'h01);
        warm_lines(0, way_lines, 1);
        change_to.way_enable = cfg[0].ways_mask() & 8'hfe;
        delay = sfl_tb_random::range(20, 150);
      end else begin
        stimulus = random_source(lines, 1500);
        env.cores[0].stimulus = stimulus;
        env.cores[0].stimulus_done = 0;
        env.cores[0].knobs.issue_delay_max = 2000;
        ticks(sfl_tb_random::range(100, 400));
        change_to.model = change_to.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
        change_to.lq_limit = LQ_LIMIT_W'(4);
        delay = sfl_tb_random::range(1, 20);
      end
      write_cfg(0, change_to);
      start_apply(0);
      while (!cfg[0].busy) tick();
      ticks(delay);
      if (!cfg[0].busy && !(ideal && flush)) begin
        sfl_tb_log::error($sformatf("round %0d: the apply finished within %0d cycles, before the reset", round, delay));
      end
      sfl_tb_log::info($sformatf("round %0d: reset %0d cycles into the apply requested in cycle %0d", round, delay,
                                 cfg[0].apply_cycle));
      env.cfg_apply[0] = 0;
      env.reset_hart(0, sfl_tb_random::range(1, 10));
      cfg_reset(0);
      tick();
      check_active(0);
      begin
        logic [CFG_DATA_W-1:0] data;
        read_reg(0, REG_WAY_ENABLE, data);
        if (data != CFG_DATA_W'(cfg[0].ways_mask()))
          sfl_tb_log::error($sformatf("round %0d: shadow WAY_ENABLE reads %h after reset", round, data));
        read_reg(0, REG_LQ_LIMIT, data);
        if (data != CFG_DATA_W'(cfg[0].build_lq))
          sfl_tb_log::error($sformatf("round %0d: shadow LQ_LIMIT reads %h after reset", round, data));
      end

      // The apply works again after the reset, under traffic
      stimulus = random_source(lines, 800);
      env.cores[0].stimulus = stimulus;
      env.cores[0].stimulus_done = 0;
      env.cores[0].knobs.issue_delay_max = 6;
      ticks(100);
      apply(0, change_to);
      run_idle();
      quiet();
      apply(0, cfg[0].reset_value);
    end
    finish_run();
  endtask

  // Store to or load every line and wait until the L2 channels are quiet
  task warm_lines(int h, logic [41:0] lines[$], bit own);
    sfl_tb_list_stimulus list = new();
    foreach (lines[i]) begin
      if (own) void'(list.store({16'h0, lines[i], 3'($urandom()), 3'b000}, SIZE_D));
      else void'(list.load({16'h0, lines[i], 3'($urandom()), 3'b000}, SIZE_D));
    end
    run_list(h, list);
    quiet();
  endtask

  // Load every line again, and check each one is read from the L2
  task reload_missing(int h, logic [41:0] lines[$], string label);
    sfl_tb_list_stimulus list = new();
    int unsigned old_set[int];
    int unsigned hits = 0;
    foreach (lines[i]) begin
      old_set[i] = read_count(h, lines[i]);
      void'(list.load({16'h0, lines[i], 3'($urandom()), 3'b000}, SIZE_D));
    end
    run_list(h, list);
    quiet();
    foreach (lines[i]) if (read_count(h, lines[i]) == old_set[i]) hits++;
    if (hits != 0)
      sfl_tb_log::error($sformatf("%s: %0d of %0d lines of the disabled way still hit after the acknowledge", label,
                                  hits, lines.size()));
  endtask

  // Check that every line of a flushed way left the L1 exactly once, with the right request
  function void check_flushed(int h, logic [41:0] lines[$], bit dirty[int], longint unsigned since, string label);
    int unsigned missing = 0;
    int unsigned wrong = 0;
    foreach (lines[i]) begin
      int unsigned count = release_count(h, lines[i], since);
      if (count != 1) begin
        missing++;
        if (missing <= 4)
          sfl_tb_log::error($sformatf("%s: line %h left the L1 %0d times during the flush, expected once", label,
                                      lines[i], count));
        continue;
      end
      if (dirty.exists(i)) begin
        l2_req_op_e op = releases[h][lines[i]][$].op;
        if ((dirty[i] && op != L2_WRITEBACK) || (!dirty[i] && op != L2_EVICT)) begin
          wrong++;
          if (wrong <= 4)
            sfl_tb_log::error($sformatf("%s: %s line %h left with %s", label, dirty[i] ? string'("dirty") : string'("clean"), lines[i],
                                        op.name()));
        end
      end
      if (env.l2.dir(lines[i]).owner == h || env.l2.dir(lines[i]).sharers[h])
        sfl_tb_log::error($sformatf("%s: the directory still records line %h at hart %0d", label, lines[i], h));
    end
    sfl_tb_log::info($sformatf("%s: %0d lines flushed, %0d missing or repeated, %0d with the wrong request", label,
                               lines.size(), missing, wrong));
  endfunction

  // One fully dirty way disabled with the L2 at 30 cycles, measured against 600
  task way_disable_dirty();
    logic [41:0] lines[$];
    bit dirty[int];
    longint unsigned t;
    int unsigned cycles;
    int unsigned writebacks_at_ack = 0;
    new_env();
    env.l2.knobs.latency = 30;
    env.l2.knobs.ack_latency = 30;
    env.l2.knobs.req_stall_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = 0;
    region(42'h2d0_0000, 128, 1, lines);
    start();
    cfg_init();
    apply_ways(0, 8'h01);
    warm_lines(0, lines, 1);
    foreach (lines[i]) dirty[i] = 1;
    apply_ways(0, cfg[0].ways_mask());
    quiet();
    if (ideal) begin
      apply_ways(0, cfg[0].ways_mask() & 8'hfe);
      sfl_tb_log::info("the behavioral LSU has no cache, so only the apply handshake was run");
      finish_run();
      return;
    end

    // Disable way 0 and time the flush from the apply point
    write_cfg(0, flush_set(0));
    start_apply(0);
    tick();
    t = cfg[0].apply_cycle;
    wait_apply(0, 5000);
    cycles = int'(cfg[0].ack_cycle - t);
    foreach (lines[i]) if (release_count(0, lines[i], t) != 0) writebacks_at_ack++;
    $display("MEASURE way disable of one fully dirty way (128 lines), L2 at 30 cycles: %0d cycles from the apply point to the acknowledge, %0d WriteBacks sent by then (target 600)",
             cycles, writebacks_at_ack);
    if (cycles > 600) sfl_tb_log::error($sformatf("way disable took %0d cycles, target 600", cycles));
    quiet();
    check_flushed(0, lines, dirty, t, "dr07");
    reload_missing(0, lines, "dr07");
    finish_run();
  endtask

  // A snoop to every line of the way being flushed, with the worst answer time measured
  task flush_snoop_all();
    logic [41:0] lines[$];
    bit dirty[int];
    sfl_tb_list_stimulus list = new();
    int unsigned worst_before;
    int unsigned snooped = 0;
    longint unsigned t;
    int unsigned answers_before;
    new_env();
    region(42'h2d1_0000, 128, 1, lines);
    start();
    cfg_init();
    apply_ways(0, 8'h01);
    foreach (lines[i]) begin
      dirty[i] = i % 2 == 0;
      if (dirty[i]) void'(list.store({16'h0, lines[i], 3'($urandom()), 3'b000}, SIZE_D));
      else void'(list.load({16'h0, lines[i], 3'($urandom()), 3'b000}, SIZE_D));
    end
    run_list(0, list);
    quiet();
    apply_ways(0, cfg[0].ways_mask());
    quiet();

    // Start the flush and snoop each line of the way while it runs
    worst_before = env.l2.max_snoop_response;
    env.l2.max_snoop_response = 0;
    answers_before = env.l2.answers.size();
    write_cfg(0, flush_set(0));
    start_apply(0);
    tick();
    t = cfg[0].apply_cycle;
    foreach (lines[i]) begin
      l2_snp_op_e op = i % 3 == 0 ? SNP_TO_SHARED : SNP_TO_INVALID;
      while (!env.l2.inject(0, lines[i], op, "way flush")) tick();
      if (cfg[0].busy || env.cfg_apply[0]) snooped++;
    end
    wait_apply(0, 5000);
    quiet();
    $display("MEASURE largest snoop response time during a way flush: %0d cycles over %0d snoops, %0d of them injected before the acknowledge (budget 40)",
             env.l2.max_snoop_response, env.l2.answers.size() - answers_before, snooped);
    if (snooped < 16) sfl_tb_log::error($sformatf("only %0d snoops were injected during the flush", snooped));
    if (worst_before > env.l2.max_snoop_response) env.l2.max_snoop_response = worst_before;
    foreach (lines[i]) if (env.l2.dir(lines[i]).owner == 0 || env.l2.dir(lines[i]).sharers[0])
      sfl_tb_log::error($sformatf("line %h is still recorded at the hart after the flush", lines[i]));
    reload_missing(0, lines, "flush with snoops");
    finish_run();
  endtask

  function lsu_cfg_t with_ways(int h, logic [7:0] ways);
    lsu_cfg_t value = cfg[h].active();
    value.way_enable = ways;
    return value;
  endfunction

  function lsu_cfg_t flush_set(int h);
    return with_ways(h, cfg[h].ways_mask() & 8'hfe);
  endfunction

  // Store buffer entries that own lines of the leaving way while the head waits
  task flush_sb_owner();
    logic [41:0] lines[$];
    logic [41:0] cold = 42'h2d3_0000;
    new_env();
    region(42'h2d2_0000, 128, 1, lines);
    start();
    cfg_init();
    apply_model(0, MODEL_TSO);
    for (int round = 0; round < 4; round++) begin
      sfl_tb_list_stimulus list = new();
      bit dirty[int];
      longint unsigned t;
      env.l2.knobs.latency = 30;
      apply_ways(0, 8'h01);
      warm_lines(0, lines, 0);
      apply_ways(0, cfg[0].ways_mask());

      // A cold head entry holds the SB in TSO while younger entries own their lines in way 0
      env.l2.knobs.latency = 250;
      void'(list.store({16'h0, cold + 42'(round), 6'h0}, SIZE_D, 0, 0));
      for (int k = 0; k < 12; k++) void'(list.store({16'h0, lines[round * 16 + k], 3'(k), 3'b000}, SIZE_D, 0, 0));
      start_list(0, list);
      ticks(120);
      write_cfg(0, flush_set(0));
      start_apply(0);
      tick();
      t = cfg[0].apply_cycle;
      wait_apply(0, 5000);
      sfl_tb_log::info($sformatf("round %0d: flush with SB entries owning way 0 lines took %0d cycles", round,
                                 cfg[0].ack_cycle - t));
      run_idle();
      quiet();
    end
    finish_run();
  endtask

  // A way disabled while an MSHR fills into it
  task way_disable_fill();
    new_env();
    start();
    cfg_init();
    for (int round = 0; round < 6; round++) begin
      logic [41:0] line = 42'h2d4_0000 + 42'(round * 3);
      logic [41:0] other = line + 42'd128;
      logic [41:0] probe[$];
      sfl_tb_list_stimulus list = new();
      sfl_tb_op load;
      longint unsigned fill_cycle;
      logic [7:0] only = 8'h01 << (round % cfg[0].build_ways);
      logic [7:0] next = 8'h01 << ((round + 1) % cfg[0].build_ways);
      env.l2.knobs.latency = 40 + round * 20;
      apply_ways(0, only);

      // Miss into the one enabled way, and disable it while the read is open
      load = list.load({16'h0, line, 6'h8}, SIZE_D, 0);
      if (round % 2 == 1) void'(list.store({16'h0, line, 6'h10}, SIZE_D, 0, 0));
      start_list(0, list);
      if (ideal) ticks(20);
      else while (read_count(0, line) == 0) tick();
      ticks(sfl_tb_random::range(1, 20));
      write_cfg(0, with_ways(0, next));
      start_apply(0);
      wait_apply(0, 5000);
      fill_cycle = env.l2.fill_done_cycle.exists(line) ? env.l2.fill_done_cycle[line] : 0;
      if (!ideal && (fill_cycle == 0 || fill_cycle > cfg[0].ack_cycle))
        sfl_tb_log::error($sformatf("round %0d: way disable acknowledged in cycle %0d before the fill into it ended (cycle %0d)",
                                    round, cfg[0].ack_cycle, fill_cycle));
      run_idle();
      quiet();
      if (!ideal && release_count(0, line, cfg[0].apply_cycle) != 1)
        sfl_tb_log::error($sformatf("round %0d: line %h filled into the leaving way left the L1 %0d times", round, line,
                                    release_count(0, line, cfg[0].apply_cycle)));

      // With one way left, a fresh line of the set must evict another; the missed line may have refilled there
      if (!ideal) begin
        probe.delete();
        probe.push_back(other);
        warm_lines(0, probe, 0);
        probe.delete();
        probe.push_back(other + 42'd128);
        warm_lines(0, probe, 0);
        probe.delete();
        probe.push_back(other);
        reload_missing(0, probe, $sformatf("round %0d", round));
      end
    end
    env.l2.knobs.latency = 30;
    apply_ways(0, cfg[0].ways_mask());
    finish_run();
  endtask

  // With k ways enabled a fresh set holds exactly k lines
  task way_capacity();
    int unsigned set_base = 0;
    new_env();
    start();
    cfg_init();
    if (ideal) begin
      sfl_tb_log::info("the behavioral LSU has no cache, so only the applies were run");
    end
    for (int round = 0; round < 10; round++) begin
      logic [7:0] ways;
      int unsigned count = 0;
      logic [41:0] lines[$];
      logic [41:0] extra;
      int unsigned misses = 0;
      do ways = 8'($urandom()) & cfg[0].ways_mask(); while (ways == 0);
      if (round == 0) ways = cfg[0].ways_mask();
      if (round == 1) ways = 8'h80 & cfg[0].ways_mask() ? 8'h80 : 8'h08;
      apply_ways(0, ways);
      for (int w = 0; w < 8; w++) if (ways[w]) count++;
      region(42'h2d5_0000 + 42'(round * 4096 + 7 * round), count, 128, lines);
      extra = lines[$] + 42'd128;
      warm_lines(0, lines, round % 2);
      if (!ideal) begin
        int unsigned old_set[int];
        sfl_tb_list_stimulus list = new();
        foreach (lines[i]) old_set[i] = read_count(0, lines[i]);
        foreach (lines[i]) void'(list.load({16'h0, lines[i], 6'h0}, SIZE_D));
        run_list(0, list);
        quiet();
        foreach (lines[i]) if (read_count(0, lines[i]) != old_set[i]) misses++;
        if (misses != 0)
          sfl_tb_log::error($sformatf("ways %b: %0d of %0d lines of a fresh set missed again, so fewer than %0d ways were filled",
                                      ways, misses, count, count));
        if (count < cfg[0].build_ways) begin
          logic [41:0] one[$];
          int unsigned released = 0;
          longint unsigned since = sfl_tb_log::cycle;
          one.push_back(extra);
          warm_lines(0, one, 0);
          foreach (lines[i]) released += release_count(0, lines[i], since);
          if (released != 1)
            sfl_tb_log::error($sformatf("ways %b: line %0d of a set with %0d enabled ways released %0d lines, expected one victim",
                                        ways, count + 1, count, released));
        end
        sfl_tb_log::info($sformatf("ways %b: %0d lines held, %0d missed on reload", ways, count, misses));
      end
    end
    apply_ways(0, cfg[0].ways_mask());
    finish_run();
  endtask

  // Forwarding disabled while a forwarded load has not retired, and enabled again
  task fwd_disable_inflight();
    new_env();
    quiet_core(0);
    start();
    cfg_init();
    for (int round = 0; round < 8; round++) begin
      logic [41:0] own[$];
      logic [41:0] line = 42'h2d6_0000 + 42'(round * 2);
      logic [63:0] addr = {16'h0, line, 6'h8};
      sfl_tb_list_stimulus list = new();
      sfl_tb_op blocker;
      sfl_tb_op forwarded;
      sfl_tb_op current;
      sfl_tb_op older[$];
      sfl_tb_op younger[$];
      lsu_cfg_t value;
      own.push_back(line);
      warm_lines(0, own, 1);

      // An older store held without its address keeps the store uncommitted and the forwarded load unretired
      blocker = list.store({16'h0, 42'h2d7_0000 + 42'(round), 6'h0}, SIZE_D, hold, 0);
      void'(list.store(addr, SIZE_D, 0, 0));
      forwarded = list.load(addr, SIZE_D, 4, TAG_FORWARD);
      for (int k = 0; k < 2; k++) older.push_back(list.load(addr, SIZE_D, hold));
      for (int k = 0; k < 3; k++) begin
        sfl_tb_op op = list.load(addr + 64'(k * 2), k == 0 ? SIZE_D : SIZE_H, 2);
        op.dispatch_at = 64'hffff_ffff;
        younger.push_back(op);
      end
      start_list(0, list);

      // With forwarding enabled, wait for the forwarded writeback; with it disabled the load must wait
      if (!cfg[0].active().fwd_disable) begin
        do begin
          tick();
          current = live(0, forwarded);
        end while (current == null || !current.done);
      end else begin
        ticks(40);
        current = live(0, forwarded);
        if (current == null || current.done)
          sfl_tb_log::error($sformatf("round %0d: a load dispatched with forwarding disabled wrote back before its store committed",
                                      round));
      end

      // Flip the setting while the load is in flight
      value = cfg[0].active();
      value.fwd_disable = !value.fwd_disable;
      sfl_tb_log::info($sformatf("round %0d: forwarding %s in cycle %0d with the load in flight", round,
                                 value.fwd_disable ? string'("disabled") : string'("enabled"), sfl_tb_log::cycle));
      apply(0, value);
      current = live(0, forwarded);
      if (current == null || (value.fwd_disable && !current.done))
        sfl_tb_log::error($sformatf("round %0d: the forwarded load did not stay written back across the apply (%s)", round,
                                    current == null ? string'("not in flight") : string'("not written back")));

      // Younger loads dispatch under the new setting while the store is still uncommitted
      foreach (younger[k]) begin
        younger[k].dispatch_at = sfl_tb_log::cycle;
        current = live(0, younger[k]);
        if (current != null) current.dispatch_at = sfl_tb_log::cycle;
      end
      foreach (older[k]) release_op(0, older[k], sfl_tb_log::cycle + 2);
      ticks(40);
      release_op(0, blocker, sfl_tb_log::cycle + 1);
      run_idle();
      quiet();
    end
    sfl_tb_log::info($sformatf("forwarding: %0d loads dispatched with forwarding disabled read an older store, %0d issued before it committed, %0d written back before a store whose byte differed from memory",
                               fwd_disabled_checked, fwd_disabled_overlaps, fwd_disabled_telling));
    if (fwd_disabled_overlaps == 0)
      sfl_tb_log::error("no load dispatched with forwarding disabled met an uncommitted older store");
    finish_run();
  endtask

  // Memory model switch time after the last older store, both directions
  task mode_switch_time();
    logic [41:0] load_lines[$];
    logic [41:0] store_lines[$];
    int unsigned worst[2];
    int unsigned worst_total[2];
    new_env();
    env.l2.knobs.latency = 30;
    env.l2.knobs.ack_latency = 30;
    region(42'h2d8_0000, 32, 1, load_lines);
    region(42'h2d8_0000 + 42'd32, 32, 1, store_lines);
    start();
    cfg_init();
    warm_lines(0, load_lines, 0);
    warm_lines(0, store_lines, 1);
    for (int round = 0; round < 16; round++) begin
      sfl_tb_random_stimulus stimulus = new();
      lsu_cfg_t value = cfg[0].active();
      int direction = value.model == MODEL_RVWMO ? 0 : 1;
      longint unsigned last_older;
      int unsigned after_last;
      stimulus.load_lines = load_lines;
      stimulus.store_lines = store_lines;
      stimulus.ops_total = 400;
      stimulus.aligned_doublewords = 1;
      env.cores[0].stimulus = stimulus;
      env.cores[0].stimulus_done = 0;
      ticks(sfl_tb_random::range(60, 200));
      value.model = value.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
      write_cfg(0, value);
      start_apply(0);
      wait_apply(0, 5000);
      last_older = cfg[0].last_commit_cycle;
      if (cfg[0].last_retire_cycle > last_older) last_older = cfg[0].last_retire_cycle;
      if (cfg[0].apply_cycle > last_older) last_older = cfg[0].apply_cycle;
      after_last = int'(cfg[0].ack_cycle - last_older);
      if (after_last > worst[direction]) worst[direction] = after_last;
      if (cfg[0].last_wait > worst_total[direction]) worst_total[direction] = cfg[0].last_wait;
      sfl_tb_log::info($sformatf("round %0d: %s acknowledged %0d cycles after the last older commit or retirement, %0d after the request",
                                 round, value.model == MODEL_TSO ? string'("RVWMO to TSO") : string'("TSO to RVWMO"), after_last,
                                 cfg[0].last_wait));
      if (after_last > 150)
        sfl_tb_log::error($sformatf("round %0d: mode switch acknowledged %0d cycles after the last older store committed, target 150",
                                    round, after_last));
      run_idle();
    end
    $display("MEASURE mode switch RVWMO to TSO: at most %0d cycles after the last older store committed (includes its drain), %0d after the request (target 150 after the drain)",
             worst[0], worst_total[0]);
    $display("MEASURE mode switch TSO to RVWMO: at most %0d cycles after the last older store committed (includes its drain), %0d after the request (target 150 after the drain)",
             worst[1], worst_total[1]);
    finish_run();
  endtask

  // Mode switch while the store buffer is full and a snoop waits on a filling MSHR
  task mode_switch_busy();
    new_env();
    start();
    cfg_init();
    for (int round = 0; round < 6; round++) begin
      sfl_tb_list_stimulus list = new();
      logic [41:0] miss_line = 42'h2da_0000 + 42'(round);
      int unsigned worst_before = env.l2.max_snoop_response;
      env.l2.knobs.latency = 150;
      void'(list.load({16'h0, miss_line, 6'h0}, SIZE_D, 0));
      for (int k = 0; k < 24; k++) void'(list.store({16'h0, 42'h2db_0000 + 42'(round * 64 + k), 3'(k), 3'b000}, SIZE_D, 0, 0));
      for (int k = 0; k < 8; k++) void'(list.load({16'h0, 42'h2db_0000 + 42'(round * 64 + k), 3'(k), 3'b000}, SIZE_D));
      start_list(0, list);
      if (ideal) ticks(20);
      else while (read_count(0, miss_line) == 0) tick();
      ticks(40);
      while (!env.l2.inject(0, miss_line, SNP_TO_INVALID, "filling")) tick();
      begin
        lsu_cfg_t value = cfg[0].active();
        value.model = value.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
        write_cfg(0, value);
        start_apply(0);
        wait_apply(0, 8000);
      end
      run_idle();
      quiet();
      sfl_tb_log::info($sformatf("round %0d: switch with a full SB acknowledged after %0d cycles", round,
                                 cfg[0].last_wait));
    end
    env.l2.knobs.latency = 30;
    finish_run();
  endtask

  // Mode switch while an SC waits behind a full store buffer and a snoop meets a filling MSHR
  task mode_switch_busy_sc();
    logic [41:0] atomic_line = 42'h2de_0000;
    logic [41:0] own[$];
    int unsigned waited_sc = 0;
    new_env();
    env.cores[0].keep_retired = 1;
    start();
    cfg_init();
    own.push_back(atomic_line);
    warm_lines(0, own, 1);
    for (int round = 0; round < 6; round++) begin
      sfl_tb_list_stimulus list = new();
      logic [41:0] miss_line = 42'h2dd_0000 + 42'(round);
      logic [63:0] atomic_addr = {16'h0, atomic_line, 3'(round), 3'b000};
      sfl_tb_op sc_op;
      sfl_tb_op miss_op;
      sfl_tb_op current;
      sfl_tb_op sc_done;
      longint unsigned begin_cycle;
      bit sc_waiting;
      env.l2.knobs.latency = 150;

      // Run an LR, 24 stores to missing lines, the SC and a held load; the SC has no aq, so the load can miss
      void'(add_lr(list, atomic_addr, SIZE_D, 0, 0, 0));
      for (int k = 0; k < 24; k++)
        void'(list.store({16'h0, 42'h2df_0000 + 42'(round * 64 + k), 3'(k), 3'b000}, SIZE_D, 0, 0));
      sc_op = add_sc(list, atomic_addr, SIZE_D, sfl_tb_random::word(), 0, round % 2, 0);
      miss_op = list.load({16'h0, miss_line, 6'h0}, SIZE_D, hold);
      start_list(0, list);

      // Wait for the SC to be committed and waiting, with the miss still open
      begin_cycle = sfl_tb_log::cycle;
      do begin
        tick();
        current = sc_op.dispatched ? live(0, sc_op) : null;
        sc_waiting = current != null && current.sq_committed && !current.done;
      end while (!sc_waiting && !left_core(0, sc_op) && sfl_tb_log::cycle - begin_cycle < 3000);
      if (!sc_waiting) sfl_tb_log::error($sformatf("round %0d: the SC never waited at the SQ head", round));
      else waited_sc++;

      // Issue the load now and snoop its line while the read is open
      release_op(0, miss_op, sfl_tb_log::cycle + 1);
      while (read_count(0, miss_line) == 0 && sfl_tb_log::cycle - begin_cycle < 3000) tick();
      sfl_tb_log::info($sformatf("round %0d: SC waiting, %0d reads open, snoop to filling line %h in cycle %0d", round,
                                 env.l2.ports[0].read_open.size(), miss_line, sfl_tb_log::cycle));
      if (env.l2.ports[0].read_open.size() == 0)
        sfl_tb_log::error($sformatf("round %0d: no read is open when the snoop is sent", round));
      while (!env.l2.inject(0, miss_line, SNP_TO_INVALID, "filling")) tick();
      begin
        lsu_cfg_t value = cfg[0].active();
        value.model = value.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
        write_cfg(0, value);
        start_apply(0);
        wait_apply(0, 8000);
      end
      run_idle();
      quiet();
      sc_done = retired_op(0, sc_op);
      if (sc_done == null) sfl_tb_log::error($sformatf("round %0d: the SC did not complete", round));
      else if (sc_done.done_cycle >= cfg[0].ack_cycle)
        sfl_tb_log::error($sformatf("round %0d: the model switch was acknowledged in cycle %0d, before the older SC returned in cycle %0d",
                                    round, cfg[0].ack_cycle, sc_done.done_cycle));
      else
        sfl_tb_log::info($sformatf("round %0d: SC returned %0d in cycle %0d, switch acknowledged in cycle %0d after %0d cycles",
                                   round, sc_done.seen, sc_done.done_cycle, cfg[0].ack_cycle, cfg[0].last_wait));
    end

    // Switch the model between an LR and its SC, which must then fail
    env.l2.knobs.latency = 30;
    for (int round = 0; round < 4; round++) begin
      sfl_tb_list_stimulus list = new();
      sfl_tb_list_stimulus after = new();
      logic [63:0] atomic_addr = {16'h0, atomic_line, 3'(round), 3'b000};
      lsu_cfg_t value = cfg[0].active();
      void'(add_lr(list, atomic_addr, SIZE_D, 0, 0, 0));
      for (int k = 0; k < 4; k++)
        void'(list.store({16'h0, 42'h2df_1000 + 42'(round * 8 + k), 6'h0}, SIZE_D, 0, 0));
      start_list(0, list);
      ticks(3);
      value.model = value.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
      write_cfg(0, value);
      start_apply(0);
      wait_apply(0, 8000);
      void'(add_sc(after, atomic_addr, SIZE_D, sfl_tb_random::word(), 0, 0, 0));
      run_list(0, after);
      quiet();
    end
    sfl_tb_log::info($sformatf("SC results: %0d succeeded, %0d failed; %0d switches met a waiting SC",
                               env.cores[0].sc_results[0], env.cores[0].sc_results[1], waited_sc));
    if (env.cores[0].sc_results[1] < 4) sfl_tb_log::error("an SC after a model switch succeeded or did not run");
    env.l2.knobs.latency = 30;
    finish_run();
  endtask

  // Way 0 disabled during an LR/SC window, alone or while a store's Upgrade to another way 0 line is open
  task flush_reservation(bit with_upgrade);
    string label = with_upgrade ? "dr12 lrsc" : "reservation";
    int unsigned outcomes[string];
    new_env();
    quiet_core(0);

    // The core model sees a reservation lost only when the WriteBack or Evict is on the request channel, which
    // can come after an SC that the flush has already failed, so the SC outcome is checked below instead
    env.cores[0].knobs.sc_strict = 0;
    start();
    cfg_init();
    for (int round = 0; round < 8; round++) begin
      logic [41:0] x_line = 42'h2e2_0000 + 42'(round * 5);
      logic [41:0] z_line = x_line + 42'd2;
      logic [41:0] own[$];
      logic [63:0] x = {16'h0, x_line, 3'(round), 3'b000};
      sfl_tb_list_stimulus list = new();
      sfl_tb_op lr_op;
      sfl_tb_op sc_op;
      sfl_tb_op current;
      sfl_tb_op lr_done;
      sfl_tb_op sc_done;
      bit late = !with_upgrade && round % 2 == 1;
      longint unsigned t;
      longint unsigned released = 0;
      longint unsigned begin_cycle;
      string outcome;

      // Bring the reserved line, and for an Upgrade a shared line, into way 0
      env.l2.knobs.latency = 30;
      apply_ways(0, 8'h01);
      own.push_back(x_line);
      warm_lines(0, own, 1);
      if (with_upgrade) begin
        own.delete();
        own.push_back(z_line);
        warm_lines(0, own, 0);
        while (!env.l2.inject(0, z_line, SNP_TO_SHARED, "make shared")) tick();
        quiet();
      end
      apply_ways(0, cfg[0].ways_mask());

      // Run an LR, an optional store to the shared line and an SC whose address comes late. The Upgrade is
      // answered in 16 cycles so that the SC, which waits for the store buffer, can still perform in the window.
      env.l2.knobs.latency = 16;
      lr_op = add_lr(list, x, SIZE_D, 0, 0, 0);
      if (with_upgrade) void'(list.store({16'h0, z_line, 3'(round), 3'b000}, SIZE_D, 0, 0));
      sc_op = add_sc(list, x, SIZE_D, sfl_tb_random::word(), 0, 0, with_upgrade ? 4 : late ? 110 : 20);
      start_list(0, list);
      begin_cycle = sfl_tb_log::cycle;
      do begin
        tick();
        current = lr_op.dispatched ? live(0, lr_op) : null;
      end while (!left_core(0, lr_op) && (current == null || !current.done) && sfl_tb_log::cycle - begin_cycle < 3000);

      // Disable way 0 as soon as the LR has returned
      write_cfg(0, flush_set(0));
      start_apply(0);
      tick();
      t = cfg[0].apply_cycle;
      wait_apply(0, 5000);
      run_idle();
      quiet();
      lr_done = retired_op(0, lr_op);
      sc_done = retired_op(0, sc_op);
      if (lr_done == null || sc_done == null) begin
        sfl_tb_log::error($sformatf("%s round %0d: the LR or the SC did not complete", label, round));
        continue;
      end
      if (releases.exists(0) && releases[0].exists(x_line))
        foreach (releases[0][x_line][i])
          if (released == 0 && releases[0][x_line][i].cycle >= t) released = releases[0][x_line][i].cycle;
      outcome = sc_done.seen == 0 ? "succeeded" : "failed";
      outcomes[$sformatf("%s SC %s", late ? "late" : "early", outcome)]++;
      sfl_tb_log::info($sformatf("%s round %0d: LR committed in cycle %0d, returned in %0d; flush from cycle %0d acknowledged in %0d; reserved line released in %0d; SC dispatched in %0d, issued in %0d, committed in %0d, returned in %0d and %s",
                                 label, round, lr_done.sq_commit_cycle, lr_done.done_cycle, t, cfg[0].ack_cycle,
                                 released, sc_done.dispatch_cycle, sc_done.addr_issue_cycle, sc_done.sq_commit_cycle,
                                 sc_done.done_cycle, outcome));

      // Check that the flush takes the reserved line once, and not inside the window ahead of the SC
      if (release_count(0, x_line, t) != 1)
        sfl_tb_log::error($sformatf("%s round %0d: reserved line %h left the L1 %0d times during the flush, expected once",
                                    label, round, x_line, release_count(0, x_line, t)));
      if (released != 0 && released < sc_done.done_cycle && released < lr_done.done_cycle + 64)
        sfl_tb_log::error($sformatf("%s round %0d: the flush released reserved line %h in cycle %0d, before the SC (cycle %0d) and inside the 64-cycle window of the LR that returned in cycle %0d",
                                    label, round, x_line, released, sc_done.done_cycle, lr_done.done_cycle));
      if (!with_upgrade && !late && sc_done.seen != 0)
        sfl_tb_log::error($sformatf("%s round %0d: SC committed in cycle %0d, inside the window of the LR that returned in cycle %0d, failed in cycle %0d; the flush must wait for the window",
                                    label, round, sc_done.sq_commit_cycle, lr_done.done_cycle, sc_done.done_cycle));
    end
    foreach (outcomes[o]) sfl_tb_log::info($sformatf("%s: %s in %0d rounds", label, o, outcomes[o]));
    env.l2.knobs.latency = 30;
    finish_run();
  endtask

  // Way disable while an SB entry's Upgrade is outstanding
  task flush_during_upgrade();
    new_env();
    start();
    cfg_init();
    for (int round = 0; round < 8; round++) begin
      logic [41:0] line = 42'h2dc_0000 + 42'(round * 5);
      logic [41:0] own[$];
      sfl_tb_list_stimulus list = new();
      longint unsigned grant_cycle = 0;
      bit saw_upgrade = 0;
      env.l2.knobs.latency = 30;
      apply_ways(0, 8'h01);

      // Bring the line into way 0 and make it shared
      own.push_back(line);
      warm_lines(0, own, 0);
      while (!env.l2.inject(0, line, SNP_TO_SHARED, "make shared")) tick();
      quiet();
      apply_ways(0, cfg[0].ways_mask());

      // Store to it, so the SB entry sends an Upgrade, and disable way 0 while it is open
      env.l2.knobs.latency = 120 + 20 * round;
      void'(list.store({16'h0, line, 3'(round), 3'b000}, SIZE_D, 0, 0));
      void'(list.load({16'h0, line, 3'(round), 3'b000}, SIZE_D, 60));
      start_list(0, list);
      if (ideal) ticks(20);
      else while (read_count(0, line) < 2) tick();
      foreach (env.l2.pending[i])
        if (!env.l2.pending[i].injected && env.l2.pending[i].line == line && env.l2.pending[i].op == L2_UPGRADE)
          saw_upgrade = 1;
      if (!ideal && !saw_upgrade)
        sfl_tb_log::error($sformatf("round %0d: the store to shared line %h sent no Upgrade", round, line));
      ticks(sfl_tb_random::range(1, 30));
      write_cfg(0, flush_set(0));
      start_apply(0);
      wait_apply(0, 5000);
      grant_cycle = env.l2.fill_done_cycle.exists(line) ? env.l2.fill_done_cycle[line] : 0;
      sfl_tb_log::info($sformatf("round %0d: flush acknowledged in cycle %0d, Upgrade answered in cycle %0d", round,
                                 cfg[0].ack_cycle, grant_cycle));
      run_idle();
      quiet();
    end
    env.l2.knobs.latency = 30;
    finish_run();
  endtask

  // -------------------------------------------------------------------------
  // Multi-hart MP with memory model switches between the data and flag stores
  // -------------------------------------------------------------------------

  task mode_switch_mp();
    sfl_tb_list_stimulus writer = new();
    sfl_tb_list_stimulus reader = new();
    logic [63:0] data_addr = {16'h0, 42'h2e0_0000, 6'h0};
    logic [63:0] flag_addr = {16'h0, 42'h2e0_0040, 6'h8};
    sfl_tb_op flags[$];
    sfl_tb_op datas[$];
    int unsigned iterations = 40;
    int unsigned relaxed = 0;
    int unsigned new_flag = 0;
    new_env(1);
    if (env.num_harts < 2) begin
      $display("TEST FAILED: dr01_mode_switch_mp needs the four-hart build");
      $finish;
    end
    for (int h = 2; h < env.num_harts; h++) env.active[h] = 0;
    env.refmodel.shared_words = 1;
    env.cores[1].keep_retired = 1;
    start();
    cfg_init();
    apply_model(1, MODEL_TSO);

    // Build the writer's stores, each flag held until its apply has been acknowledged
    for (int k = 0; k < iterations; k++) begin
      sfl_tb_op data_op = writer.add(MOP_STORE, data_addr, SIZE_D, {8'h1, 24'h0, 32'(k + 1)}, 0, 0);
      sfl_tb_op flag_op = writer.add(MOP_STORE, flag_addr, SIZE_D, {8'h1, 24'h1, 32'(k + 1)}, 0, 0);
      flag_op.dispatch_at = 64'hffff_ffff_ffff;
      datas.push_back(data_op);
      flags.push_back(flag_op);
    end
    for (int k = 0; k < iterations * 30; k++) begin
      sfl_tb_op flag_read = reader.load(flag_addr, SIZE_D, $urandom_range(3));
      sfl_tb_op fence = reader.add(MOP_FENCE, '0, SIZE_D);
      sfl_tb_op data_read = reader.load(data_addr, SIZE_D, $urandom_range(3));
    end
    env.cores[0].stimulus = writer;
    env.cores[0].stimulus_done = 0;
    env.cores[1].stimulus = reader;
    env.cores[1].stimulus_done = 0;
    env.cores[1].knobs.dispatch_idle_pct = 60;
    foreach (datas[k]) begin
      sfl_tb_op current;
      lsu_cfg_t value;
      do begin
        tick();
        current = live(0, datas[k]);
      end while (current != null && !current.dispatched);

      // Switch the writer's model between its data and flag stores
      value = cfg[0].active();
      value.model = value.model == MODEL_TSO ? MODEL_RVWMO : MODEL_TSO;
      write_cfg(0, value);
      start_apply(0);
      wait_apply(0, 5000);
      flags[k].dispatch_at = sfl_tb_log::cycle;
      current = live(0, flags[k]);
      if (current != null) current.dispatch_at = sfl_tb_log::cycle;
      ticks(sfl_tb_random::range(0, 30));
    end
    run_idle();

    // Each flag value seen must be matched by that iteration's data or a later one
    foreach (env.cores[1].retired_ops[i]) begin
      sfl_tb_op op = env.cores[1].retired_ops[i];
      if (op.va != flag_addr || op.mtype != MOP_LOAD) continue;
      for (int j = i + 1; j < env.cores[1].retired_ops.size(); j++) begin
        sfl_tb_op data_op = env.cores[1].retired_ops[j];
        int unsigned flag_iteration;
        int unsigned data_iteration;
        if (data_op.va != data_addr || data_op.mtype != MOP_LOAD) continue;
        flag_iteration = op.seen[63:56] == 8'h1 ? int'(op.seen[31:0]) : 0;
        data_iteration = data_op.seen[63:56] == 8'h1 ? int'(data_op.seen[31:0]) : 0;
        if (flag_iteration != 0) new_flag++;
        if (data_iteration < flag_iteration) begin
          relaxed++;
          if (relaxed <= 5)
            sfl_tb_log::error($sformatf("dr01: hart 1 read flag %0d (cycle %0d) and then data %0d (cycle %0d); MP relaxed across a mode switch",
                                        flag_iteration, op.done_cycle, data_iteration, data_op.done_cycle));
        end
        break;
      end
    end
    sfl_tb_log::info($sformatf("dr01: %0d flag reads saw a written flag, %0d relaxed", new_flag, relaxed));
    if (new_flag == 0) sfl_tb_log::error("dr01: the reader never saw a written flag");
    finish_run();
  endtask
endclass
