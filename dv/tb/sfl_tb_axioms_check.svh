// Axiom check against hand-written traces

class sfl_tb_axioms_check;
  sfl_tb_memory image;
  sfl_tb_axioms trace;
  int unsigned cases;
  int unsigned counter;

  localparam logic [47:0] X = 48'h4000_1000;
  localparam logic [47:0] Y = 48'h4000_2000;

  function new();
    image = new();
  endfunction

  function void begin_case(int harts = 4);
    trace = new(harts, image);
  endfunction

  function logic [63:0] initial_word(logic [47:0] addr);
    return image.read_bytes(addr, 8);
  endfunction

  // Unique doubleword value, different from every initial byte
  function logic [63:0] fresh();
    logic [63:0] value;
    counter++;
    for (int b = 0; b < 8; b++) value[b*8 +: 8] = 8'(8 * counter + b);
    return value;
  endfunction

  function void store(int h, logic [47:0] addr, logic [63:0] value, int unsigned size = 8);
    void'(trace.record(h, AX_STORE, addr, size, '0, value));
  endfunction

  function void load(int h, logic [47:0] addr, logic [63:0] value, int unsigned size = 8);
    void'(trace.record(h, AX_LOAD, addr, size, value, '0));
  endfunction

  function void fence(int h, bit pred_r, bit pred_w, bit succ_r, bit succ_w);
    void'(trace.record(h, AX_FENCE, '0, 0, '0, '0, 0, 0, '{i: 1'b0, o: 1'b0, r: pred_r, w: pred_w},
                       '{i: 1'b0, o: 1'b0, r: succ_r, w: succ_w}));
  endfunction

  function void observe_word(logic [47:0] addr, logic [63:0] value);
    for (int b = 0; b < 8; b++) trace.observe(addr + 48'(b), value[b*8 +: 8]);
  endfunction

  // Check one trace; wanted is the violation kind it must produce, or "" for none
  function void expect_result(string name, mem_model_e model, string wanted);
    int found = trace.check(model);
    bit good;
    cases++;
    if (wanted == "") good = found == 0;
    else if (wanted == "order") good = trace.count("order") != 0 && trace.count("coherence") == 0;
    else good = trace.count(wanted) != 0;
    if (good) begin
      sfl_tb_log::info($sformatf("axioms check %s under %s: %s as expected (%0d violations)", name, model.name(),
                                 wanted == "" ? "allowed" : {wanted, " violation"}, found));
      return;
    end
    sfl_tb_log::error($sformatf("axioms check %s under %s: wanted %s, found %0d violations", name, model.name(),
                                wanted == "" ? "none" : wanted, found));
    foreach (trace.violations[v]) $display("  %s: %s", trace.violation_kinds[v], trace.violations[v]);
  endfunction

  task run();
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] c;
    logic [63:0] d;

    // Build MP with the reader seeing the flag but not the data
    for (int m = 0; m < 2; m++) begin
      mem_model_e model = m == 0 ? MODEL_TSO : MODEL_RVWMO;
      begin_case();
      a = fresh();
      b = fresh();
      store(0, X, a);
      store(0, Y, b);
      load(1, Y, b);
      load(1, X, initial_word(X));
      expect_result("mp_plain", model, model == MODEL_TSO ? string'("order") : string'(""));
    end

    // Build MP with fence w,w and fence r,r
    begin_case();
    a = fresh();
    b = fresh();
    store(0, X, a);
    fence(0, 0, 1, 0, 1);
    store(0, Y, b);
    load(1, Y, b);
    fence(1, 1, 0, 1, 0);
    load(1, X, initial_word(X));
    expect_result("mp_fence", MODEL_RVWMO, "order");

    // Build MP with a release AMO and an acquire LR
    begin_case();
    a = fresh();
    b = fresh();
    store(0, X, a);
    void'(trace.record(0, AX_AMO, Y, 8, initial_word(Y), b, 0, 1));
    void'(trace.record(1, AX_LR, Y, 8, b, '0, 1, 0));
    load(1, X, initial_word(X));
    expect_result("mp_aq_rl", MODEL_RVWMO, "order");

    // Build SB with both loads reading the initial values
    for (int m = 0; m < 2; m++) begin
      mem_model_e model = m == 0 ? MODEL_TSO : MODEL_RVWMO;
      begin_case();
      a = fresh();
      b = fresh();
      store(0, X, a);
      load(0, Y, initial_word(Y));
      store(1, Y, b);
      load(1, X, initial_word(X));
      expect_result("sb_plain", model, "");
    end

    // Build SB with fence w,r on both sides
    for (int m = 0; m < 2; m++) begin
      mem_model_e model = m == 0 ? MODEL_TSO : MODEL_RVWMO;
      begin_case();
      a = fresh();
      b = fresh();
      store(0, X, a);
      fence(0, 0, 1, 1, 0);
      load(0, Y, initial_word(Y));
      store(1, Y, b);
      fence(1, 0, 1, 1, 0);
      load(1, X, initial_word(X));
      expect_result("sb_fence", model, "order");
    end

    // Build SB with FENCE.TSO, which leaves a store before a load unordered
    begin_case();
    a = fresh();
    b = fresh();
    store(0, X, a);
    trace.record_fence_tso(0);
    load(0, Y, initial_word(Y));
    store(1, Y, b);
    trace.record_fence_tso(1);
    load(1, X, initial_word(X));
    expect_result("sb_fence_tso", MODEL_RVWMO, "");

    // Build LB with both loads reading the other hart's store
    for (int m = 0; m < 2; m++) begin
      mem_model_e model = m == 0 ? MODEL_TSO : MODEL_RVWMO;
      begin_case();
      a = fresh();
      b = fresh();
      load(0, X, b);
      store(0, Y, a);
      load(1, Y, a);
      store(1, X, b);
      expect_result("lb_plain", model, model == MODEL_TSO ? string'("order") : string'(""));
    end

    // Build IRIW with the readers disagreeing on the order of the writes
    for (int variant = 0; variant < 3; variant++) begin
      mem_model_e model = variant == 0 ? MODEL_TSO : MODEL_RVWMO;
      begin_case();
      a = fresh();
      b = fresh();
      store(0, X, a);
      store(1, Y, b);
      load(2, X, a);
      if (variant == 2) fence(2, 1, 0, 1, 0);
      load(2, Y, initial_word(Y));
      load(3, Y, b);
      if (variant == 2) fence(3, 1, 0, 1, 0);
      load(3, X, initial_word(X));
      expect_result(variant == 2 ? string'("iriw_fence") : string'("iriw_plain"), model,
                    variant == 1 ? string'("") : string'("order"));
    end

    // Build 2+2W with both first stores last in the coherence order
    begin_case();
    a = fresh();
    b = fresh();
    c = fresh();
    d = fresh();
    store(0, X, a);
    store(0, Y, b);
    store(1, Y, c);
    store(1, X, d);
    observe_word(X, d);
    observe_word(X, a);
    observe_word(Y, b);
    observe_word(Y, c);
    expect_result("2+2w_plain", MODEL_TSO, "order");

    // Build CoRR on one byte of a doubleword, the other bytes in order
    begin_case();
    a = fresh();
    b = fresh();
    store(0, X, a);
    store(1, X + 3, b, 1);
    load(2, X + 3, b, 1);
    load(2, X + 3, a >> 24, 1);
    load(3, X, a);
    load(3, X, {a[63:32], b[7:0], a[23:0]});
    expect_result("corr_byte", MODEL_RVWMO, "coherence");

    // Build CoRR against the order in which the L2 saw the versions
    begin_case();
    a = fresh();
    b = fresh();
    store(0, X, a);
    store(1, X, b);
    observe_word(X, a);
    observe_word(X, b);
    load(2, X, b);
    load(2, X, a);
    expect_result("corr_l2_order", MODEL_TSO, "coherence");

    // Build a load that returns a value nobody stored
    begin_case();
    a = fresh();
    store(0, X, a);
    load(1, X, ~a);
    expect_result("value_unwritten", MODEL_RVWMO, "value");

    // Build a store of another hart between the read and the write of an AMO
    begin_case();
    a = fresh();
    b = fresh();
    void'(trace.record(0, AX_AMO, X, 8, initial_word(X), a));
    store(1, X, b);
    load(2, X, b);
    load(2, X, a);
    expect_result("amo_atomicity", MODEL_RVWMO, "atomicity");

    // Build a store of another hart between an LR and its successful SC
    begin_case();
    a = fresh();
    b = fresh();
    void'(trace.record(0, AX_LR, X, 8, initial_word(X), '0));
    store(1, X, b);
    void'(trace.record(0, AX_SC, X, 8, '0, a));
    load(2, X, b);
    load(2, X, a);
    expect_result("lrsc_atomicity", MODEL_RVWMO, "atomicity");

    // Build an AMO run that is atomic
    begin_case();
    a = fresh();
    b = fresh();
    void'(trace.record(0, AX_AMO, X, 8, initial_word(X), a));
    void'(trace.record(1, AX_AMO, X, 8, a, b));
    load(2, X, a);
    load(2, X, b);
    expect_result("amo_chain", MODEL_TSO, "");

    // Enter AMO writes the way the core model does, once with a store of another hart inside
    for (int split = 0; split < 2; split++) begin
      a = fresh();
      b = fresh();
      expect_refmodel(split ? string'("refmodel_amo_split") : string'("refmodel_amo_atomic"), split, a, b);
    end

    sfl_tb_log::info($sformatf("axioms check: %0d traces", cases));
  endtask

  // Hart 0 reads X and writes a by AMO, hart 1 stores b and hart 2 sees b, then a. An LR and its SC
  // enter the model through the same calls. With b stored after the read the pair is split, and the
  // reference model must report it.
  function void expect_refmodel(string name, bit inside_pair, logic [63:0] a, logic [63:0] b);
    sfl_tb_refmodel model = new(4, image);
    int unsigned errors_before = sfl_tb_log::errors;
    string first_before = sfl_tb_log::first_error;
    logic [63:0] read_value = inside_pair ? initial_word(X) : b;
    int unsigned store_id = model.new_store_id();
    model.shared_words = 1;
    cases++;

    // Build the trace
    model.store_dispatch(1, store_id, 1, X, 8, b);
    if (inside_pair) model.atomic_read(0, X, 8, read_value);
    model.store_commit(1, store_id);
    if (!inside_pair) model.atomic_read(0, X, 8, read_value);
    model.amo_record_value(read_value, model.atomic_write(0, 2, X, 8, a));
    model.load_retire(2, X, b);
    model.load_retire(2, X, a);

    // Check it; a split pair logs its error here, which is expected and taken back
    if (inside_pair) sfl_tb_log::info($sformatf("axioms check %s: the next error is expected", name));
    model.coherence_check();
    sfl_tb_log::errors = errors_before;
    sfl_tb_log::first_error = first_before;
    if ((model.coherence_violations != 0) == inside_pair)
      sfl_tb_log::info($sformatf("axioms check %s: %0d coherence violations as expected", name,
                                 model.coherence_violations));
    else
      sfl_tb_log::error($sformatf("axioms check %s: %0d coherence violations, wanted %s", name,
                                  model.coherence_violations, inside_pair ? "at least one" : "none"));
  endfunction
endclass
