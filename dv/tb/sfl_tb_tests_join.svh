// Store joining a drain entry in its pick cycle

class sfl_tb_join_tests extends sfl_tb_holdoff_tests;
  localparam int JOIN_FIRST = 8;
  localparam int JOIN_LAST = 26;
  localparam int LOOKUP_FIRST = -3;
  localparam int LOOKUP_LAST = 1;
  localparam int LEADS[4] = '{1, 2, 3, 4};
  localparam longint unsigned COMMIT_LATENCY = 2;
  localparam int unsigned ROUND_LIMIT = 4000;

  int unsigned split_rounds;
  int unsigned outcomes[string];

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
    next_line = 42'h390_0000;
  endfunction

  task run_join();
    case (name)
      "sb_join_at_pick": join_at_pick();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // Words of the round's stores that a line holds
  function string written_words(logic [511:0] data, sfl_tb_op stores[$]);
    string text = "";
    foreach (stores[i])
      if (data[int'(stores[i].va[5:3])*64+:64] == stores[i].data)
        text = text == "" ? $sformatf("%0d", stores[i].va[5:3]) : $sformatf("%s %0d", text, stores[i].va[5:3]);
    if (text == "") text = "none";
    return text;
  endfunction

  // -------------------------------------------------------------------------
  // Store to a line of a picked entry, committed around the pick
  // -------------------------------------------------------------------------

  // Entry A (line X, words 0 and 1) and entry C (line Y, words 2 and 3) wait
  // behind a store fence and a store to a cold line, whose fill the test
  // releases, so both start in one pick about 19 cycles later. A store to X
  // word 6 commits 8 to 26 cycles after that release, so it joins A before,
  // at or after the pick. A snoop of Y itself or of line Z in the set of Y
  // is presented from 3 cycles before to 1 cycle after that commit, so its
  // lookup meets the offer that follows the pick, and a SnpToInvalid of X is
  // presented 1 to 4 cycles after it. Two snoops of other owned lines
  // follow, so that with the first snoop held they spend the budget of X in
  // cycle 5 of its answer time. The ports do not show which words the drain
  // offers or the data cache accepts, so the test counts the rounds in which
  // the data of X returned by its snoop holds words 0 and 1 of the round and
  // not word 6. That also happens, as allowed, when the store to word 6 came
  // after A had begun to write and took an entry of its own.
  task join_at_pick();
    bit z_owned = seed % 3 != 2;
    new_env();
    quiet_core(0);
    env.cores[0].knobs.commit_idle_pct = 0;
    env.l2.knobs.snp_rsp_stall_pct = seed % 3 == 0 ? 10 : 0;
    start();
    cfg_init();
    apply_model(0, MODEL_RVWMO);
    sfl_tb_log::info($sformatf("join at pick: line Z %s, snoop response stalls %0d%%",
                               z_owned ? string'("owned") : string'("not present"), env.l2.knobs.snp_rsp_stall_pct));
    for (int commit_offset = JOIN_FIRST; commit_offset <= JOIN_LAST; commit_offset++) begin
      for (int lookup = LOOKUP_FIRST; lookup <= LOOKUP_LAST; lookup++) begin
        for (int step = 0; step < 2 * $size(LEADS); step++) begin
          int l = step / 2;
          bit snoop_y = step % 2 == 1;
          logic [41:0] x_line = fresh_line();
          logic [41:0] y_line = fresh_line();
          logic [41:0] blocker = fresh_line();
          logic [41:0] others[$];
          logic [41:0] owned[$];
          logic [41:0] z_line;
          logic [41:0] order[$];
          longint unsigned due[$];
          bit sent[$];
          sfl_tb_list_stimulus list = new();
          sfl_tb_op x_stores[$];
          sfl_tb_op c_last;
          sfl_tb_op joining;
          sfl_tb_l2_txn fill;
          int unsigned first = env.l2.waits.size();
          int unsigned largest;
          longint unsigned begin_cycle;
          longint unsigned fill_at;
          longint unsigned planned;
          longint unsigned commit_cycle = 0;
          logic [511:0] x_data;
          bit captured = 0;
          bit all_sent;
          string words;
          string label;
          rounds++;

          // Own X, Y, the lines of the two snoops behind, and Z when the seed asks for it
          repeat (2) others.push_back(fresh_line());
          z_line = fresh_line(int'(y_line[6:0]));
          owned.push_back(x_line);
          owned.push_back(y_line);
          foreach (others[i]) owned.push_back(others[i]);
          if (z_owned && !snoop_y) owned.push_back(z_line);
          warm_lines(0, owned, 1);

          // Queue A and C behind the blocking store and a fence, then the store to X word 6 with held data
          void'(list.store({16'h0, blocker, 6'h0}, SIZE_D, 0, 0));
          void'(store_fence(list));
          x_stores.push_back(list.store({16'h0, x_line, 3'd0, 3'b000}, SIZE_D, 0, 0));
          x_stores.push_back(list.store({16'h0, x_line, 3'd1, 3'b000}, SIZE_D, 0, 0));
          void'(list.store({16'h0, y_line, 3'd2, 3'b000}, SIZE_D, 0, 0));
          c_last = list.store({16'h0, y_line, 3'd3, 3'b000}, SIZE_D, 0, 0);
          joining = list.store({16'h0, x_line, 3'd6, 3'b000}, SIZE_D, 0, hold);
          x_stores.push_back(joining);
          start_list(0, list);
          begin_cycle = sfl_tb_log::cycle;
          label = $sformatf("store to X word 6 planned %0d cycles after the blocking fill, %s %0d cycles after its commit, X %0d cycles from it",
                            commit_offset, snoop_y ? string'("Y") : string'("Z"), lookup, LEADS[l]);
          hold_fill(0, blocker, label, fill);
          if (env.stopped) return;

          // Release the blocking fill once A and C have committed, and the held data against it
          while (!left_core(0, c_last)) begin
            tick();
            if (env.stopped) return;
            if (sfl_tb_log::cycle - begin_cycle > ROUND_LIMIT) begin
              sfl_tb_log::error($sformatf("join at pick: %s: the stores of A and C did not commit", label));
              env.watchdog("the stores of a round did not commit");
              return;
            end
          end
          ticks(6);
          fill_at = sfl_tb_log::cycle + 8;
          fill.eligible = fill_at;
          planned = longint'(int'(fill_at) + commit_offset);
          release_data(0, joining, planned - COMMIT_LATENCY);

          // Snoop Z and X around the planned commit, then the two lines behind them
          order.push_back(snoop_y ? y_line : z_line);
          order.push_back(x_line);
          foreach (others[i]) order.push_back(others[i]);
          due.push_back(longint'(int'(planned) + lookup));
          due.push_back(longint'(int'(due[0]) + LEADS[l]));
          due.push_back((due[0] > due[1] ? due[0] : due[1]) + 1);
          due.push_back(due[2] + 1);
          repeat (order.size()) sent.push_back(0);
          do begin
            tick();
            if (env.stopped) return;
            if (commit_cycle == 0 && left_core(0, joining)) commit_cycle = sfl_tb_log::cycle;
            foreach (order[i])
              if (!sent[i] && sfl_tb_log::cycle >= due[i] && (i < 2 || (sent[0] && sent[1] && (i == 2 || sent[2]))))
                sent[i] = env.l2.inject(0, order[i], i == 1 ? SNP_TO_INVALID : (i + lookup) % 2 == 0 ? SNP_TO_SHARED :
                                        SNP_TO_INVALID, "join at pick");
            if (!captured && answered_since(first, x_line, begin_cycle) != 0) begin
              captured = 1;
              x_data = env.l2_memory.read_line(x_line);
            end
            if (sfl_tb_log::cycle - begin_cycle > ROUND_LIMIT) begin
              sfl_tb_log::error($sformatf("join at pick: %s: the round did not finish within %0d cycles", label,
                                          ROUND_LIMIT));
              env.watchdog("a round of the join at pick did not finish");
              return;
            end
            all_sent = 1;
            foreach (sent[i]) if (!sent[i]) all_sent = 0;
          end while (!captured || !all_sent || hart_busy(0) || answered_since(first, order[0], begin_cycle) == 0);

          // Record the answers and the words of X that its snoop returned
          quiet();
          largest = check_round(first, begin_cycle, label);
          words = written_words(x_data, x_stores);
          outcomes[$sformatf("store to X word 6 committed %0d cycles after the fill release, X snoop returned words %s",
                             int'(commit_cycle) - int'(fill_at), words)]++;
          if (words == "0 1") split_rounds++;
          sfl_tb_log::info($sformatf("join at pick: %s: commit %0d, fill done %0d, %s presented %0d, X presented %0d cycles after the fill release, X snoop returned words %s, largest answer %0d",
                                     label, int'(commit_cycle) - int'(fill_at),
                                     env.l2.fill_done_cycle.exists(blocker) ?
                                     int'(env.l2.fill_done_cycle[blocker]) - int'(fill_at) : -1,
                                     snoop_y ? string'("Y") : string'("Z"),
                                     int'(presented_at(0, order[0], begin_cycle)) - int'(fill_at),
                                     int'(presented_at(0, x_line, begin_cycle)) - int'(fill_at), words, largest));
        end
      end
    end
    foreach (outcomes[o]) sfl_tb_log::info($sformatf("join at pick: %s in %0d rounds", o, outcomes[o]));
    sfl_tb_log::info($sformatf("join at pick: %0d of %0d rounds returned X with words 0 and 1 and without word 6",
                               split_rounds, rounds));
    report("snoops of X and of a line in the set of Y around a store joining at the pick");
    finish_run();
  endtask
endclass
