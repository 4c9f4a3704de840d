// Way count tests

// Loads checked at retire against the words that the test wrote
class sfl_tb_word_check_stimulus extends sfl_tb_list_stimulus;
  logic [63:0] expected[logic [47:0]];
  logic [41:0] base_line;
  int unsigned checked;
  int unsigned mismatches;

  virtual function void retired(int hart, sfl_tb_op op);
    logic [47:0] addr = op.va[47:0];
    logic [41:0] offset = addr[47:6] - base_line;
    if (op.mtype != MOP_LOAD || !expected.exists(addr)) return;
    checked++;
    if (op.seen === expected[addr]) return;
    mismatches++;
    sfl_tb_log::error($sformatf("ways: load of %h (set %0d, line %0d of the set, word %0d) issued in cycle %0d, written back in cycle %0d, returned %h, expected %h",
                                addr, addr[12:6], offset >> 7, addr[5:3], op.addr_issue_cycle, op.done_cycle, op.seen,
                                expected[addr]));
  endfunction
endclass

class sfl_tb_ways_tests extends sfl_tb_tests;
  localparam int unsigned SETS_USED = 16;
  localparam int unsigned WORDS = 8;
  localparam int unsigned EVICT_LINES_PER_WAY = 2;
  localparam logic [41:0] BASE_LINE = 42'h270_0000;

  int unsigned ways;
  logic [6:0] sets[$];
  logic [41:0] lines[$];
  logic [63:0] key;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_ways();
    case (name)
      "ways_fill_readback": fill_readback();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // -------------------------------------------------------------------------
  // Helpers
  // -------------------------------------------------------------------------

  function int unsigned requests(l2_req_op_e op);
    return env.l2.requests.exists(op) ? env.l2.requests[op] : 0;
  endfunction

  function int unsigned all_requests();
    return requests(L2_READ_SHARED) + requests(L2_READ_UNIQUE) + requests(L2_UPGRADE) + requests(L2_WRITEBACK) +
           requests(L2_EVICT);
  endfunction

  function int unsigned reads_of(logic [41:0] line);
    return env.l2.reads_of_line.exists(line) ? env.l2.reads_of_line[line] : 0;
  endfunction

  // Line number tag of a set: tags below the way count hold the test data
  function logic [41:0] line_of(logic [6:0] set, int unsigned tag);
    return BASE_LINE + 42'(tag * 128) + 42'(set);
  endfunction

  // Give every word its own value: set, tag and word in the upper half
  function logic [63:0] word_value(logic [41:0] line, int unsigned word);
    logic [41:0] offset = line - BASE_LINE;
    return {8'hc5, 8'(offset[6:0]), 8'(offset >> 7), 8'(word), 32'h0} ^ {32'h0, key[31:0]};
  endfunction

  static function void shuffle_lines(ref logic [41:0] items[$]);
    for (int i = items.size() - 1; i > 0; i--) begin
      int j = $urandom_range(i);
      logic [41:0] swap = items[i];
      items[i] = items[j];
      items[j] = swap;
    end
  endfunction

  static function void shuffle_words(ref int unsigned items[$]);
    for (int i = items.size() - 1; i > 0; i--) begin
      int j = $urandom_range(i);
      int unsigned swap = items[i];
      items[i] = items[j];
      items[j] = swap;
    end
  endfunction

  function void word_order(ref int unsigned order[$]);
    order.delete();
    for (int w = 0; w < WORDS; w++) order.push_back(w);
    shuffle_words(order);
  endfunction

  // Check the way count in BUILD and the reset value of WAY_ENABLE
  task check_build();
    logic [CFG_DATA_W-1:0] build;
    logic [CFG_DATA_W-1:0] enable;
    int unsigned told = 8;
    bit ok;
    void'($value$plusargs("NUM_WAYS=%d", told));
    env.config_read(0, REG_BUILD, build, ok);
    if (!ok) return;
    ways = int'(build[BUILD_NUM_WAYS_LSB+:BUILD_FIELD_W]);
    sfl_tb_log::info($sformatf("ways: BUILD reads %h, %0d ways, the bench was built for %0d", build, ways, told));
    if (ways != told)
      sfl_tb_log::error($sformatf("ways: BUILD gives %0d ways, the LSU was built with NUM_WAYS %0d", ways, told));
    if (ways < 4 || ways > 8) begin
      sfl_tb_log::error($sformatf("ways: BUILD gives %0d ways, outside 4 to 8", ways));
      ways = told;
    end
    env.config_read(0, REG_WAY_ENABLE, enable, ok);
    if (ok && enable != CFG_DATA_W'((1 << ways) - 1))
      sfl_tb_log::error($sformatf("ways: WAY_ENABLE reads %h after reset, expected %h", enable,
                                  CFG_DATA_W'((1 << ways) - 1)));
  endtask

  // Load every word of every test line and check it at retire
  task read_back(string phase);
    sfl_tb_word_check_stimulus check = new();
    logic [41:0] order[$] = lines;
    int unsigned words[$];
    check.base_line = BASE_LINE;
    shuffle_lines(order);
    foreach (order[i]) begin
      word_order(words);
      foreach (words[k]) begin
        logic [63:0] va = {16'h0, order[i], 3'(words[k]), 3'b000};
        check.expected[va[47:0]] = word_value(order[i], words[k]);
        void'(check.load(va, SIZE_D));
      end
    end
    run_stimulus(0, check);
    env.wait_quiet(100, 20000);
    sfl_tb_log::info($sformatf("ways: %s: %0d of %0d words checked at retire, %0d wrong, cycle %0d", phase,
                               check.checked, check.expected.size(), check.mismatches, sfl_tb_log::cycle));
    if (check.checked != check.expected.size())
      sfl_tb_log::error($sformatf("ways: %s: %0d loads retired of %0d", phase, check.checked,
                                  check.expected.size()));
  endtask

  // -------------------------------------------------------------------------
  // Fill, read back, evict and read again
  // -------------------------------------------------------------------------

  // One line in every way of 16 sets, each word with its own value. The sets
  // are filled to exactly the way count, and an invalid way is taken before any
  // victim, so a read-back without a miss shows each line in its own way.
  task fill_readback();
    sfl_tb_list_stimulus fill = new();
    sfl_tb_list_stimulus evict = new();
    sfl_tb_list_stimulus flush = new();
    logic [41:0] order[$];
    logic [41:0] held[$];
    int unsigned words[$];
    int unsigned reads_before[logic [41:0]];
    int unsigned total_before;
    int unsigned releases_before;
    int unsigned writebacks_before;
    int unsigned reads_seen;
    new_env();
    start();
    check_build();
    key = sfl_tb_random::word();
    for (int i = 0; i < SETS_USED; i++) sets.push_back(7'(i * 8 + i % 8));
    foreach (sets[s]) for (int t = 0; t < ways; t++) lines.push_back(line_of(sets[s], t));
    sfl_tb_log::info($sformatf("ways: %0d lines in %0d sets of %0d ways", lines.size(), SETS_USED, ways));

    // Store every word of every line in random order
    order = lines;
    shuffle_lines(order);
    foreach (order[i]) begin
      word_order(words);
      foreach (words[k]) begin
        sfl_tb_op op = fill.store({16'h0, order[i], 3'(words[k]), 3'b000}, SIZE_D);
        op.data = word_value(order[i], words[k]);
      end
    end
    releases_before = requests(L2_WRITEBACK) + requests(L2_EVICT);
    run_stimulus(0, fill);
    env.wait_quiet(100, 20000);
    sfl_tb_log::info($sformatf("ways: fill done in cycle %0d, %0d ReadUnique, %0d ReadShared, %0d Upgrade",
                               sfl_tb_log::cycle, requests(L2_READ_UNIQUE), requests(L2_READ_SHARED),
                               requests(L2_UPGRADE)));
    if (requests(L2_WRITEBACK) + requests(L2_EVICT) != releases_before)
      sfl_tb_log::error($sformatf("ways: %0d lines left the L1 while %0d sets were filled to %0d lines each",
                                  requests(L2_WRITEBACK) + requests(L2_EVICT) - releases_before, SETS_USED, ways));

    // Read every word from the L1, where every line must still hit
    total_before = all_requests();
    read_back("read-back from the L1");
    if (all_requests() != total_before)
      sfl_tb_log::error($sformatf("ways: %0d L2 requests during the read-back, so fewer than %0d lines of a set were held",
                                  all_requests() - total_before, ways));

    // Evict with other lines of the same sets, then flush what is left
    writebacks_before = requests(L2_WRITEBACK);
    order.delete();
    foreach (sets[s])
      for (int t = ways; t < ways * (1 + EVICT_LINES_PER_WAY); t++) order.push_back(line_of(sets[s], t));
    shuffle_lines(order);
    foreach (order[i]) void'(evict.load({16'h0, order[i], 3'($urandom()), 3'b000}, SIZE_D));
    run_stimulus(0, evict);
    env.wait_quiet(100, 20000);
    foreach (lines[i]) begin
      sfl_tb_dir_line entry = env.l2.dir(lines[i]);
      if (entry.owner == 0 || entry.sharers[0]) held.push_back(lines[i]);
    end
    sfl_tb_log::info($sformatf("ways: %0d loads of other lines wrote back %0d lines, %0d test lines left to flush",
                               order.size(), requests(L2_WRITEBACK) - writebacks_before, held.size()));
    foreach (held[i]) void'(add_cbo(flush, CBO_FLUSH, {16'h0, held[i], 6'h0}));
    if (held.size() != 0) begin
      run_stimulus(0, flush);
      env.wait_quiet(100, 20000);
    end
    if (requests(L2_WRITEBACK) - writebacks_before != lines.size())
      sfl_tb_log::error($sformatf("ways: %0d WriteBacks for %0d dirty lines",
                                  requests(L2_WRITEBACK) - writebacks_before, lines.size()));

    // Read every word again, which must come from the L2
    foreach (lines[i]) reads_before[lines[i]] = reads_of(lines[i]);
    read_back("read-back from the L2");
    foreach (lines[i]) begin
      if (reads_of(lines[i]) > reads_before[lines[i]]) reads_seen++;
      else sfl_tb_log::error($sformatf("ways: line %h was read back without an L2 read", lines[i]));
    end
    sfl_tb_log::info($sformatf("ways: %0d of %0d lines read again from the L2", reads_seen, lines.size()));
    finish_run();
  endtask
endclass
