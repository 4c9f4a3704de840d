  // -------------------------------------------------------------------------
  // Atomics smoke test: hart 0 is driven directly, because the core model
  // does not run AMO, LR or SC
  // -------------------------------------------------------------------------

  typedef struct {
    mop_type_e   mtype;
    amo_op_e     op;
    mem_size_e   size;
    logic [63:0] va;
    logic [63:0] data;
    bit          aq;
    bit          rl;
    bit          prefetch_write;
    cbo_op_e     cbo_op;
    rob_idx_t    rob;
    lq_ptr_t     lq_ptr;
    sq_ptr_t     sq_ptr;
  } smoke_op_t;

  typedef struct {
    logic [63:0]     data;
    fault_t          fault;
    longint unsigned cycle;
  } smoke_result_t;

  // Driver state, applied on top of the idle drive every cycle
  bit              smoke_dispatch_valid;
  dispatch_uop_t   smoke_dispatch_uop;
  bit              smoke_dispatch_taken;
  bit        [1:0] smoke_issue_valid;
  load_issue_t     smoke_issue[2];
  bit        [1:0] smoke_issue_taken;
  bit              smoke_st_issue_valid;
  store_issue_t    smoke_st_issue;
  bit              smoke_st_issue_taken;
  bit              smoke_std_valid;
  store_data_t     smoke_std;
  bit              smoke_std_taken;
  int unsigned     smoke_commits;
  bit              smoke_kill_valid;
  kill_t           smoke_kill;
  lq_ptr_t         smoke_retire;
  rob_idx_t        smoke_head;
  pma_region_t     smoke_pma;
  bit              smoke_pma_override;
  logic      [8:0] smoke_rob_next;
  lq_ptr_t         smoke_lq_tail;
  sq_ptr_t         smoke_sq_tail;
  smoke_result_t   smoke_results[int];
  logic     [63:0] smoke_memory[logic [44:0]];
  int unsigned     smoke_checks;
  l2_req_op_e      smoke_requests[logic [41:0]][$];
  int              smoke_retire_after = -1;

  // SC whose line the L2 snoops are watched for
  int              smoke_watch_rob = -1;
  logic     [41:0] smoke_watch_line;
  bit              smoke_watch_open;

  task smoke_step();
    virtual sfl_lsu_if vif = harts[0];
    @(negedge vif.clk);
    sfl_tb_log::cycle++;
    env.drive_all();
    vif.dispatch_valid = {2'b00, smoke_dispatch_valid};
    vif.dispatch_uop[0] = smoke_dispatch_uop;
    vif.ld_issue_valid = smoke_issue_valid;
    vif.ld_issue[0] = smoke_issue[0];
    vif.ld_issue[1] = smoke_issue[1];
    vif.st_issue_valid = smoke_st_issue_valid;
    vif.st_issue = smoke_st_issue;
    vif.std_valid = smoke_std_valid;
    vif.std = smoke_std;
    vif.st_commit_count = 2'(smoke_commits);
    vif.kill_valid = smoke_kill_valid;
    vif.kill = smoke_kill;
    vif.ld_retire_ptr = smoke_retire;
    vif.rob_head = smoke_head;
    if (smoke_pma_override) vif.pma[0] = smoke_pma;
    #4;
    env.sample_all();

    // Take the handshakes of this cycle
    smoke_dispatch_taken = smoke_dispatch_valid && (vif.dispatch_ready != 0);
    smoke_issue_taken = smoke_issue_valid & vif.ld_issue_ready;
    smoke_st_issue_taken = smoke_st_issue_valid && vif.st_issue_ready;
    smoke_std_taken = smoke_std_valid && vif.std_ready;
    if (smoke_dispatch_taken) smoke_dispatch_valid = 0;
    smoke_issue_valid &= ~smoke_issue_taken;
    if (smoke_st_issue_taken) smoke_st_issue_valid = 0;
    if (smoke_std_taken) smoke_std_valid = 0;
    smoke_commits = 0;
    smoke_kill_valid = 0;

    // Record results by ROB index
    if (vif.amo_done_valid === 1'b1) begin
      int key = int'(vif.amo_done.rob);
      if (smoke_results.exists(key)) sfl_tb_log::error($sformatf("amo smoke: second result for rob %0d", key));
      smoke_results[key] = '{vif.amo_done.data, vif.amo_done.fault, sfl_tb_log::cycle};
      if (key == smoke_watch_rob) smoke_watch_open = env.l2.snoop_outstanding(0, smoke_watch_line);
    end
    for (int p = 0; p < 2; p++) begin
      if (vif.ld_wb_valid[p] === 1'b1) smoke_results[int'(vif.ld_wb[p].rob)] = '{vif.ld_wb[p].data, vif.ld_wb[p].fault,
                                                                                  sfl_tb_log::cycle};
    end
    // Retire everything once the op the core waits on has its result
    if (smoke_retire_after >= 0 && smoke_results.exists(smoke_retire_after)) begin
      smoke_retire = smoke_lq_tail;
      smoke_head = rob_idx_t'(smoke_rob_next);
      smoke_retire_after = -1;
    end
    if (vif.l2_req_valid === 1'b1 && vif.l2_req_ready === 1'b1 && vif.l2_req.beat == 1'b0)
      smoke_requests[vif.l2_req.addr].push_back(vif.l2_req.op);
    if (vif.st_done_valid === 1'b1) smoke_results[int'(vif.st_done.rob)] = '{'0, vif.st_done.fault, sfl_tb_log::cycle};
  endtask

  // Dispatch one op in slot 0 and fill in its positions
  task smoke_dispatch(ref smoke_op_t op);
    dispatch_uop_t uop = '0;
    op.rob = rob_idx_t'(smoke_rob_next);
    op.lq_ptr = smoke_lq_tail;
    op.sq_ptr = smoke_sq_tail;
    uop.rob = op.rob;
    uop.mtype = op.mtype;
    uop.size = op.size;
    uop.aq = op.aq;
    uop.rl = op.rl;
    uop.amo_op = op.op;
    uop.prefetch_write = op.prefetch_write;
    uop.cbo_op = op.cbo_op;
    uop.lq_ptr = op.lq_ptr;
    uop.sq_ptr = op.sq_ptr;
    uop.pc = 64'h8000_0000 + 64'(smoke_rob_next * 4);
    smoke_dispatch_uop = uop;
    smoke_dispatch_valid = 1;
    do smoke_step(); while (!smoke_dispatch_taken);
    smoke_rob_next++;
    if (mop_uses_lq(op.mtype)) smoke_lq_tail = sfl_tb_core::lq_next(smoke_lq_tail, lq_depth);
    if (mop_uses_sq(op.mtype)) smoke_sq_tail = sfl_tb_core::sq_next(smoke_sq_tail, sq_depth);
  endtask

  // Issue the address on a load pipe, or the store pipe, with the data
  task smoke_issue_op(smoke_op_t op, int pipe = 0);
    bit needs_data = op.mtype inside {MOP_STORE, MOP_AMO, MOP_SC};
    if (op.mtype inside {MOP_STORE, MOP_CBO}) begin
      smoke_st_issue = '{sq_idx: op.sq_ptr.idx, base: op.va, imm: '0};
      smoke_st_issue_valid = 1;
    end else begin
      smoke_issue[pipe] = '{lq_idx: op.lq_ptr.idx, base: op.va, imm: '0};
      smoke_issue_valid[pipe] = 1;
    end
    if (needs_data) begin
      smoke_std = '{sq_idx: op.sq_ptr.idx, data: op.data};
      smoke_std_valid = 1;
    end
    while (smoke_issue_valid != 0 || smoke_st_issue_valid || smoke_std_valid) smoke_step();
  endtask

  task smoke_commit(smoke_op_t op);
    smoke_head = op.rob;
    smoke_commits = 1;
    smoke_step();
  endtask

  task smoke_wait(smoke_op_t op, int unsigned limit = 600);
    longint unsigned start_cycle = sfl_tb_log::cycle;
    while (!smoke_results.exists(int'(op.rob))) begin
      smoke_step();
      if (sfl_tb_log::cycle - start_cycle > limit) begin
        sfl_tb_log::error($sformatf("amo smoke: no result for %s at %h (rob %0d) within %0d cycles", op.mtype.name(),
                                    op.va, int'(op.rob), limit));
        return;
      end
    end
  endtask

  // Retire every op dispatched so far and forget the results
  task smoke_retire_all();
    smoke_retire = smoke_lq_tail;
    smoke_head = rob_idx_t'(smoke_rob_next);
    smoke_step();
    smoke_results.delete();
  endtask

  function smoke_op_t smoke_make(mop_type_e mtype, amo_op_e op, mem_size_e size, logic [63:0] va,
                                 logic [63:0] data = '0, bit aq = 0, bit rl = 0);
    smoke_op_t made;
    made.mtype = mtype;
    made.op = op;
    made.size = size;
    made.va = va;
    made.data = data;
    made.aq = aq;
    made.rl = rl;
    made.prefetch_write = 0;
    made.cbo_op = CBO_CLEAN;
    made.rob = '0;
    made.lq_ptr = '0;
    made.sq_ptr = '0;
    return made;
  endfunction

  // Shadow memory, seeded from the L2 image at the first touch of a word
  function logic [63:0] smoke_word(logic [63:0] va);
    logic [44:0] key = va[47:3];
    if (!smoke_memory.exists(key)) begin
      logic [511:0] line = env.l2_memory.read_line(va[47:6]);
      smoke_memory[key] = line[int'(va[5:3])*64+:64];
    end
    return smoke_memory[key];
  endfunction

  // Reference AMO: the old value as returned, and the new doubleword
  function void smoke_apply(smoke_op_t op, output logic [63:0] result, output logic [63:0] updated);
    logic [63:0] word = smoke_word(op.va);
    bit is_word = op.size == SIZE_W;
    logic [31:0] half = op.va[2] ? word[63:32] : word[31:0];
    logic [63:0] a = is_word ? {{32{half[31]}}, half} : word;
    logic [63:0] au = is_word ? {32'h0, half} : word;
    logic [63:0] b = is_word ? {{32{op.data[31]}}, op.data[31:0]} : op.data;
    logic [63:0] bu = is_word ? {32'h0, op.data[31:0]} : op.data;
    logic [63:0] value;
    case (op.op)
      AMO_SWAP: value = b;
      AMO_ADD: value = a + b;
      AMO_XOR: value = a ^ b;
      AMO_AND: value = a & b;
      AMO_OR: value = a | b;
      AMO_MIN: value = ($signed(a) < $signed(b)) ? a : b;
      AMO_MAX: value = ($signed(a) < $signed(b)) ? b : a;
      AMO_MINU: value = (au < bu) ? a : b;
      default: value = (au < bu) ? b : a;
    endcase
    if (op.mtype == MOP_SC || op.mtype == MOP_STORE) value = b;
    result = a;
    if (!is_word) updated = value;
    else if (op.va[2]) updated = {value[31:0], word[31:0]};
    else updated = {word[63:32], value[31:0]};
  endfunction

  function void smoke_expect(string what, logic [63:0] seen, logic [63:0] expected);
    smoke_checks++;
    if (seen !== expected)
      sfl_tb_log::error($sformatf("amo smoke: %s returned %h, expected %h", what, seen, expected));
  endfunction

  // Run one op alone: dispatch, issue, commit, result
  task smoke_single(smoke_op_t op, output smoke_result_t result);
    smoke_dispatch(op);
    smoke_issue_op(op);
    if (op.mtype != MOP_LOAD && op.mtype != MOP_PREFETCH) begin
      if (op.mtype inside {MOP_STORE, MOP_CBO}) smoke_wait(op);
      smoke_commit(op);
    end
    smoke_wait(op);
    result = smoke_results.exists(int'(op.rob)) ? smoke_results[int'(op.rob)] : '{default: '0};
    smoke_retire_all();
  endtask

  // Run an AMO, LR, SC or store and check it against the shadow memory
  task smoke_checked(smoke_op_t op, string label, bit sc_expect_fail = 0);
    smoke_result_t result;
    logic [63:0] old_value;
    logic [63:0] updated;
    smoke_apply(op, old_value, updated);
    smoke_single(op, result);
    if (result.fault.valid) begin
      sfl_tb_log::error($sformatf("amo smoke: %s faulted with cause %0d", label, result.fault.cause));
      return;
    end
    if (op.mtype == MOP_SC) begin
      smoke_expect(label, result.data, sc_expect_fail ? 64'd1 : 64'd0);
      if (!sc_expect_fail) smoke_memory[op.va[47:3]] = updated;
    end else if (op.mtype == MOP_LR || op.mtype == MOP_AMO) begin
      smoke_expect(label, result.data, old_value);
      if (op.mtype == MOP_AMO) smoke_memory[op.va[47:3]] = updated;
    end else if (op.mtype == MOP_STORE) begin
      smoke_memory[op.va[47:3]] = updated;
    end
  endtask

  // Check an SC against the L2 snoops of its line since its LR's result. A
  // snoop that takes the line ends the reservation, and once the 64-cycle
  // window has closed nothing holds it back (interface specification,
  // Reservation). So a snoop of the line answered before the SC's result
  // means the SC fails, no snoop of the line answered or open by then means
  // it succeeds, and a snoop still open at the result allows either.
  function bit smoke_sc_judge(smoke_op_t sc, smoke_result_t result, int unsigned first_answer, string label);
    logic [41:0] line = sc.va[47:6];
    logic [63:0] old_value;
    logic [63:0] updated;
    bit open = smoke_watch_open;
    longint unsigned taken = 0;
    smoke_watch_rob = -1;
    for (int i = int'(first_answer); i < env.l2.answers.size(); i++) begin
      if (env.l2.answers[i].hart != 0 || env.l2.answers[i].line != line) continue;
      if (env.l2.answers[i].cycle < result.cycle) begin
        if (taken == 0) taken = env.l2.answers[i].cycle;
      end else if (env.l2.answers[i].cycle == result.cycle) begin
        open = 1;
      end
    end

    // Check the outcome, and enter a success in the shadow. The next read of
    // the word shows that a failed SC left memory unchanged.
    smoke_checks++;
    smoke_apply(sc, old_value, updated);
    if (result.fault.valid) begin
      sfl_tb_log::error($sformatf("amo smoke: %s faulted with cause %0d", label, result.fault.cause));
      return 0;
    end
    if (result.data > 1) begin
      sfl_tb_log::error($sformatf("amo smoke: %s returned %h, neither success nor failure", label, result.data));
      return 0;
    end
    if (result.data == 0) begin
      if (taken != 0)
        sfl_tb_log::error($sformatf("amo smoke: %s succeeded after a snoop took line %h in cycle %0d", label, line,
                                    taken));
      smoke_memory[sc.va[47:3]] = updated;
      sfl_tb_log::info($sformatf("amo smoke: %s succeeded in cycle %0d", label, result.cycle));
      return 1;
    end
    if (taken == 0 && !open)
      sfl_tb_log::error($sformatf("amo smoke: %s failed in cycle %0d with no snoop of line %h", label, result.cycle,
                                  line));
    else if (taken != 0)
      sfl_tb_log::info($sformatf("amo smoke: %s failed in cycle %0d, a snoop took line %h in cycle %0d", label,
                                 result.cycle, line, taken));
    else
      sfl_tb_log::info($sformatf("amo smoke: %s failed in cycle %0d with a snoop of line %h open", label,
                                 result.cycle, line));
    return 0;
  endfunction

  // Wait for the answer to a snoop injected in a given cycle and check its bound
  task smoke_snoop_answer(logic [41:0] line, longint unsigned injected, output longint unsigned answered);
    answered = 0;
    for (int wait_cycles = 0; wait_cycles < 200 && answered == 0; wait_cycles++) begin
      foreach (env.l2.answers[i])
        if (env.l2.answers[i].line == line && env.l2.answers[i].cycle > injected) answered = env.l2.answers[i].cycle;
      if (answered == 0) smoke_step();
    end
    if (answered == 0) sfl_tb_log::error($sformatf("amo smoke: snoop of %h never answered", line));
    else if (answered - injected > 40 + 4)
      sfl_tb_log::error($sformatf("amo smoke: snoop of %h answered after %0d cycles", line, answered - injected));
  endtask

  // Write one register and apply it while driving hart 0 directly
  task smoke_configure(logic [CFG_ADDR_W-1:0] addr, logic [CFG_DATA_W-1:0] data,
                       output longint unsigned acknowledged);
    virtual sfl_lsu_if vif = harts[0];
    int unsigned waited = 0;
    acknowledged = 0;
    env.cfg_request[0] = '{write: 1'b1, addr: addr, wdata: data};
    env.cfg_valid[0] = 1;
    do begin
      smoke_step();
      waited++;
    end while (vif.cfg_req_ready !== 1'b1 && waited < 200);
    env.cfg_valid[0] = 0;
    smoke_step();
    env.cfg_apply[0] = 1;
    waited = 0;
    do begin
      smoke_step();
      waited++;
    end while (vif.cfg_apply_ack !== 1'b1 && waited < 3000);
    env.cfg_apply[0] = 0;
    if (waited >= 3000) sfl_tb_log::error($sformatf("amo smoke: no acknowledge for register %h", addr));
    else if (vif.cfg_apply_status != APPLY_OK) sfl_tb_log::error($sformatf("amo smoke: register %h rejected", addr));
    else acknowledged = sfl_tb_log::cycle;
    smoke_step();
  endtask

  // A mode switch while an SC waits behind a full store buffer and snoops
  // meet filling MSHRs. The snoops reach every line the hart holds, the
  // reserved one too, and the window has closed long before the SC performs,
  // so the SC may fail. A failed SC is retried under the same snoops.
  task smoke_mode_switch_sc(logic [63:0] x);
    localparam int unsigned RetryLimit = 16;
    logic [41:0] lines[$];
    smoke_op_t sc;
    smoke_result_t result;
    longint unsigned acknowledged;
    int unsigned first_answer;
    int unsigned attempts;
    bit succeeded;
    sfl_tb_log::info("amo smoke: mode switch while an SC waits behind a full store buffer");
    smoke_checked(smoke_make(MOP_LR, AMO_SWAP, SIZE_D, x), "LR.D before the stores");
    first_answer = env.l2.answers.size();
    env.l2.knobs.latency = 150;
    for (int k = 0; k < 18; k++) begin
      logic [41:0] line = 42'h240_0000 + 42'(k * 3 + 1);
      lines.push_back(line);
      smoke_checked(smoke_make(MOP_STORE, AMO_SWAP, SIZE_D, {16'h0, line, 6'h0}, {32'h5707_e000, 32'(k)}),
                    "store filling the buffer");
    end

    // Commit the SC, then switch to TSO under snoops
    sc = smoke_make(MOP_SC, AMO_SWAP, SIZE_D, x, 64'h5c5c_0001);
    smoke_dispatch(sc);
    smoke_issue_op(sc);
    smoke_commit(sc);
    smoke_retire_after = int'(sc.rob);
    smoke_watch_rob = int'(sc.rob);
    smoke_watch_line = x[47:6];
    smoke_watch_open = 0;
    env.l2.line_pool = lines;
    env.l2.knobs.snoop_pct = 15;
    env.l2.knobs.snoop_filling_weight = 8;
    smoke_configure(REG_MODEL, 32'd1, acknowledged);
    env.l2.knobs.latency = 30;
    smoke_wait(sc);
    result = smoke_results.exists(int'(sc.rob)) ? smoke_results[int'(sc.rob)] : '{default: '0};
    succeeded = smoke_sc_judge(sc, result, first_answer, "SC.D behind a full store buffer");
    if (acknowledged != 0 && acknowledged <= result.cycle)
      sfl_tb_log::error("amo smoke: the mode switch applied before the waiting SC finished");
    smoke_retire_all();

    // Retry the LR and SC until the SC succeeds
    attempts = 0;
    while (!succeeded && attempts < RetryLimit) begin
      attempts++;
      smoke_checked(smoke_make(MOP_LR, AMO_SWAP, SIZE_D, x), "LR.D of the retry");
      first_answer = env.l2.answers.size();
      sc = smoke_make(MOP_SC, AMO_SWAP, SIZE_D, x, 64'h5c5c_0001);
      smoke_watch_rob = int'(rob_idx_t'(smoke_rob_next));
      smoke_watch_line = x[47:6];
      smoke_watch_open = 0;
      smoke_single(sc, result);
      succeeded = smoke_sc_judge(sc, result, first_answer, $sformatf("SC.D of retry %0d", attempts));
    end
    smoke_checks++;
    if (!succeeded)
      sfl_tb_log::error($sformatf("amo smoke: the SC retry loop did not finish in %0d tries", RetryLimit));
    else if (attempts != 0)
      sfl_tb_log::info($sformatf("amo smoke: the SC retry loop finished on retry %0d", attempts));
    env.l2.knobs.snoop_pct = 0;

    // The switch back clears the reservation of an LR under TSO
    smoke_checked(smoke_make(MOP_LR, AMO_SWAP, SIZE_D, x), "LR.D under TSO");
    smoke_configure(REG_MODEL, 32'd0, acknowledged);
    smoke_checked(smoke_make(MOP_SC, AMO_SWAP, SIZE_D, x, 64'h66), "SC.D after a mode switch", 1);
  endtask

  // Run a CBO on a line and check the L2 requests it caused
  task smoke_cbo(cbo_op_e cbo, logic [41:0] line, l2_req_op_e expected[$], string label);
    smoke_op_t op = smoke_make(MOP_CBO, AMO_SWAP, SIZE_D, {16'h0, line, 6'h0});
    smoke_result_t result;
    smoke_requests.delete(line);
    op.cbo_op = cbo;
    smoke_single(op, result);
    repeat (100) smoke_step();
    smoke_checks++;
    if (!smoke_requests.exists(line)) begin
      if (expected.size() != 0) sfl_tb_log::error($sformatf("amo smoke: %s sent no request", label));
    end else begin
      bit same = smoke_requests[line].size() == expected.size();
      foreach (expected[i]) if (same && smoke_requests[line][i] != expected[i]) same = 0;
      if (!same)
        sfl_tb_log::error($sformatf("amo smoke: %s sent %0d requests, first %s", label, smoke_requests[line].size(),
                                    smoke_requests[line][0].name()));
    end
  endtask

  // Cache-block operations by line state, and CBO.ZERO as a store
  task smoke_cbos(logic [41:0] base);
    logic [41:0] line = base + 42'h60;
    logic [63:0] va = {16'h0, line, 6'h8};
    smoke_result_t result;
    sfl_tb_log::info("amo smoke: cache-block operations");
    env.l2.knobs.grant_modified_pct = 0;

    // A dirty line is written back by CBO.FLUSH, and read again by a load
    smoke_checked(smoke_make(MOP_AMO, AMO_ADD, SIZE_D, va, 64'h100), "AMO before CBO.FLUSH");
    smoke_cbo(CBO_FLUSH, line, '{L2_WRITEBACK}, "CBO.FLUSH of an M line");
    smoke_checked(smoke_make(MOP_AMO, AMO_ADD, SIZE_D, va, 64'h1), "AMO after CBO.FLUSH");
    smoke_expect("line read again after CBO.FLUSH", 64'(smoke_requests[line][$] == L2_READ_UNIQUE), 64'd1);

    // CBO.CLEAN writes back an M line and leaves an E line alone
    smoke_cbo(CBO_CLEAN, line, '{L2_WRITEBACK}, "CBO.CLEAN of an M line");
    smoke_single(smoke_make(MOP_LOAD, AMO_SWAP, SIZE_D, va), result);
    smoke_expect("load after CBO.CLEAN", result.data, smoke_word(va));
    smoke_cbo(CBO_CLEAN, line, '{}, "CBO.CLEAN of a clean line");

    // CBO.INVAL of a clean line sends Evict, and of an absent line nothing
    smoke_cbo(CBO_INVAL, line, '{L2_EVICT}, "CBO.INVAL of a clean line");
    smoke_cbo(CBO_INVAL, line, '{}, "CBO.INVAL of an absent line");

    // CBO.ZERO writes 64 zero bytes
    for (int w = 0; w < 8; w++) smoke_memory[{line, 3'(w)}] = '0;
    begin
      smoke_op_t zero = smoke_make(MOP_CBO, AMO_SWAP, SIZE_D, va);
      zero.cbo_op = CBO_ZERO;
      smoke_single(zero, result);
    end
    smoke_checked(smoke_make(MOP_AMO, AMO_OR, SIZE_D, va, 64'h0), "AMO after CBO.ZERO");
  endtask

  task amo_smoke();
    logic [41:0] base = 42'h230_0000;
    amo_op_e ops[$] = '{AMO_SWAP, AMO_ADD, AMO_XOR, AMO_AND, AMO_OR, AMO_MIN, AMO_MAX, AMO_MINU, AMO_MAXU};
    smoke_op_t op;
    smoke_op_t second;
    smoke_result_t result;
    logic [63:0] x;
    logic [63:0] y;
    longint unsigned injected;
    longint unsigned answered;
    logic [63:0] old_value;
    logic [63:0] updated;

    new_env();
    env.active[0] = 0;
    env.l2.refmodel = null;
    smoke_rob_next = '0;
    smoke_lq_tail = '0;
    smoke_sq_tail = '0;
    smoke_retire = '0;
    smoke_head = '0;
    smoke_issue_valid = '0;
    start();

    // Every AMO in both sizes, with operands that exercise the sign
    sfl_tb_log::info("amo smoke: every AMO operation in .W and .D");
    foreach (ops[k]) begin
      for (int s = 0; s < 2; s++) begin
        logic [63:0] va = {16'h0, base + 42'(k), 6'h0} + 64'(s * 8 + (s == 0 && k % 2 == 1 ? 4 : 0));
        logic [63:0] operand = {$urandom(), $urandom()};
        if (k % 3 == 0) operand[63] = 1'b1;
        if (k % 3 == 1) operand[31] = 1'b1;
        op = smoke_make(MOP_AMO, ops[k], s == 0 ? SIZE_W : SIZE_D, va, operand, k % 2 == 0, k % 3 == 2);
        smoke_checked(op, $sformatf("%s.%s at %h", ops[k].name(), s == 0 ? "w" : "d", va));
        // Again on the line now held in M
        op.data = ~operand;
        smoke_checked(op, $sformatf("second %s.%s at %h", ops[k].name(), s == 0 ? "w" : "d", va));
      end
    end

    // An older store to the word is seen by the AMO
    x = {16'h0, base + 42'h20, 6'h8};
    smoke_checked(smoke_make(MOP_STORE, AMO_SWAP, SIZE_D, x, 64'h1234_5678_9abc_def0), "store before AMO");
    smoke_checked(smoke_make(MOP_AMO, AMO_ADD, SIZE_D, x, 64'h1), "AMO after a store");

    // LR and SC: success, failure without a reservation, word size
    sfl_tb_log::info("amo smoke: LR and SC");
    x = {16'h0, base + 42'h30, 6'h10};
    smoke_checked(smoke_make(MOP_LR, AMO_SWAP, SIZE_D, x), "LR.D");
    smoke_checked(smoke_make(MOP_SC, AMO_SWAP, SIZE_D, x, 64'hfeed_0000_0000_0001), "SC.D after LR.D");
    smoke_checked(smoke_make(MOP_SC, AMO_SWAP, SIZE_D, x, 64'hdead), "SC.D without reservation", 1);
    smoke_checked(smoke_make(MOP_LR, AMO_SWAP, SIZE_W, x + 4), "LR.W");
    smoke_checked(smoke_make(MOP_SC, AMO_SWAP, SIZE_W, x + 4, 64'h8765_4321), "SC.W after LR.W");

    // A kill of younger ops keeps the reservation
    smoke_checked(smoke_make(MOP_LR, AMO_SWAP, SIZE_D, x), "LR.D before kill");
    smoke_kill = '{rob: rob_idx_t'(smoke_rob_next), inclusive: 1'b1};
    smoke_kill_valid = 1;
    smoke_step();
    smoke_step();
    smoke_checked(smoke_make(MOP_SC, AMO_SWAP, SIZE_D, x, 64'h77), "SC.D after kill");

    // A snoop to the reserved line takes it after the hold, and the SC fails
    sfl_tb_log::info("amo smoke: snoop during a reservation");
    smoke_checked(smoke_make(MOP_LR, AMO_SWAP, SIZE_D, x), "LR.D before snoop");
    injected = sfl_tb_log::cycle;
    if (!env.l2.inject(0, x[47:6], SNP_TO_INVALID, "amo smoke")) sfl_tb_log::error("amo smoke: snoop not injected");
    smoke_snoop_answer(x[47:6], injected, answered);
    sfl_tb_log::info($sformatf("amo smoke: snoop to the reserved line answered after %0d cycles", answered - injected));
    smoke_checked(smoke_make(MOP_SC, AMO_SWAP, SIZE_D, x, 64'h99), "SC.D after the snoop", 1);

    // A snoop that arrives while the SC performs is served after it
    smoke_checked(smoke_make(MOP_LR, AMO_SWAP, SIZE_D, x), "LR.D before racing snoop");
    op = smoke_make(MOP_SC, AMO_SWAP, SIZE_D, x, 64'h5151_5151);
    smoke_apply(op, old_value, updated);
    smoke_dispatch(op);
    smoke_issue_op(op);
    smoke_commit(op);
    injected = sfl_tb_log::cycle;
    if (!env.l2.inject(0, x[47:6], SNP_TO_INVALID, "amo smoke")) sfl_tb_log::error("amo smoke: snoop not injected");
    smoke_wait(op);
    smoke_expect("SC.D racing a snoop", smoke_results[int'(op.rob)].data, 64'd0);
    smoke_memory[x[47:3]] = updated;
    smoke_snoop_answer(x[47:6], injected, answered);
    smoke_expect("snoop data after the SC", env.l2_memory.read_line(x[47:6])[int'(x[5:3])*64+:64], updated);
    smoke_retire_all();

    // A younger load of the AMO's word waits for it and sees its value
    sfl_tb_log::info("amo smoke: younger load after an AMO and after SC.aq");
    y = {16'h0, base + 42'h40, 6'h18};
    op = smoke_make(MOP_AMO, AMO_ADD, SIZE_D, y, 64'h10);
    smoke_apply(op, old_value, updated);
    second = smoke_make(MOP_LOAD, AMO_SWAP, SIZE_D, y);
    smoke_dispatch(op);
    smoke_dispatch(second);
    smoke_issue_op(op);
    smoke_issue_op(second, 1);
    repeat (20) smoke_step();
    smoke_commit(op);
    smoke_wait(op);
    smoke_wait(second);
    smoke_expect("AMO before a younger load", smoke_results[int'(op.rob)].data, old_value);
    smoke_expect("load after the AMO", smoke_results[int'(second.rob)].data, updated);
    smoke_memory[y[47:3]] = updated;
    smoke_retire_all();

    // SC.aq holds a younger load of another line until it has failed
    op = smoke_make(MOP_SC, AMO_SWAP, SIZE_D, x, 64'h3, 1, 1);
    second = smoke_make(MOP_LOAD, AMO_SWAP, SIZE_D, y);
    smoke_dispatch(op);
    smoke_dispatch(second);
    smoke_issue_op(op);
    smoke_issue_op(second, 1);
    repeat (20) smoke_step();
    if (smoke_results.exists(int'(second.rob)))
      sfl_tb_log::error("amo smoke: a load after SC.aq wrote back before the SC was committed");
    smoke_commit(op);
    smoke_wait(op);
    smoke_wait(second);
    smoke_expect("SC.aq without reservation", smoke_results[int'(op.rob)].data, 64'd1);
    smoke_expect("load after SC.aq", smoke_results[int'(second.rob)].data, smoke_word(y));
    if (smoke_results[int'(second.rob)].cycle <= smoke_results[int'(op.rob)].cycle)
      sfl_tb_log::error("amo smoke: the load after SC.aq performed before the SC");
    smoke_retire_all();

    smoke_mode_switch_sc(x);
    smoke_cbos(base);

    // Misaligned and access faults are reported without performing
    sfl_tb_log::info("amo smoke: faults");
    op = smoke_make(MOP_AMO, AMO_ADD, SIZE_D, x + 4, 64'h1);
    smoke_dispatch(op);
    smoke_issue_op(op);
    smoke_wait(op);
    if (!smoke_results[int'(op.rob)].fault.valid || smoke_results[int'(op.rob)].fault.cause != EXC_STORE_MISALIGNED)
      sfl_tb_log::error("amo smoke: misaligned AMO.D did not report a store misaligned fault");
    smoke_kill = '{rob: op.rob, inclusive: 1'b1};
    smoke_kill_valid = 1;
    smoke_step();
    smoke_step();
    smoke_lq_tail = op.lq_ptr;
    smoke_sq_tail = op.sq_ptr;
    smoke_rob_next = {op.rob.wrap, op.rob.idx};
    smoke_retire_all();
    smoke_pma = '{valid: 1'b1, base: '0, mask: '0, readable: 1'b1, writable: 1'b1, cacheable: 1'b1, atomic: 1'b0};
    smoke_pma_override = 1;
    op = smoke_make(MOP_LR, AMO_SWAP, SIZE_W, x);
    smoke_dispatch(op);
    smoke_issue_op(op);
    smoke_wait(op);
    smoke_pma_override = 0;
    if (!smoke_results[int'(op.rob)].fault.valid || smoke_results[int'(op.rob)].fault.cause != EXC_LOAD_ACCESS)
      sfl_tb_log::error("amo smoke: LR in a region without atomics did not report a load access fault");
    smoke_kill = '{rob: op.rob, inclusive: 1'b1};
    smoke_kill_valid = 1;
    smoke_step();
    smoke_step();
    smoke_lq_tail = op.lq_ptr;
    smoke_sq_tail = op.sq_ptr;
    smoke_rob_next = {op.rob.wrap, op.rob.idx};
    smoke_retire_all();

    // PREFETCH.R and PREFETCH.W write back zero and read their lines
    sfl_tb_log::info("amo smoke: prefetch");
    for (int w = 0; w < 2; w++) begin
      logic [41:0] line = base + 42'h50 + 42'(w);
      op = smoke_make(MOP_PREFETCH, AMO_SWAP, SIZE_D, {16'h0, line, 6'h0});
      op.prefetch_write = w == 1;
      smoke_single(op, result);
      if (result.data != 0 || result.fault.valid) sfl_tb_log::error("amo smoke: prefetch wrote back data or a fault");
      repeat (80) smoke_step();
      smoke_checks++;
      if (!smoke_requests.exists(line) || smoke_requests[line][0] != (w == 1 ? L2_READ_UNIQUE : L2_READ_SHARED))
        sfl_tb_log::error($sformatf("amo smoke: PREFETCH.%s of %h did not send %s", w == 1 ? "W" : "R", line,
                                    w == 1 ? "ReadUnique" : "ReadShared"));
    end

    // Hand the queue positions to the idle core model, then recall every line
    // and compare the L2 image with the shadow
    env.cores[0].lq_tail = smoke_lq_tail;
    env.cores[0].sq_tail = smoke_sq_tail;
    env.cores[0].rob_next = smoke_rob_next;
    env.active[0] = 1;
    env.drain_and_compare(0);
    foreach (smoke_memory[key]) begin
      logic [511:0] line = env.l2_memory.read_line(key[44:3]);
      smoke_expect($sformatf("final word %h", {key, 3'b0}), line[int'(key[2:0])*64+:64], smoke_memory[key]);
    end
    sfl_tb_log::info($sformatf("amo smoke: %0d values checked", smoke_checks));
    env.finish();
  endtask
