// Litmus tests on the four-hart bench

typedef enum int {
  LITMUS_PLAIN,
  LITMUS_FENCE,
  LITMUS_ATOMIC
} sfl_tb_litmus_variant_e;

// Start cycles of the iterations of one round. An iteration starts once every
// thread has retired the one before, so that the threads cannot drift apart.
class sfl_tb_litmus_sync;
  int unsigned period;
  int unsigned gap = 10;
  int unsigned left[int];
  longint unsigned start_of[int];

  function void retire(int k);
    longint unsigned earliest;
    if (--left[k] != 0) return;
    left.delete(k);
    earliest = start_of[k] + longint'(period);
    start_of[k + 1] = sfl_tb_log::cycle + gap > earliest ? sfl_tb_log::cycle + gap : earliest;
  endfunction
endclass

// One thread of a round: warm-up loads go at once, and the ops of an iteration
// wait for its start and then for their own skew
class sfl_tb_litmus_thread extends sfl_tb_list_stimulus;
  sfl_tb_litmus_sync sync;
  int iteration_of[$];
  int skew_of[$];
  int handed[$];

  function void tag(int k, int skew);
    iteration_of.push_back(k);
    skew_of.push_back(skew);
    sync.left[k]++;
  endfunction

  virtual function bit waiting(int hart);
    return ops.size() != 0 && skew_of[0] >= 0 && !sync.start_of.exists(iteration_of[0]);
  endfunction

  virtual function sfl_tb_op next_op(int hart);
    sfl_tb_op op = super.next_op(hart);
    if (op == null) return null;
    if (skew_of[0] >= 0) op.dispatch_at = sync.start_of[iteration_of[0]] + longint'(skew_of[0]);
    handed.push_back(iteration_of.pop_front());
    void'(skew_of.pop_front());
    return op;
  endfunction

  virtual function void retired(int hart, sfl_tb_op op);
    sync.retire(handed.pop_front());
  endfunction
endclass

class sfl_tb_litmus;
  sfl_tb_tests tests;
  sfl_tb_env env;
  string shape;
  int unsigned iterations = 75;
  int unsigned period = 60;
  int unsigned round_size = 250;
  int building;
  int unsigned iteration_base;
  logic [41:0] line_base = 42'h300_0000;
  logic [41:0] pool[$];

  // Per iteration: the two locations, their store values and the loads of interest
  logic [47:0] x_addr[int];
  logic [47:0] y_addr[int];
  logic [63:0] value_of[int][4];
  logic [47:0] observer_addr[int];
  logic [63:0] observer_value[int];
  int unsigned outcomes[string];
  int unsigned relaxed_runs;
  int unsigned total_relaxed;

  function new(sfl_tb_tests owner, string name);
    tests = owner;
    shape = name;
    void'($value$plusargs("LITMUS_ITERATIONS=%d", iterations));
    void'($value$plusargs("LITMUS_PERIOD=%d", period));
    void'($value$plusargs("LITMUS_ROUND=%d", round_size));
    if (round_size == 0) round_size = 1;
  endfunction

  static function int harts_of(string name);
    return name == "iriw" ? 4 : 2;
  endfunction

  static function string variant_name(sfl_tb_litmus_variant_e variant);
    case (variant)
      LITMUS_PLAIN: return "plain";
      LITMUS_FENCE: return "fence";
      default: return "atomic";
    endcase
  endfunction

  // Whether the active model forbids the relaxed outcome of the shape
  static function bit forbidden(string name, sfl_tb_litmus_variant_e variant, mem_model_e model);
    if (name == "corr") return 1;
    if (name == "sb") return variant != LITMUS_PLAIN;
    return model == MODEL_TSO || variant != LITMUS_PLAIN;
  endfunction

  // Threads that only load in the message-passing shapes
  function bit is_reader(int thread);
    case (shape)
      "mp", "corr": return thread == 1;
      "iriw": return thread >= 2;
      default: return 0;
    endcase
  endfunction

  // Pick a store value whose every byte differs from the initial bytes and from the other value
  function logic [63:0] pick_value(logic [47:0] addr, logic [7:0] avoid);
    for (int candidate = 8'h11; candidate < 8'hff; candidate += 8'h11) begin
      bit clash = candidate == avoid;
      for (int b = 0; b < 8; b++) if (env.initial_image.read_byte(addr + 48'(b)) == 8'(candidate)) clash = 1;
      if (!clash) return {8{8'(candidate)}};
    end
    return {8{8'h5a}};
  endfunction

  // Add an op of the iteration being built, at a skew from its start or at once (-1)
  function sfl_tb_op add(sfl_tb_litmus_thread list, mop_type_e mtype, logic [47:0] addr, logic [63:0] data, int at);
    sfl_tb_op op = list.add(mtype, {16'h0, addr}, SIZE_D, data);
    list.tag(building, at);
    return op;
  endfunction

  function sfl_tb_op fence(sfl_tb_litmus_thread list, bit pred_r, bit pred_w, bit succ_r, bit succ_w, int at);
    sfl_tb_op op = list.add(MOP_FENCE, '0, SIZE_D);
    op.fence_pred = '{i: 1'b0, o: 1'b0, r: pred_r, w: pred_w};
    op.fence_succ = '{i: 1'b0, o: 1'b0, r: succ_r, w: succ_w};
    list.tag(building, at);
    return op;
  endfunction

  // Store, or in the atomic variant a swap with the ordering given
  function void write(sfl_tb_litmus_thread list, logic [47:0] addr, logic [63:0] value, sfl_tb_litmus_variant_e variant,
                      bit aq, bit rl, int at);
    sfl_tb_op op;
    if (variant == LITMUS_ATOMIC && (aq || rl)) begin
      op = add(list, MOP_AMO, addr, value, at);
      op.amo_op = AMO_SWAP;
      op.aq = aq;
      op.rl = rl;
    end else begin
      void'(add(list, MOP_STORE, addr, value, at));
    end
  endfunction

  // Load, or in the atomic variant an LR with acquire
  function void read(sfl_tb_litmus_thread list, int key, logic [47:0] addr, sfl_tb_litmus_variant_e variant, bit aq,
                     int at);
    sfl_tb_op op;
    if (variant == LITMUS_ATOMIC && aq) begin
      op = add(list, MOP_LR, addr, '0, at);
      op.aq = 1;
    end else begin
      op = add(list, MOP_LOAD, addr, '0, at);
    end
    op.pair_id = key;
    observer_addr[key] = addr;
  endfunction

  // Build one iteration on every thread
  function void build(int k, sfl_tb_litmus_thread lists[], sfl_tb_litmus_variant_e variant);
    logic [41:0] x_line = line_base + 42'(2 * k);
    logic [41:0] y_line = line_base + 42'(2 * k + 1);
    logic [47:0] x = {x_line, 3'($urandom()), 3'b000};
    logic [47:0] y = {y_line, 3'($urandom()), 3'b000};
    int at[4];
    bit fenced = variant == LITMUS_FENCE;
    building = k;
    x_addr[k] = x;
    y_addr[k] = y;
    pool.push_back(x_line);
    pool.push_back(y_line);
    value_of[k][0] = pick_value(x, 8'h00);
    value_of[k][1] = pick_value(y, 8'h00);
    value_of[k][2] = pick_value(x, value_of[k][0][7:0]);
    value_of[k][3] = pick_value(y, value_of[k][1][7:0]);
    // Start readers up to 40 cycles after the writers, so that they often meet the stores in flight
    foreach (at[t]) at[t] = $urandom_range(is_reader(t) ? 40 : 12);

    // Warm some copies while the previous iteration runs, so that the stores meet sharers and owners
    foreach (lists[t]) begin
      if (sfl_tb_random::chance(40)) void'(add(lists[t], MOP_LOAD, x, '0, -1));
      if (sfl_tb_random::chance(40)) void'(add(lists[t], MOP_LOAD, y, '0, -1));
    end

    case (shape)
      "mp": begin
        write(lists[0], x, value_of[k][0], variant, 0, 0, at[0]);
        if (fenced) void'(fence(lists[0], 0, 1, 0, 1, at[0]));
        write(lists[0], y, value_of[k][1], variant, 0, 1, at[0]);
        read(lists[1], 4 * k + 0, y, variant, 1, at[1]);
        if (fenced) void'(fence(lists[1], 1, 0, 1, 0, at[1]));
        read(lists[1], 4 * k + 1, x, variant, 0, at[1]);
      end
      "sb": begin
        write(lists[0], x, value_of[k][0], variant, 1, 1, at[0]);
        if (fenced) void'(fence(lists[0], 0, 1, 1, 0, at[0]));
        read(lists[0], 4 * k + 0, y, variant, 0, at[0]);
        write(lists[1], y, value_of[k][1], variant, 1, 1, at[1]);
        if (fenced) void'(fence(lists[1], 0, 1, 1, 0, at[1]));
        read(lists[1], 4 * k + 1, x, variant, 0, at[1]);
      end
      "lb": begin
        read(lists[0], 4 * k + 0, x, variant, 0, at[0]);
        if (fenced) void'(fence(lists[0], 1, 0, 0, 1, at[0]));
        write(lists[0], y, value_of[k][1], variant, 0, 1, at[0]);
        read(lists[1], 4 * k + 1, y, variant, 0, at[1]);
        if (fenced) void'(fence(lists[1], 1, 0, 0, 1, at[1]));
        write(lists[1], x, value_of[k][0], variant, 0, 1, at[1]);
      end
      "iriw": begin
        write(lists[0], x, value_of[k][0], variant, 0, 0, at[0]);
        write(lists[1], y, value_of[k][1], variant, 0, 0, at[1]);
        read(lists[2], 4 * k + 0, x, variant, 1, at[2]);
        if (fenced) void'(fence(lists[2], 1, 0, 1, 0, at[2]));
        read(lists[2], 4 * k + 1, y, variant, 0, at[2]);
        read(lists[3], 4 * k + 2, y, variant, 1, at[3]);
        if (fenced) void'(fence(lists[3], 1, 0, 1, 0, at[3]));
        read(lists[3], 4 * k + 3, x, variant, 0, at[3]);
      end
      "2+2w": begin
        write(lists[0], x, value_of[k][0], variant, 0, 0, at[0]);
        if (fenced) void'(fence(lists[0], 0, 1, 0, 1, at[0]));
        write(lists[0], y, value_of[k][3], variant, 0, 1, at[0]);
        write(lists[1], y, value_of[k][1], variant, 0, 0, at[1]);
        if (fenced) void'(fence(lists[1], 0, 1, 0, 1, at[1]));
        write(lists[1], x, value_of[k][2], variant, 0, 1, at[1]);
      end
      default: begin
        write(lists[0], x, value_of[k][0], variant, 1, 1, at[0]);
        read(lists[1], 4 * k + 0, x, variant, 0, at[1]);
        if (fenced) void'(fence(lists[1], 1, 0, 1, 0, at[1]));
        read(lists[1], 4 * k + 1, x, variant, 0, at[1]);
      end
    endcase
  endfunction

  // Name a value as the initial one (0) or the store it came from (1 or 2)
  function string name_value(int k, logic [47:0] addr, logic [63:0] value);
    if (value == env.initial_image.read_bytes(addr, 8)) return "0";
    if (addr == x_addr[k] && value == value_of[k][0]) return "1";
    if (addr == y_addr[k] && value == value_of[k][1]) return "1";
    if (addr == x_addr[k] && value == value_of[k][2]) return "2";
    if (addr == y_addr[k] && value == value_of[k][3]) return "2";
    return "?";
  endfunction

  function string observed(int k, int role);
    if (!observer_value.exists(4 * k + role)) return "?";
    return name_value(k, observer_addr[4 * k + role], observer_value[4 * k + role]);
  endfunction

  // Outcome of one iteration, and whether it is the relaxed one
  function string outcome(int k, sfl_tb_memory memory, output bit relaxed);
    string text;
    case (shape)
      "mp": begin
        text = $sformatf("flag=%s data=%s", observed(k, 0), observed(k, 1));
        relaxed = observed(k, 0) == "1" && observed(k, 1) == "0";
      end
      "sb", "lb": begin
        text = $sformatf("r0=%s r1=%s", observed(k, 0), observed(k, 1));
        relaxed = shape == "sb" ? observed(k, 0) == "0" && observed(k, 1) == "0" :
            observed(k, 0) == "1" && observed(k, 1) == "1";
      end
      "iriw": begin
        text = $sformatf("x,y=%s%s y,x=%s%s", observed(k, 0), observed(k, 1), observed(k, 2), observed(k, 3));
        relaxed = observed(k, 0) == "1" && observed(k, 1) == "0" && observed(k, 2) == "1" && observed(k, 3) == "0";
      end
      "2+2w": begin
        string final_x = name_value(k, x_addr[k], memory.read_bytes(x_addr[k], 8));
        string final_y = name_value(k, y_addr[k], memory.read_bytes(y_addr[k], 8));
        text = $sformatf("x=%s y=%s", final_x, final_y);
        relaxed = final_x == "1" && final_y == "1";
      end
      default: begin
        text = $sformatf("r0=%s r1=%s", observed(k, 0), observed(k, 1));
        relaxed = observed(k, 0) == "1" && observed(k, 1) == "0";
      end
    endcase
    return text;
  endfunction

  // Run one round of iterations from the first given, drain it and check it against the axioms
  task round(sfl_tb_litmus_variant_e variant, mem_model_e model, string label, int unsigned first,
             int unsigned count, inout int unsigned relaxed_count);
    sfl_tb_litmus_thread lists[];
    sfl_tb_litmus_sync sync = new();
    sfl_tb_memory memory;
    string round_label = count == iterations ? label : $sformatf("%s iterations %0d to %0d", label, first,
                                                                 first + count - 1);

    // Build the round on every thread
    env.refmodel.axioms = new(env.num_harts, env.initial_image);
    env.refmodel.axiom_model = model;
    pool.delete();
    sync.period = period;
    sync.start_of[iteration_base + first] = sfl_tb_log::cycle + 100;
    lists = new[harts_of(shape)];
    foreach (lists[t]) begin
      lists[t] = new();
      lists[t].sync = sync;
    end
    for (int i = 0; i < int'(count); i++) build(iteration_base + first + i, lists, variant);
    env.l2.line_pool = pool;

    // Run it to the end and recall every line
    foreach (lists[t]) begin
      env.cores[t].stimulus = lists[t];
      env.cores[t].stimulus_done = 0;
    end
    env.run_until_idle(longint'(count) * 1000 + 20000);
    if (tests.ideal) env.wait_quiet(50, 20000);
    else env.drain_and_compare(0);
    env.refmodel.resolve_deferred();
    foreach (env.cores[h]) begin
      foreach (env.cores[h].retired_ops[r])
        if (env.cores[h].retired_ops[r].pair_id >= 0)
          observer_value[env.cores[h].retired_ops[r].pair_id] = env.cores[h].retired_ops[r].seen;
      env.cores[h].retired_ops.delete();
    end

    // Count outcomes
    memory = tests.ideal ? sfl_tb_ideal_image::memory : env.l2_memory;
    for (int i = 0; i < int'(count); i++) begin
      int k = iteration_base + first + i;
      bit relaxed;
      string text = outcome(k, memory, relaxed);
      outcomes[text]++;
      if (relaxed) relaxed_count++;
      if (relaxed && forbidden(shape, variant, model))
        sfl_tb_log::error($sformatf("litmus %s: iteration %0d (x %h, y %h) ended %s, which %s forbids", label, k,
                                    x_addr[k], y_addr[k], text, model.name()));
    end
    void'(env.refmodel.axioms.check_and_report(model, $sformatf("litmus %s", round_label)));
    env.refmodel.axioms = null;
  endtask

  // Run one block of iterations in one variant and mode, then report its outcomes
  task block(sfl_tb_litmus_variant_e variant, mem_model_e model);
    bit ok;
    string label = {shape, " ", variant_name(variant), " ", model == MODEL_TSO ? string'("TSO") : string'("RVWMO")};
    int unsigned relaxed_count = 0;

    // Apply the model on every hart with the queues empty
    if (!tests.ideal) foreach (env.cores[h]) begin
      env.configure(h, REG_MODEL, CFG_DATA_W'(model), ok);
      if (!ok) sfl_tb_log::error($sformatf("litmus %s: the model could not be applied on hart %0d", label, h));
    end
    env.l2.knobs.snoop_pct = 3;
    outcomes.delete();

    // Split long blocks into rounds. Every iteration has lines of its own and
    // every thread runs the iterations in order, so no ordering cycle spans
    // two iterations and a round can be checked against the axioms alone.
    for (int unsigned first = 0; first < iterations; first += round_size)
      round(variant, model, label, first, first + round_size > iterations ? iterations - first : round_size,
            relaxed_count);

    foreach (outcomes[text]) $display("LITMUS %s: %s %0d", label, text, outcomes[text]);
    $display("LITMUS %s: %0d runs, relaxed outcome %0d times, %s", label, iterations, relaxed_count,
             forbidden(shape, variant, model) ? string'("forbidden") : string'("allowed"));
    total_relaxed += relaxed_count;
    iteration_base += iterations;
    line_base += 42'(2 * iterations);
  endtask

  task run(bit atomic);
    tests.new_env(1);
    env = tests.env;
    if (env.num_harts < harts_of(shape)) begin
      $display("TEST FAILED: litmus %s needs the four-hart build", shape);
      $finish;
    end
    for (int h = harts_of(shape); h < env.num_harts; h++) env.active[h] = 0;
    env.refmodel.shared_words = 1;
    env.refmodel.byte_values = 1;
    foreach (env.cores[h]) begin
      env.cores[h].keep_retired = 1;
      env.cores[h].knobs.kill_pct = 1;
      env.cores[h].knobs.kill_discard_pct = 0;
    end
    env.watchdog_cycles = 4000;
    tests.start();
    for (int m = 0; m < 2; m++) begin
      mem_model_e model = m == 0 ? MODEL_RVWMO : MODEL_TSO;
      if (atomic) block(LITMUS_ATOMIC, model);
      else begin
        block(LITMUS_PLAIN, model);
        block(LITMUS_FENCE, model);
      end
    end
    env.finish();
  endtask
endclass
