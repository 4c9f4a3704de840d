// Program replay from a reference-simulator trace

// A replayed log cannot run the program's retry loop again, so an SC must
// succeed wherever the log has it succeed. The specification lets a snoop to
// the reserved line end the reservation (a snoop accepted before the LR's
// result, one held past its limit, or one after the window), so the replay
// keeps its snoops off that line while an LR or its reservation is live.

// Hold an LR until no snoop to its line is queued or open
class sfl_tb_replay_stimulus extends sfl_tb_list_stimulus;
  sfl_tb_l2 l2;

  virtual function bit waiting(int hart);
    return ops.size() != 0 && ops[0].mtype == MOP_LR && l2.snoop_outstanding(hart, ops[0].va[47:6]);
  endfunction
endclass

// Name the line of every LR from its fetch until its reservation ends
class sfl_tb_replay_filter extends sfl_tb_snoop_filter;
  sfl_tb_core core;
  sfl_tb_replay_stimulus source;

  virtual function bit quiet(int hart, logic [41:0] line);
    if (hart != core.hart) return 0;
    if (core.reservation inside {RES_VALID, RES_EITHER} && core.reservation_addr[47:6] == line) return 1;
    foreach (core.stream[i]) if (core.stream[i].mtype == MOP_LR && core.stream[i].va[47:6] == line) return 1;
    return source.ops.size() != 0 && source.ops[0].mtype == MOP_LR && source.ops[0].va[47:6] == line;
  endfunction
endclass

class sfl_tb_replay;
  sfl_tb_tests tests;
  sfl_tb_trace trace;
  sfl_tb_env env;

  function new(sfl_tb_tests owner);
    tests = owner;
    trace = new();
  endfunction

  function void fail(string message);
    $display("TEST FAILED: %s: %s", tests.name, message);
    $finish;
  endfunction

  // Turn every trace record into a core-model op, tagged with its sequence number
  function sfl_tb_replay_stimulus program_ops(ref logic [41:0] lines[$]);
    sfl_tb_replay_stimulus list = new();
    bit seen_line[logic [41:0]];
    foreach (trace.records[r]) begin
      sfl_tb_trace_rec_t rec = trace.records[r];
      sfl_tb_op op;
      op = list.add(rec.mtype, rec.va, rec.size, rec.data);
      op.is_unsigned = rec.is_unsigned;
      op.pc = rec.pc;
      op.pair_id = int'(rec.seq);
      op.amo_op = rec.amo_op;
      op.aq = rec.aq;
      op.rl = rec.rl;
      if (rec.mtype inside {MOP_FENCE, MOP_FENCE_TSO}) begin
        op.fence_pred = rec.fence_pred;
        op.fence_succ = rec.fence_succ;
        op.va = '0;
        op.size = SIZE_D;
        continue;
      end
      for (logic [63:0] a = rec.va; a < rec.va + 64'(rec.bytes); a += 64'd1) begin
        if (!seen_line.exists(a[47:6])) lines.push_back(a[47:6]);
        seen_line[a[47:6]] = 1;
      end
    end
    return list;
  endfunction

  task run();
    string path;
    logic [41:0] lines[$];
    sfl_tb_replay_stimulus list;
    sfl_tb_replay_filter filter;
    int unsigned loads = 0;
    int unsigned matched = 0;
    sfl_tb_op retired[int];

    if (!$value$plusargs("TRACE=%s", path)) fail("no trace given with +TRACE=<file>");
    if (!trace.load(path)) fail(trace.error);
    sfl_tb_log::info($sformatf("replay: %s, %0d ops, %0d initial doublewords, %0d atomics", trace.name,
                               trace.count(), trace.init_mem.size(), trace.atomic_count));

    tests.new_env();
    env = tests.env;

    // Place the initial doublewords in the L2 and in the reference model's image
    foreach (trace.init_mem[addr]) begin
      env.initial_image.write_bytes(addr[47:0], 8, trace.init_mem[addr]);
      env.l2_memory.write_bytes(addr[47:0], 8, trace.init_mem[addr]);
    end

    // Replay out of order with mispredictions that refetch the same path, and
    // snoops to every line but a reserved one
    list = program_ops(lines);
    list.l2 = env.l2;
    filter = new();
    filter.core = env.cores[0];
    filter.source = list;
    env.l2.filter = filter;
    env.cores[0].keep_retired = 1;
    env.cores[0].knobs.kill_pct = 2;
    env.cores[0].knobs.kill_discard_pct = 0;
    env.cores[0].knobs.issue_delay_max = 12;
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = 2;
    tests.start();
    tests.run_stimulus(0, list);

    // Let the final recall take every line, the reserved one too
    env.l2.filter = null;

    // Compare every load value with the log
    foreach (env.cores[0].retired_ops[r]) retired[env.cores[0].retired_ops[r].pair_id] = env.cores[0].retired_ops[r];
    foreach (trace.records[r]) begin
      sfl_tb_trace_rec_t rec = trace.records[r];
      if (!(rec.mtype inside {MOP_LOAD, MOP_AMO, MOP_LR, MOP_SC})) continue;
      loads++;
      if (!retired.exists(int'(rec.seq))) begin
        sfl_tb_log::error($sformatf("replay: %s never retired", trace.describe(rec)));
        continue;
      end
      if (retired[int'(rec.seq)].seen !== rec.value) begin
        sfl_tb_log::error($sformatf("replay: %s returned %h in the LSU (written back in cycle %0d)",
                                    trace.describe(rec), retired[int'(rec.seq)].seen,
                                    retired[int'(rec.seq)].done_cycle));
        continue;
      end
      matched++;
    end
    sfl_tb_log::info($sformatf("replay: %s: %0d of %0d loads, AMO, LR and SC results matched the log", trace.name,
                               matched, loads));
    sfl_tb_log::info($sformatf("replay: %0d snoop draws kept off a line with an LR or a reservation",
                               env.l2.quiet_draws));
    if (loads == 0) sfl_tb_log::error($sformatf("replay: %s has no load to check", trace.name));
    tests.finish_run();
  endtask
endclass
