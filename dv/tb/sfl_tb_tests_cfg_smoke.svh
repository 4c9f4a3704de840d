// Reconfiguration timing checks

  // Write one shadow register without applying it
  task cfg_write(int h, logic [CFG_ADDR_W-1:0] addr, logic [CFG_DATA_W-1:0] data, output bit ok);
    int unsigned waited = 0;
    ok = 0;
    env.cfg_request[h] = '{write: 1'b1, addr: addr, wdata: data};
    env.cfg_valid[h] = 1;
    do begin
      env.step();
      waited++;
    end while (vifs_ready(h) !== 1'b1 && waited < 200);
    env.cfg_valid[h] = 0;
    env.cfg_request[h] = '0;
    if (waited >= 200) begin
      sfl_tb_log::error($sformatf("cfg: the register port refused a write to %h for 200 cycles", addr));
      return;
    end
    ok = 1;
  endtask

  function logic vifs_ready(int h);
    return env.vifs[h].cfg_req_ready;
  endfunction

  // Raise the apply request and count the cycles from the first cycle it is
  // seen to the acknowledge. Snoops go to the given lines while it waits, and
  // the last L2 read response before the acknowledge is noted.
  task cfg_apply_timed(int h, logic [41:0] snoop_lines[$], int unsigned snoop_gap, output int unsigned cycles,
                       output longint unsigned last_fill_cycle, output bit ok);
    int unsigned waited = 0;
    int unsigned next_snoop = 0;
    longint unsigned first_cycle;
    ok = 0;
    last_fill_cycle = 0;
    env.step();
    env.cfg_apply[h] = 1;
    do begin
      env.step();
      if (waited == 0) first_cycle = sfl_tb_log::cycle;
      waited++;
      if (env.vifs[h].l2_rsp_valid === 1'b1 && env.vifs[h].l2_rsp.op != L2_RSP_WB_ACK)
        last_fill_cycle = sfl_tb_log::cycle;
      if (snoop_gap != 0 && next_snoop < snoop_lines.size() && waited % snoop_gap == 0) begin
        if (env.l2.inject(h, snoop_lines[next_snoop], SNP_TO_INVALID, "flush")) next_snoop++;
      end
    end while (env.vifs[h].cfg_apply_ack !== 1'b1 && waited < 4000);
    env.cfg_apply[h] = 0;
    cycles = int'(sfl_tb_log::cycle - first_cycle);
    if (waited >= 4000) begin
      sfl_tb_log::error("cfg: no apply acknowledge within 4000 cycles");
      return;
    end
    if (env.vifs[h].cfg_apply_status != APPLY_OK) begin
      sfl_tb_log::error("cfg: apply rejected");
      return;
    end
    if (snoop_gap != 0)
      sfl_tb_log::info($sformatf("cfg: %0d snoops injected during the apply", next_snoop));
    env.step();
    ok = 1;
  endtask

  // Make one way fully dirty, then disable it and time the flush
  task cfg_dirty_way_round(int round, int unsigned ways, bit with_snoops, output int unsigned cycles);
    logic [41:0] lines[$];
    logic [41:0] snoop_lines[$];
    logic [CFG_DATA_W-1:0] all_ways = CFG_DATA_W'((1 << ways) - 1);
    logic [CFG_DATA_W-1:0] last_way = CFG_DATA_W'(1 << (ways - 1));
    longint unsigned unused_fill;
    int unsigned unused_cycles;
    int unsigned writebacks_before;
    bit ok;
    cycles = 0;

    // Keep only the last way, so every fill goes there
    cfg_write(0, REG_WAY_ENABLE, last_way, ok);
    if (ok) cfg_apply_timed(0, snoop_lines, 0, unused_cycles, unused_fill, ok);
    if (!ok) return;
    region(42'h300_0000 + 42'(round) * 42'h1000, SETS, 1, lines);
    warm(0, lines, 1);
    sfl_tb_log::info($sformatf("cfg round %0d: %0d lines stored into way %0d", round, lines.size(), ways - 1));

    // Disable it and let every other way back in
    if (with_snoops) for (int i = 0; i < SETS; i += 3) snoop_lines.push_back(lines[i]);
    env.l2.max_snoop_response = 0;
    writebacks_before = writebacks();
    cfg_write(0, REG_WAY_ENABLE, all_ways & ~last_way, ok);
    if (ok) cfg_apply_timed(0, snoop_lines, with_snoops ? 4 : 0, cycles, unused_fill, ok);
    if (!ok) return;
    sfl_tb_log::info($sformatf("cfg round %0d: way %0d disabled in %0d cycles, %0d WriteBacks%s", round, ways - 1,
                               cycles, writebacks() - writebacks_before,
                               with_snoops ? $sformatf(", largest snoop answer %0d cycles",
                                                       env.l2.max_snoop_response) : ""));
    if (!with_snoops && writebacks() - writebacks_before != SETS)
      sfl_tb_log::error($sformatf("cfg round %0d: %0d WriteBacks for %0d dirty lines", round,
                                  writebacks() - writebacks_before, SETS));
    if (with_snoops)
      $display("MEASURE largest snoop response time during a way flush: %0d cycles (budget 40)",
               env.l2.max_snoop_response);
    if (with_snoops && env.l2.max_snoop_response > 40)
      sfl_tb_log::error($sformatf("cfg round %0d: a snoop took %0d cycles during the flush, over 40", round,
                                  env.l2.max_snoop_response));
    env.wait_quiet(50, 20000);
  endtask

  // Switch the memory model while committed stores wait for their lines
  task cfg_mode_round(mem_model_e model, int round);
    logic [41:0] lines[$];
    logic [41:0] none[$];
    sfl_tb_list_stimulus list = new();
    int unsigned cycles;
    longint unsigned last_fill;
    bit ok;
    cfg_write(0, REG_MODEL, CFG_DATA_W'(model), ok);
    if (!ok) return;
    region(42'h340_0000 + 42'(round) * 42'h100, 12, 5, lines);
    foreach (lines[i]) void'(list.store({16'h0, lines[i], 6'h0} + 64'(8 * (i % 8)), SIZE_D, 0, 0));
    start_list(0, list);
    while (!env.cores[0].stimulus_done) env.step();
    repeat (8) env.step();
    cfg_apply_timed(0, none, 0, cycles, last_fill, ok);
    if (!ok) return;
    $display("MEASURE mode switch to %s: acknowledged %0d cycles after the last ownership fill of a waiting store, %0d after the request (target 150 after the drain)",
             model.name(), int'(sfl_tb_log::cycle - 1 - last_fill), cycles);
    if (last_fill == 0)
      sfl_tb_log::error("cfg: no store was waiting for its line when the apply was raised");
    else if (sfl_tb_log::cycle - 1 - last_fill > 150)
      sfl_tb_log::error($sformatf("cfg: mode switch took %0d cycles after the last fill, over 150",
                                  sfl_tb_log::cycle - 1 - last_fill));
    env.run_until_idle();
    env.wait_quiet(50, 20000);
  endtask

  function int unsigned writebacks();
    return env.l2.requests.exists(L2_WRITEBACK) ? env.l2.requests[L2_WRITEBACK] : 0;
  endfunction

  task cfg_smoke();
    logic [CFG_DATA_W-1:0] build;
    int unsigned ways;
    int unsigned cycles;
    bit ok;
    new_env();
    quiet_core(0);
    env.l2.knobs.latency = 30;
    env.l2.knobs.ack_latency = 30;
    start();
    env.config_read(0, REG_BUILD, build, ok);
    ways = int'(build[BUILD_NUM_WAYS_LSB+:8]);
    sfl_tb_log::info($sformatf("cfg: %0d ways, L2 latency %0d, acknowledge latency %0d", ways,
                               env.l2.knobs.latency, env.l2.knobs.ack_latency));

    cfg_dirty_way_round(0, ways, 0, cycles);
    $display("MEASURE way disable, one fully dirty way, L2 at 30 cycles: %0d cycles from request to acknowledge (target 600)",
             cycles);
    if (cycles > 600) sfl_tb_log::error($sformatf("cfg: way disable took %0d cycles, over 600", cycles));
    cfg_dirty_way_round(1, ways, 1, cycles);

    cfg_mode_round(MODEL_TSO, 0);
    cfg_mode_round(MODEL_RVWMO, 1);
    finish_run();
  endtask
