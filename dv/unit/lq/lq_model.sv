// Load queue reference model
package tb_lq_pkg;
  import sfl_pkg::*;
  import tb_unit_pkg::*;

  typedef enum int {
    PART_IDLE,
    PART_FLIGHT,
    PART_WAIT,
    PART_READY,
    PART_DONE,
    PART_FAULT
  } part_state_e;

  typedef struct {
    part_state_e state;
    ld_outcome_e reason;
    int unsigned tag;
    longint      ready_cycle;
    bit          bus_error;
    bit          may_wake;
    bit          has_addr;
    paddr_t      pa;
    byte_mask_t  mask;
    bit          forwarded;
    sq_ptr_t     fwd_sq_ptr;
    xdata_t      data;
  } part_t;

  typedef struct {
    bit            alloc;
    dispatch_uop_t uop;
    bit            fwd_disable;
    bit            dep_valid;
    sq_ptr_t       dep_store;
    longint        dep_clear_cycle;
    longint        dispatch_cycle;
    bit            issued;
    vaddr_t        va;
    bit            split;
    part_t         part[2];
  } entry_t;

  // One load pass in a pipe stage, as the model sees it
  typedef struct {
    bit          valid;
    int unsigned pass;
    int unsigned lq_idx;
    int unsigned core_id;
    bit          half;
    bit          split;
    bit          replay;
    bit          bus_error;
    rob_idx_t    rob;
    vaddr_t      va;
    vaddr_t      orig_va;
    byte_mask_t  mask;
    pipe_e2_t    pay;
    ld_result_t  result;
  } stage_op_t;

  typedef struct {
    stage_op_t     e1[LOAD_PIPES];
    stage_op_t     e2[LOAD_PIPES];
    stage_op_t     e3[LOAD_PIPES];
    stage_op_t     e4[LOAD_PIPES];
    bit            store_valid;
    lq_ptr_t       store_lq_ptr;
    sq_ptr_t       store_sq_ptr;
    paddr_t        store_pa;
    byte_mask_t    store_mask;
    mshr_event_t   fill_done;
    bit            fill_error;
    bit            mshr_free;
    sq_event_t     sq_data;
    sq_event_t     sq_addr;
    sq_event_t     sq_drain;
    sq_event_t     order_block;
    sb_event_t     sb_release;
    walk_event_t   walk_done;
    line_event_t   line_lost[LOAD_PIPES];
    lq_ptr_t       retire_ptr;
    bit            kill_valid;
    kill_t         kill;
    bit            disp_valid[DISPATCH_W];
    dispatch_uop_t disp_uop[DISPATCH_W];
    mdp_dep_t      mdp_dep[DISPATCH_W];
    bit            fwd_disable;
    mem_model_e    model;
  } cycle_in_t;

  typedef struct {
    bit           replay_valid[LOAD_PIPES];
    pipe_replay_t replay[LOAD_PIPES];
    bit           replay_changed;
    bit           violation_valid;
    rob_idx_t     violation_rob;
    bit           train_valid;
    vaddr_t       train_pc;
    sq_idx_t      train_sq_idx;
    int unsigned  count;
    bit           info_used[LOAD_PIPES];
    int unsigned  info_idx[LOAD_PIPES];
    queue_info_t  info[LOAD_PIPES];
    xdata_t       split_data[LOAD_PIPES];
  } cycle_out_t;

  // A load that the violation output may or must name
  typedef struct {
    rob_idx_t    rob;
    int unsigned lq_idx;
    bit          must;
    longint      deadline;
    string       cause;
  } candidate_t;

  // An in-flight pass that a store or a line_lost event matched
  typedef struct {
    int unsigned pass;
    int unsigned lq_idx;
    bit          from_store;
    sq_ptr_t     store_sq_ptr;
    line_addr_t  line;
    bit          must_at_event;
    bit          may_at_event;
    longint      cycle;
  } watch_t;

  // A predictor training pulse that a store match calls for
  typedef struct {
    longint      first;
    longint      last;
    sq_idx_t     sq_idx;
    vaddr_t      pcs[$];
    bit          required;
    bit          seen;
  } train_t;

  function automatic stage_op_t empty_stage();
    stage_op_t op;
    op.valid = 0;
    op.pass = 0;
    op.lq_idx = 0;
    op.core_id = 0;
    op.half = 0;
    op.split = 0;
    op.replay = 0;
    op.bus_error = 0;
    op.rob = '0;
    op.va = '0;
    op.orig_va = '0;
    op.mask = '0;
    op.pay = '0;
    op.result = '0;
    return op;
  endfunction

  function automatic cycle_in_t empty_cycle_in();
    cycle_in_t in;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      in.e1[p] = empty_stage();
      in.e2[p] = empty_stage();
      in.e3[p] = empty_stage();
      in.e4[p] = empty_stage();
      in.line_lost[p] = '0;
    end
    in.store_valid = 0;
    in.store_lq_ptr = '0;
    in.store_sq_ptr = '0;
    in.store_pa = '0;
    in.store_mask = '0;
    in.fill_done = '0;
    in.fill_error = 0;
    in.mshr_free = 0;
    in.sq_data = '0;
    in.sq_addr = '0;
    in.sq_drain = '0;
    in.order_block = '0;
    in.sb_release = '0;
    in.walk_done = '0;
    in.retire_ptr = '0;
    in.kill_valid = 0;
    in.kill = '0;
    for (int i = 0; i < DISPATCH_W; i++) begin
      in.disp_valid[i] = 0;
      in.disp_uop[i] = '0;
      in.mdp_dep[i] = '0;
    end
    in.fwd_disable = 0;
    in.model = MODEL_RVWMO;
    return in;
  endfunction

  function automatic bit covers(kill_t kill, rob_idx_t rob);
    return rob_older(kill.rob, rob) || (rob == kill.rob && kill.inclusive);
  endfunction

  function automatic line_addr_t line_of(paddr_t pa);
    return pa[PA_W-1:LINE_OFF_W];
  endfunction

  function automatic bit overlap(paddr_t a, byte_mask_t am, paddr_t b, byte_mask_t bm);
    return (a[PA_W-1:WORD_OFF_W] == b[PA_W-1:WORD_OFF_W]) && ((am & bm) != '0);
  endfunction

  class LoadQueueModel extends UnitChecker;
    int unsigned depth;

    entry_t      entry[LQ_DEPTH_MAX];
    candidate_t  candidates[$];
    watch_t      watches[$];
    train_t      trains[$];

    // History of the level inputs, index 0 is the current cycle
    sq_event_t   block_history[3];
    bit          prev_violation_valid;
    rob_idx_t    prev_violation_rob;
    bit          prev_kill_valid;
    kill_t       prev_kill;
    bit          last_drain_valid;
    sq_ptr_t     last_drain;
    bit          data_seen[sq_ptr_t];

    // Statistics for the coverage summary
    int unsigned stat_replays;
    int unsigned stat_violations_must;
    int unsigned stat_same_cycle_wakes;
    int unsigned stat_lost_events;
    int unsigned stat_store_cams;

    function new(int unsigned depth_value);
      depth = depth_value;
      reset();
    endfunction

    function void reset();
      foreach (entry[i]) clear_entry(i);
      candidates.delete();
      watches.delete();
      trains.delete();
      foreach (block_history[i]) block_history[i] = '0;
      prev_violation_valid = 0;
      prev_kill_valid = 0;
      last_drain_valid = 0;
      data_seen.delete();
    endfunction

    function void clear_entry(int unsigned e);
      entry[e].alloc = 0;
      entry[e].uop = '0;
      entry[e].fwd_disable = 0;
      entry[e].dep_valid = 0;
      entry[e].dep_store = '0;
      entry[e].dep_clear_cycle = -100;
      entry[e].dispatch_cycle = 0;
      entry[e].issued = 0;
      entry[e].va = '0;
      entry[e].split = 0;
      for (int h = 0; h < 2; h++) begin
        entry[e].part[h].state = PART_IDLE;
        entry[e].part[h].reason = LD_DONE;
        entry[e].part[h].tag = 0;
        entry[e].part[h].ready_cycle = 0;
        entry[e].part[h].bus_error = 0;
        entry[e].part[h].may_wake = 0;
        entry[e].part[h].has_addr = 0;
        entry[e].part[h].pa = '0;
        entry[e].part[h].mask = '0;
        entry[e].part[h].forwarded = 0;
        entry[e].part[h].fwd_sq_ptr = '0;
        entry[e].part[h].data = '0;
      end
    endfunction

    // Entry queries
    function int unsigned count();
      int unsigned n = 0;
      for (int i = 0; i < depth; i++) if (entry[i].alloc) n++;
      return n;
    endfunction

    function bit older(int unsigned a, int unsigned b);
      return lq_ptr_older(entry[a].uop.lq_ptr, entry[b].uop.lq_ptr);
    endfunction

    function bit faulted(int unsigned e);
      return entry[e].part[0].state == PART_FAULT || entry[e].part[1].state == PART_FAULT;
    endfunction

    function bit done(int unsigned e);
      if (faulted(e)) return 1;
      if (!entry[e].issued) return 0;
      return entry[e].part[0].state == PART_DONE &&
             (!entry[e].split || entry[e].part[1].state == PART_DONE);
    endfunction

    function int ready_half(int unsigned e);
      if (!entry[e].alloc) return -1;
      if (entry[e].part[0].state == PART_READY) return 0;
      if (entry[e].split && entry[e].part[0].state == PART_DONE &&
          entry[e].part[1].state == PART_READY) return 1;
      return -1;
    endfunction

    function bit held(int unsigned e);
      return (block_history[0].valid && sq_ptr_older(block_history[0].sq_ptr, entry[e].uop.sq_ptr))
             || entry[e].dep_valid;
    endfunction

    function bit rob_allowed(rob_idx_t rob);
      foreach (candidates[i]) if (candidates[i].rob == rob) return 1;
      return 0;
    endfunction

    function int find_rob(rob_idx_t rob);
      for (int i = 0; i < depth; i++) if (entry[i].alloc && entry[i].uop.rob == rob) return i;
      return -1;
    endfunction

    // Tags that sleeping loads wait on, for the event generator
    function void waited_tags(ld_outcome_e reason, ref int unsigned tags[$]);
      tags.delete();
      for (int i = 0; i < depth; i++)
        if (entry[i].alloc)
          for (int h = 0; h < 2; h++)
            if (entry[i].part[h].state == PART_WAIT && entry[i].part[h].reason == reason)
              tags.push_back(entry[i].part[h].tag);
    endfunction

    function bit in_flight(cycle_in_t in, int unsigned e);
      for (int p = 0; p < LOAD_PIPES; p++)
        if ((in.e1[p].valid && in.e1[p].lq_idx == e) || (in.e2[p].valid && in.e2[p].lq_idx == e) ||
            (in.e3[p].valid && in.e3[p].lq_idx == e) || (in.e4[p].valid && in.e4[p].lq_idx == e))
          return 1;
      return 0;
    endfunction

    function bit in_flight_on_line(cycle_in_t in, int unsigned e, line_addr_t line);
      for (int p = 0; p < LOAD_PIPES; p++)
        if ((in.e1[p].valid && in.e1[p].lq_idx == e && line_of(paddr_t'(in.e1[p].va)) == line) ||
            (in.e2[p].valid && in.e2[p].lq_idx == e && line_of(paddr_t'(in.e2[p].va)) == line) ||
            (in.e3[p].valid && in.e3[p].lq_idx == e && line_of(paddr_t'(in.e3[p].va)) == line) ||
            (in.e4[p].valid && in.e4[p].lq_idx == e && line_of(paddr_t'(in.e4[p].va)) == line))
          return 1;
      return 0;
    endfunction

    function bit final_done_now(cycle_in_t in, int unsigned e);
      for (int p = 0; p < LOAD_PIPES; p++)
        if (in.e4[p].valid && in.e4[p].lq_idx == e && in.e4[p].result.valid) begin
          if (in.e4[p].result.outcome == LD_FAULT) return 1;
          if (in.e4[p].result.outcome == LD_DONE && (in.e4[p].half || !in.e4[p].split)) return 1;
        end
      return 0;
    endfunction

    function void add_candidate(int unsigned e, bit must, longint deadline, string cause);
      candidate_t c;
      c.rob = entry[e].uop.rob;
      c.lq_idx = e;
      c.must = must;
      c.deadline = deadline;
      c.cause = cause;
      candidates.push_back(c);
      if (must) stat_violations_must++;
    endfunction

    function void drop_entry_records(int unsigned e);
      for (int i = candidates.size() - 1; i >= 0; i--)
        if (candidates[i].lq_idx == e) candidates.delete(i);
      for (int i = watches.size() - 1; i >= 0; i--)
        if (watches[i].lq_idx == e) watches.delete(i);
    endfunction

    // Replay rule for a load that lost its line: strict is what every reading
    // of the specification requires, loose is what a reading may allow
    function void lost_rule(cycle_in_t in, int unsigned e, line_addr_t line, bit killed[],
                            output bit strict, output bit loose);
      bit tso = in.model == MODEL_TSO;
      strict = 0;
      loose = 0;
      for (int o = 0; o < depth; o++) begin
        bit done_before, unperformed_strict, unperformed_loose, no_addr_strict;
        bit same_line_strict, addr_loose;
        if (!entry[o].alloc || killed[o] || o == e || !older(o, e)) continue;
        if (lq_ptr_older(entry[o].uop.lq_ptr, in.retire_ptr)) continue;
        if (entry[o].uop.mtype != MOP_LOAD) continue;
        done_before = done(o);
        unperformed_strict = !done_before && !final_done_now(in, o);
        unperformed_loose = !done_before || faulted(o);
        if (tso) begin
          strict |= unperformed_strict;
          loose |= unperformed_loose;
          continue;
        end
        no_addr_strict = !entry[o].issued && !in_flight(in, o);
        same_line_strict = in_flight_on_line(in, o, line);
        addr_loose = !entry[o].issued || in_flight(in, o);
        for (int h = 0; h < (entry[o].split ? 2 : 1); h++) begin
          // Parts are checked on their own, so only an unperformed part on the line counts
          if (entry[o].part[h].has_addr && line_of(entry[o].part[h].pa) == line) begin
            if (entry[o].part[h].state != PART_DONE) same_line_strict = 1;
            addr_loose = 1;
          end
          if (!entry[o].part[h].has_addr) addr_loose = 1;
        end
        strict |= unperformed_strict && (no_addr_strict || same_line_strict);
        loose |= unperformed_loose && addr_loose;
      end
    endfunction

    // ---------------------------------------------------------------------------
    // Output checks for one cycle, before the cycle's update
    // ---------------------------------------------------------------------------
    function void check(cycle_in_t in, cycle_out_t out);
      int selected[LOAD_PIPES];

      // Occupancy
      expect_true(out.count == count(), "lq_count_o", $sformatf("%0d", count()),
                  $sformatf("%0d", out.count));
      expect_true(!out.replay_changed, "replay_o registered",
                  "stable within the cycle", "changed after inputs were driven");

      // Replay selection
      for (int p = 0; p < LOAD_PIPES; p++) begin
        selected[p] = -1;
        if (!out.replay_valid[p]) continue;
        begin
          int unsigned e = out.replay[p].lq_idx;
          int h;
          stat_replays++;
          if (e >= depth || !entry[e].alloc) begin
            error($sformatf("replay pipe %0d", p), "an allocated entry",
                  $sformatf("free entry %0d", e));
            continue;
          end
          selected[p] = e;
          h = ready_half(e);
          if (h < 0) begin
            for (int k = 0; k < 2; k++)
              if (entry[e].part[k].state == PART_WAIT && entry[e].part[k].may_wake &&
                  (k == 0 || entry[e].part[0].state == PART_DONE))
                h = k;
            if (h >= 0) begin
              expect_true(out.replay[p].half == h, $sformatf("replay pipe %0d entry %0d half", p, e),
                          $sformatf("%0d", h), $sformatf("%0d", out.replay[p].half));
              continue;
            end
          end
          if (h < 0) begin
            error($sformatf("replay pipe %0d entry %0d rob %0d", p, e, entry[e].uop.rob),
                  "an entry ready to replay",
                  $sformatf("part states %s/%s, reasons %s tag %0d / %s tag %0d",
                            entry[e].part[0].state.name(), entry[e].part[1].state.name(),
                            entry[e].part[0].reason.name(), entry[e].part[0].tag,
                            entry[e].part[1].reason.name(), entry[e].part[1].tag));
            continue;
          end
          expect_true(entry[e].part[h].ready_cycle <= cycle - 1,
                      $sformatf("replay pipe %0d entry %0d", p, e),
                      "woken in an earlier cycle (registered selection)",
                      $sformatf("woken in cycle %0d", entry[e].part[h].ready_cycle));
          expect_true(out.replay[p].half == h, $sformatf("replay pipe %0d entry %0d half", p, e),
                      $sformatf("%0d", h), $sformatf("%0d", out.replay[p].half));
          expect_true(out.replay[p].va == entry[e].va, $sformatf("replay pipe %0d entry %0d va", p, e),
                      $sformatf("%h", entry[e].va), $sformatf("%h", out.replay[p].va));
          expect_true(out.replay[p].bus_error == entry[e].part[h].bus_error,
                      $sformatf("replay pipe %0d entry %0d bus_error", p, e),
                      $sformatf("%0d", entry[e].part[h].bus_error),
                      $sformatf("%0d", out.replay[p].bus_error));
        end
      end
      if (selected[0] >= 0 && selected[0] == selected[1])
        error("replay both pipes", "two different entries",
              $sformatf("entry %0d on both", selected[0]));

      // Oldest ready first: an entry woken two or more cycles ago is visible to any registered selection
      for (int e = 0; e < depth; e++) begin
        int h = ready_half(e);
        int unsigned lag;
        int n = 0;
        if (h < 0 || e == selected[0] || e == selected[1]) continue;
        lag = (entry[e].part[h].reason == LD_WAIT_ORDER) ? 3 : 2;
        if (entry[e].part[h].ready_cycle > cycle - lag) continue;
        for (int p = 0; p < LOAD_PIPES; p++) begin
          if (selected[p] < 0) continue;
          n++;
          if (older(e, selected[p]))
            error("replay selection", $sformatf("entry %0d (older, ready since %0d) first", e,
                                                entry[e].part[h].ready_cycle),
                  $sformatf("entry %0d on pipe %0d", selected[p], p));
        end
        if (n < LOAD_PIPES)
          error("replay selection", $sformatf("entry %0d rob %0d replayed (ready since %0d)", e,
                                              entry[e].uop.rob, entry[e].part[h].ready_cycle),
                $sformatf("%0d replays this cycle", n));
      end

      // Violation held until a kill covers it, replaced only by an older one
      if (prev_violation_valid && !(prev_kill_valid && covers(prev_kill, prev_violation_rob))) begin
        expect_true(out.violation_valid &&
                    (out.violation_rob == prev_violation_rob ||
                     rob_older(out.violation_rob, prev_violation_rob)),
                    "violation hold", $sformatf("rob %0d or older held", prev_violation_rob),
                    out.violation_valid ? $sformatf("rob %0d", out.violation_rob) : "no violation");
      end
      if (out.violation_valid && prev_kill_valid && covers(prev_kill, out.violation_rob) &&
          find_rob(out.violation_rob) < 0)
        error("violation after kill", "no killed load named",
              $sformatf("rob %0d", out.violation_rob));
      foreach (candidates[i]) begin
        if (!candidates[i].must || candidates[i].deadline > cycle) continue;
        expect_true(out.violation_valid &&
                    (out.violation_rob == candidates[i].rob ||
                     rob_older(out.violation_rob, candidates[i].rob)),
                    $sformatf("violation for %s", candidates[i].cause),
                    $sformatf("rob %0d (entry %0d) or older", candidates[i].rob,
                              candidates[i].lq_idx),
                    out.violation_valid ? $sformatf("rob %0d", out.violation_rob) : "no violation");
      end

      // Predictor training
      if (out.train_valid) begin
        bit found = 0;
        foreach (trains[i]) begin
          if (cycle < trains[i].first || cycle > trains[i].last) continue;
          if (trains[i].sq_idx != out.train_sq_idx) continue;
          foreach (trains[i].pcs[j]) if (trains[i].pcs[j] == out.train_pc) found = 1;
          if (found) begin
            trains[i].seen = 1;
            break;
          end
        end
        expect_true(found, "mdp_train", "a pulse for a store that matched a younger load",
                    $sformatf("pc %h sq_idx %0d", out.train_pc, out.train_sq_idx));
      end
      for (int i = trains.size() - 1; i >= 0; i--) begin
        if (trains[i].last >= cycle) continue;
        if (trains[i].required)
          expect_true(trains[i].seen, "mdp_train", $sformatf("pulse for sq_idx %0d by cycle %0d",
                                                             trains[i].sq_idx, trains[i].last),
                      "none");
        trains.delete(i);
      end

      // Info port
      for (int p = 0; p < LOAD_PIPES; p++) begin
        int unsigned e = out.info_idx[p];
        queue_info_t got = out.info[p];
        if (!out.info_used[p] || e >= depth || !entry[e].alloc) continue;
        if (entry[e].dispatch_cycle >= cycle) continue;
        expect_true(got.rob == entry[e].uop.rob && got.mtype == entry[e].uop.mtype &&
                    got.size == entry[e].uop.size && got.is_unsigned == entry[e].uop.is_unsigned &&
                    got.aq == entry[e].uop.aq && got.rl == entry[e].uop.rl &&
                    got.lq_ptr == entry[e].uop.lq_ptr && got.sq_ptr == entry[e].uop.sq_ptr &&
                    got.fwd_disable == entry[e].fwd_disable,
                    $sformatf("info_o pipe %0d entry %0d", p, e),
                    $sformatf("rob %0d mtype %0d size %0d lq %0d sq %0d fwd_dis %0d",
                              entry[e].uop.rob, entry[e].uop.mtype, entry[e].uop.size,
                              entry[e].uop.lq_ptr, entry[e].uop.sq_ptr, entry[e].fwd_disable),
                    $sformatf("rob %0d mtype %0d size %0d lq %0d sq %0d fwd_dis %0d", got.rob,
                              got.mtype, got.size, got.lq_ptr, got.sq_ptr, got.fwd_disable));
        // Level input: compare only after it was stable for three cycles
        if (in.order_block == block_history[0] && block_history[0] == block_history[1] &&
            block_history[1] == block_history[2] &&
            entry[e].dispatch_cycle < cycle - 1 &&
            !(in.sq_addr.valid && entry[e].dep_valid && in.sq_addr.sq_ptr == entry[e].dep_store) &&
            (entry[e].dep_valid || entry[e].dep_clear_cycle < cycle - 2))
          expect_true(got.order_wait == held(e), $sformatf("info_o pipe %0d entry %0d order_wait", p, e),
                      $sformatf("%0d (block %0d sq %0d, load sq %0d, dependence %0d on sq %0d)", held(e),
                                block_history[0].valid, block_history[0].sq_ptr, entry[e].uop.sq_ptr,
                                entry[e].dep_valid, entry[e].dep_store),
                      $sformatf("%0d", got.order_wait));
      end

      // Part 0 word of a split load while part 1 is in E3
      for (int p = 0; p < LOAD_PIPES; p++) begin
        int unsigned e = in.e3[p].lq_idx;
        byte_mask_t m;
        if (!in.e3[p].valid || !in.e3[p].split || !in.e3[p].half || !entry[e].alloc) continue;
        if (entry[e].part[0].state != PART_DONE) continue;
        m = entry[e].part[0].mask;
        for (int b = 0; b < WORD_BYTES; b++)
          if (m[b] && out.split_data[p][8*b+:8] != entry[e].part[0].data[8*b+:8]) begin
            error($sformatf("split_data_o pipe %0d entry %0d", p, e),
                  $sformatf("%h (mask %b)", entry[e].part[0].data, m),
                  $sformatf("%h", out.split_data[p]));
            break;
          end
        checks++;
      end
    endfunction

    // Allowed-name check, run after the update so a same-cycle path is not misreported
    function void check_violation_name(cycle_in_t in, cycle_out_t out);
      if (!out.violation_valid) return;
      // The output may still name a load in the cycle of the kill that removes it
      if (in.kill_valid && covers(in.kill, out.violation_rob)) return;
      expect_true(rob_allowed(out.violation_rob), "violation_rob_o",
                  "a load that a store or line_lost matched", $sformatf("rob %0d (entry %0d)",
                                                                         out.violation_rob,
                                                                         find_rob(out.violation_rob)));
    endfunction

    // ---------------------------------------------------------------------------
    // Store-address CAM
    // ---------------------------------------------------------------------------
    // A load is younger than a store unless it is older by pointer, or is the
    // head entry that a store dispatched into a full LQ names with the other wrap bit
    function bit store_younger(lq_ptr_t load, lq_ptr_t store);
      if (load.idx == store.idx && load.wrap != store.wrap) return 0;
      return !lq_ptr_older(load, store);
    endfunction

    function void store_cam(cycle_in_t in, bit killed[]);
      train_t t;
      bit any_must = 0;
      stat_store_cams++;
      t.first = cycle + 1;
      t.last = cycle + 3;
      t.sq_idx = in.store_sq_ptr.idx;
      t.required = 0;
      t.seen = 0;
      for (int e = 0; e < depth; e++) begin
        if (!entry[e].alloc || killed[e] || entry[e].uop.mtype != MOP_LOAD) continue;
        if (!store_younger(entry[e].uop.lq_ptr, in.store_lq_ptr)) continue;
        for (int h = 0; h < 2; h++) begin
          part_t pt = entry[e].part[h];
          if (pt.state != PART_DONE) continue;
          if (!overlap(pt.pa, pt.mask, in.store_pa, in.store_mask)) continue;
          if (pt.forwarded && sq_ptr_older(in.store_sq_ptr, pt.fwd_sq_ptr)) continue;
          if (faulted(e)) begin
            add_candidate(e, 0, cycle + 3, "store match on a faulted load");
            continue;
          end
          add_candidate(e, 1, cycle + 3, $sformatf("store sq %0d on performed entry %0d part %0d",
                                                   in.store_sq_ptr, e, h));
          t.pcs.push_back(entry[e].uop.pc);
          any_must = 1;
        end
      end

      // Loads in E2 to E4
      for (int p = 0; p < LOAD_PIPES; p++) begin
        stage_op_t ops[3];
        ops[0] = in.e2[p];
        ops[1] = in.e3[p];
        ops[2] = in.e4[p];
        for (int s = 0; s < 3; s++) begin
          int unsigned e = ops[s].lq_idx;
          if (!ops[s].valid || !entry[e].alloc || killed[e]) continue;
          if (!store_younger(entry[e].uop.lq_ptr, in.store_lq_ptr)) continue;
          if (s < 2) begin
            watch_t w;
            if (!overlap(paddr_t'(ops[s].va), ops[s].mask, in.store_pa, in.store_mask)) continue;
            w.pass = ops[s].pass;
            w.lq_idx = e;
            w.from_store = 1;
            w.store_sq_ptr = in.store_sq_ptr;
            w.cycle = cycle;
            watches.push_back(w);
            t.pcs.push_back(entry[e].uop.pc);
          end else begin
            ld_result_t r = ops[s].result;
            if (!r.valid || !overlap(r.pa, r.mask, in.store_pa, in.store_mask)) continue;
            t.pcs.push_back(entry[e].uop.pc);
            if (r.outcome == LD_DONE && !(r.forwarded && sq_ptr_older(in.store_sq_ptr, r.fwd_sq_ptr))) begin
              add_candidate(e, 1, cycle + 3, $sformatf("store sq %0d on entry %0d in E4", in.store_sq_ptr, e));
              any_must = 1;
            end else
              add_candidate(e, 0, cycle + 3, "store match in E4");
          end
        end
      end
      t.required = any_must;
      if (t.pcs.size() != 0) trains.push_back(t);
    endfunction

    // ---------------------------------------------------------------------------
    // Line lost by snoop or eviction
    // ---------------------------------------------------------------------------
    function void line_lost(cycle_in_t in, line_addr_t line, bit killed[]);
      stat_lost_events++;
      for (int e = 0; e < depth; e++) begin
        bit strict, loose, marked = 0;
        if (!entry[e].alloc || killed[e] || entry[e].uop.mtype != MOP_LOAD) continue;
        if (lq_ptr_older(entry[e].uop.lq_ptr, in.retire_ptr)) continue;
        for (int h = 0; h < 2; h++)
          if (entry[e].part[h].state == PART_DONE && line_of(entry[e].part[h].pa) == line) marked = 1;
        if (!marked) continue;
        lost_rule(in, e, line, killed, strict, loose);
        // A load that faulted traps at retire, so naming it is allowed but not required
        if (faulted(e)) strict = 0;
        if (strict)
          add_candidate(e, 1, cycle + 3, $sformatf("line_lost %h on performed entry %0d", line, e));
        else if (loose) add_candidate(e, 0, cycle + 3, "line_lost");
      end

      for (int p = 0; p < LOAD_PIPES; p++) begin
        stage_op_t ops[3];
        ops[0] = in.e2[p];
        ops[1] = in.e3[p];
        ops[2] = in.e4[p];
        for (int s = 0; s < 3; s++) begin
          int unsigned e = ops[s].lq_idx;
          bit strict, loose;
          if (!ops[s].valid || !entry[e].alloc || killed[e]) continue;
          if (s < 2) begin
            watch_t w;
            if (line_of(paddr_t'(ops[s].va)) != line) continue;
            lost_rule(in, e, line, killed, strict, loose);
            w.pass = ops[s].pass;
            w.lq_idx = e;
            w.from_store = 0;
            w.line = line;
            w.must_at_event = strict;
            w.may_at_event = loose;
            w.cycle = cycle;
            watches.push_back(w);
          end else begin
            ld_result_t r = ops[s].result;
            if (!r.valid || line_of(r.pa) != line) continue;
            lost_rule(in, e, line, killed, strict, loose);
            if (r.outcome == LD_DONE && strict)
              add_candidate(e, 1, cycle + 3, $sformatf("line_lost %h on entry %0d in E4", line, e));
            else if (loose) add_candidate(e, 0, cycle + 3, "line_lost in E4");
          end
        end
      end
    endfunction

    // Settle the watches of one pass when its E4 result arrives
    function void settle_watches(cycle_in_t in, stage_op_t op, bit killed[]);
      ld_result_t r = op.result;
      for (int i = watches.size() - 1; i >= 0; i--) begin
        watch_t w = watches[i];
        if (w.pass != op.pass) continue;
        watches.delete(i);
        if (w.from_store) begin
          if (r.outcome == LD_DONE && !(r.forwarded && sq_ptr_older(w.store_sq_ptr, r.fwd_sq_ptr)))
            add_candidate(w.lq_idx, 1, cycle + 3, $sformatf("store sq %0d on entry %0d in E2/E3 at %0d",
                                                            w.store_sq_ptr, w.lq_idx, w.cycle));
          else add_candidate(w.lq_idx, 0, cycle + 3, "store match in E2/E3");
        end else begin
          bit strict, loose;
          lost_rule(in, w.lq_idx, w.line, killed, strict, loose);
          if (r.outcome == LD_DONE && w.must_at_event && strict)
            add_candidate(w.lq_idx, 1, cycle + 3, $sformatf("line_lost %h on entry %0d in E2/E3 at %0d",
                                                            w.line, w.lq_idx, w.cycle));
          else if (w.may_at_event || loose) add_candidate(w.lq_idx, 0, cycle + 3, "line_lost in E2/E3");
        end
      end
    endfunction

    function void apply_result(cycle_in_t in, stage_op_t op, bit killed[]);
      int unsigned e = op.lq_idx;
      int h = op.half;
      ld_result_t r = op.result;
      if (!entry[e].alloc || killed[e]) return;
      settle_watches(in, op, killed);
      entry[e].part[h].reason = r.outcome;
      entry[e].part[h].bus_error = 0;
      entry[e].part[h].may_wake = 0;
      if (r.outcome != LD_WAIT_WALK && r.outcome != LD_FAULT) begin
        entry[e].part[h].has_addr = 1;
        entry[e].part[h].pa = r.pa;
        entry[e].part[h].mask = r.mask;
      end
      case (r.outcome)
        LD_DONE: begin
          entry[e].part[h].state = PART_DONE;
          entry[e].part[h].forwarded = r.forwarded;
          entry[e].part[h].fwd_sq_ptr = r.fwd_sq_ptr;
          entry[e].part[h].data = r.data;
          if (entry[e].split && h == 0) begin
            entry[e].part[1].state = PART_READY;
            entry[e].part[1].reason = LD_DONE;
            entry[e].part[1].ready_cycle = cycle;
            entry[e].part[1].bus_error = 0;
          end
        end
        LD_FAULT: entry[e].part[h].state = PART_FAULT;
        LD_REPLAY: begin
          entry[e].part[h].state = PART_READY;
          entry[e].part[h].ready_cycle = cycle;
        end
        LD_WAIT_FILL: begin
          entry[e].part[h].state = PART_WAIT;
          entry[e].part[h].tag = r.mshr_id;
        end
        LD_WAIT_SQ_DATA, LD_WAIT_SQ_DRAIN: begin
          entry[e].part[h].state = PART_WAIT;
          entry[e].part[h].tag = r.sq_ptr;
        end
        LD_WAIT_SB_DRAIN: begin
          entry[e].part[h].state = PART_WAIT;
          entry[e].part[h].tag = r.sb_idx;
        end
        LD_WAIT_WALK: begin
          entry[e].part[h].state = PART_WAIT;
          entry[e].part[h].tag = r.walk_id;
        end
        default: begin
          entry[e].part[h].state = PART_WAIT;
          entry[e].part[h].tag = 0;
        end
      endcase
    endfunction

    function void wake(int unsigned e, int h, bit bus_error, bit same_cycle);
      entry[e].part[h].state = PART_READY;
      entry[e].part[h].ready_cycle = cycle;
      entry[e].part[h].bus_error = bus_error;
      if (same_cycle) stat_same_cycle_wakes++;
    endfunction

    // The SQ leaves in program order, so a drain event also tells that every older entry has
    // left; a load that waits on such an entry may be woken, but need not be
    function void sq_drain_may_wake(cycle_in_t in);
      if (in.sq_drain.valid && (!last_drain_valid || sq_ptr_older(last_drain, in.sq_drain.sq_ptr))) begin
        last_drain_valid = 1;
        last_drain = in.sq_drain.sq_ptr;
      end
      if (!last_drain_valid) return;
      for (int e = 0; e < depth; e++) begin
        if (!entry[e].alloc) continue;
        for (int h = 0; h < 2; h++)
          if (entry[e].part[h].state == PART_WAIT && entry[e].part[h].reason == LD_WAIT_SQ_DRAIN &&
              (sq_ptr_t'(entry[e].part[h].tag) == last_drain ||
               sq_ptr_older(sq_ptr_t'(entry[e].part[h].tag), last_drain)))
            entry[e].part[h].may_wake = 1;
      end
    endfunction

    // Store data stays written until the SQ slot takes a new store, so a load that waits on
    // a slot whose data event already came may be woken by a level, but need not be
    // A store that has left the SQ had its data, so the SQ head passing it may end the wait too
    function void sq_data_may_wake(cycle_in_t in);
      if (in.sq_data.valid) data_seen[in.sq_data.sq_ptr] = 1;
      for (int e = 0; e < depth; e++) begin
        if (!entry[e].alloc) continue;
        for (int h = 0; h < 2; h++)
          if (entry[e].part[h].state == PART_WAIT && entry[e].part[h].reason == LD_WAIT_SQ_DATA &&
              (data_seen.exists(sq_ptr_t'(entry[e].part[h].tag)) ||
               head_passed(sq_ptr_t'(entry[e].part[h].tag))))
            entry[e].part[h].may_wake = 1;
      end
    endfunction

    function bit head_passed(sq_ptr_t store);
      return last_drain_valid && (store == last_drain || sq_ptr_older(store, last_drain));
    endfunction

    function void wake_events(cycle_in_t in, bit fresh[LQ_DEPTH_MAX][2]);
      sq_drain_may_wake(in);
      sq_data_may_wake(in);
      for (int e = 0; e < depth; e++) begin
        if (!entry[e].alloc) continue;
        if (entry[e].dep_valid && ((in.sq_addr.valid && in.sq_addr.sq_ptr == entry[e].dep_store) ||
                                   head_passed(entry[e].dep_store))) begin
          entry[e].dep_valid = 0;
          entry[e].dep_clear_cycle = cycle;
        end
        for (int h = 0; h < 2; h++) begin
          part_t pt = entry[e].part[h];
          if (pt.state != PART_WAIT) continue;
          case (pt.reason)
            LD_WAIT_FILL:
              if (in.fill_done.valid && in.fill_done.mshr_id == pt.tag) wake(e, h, in.fill_error, fresh[e][h]);
            LD_WAIT_MSHR_FREE: if (in.mshr_free) wake(e, h, 0, fresh[e][h]);
            LD_WAIT_SQ_DATA:
              if (in.sq_data.valid && in.sq_data.sq_ptr == pt.tag) wake(e, h, 0, fresh[e][h]);
            LD_WAIT_SQ_DRAIN:
              if (in.sq_drain.valid && in.sq_drain.sq_ptr == pt.tag) wake(e, h, 0, fresh[e][h]);
            LD_WAIT_SB_DRAIN:
              if (in.sb_release.valid && in.sb_release.sb_idx == pt.tag) wake(e, h, 0, fresh[e][h]);
            LD_WAIT_WALK:
              if (in.walk_done.valid && in.walk_done.walk_id == pt.tag) wake(e, h, 0, fresh[e][h]);
            LD_WAIT_ORDER: if (!held(e)) wake(e, h, 0, fresh[e][h]);
            default: ;
          endcase
        end
      end
    endfunction

    // ---------------------------------------------------------------------------
    // State update at the end of a cycle
    // ---------------------------------------------------------------------------
    function void update(cycle_in_t in);
      bit killed[] = new[LQ_DEPTH_MAX];
      bit fresh[LQ_DEPTH_MAX][2];

      block_history[2] = block_history[1];
      block_history[1] = block_history[0];
      block_history[0] = in.order_block;

      for (int e = 0; e < depth; e++) begin
        killed[e] = entry[e].alloc && in.kill_valid && covers(in.kill, entry[e].uop.rob);
        fresh[e][0] = 0;
        fresh[e][1] = 0;
      end

      // Address CAMs see the state before this cycle's results
      if (in.store_valid) store_cam(in, killed);
      for (int i = 0; i < LOAD_PIPES; i++)
        if (in.line_lost[i].valid) line_lost(in, in.line_lost[i].line, killed);

      // E4 results, then the events of the same cycle
      for (int p = 0; p < LOAD_PIPES; p++)
        if (in.e4[p].valid && in.e4[p].result.valid) begin
          apply_result(in, in.e4[p], killed);
          fresh[in.e4[p].lq_idx][in.e4[p].half] = 1;
        end
      wake_events(in, fresh);

      // Passes entering E1
      for (int p = 0; p < LOAD_PIPES; p++) begin
        int unsigned e = in.e1[p].lq_idx;
        if (!in.e1[p].valid || !entry[e].alloc || killed[e]) continue;
        entry[e].part[in.e1[p].half].state = PART_FLIGHT;
        if (!in.e1[p].replay) begin
          entry[e].issued = 1;
          entry[e].va = in.e1[p].orig_va;
          entry[e].split = in.e1[p].split;
        end
      end

      // Retire, then kill
      for (int e = 0; e < depth; e++) begin
        if (!entry[e].alloc || killed[e]) continue;
        if (lq_ptr_older(entry[e].uop.lq_ptr, in.retire_ptr)) begin
          if (!done(e))
            error($sformatf("retire entry %0d", e), "testbench retires performed loads only",
                  "an unperformed load passed the retire pointer");
          entry[e].alloc = 0;
          drop_entry_records(e);
        end
      end
      for (int e = 0; e < depth; e++)
        if (killed[e]) begin
          entry[e].alloc = 0;
          drop_entry_records(e);
        end
      for (int i = watches.size() - 1; i >= 0; i--)
        if (!entry[watches[i].lq_idx].alloc) watches.delete(i);

      // Dispatch; a new store clears what was known about its SQ slot
      for (int i = 0; i < DISPATCH_W; i++)
        if (in.disp_valid[i] && mop_uses_sq(in.disp_uop[i].mtype) && data_seen.exists(in.disp_uop[i].sq_ptr))
          data_seen.delete(in.disp_uop[i].sq_ptr);
      for (int i = 0; i < DISPATCH_W; i++) begin
        int unsigned e;
        if (!in.disp_valid[i] || !mop_uses_lq(in.disp_uop[i].mtype)) continue;
        e = in.disp_uop[i].lq_ptr.idx;
        if (entry[e].alloc)
          error($sformatf("dispatch slot %0d", i), "a free LQ entry", $sformatf("entry %0d busy", e));
        clear_entry(e);
        entry[e].alloc = 1;
        entry[e].uop = in.disp_uop[i];
        entry[e].fwd_disable = in.fwd_disable;
        entry[e].dispatch_cycle = cycle;
        entry[e].dep_clear_cycle = -100;
        entry[e].dep_valid = 0;
        entry[e].part[0].state = PART_IDLE;
        entry[e].part[1].state = PART_IDLE;
      end

      // Predictions for loads dispatched in the previous cycle; a store resolved now holds nothing
      for (int k = 0; k < DISPATCH_W; k++) begin
        int unsigned e = in.mdp_dep[k].lq_idx;
        if (!in.mdp_dep[k].valid || e >= depth || !entry[e].alloc || killed[e]) continue;
        if (!sq_ptr_older(in.mdp_dep[k].store, entry[e].uop.sq_ptr)) continue;
        if ((in.sq_addr.valid && in.sq_addr.sq_ptr == in.mdp_dep[k].store) ||
            head_passed(in.mdp_dep[k].store))
          continue;
        entry[e].dep_valid = 1;
        entry[e].dep_store = in.mdp_dep[k].store;
      end

      prev_kill_valid = in.kill_valid;
      prev_kill = in.kill;
    endfunction

    function void record_outputs(cycle_out_t out);
      prev_violation_valid = out.violation_valid;
      prev_violation_rob = out.violation_rob;
    endfunction
  endclass

endpackage
