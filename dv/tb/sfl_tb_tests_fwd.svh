// Forwarding tests with younger stores

class sfl_tb_fwd_tests extends sfl_tb_tests;
  logic [41:0] lines[$];
  logic [41:0] filler_lines[$];
  logic [41:0] cold_next = 42'h238_0000;
  int unsigned sq_index;
  int unsigned groups_at_end;
  int unsigned groups_at_zero;

  function new(sfl_tb_ports port_list, int unsigned lq_size, int unsigned sq_size, string test_name,
               int unsigned test_seed);
    super.new(port_list, lq_size, sq_size, test_name, test_seed);
  endfunction

  task run_fwd();
    case (name)
      "lsu_forward_younger": forward_younger();
      default: begin
        $display("TEST FAILED: unknown test %s", name);
        $finish;
      end
    endcase
  endtask

  // Loads with a younger store to the same bytes sitting at the load's own SQ
  // position, its address and data issued before the load, in both models
  task forward_younger();
    bit ok;
    new_env();
    region(42'h230_0000, 16, 1, lines);
    region(42'h230_0400, 4, 1, filler_lines);
    start();
    warm(0, lines);
    warm(0, filler_lines, 1);

    // Fix the timing, so each delay below is counted from dispatch
    env.cores[0].knobs.full_width = 1;
    env.cores[0].knobs.dispatch_idle_pct = 0;
    env.cores[0].knobs.issue_idle_pct = 0;

    env.configure(0, REG_MODEL, CFG_DATA_W'(MODEL_RVWMO), ok);
    if (!ok) sfl_tb_log::error("forward younger: RVWMO could not be applied");
    run_groups("RVWMO", 160);

    env.configure(0, REG_MODEL, CFG_DATA_W'(MODEL_TSO), ok);
    if (!ok) sfl_tb_log::error("forward younger: TSO could not be applied");
    run_groups("TSO", 160);

    if (groups_at_end == 0 || groups_at_zero == 0)
      sfl_tb_log::error($sformatf("forward younger: younger store at SQ entry %0d in %0d groups, at entry 0 in %0d",
                                  sq_depth - 1, groups_at_end, groups_at_zero));
    finish_run();
  endtask

  task run_groups(string model, int unsigned count);
    sfl_tb_list_stimulus list = new();
    sq_index = int'(env.cores[0].sq_tail.idx);
    for (int g = 0; g < count; g++) add_group(list, g);
    sfl_tb_log::info($sformatf("forward younger: %0d groups under %s from SQ entry %0d", count, model,
                               env.cores[0].sq_tail.idx));
    run_stimulus(0, list);
    env.wait_quiet(50, 20000);
    sfl_tb_log::info($sformatf("forward younger: %s done in cycle %0d, younger stores at SQ entry %0d: %0d, at 0: %0d",
                               model, sfl_tb_log::cycle, sq_depth - 1, groups_at_end, groups_at_zero));
  endtask

  function void add_store(sfl_tb_list_stimulus list, logic [63:0] va, mem_size_e size, int addr_delay,
                          int data_delay);
    void'(list.store(va, size, addr_delay, data_delay));
    sq_index = (sq_index + 1) % sq_depth;
  endfunction

  // One group: an optional cold miss, fillers, an optional older store, the
  // load, then the younger store at the load's SQ position
  function void add_group(sfl_tb_list_stimulus list, int g);
    logic [63:0] word = {16'h0, lines[g % 16], 6'h0} + 64'($urandom_range(7) * 8);
    mem_size_e load_size = mem_size_e'($urandom_range(3));
    logic [63:0] load_va = word + 64'($urandom_range(7) & ~(32'(1 << load_size) - 1));
    int older_kind = $urandom_range(4);
    int younger_kind = $urandom_range(3);
    int fillers = 0;
    int target = -1;
    int load_delay;

    // Keep the group's stores in the SQ behind a miss in most groups
    if ($urandom_range(3) != 0) begin
      void'(list.load({16'h0, cold_next, 6'h0}, SIZE_D, 0));
      cold_next++;
    end

    // Place the younger store at the last SQ entry or at entry 0 every few groups
    if (g % 6 == 0) target = sq_depth - 1;
    else if (g % 6 == 3) target = 0;
    if (target >= 0)
      fillers = (target - int'(sq_index) - (older_kind != 0 ? 1 : 0) + 2 * int'(sq_depth)) % int'(sq_depth);
    for (int f = 0; f < fillers; f++)
      add_store(list, {16'h0, filler_lines[f % 4], 6'h0} + 64'($urandom_range(7) * 8), SIZE_D, -1, -1);

    // Older store: none, same bytes, covering word, narrower, or late data
    case (older_kind)
      1: add_store(list, load_va, load_size, 0, 0);
      2: add_store(list, word, SIZE_D, 0, 0);
      3: add_store(list, word + 64'($urandom_range(7)), SIZE_B, 0, 0);
      4: add_store(list, word, SIZE_D, 0, $urandom_range(2, 8));
      default: ;
    endcase

    // Load, issued from the younger store's address cycle to 10 cycles after it
    load_delay = $urandom_range(4) == 0 ? $urandom_range(1) : $urandom_range(2, 10);
    void'(list.load(load_va, load_size, load_delay, TAG_FORWARD));

    if (sq_index == sq_depth - 1) groups_at_end++;
    if (sq_index == 0) groups_at_zero++;

    // Younger store: same bytes, covering word, one byte of the load, or the word's other half
    case (younger_kind)
      0: add_store(list, load_va, load_size, 0, 0);
      1: add_store(list, word, SIZE_D, 0, 0);
      2: add_store(list, load_va + 64'($urandom_range(32'(1 << load_size) - 1)), SIZE_B, 0, 0);
      default: add_store(list, {word[63:3], 3'b000} + 64'(load_va[2] ? 0 : 4), SIZE_W, 0, 0);
    endcase
  endfunction

endclass
