// Simulation of the formal harnesses with their concurrent assertions
module tb_formal_sva;
  import sfl_pkg::*;

  localparam int unsigned Cycles = 40000;
  localparam int unsigned ResetCycle = Cycles / 2;
  localparam int unsigned WatchdogCycles = Cycles + 1000;
  localparam int unsigned FifoWidth = 4;
  localparam int unsigned FifoCount = 3;
  localparam int unsigned FifoDepth[FifoCount] = '{2, 3, 4};
  localparam int unsigned ArbCount = 2;
  localparam int unsigned ArbPorts[ArbCount] = '{4, 5};
  localparam int unsigned PickCount = 3;
  localparam int unsigned PickEntries[PickCount] = '{4, 6, 8};
  localparam int unsigned CfgLqDepth = 16;
  localparam int unsigned CfgSqDepth = 12;
  localparam int unsigned CfgMshrCount = 4;
  localparam int unsigned CfgWays = 4;
  localparam int unsigned SqDepth = 4;

  logic        clk;
  logic        rst_n;
  int unsigned cycle = 0;
  int unsigned failures = 0;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Count cycles and stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WatchdogCycles) begin
      $display("WATCHDOG: no end after %0d cycles", cycle);
      $fatal(1, "watchdog expired");
    end
  end

  // ---------------------------------------------------------------------------
  // FIFO harnesses
  // ---------------------------------------------------------------------------
  logic        [FifoCount-1:0]                flush;
  logic        [FifoCount-1:0]                push_valid;
  logic        [FifoCount-1:0][FifoWidth-1:0] push_data;
  logic        [FifoCount-1:0]                pop_ready;
  int unsigned                                fifo_full_cycles[FifoCount];
  int unsigned                                fifo_pops       [FifoCount];

  for (genvar g = 0; g < FifoCount; g++) begin : g_fifo
    formal_fifo #(
      .DEPTH(FifoDepth[g]),
      .WIDTH(FifoWidth)
    ) u_harness (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .flush_i     (flush[g]),
      .push_valid_i(push_valid[g]),
      .push_data_i (push_data[g]),
      .pop_ready_i (pop_ready[g])
    );

    always @(posedge clk) begin
      if (rst_n && !u_harness.push_ready) fifo_full_cycles[g]++;
      if (rst_n && u_harness.pop_fire && !flush[g]) fifo_pops[g]++;
    end
  end

  task automatic drive_fifos();
    int unsigned bias;
    bias = ((cycle / 300) % 3 == 0) ? 80 : ((cycle / 300) % 3 == 1) ? 20 : 50;
    for (int g = 0; g < FifoCount; g++) begin
      push_valid[g] = ($urandom_range(99) < bias);
      pop_ready[g]  = ($urandom_range(99) >= bias);
      flush[g]      = ($urandom_range(499) == 0);
      push_data[g]  = FifoWidth'($urandom);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Round-robin arbiter harnesses
  // ---------------------------------------------------------------------------
  logic        [ArbCount-1:0][7:0] arb_req;
  logic        [ArbCount-1:0]      arb_advance;
  int unsigned                     arb_full_waits[ArbCount];

  formal_rr_arb #(
    .N(ArbPorts[0])
  ) u_arb4 (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb_req[0][ArbPorts[0]-1:0]),
    .advance_i(arb_advance[0])
  );

  formal_rr_arb #(
    .N(ArbPorts[1])
  ) u_arb5 (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb_req[1][ArbPorts[1]-1:0]),
    .advance_i(arb_advance[1])
  );

  // Count grants to a port that had waited the longest allowed
  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < ArbPorts[0]; p++) begin
        if (u_arb4.grant[p] && u_arb4.waited_q[p] == 3'(ArbPorts[0] - 1)) arb_full_waits[0]++;
      end
      for (int p = 0; p < ArbPorts[1]; p++) begin
        if (u_arb5.grant[p] && u_arb5.waited_q[p] == 3'(ArbPorts[1] - 1)) arb_full_waits[1]++;
      end
    end
  end

  task automatic drive_arbiters_request();
    for (int a = 0; a < ArbCount; a++) begin
      arb_req[a] = ((cycle / 700) % 2 == 1) ? 8'hff : 8'($urandom);
    end
  endtask

  // Take a grant only when one is offered
  task automatic drive_arbiters_advance();
    arb_advance[0] = u_arb4.grant_valid && ($urandom_range(3) != 0);
    arb_advance[1] = u_arb5.grant_valid && ($urandom_range(3) != 0);
  endtask

  // ---------------------------------------------------------------------------
  // Age order and oldest-pick harnesses
  // ---------------------------------------------------------------------------
  logic        [PickCount-1:0][3:0] alloc_count;
  logic        [PickCount-1:0][3:0] retire_count;
  logic        [PickCount-1:0][7:0] pick_req;
  int unsigned                      pick_contested[PickCount];

  formal_oldest_pick #(
    .N(PickEntries[0])
  ) u_pick4 (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .alloc_count_i (alloc_count[0][2:0]),
    .retire_count_i(retire_count[0][2:0]),
    .req_i         (pick_req[0][PickEntries[0]-1:0])
  );

  formal_oldest_pick #(
    .N(PickEntries[1])
  ) u_pick6 (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .alloc_count_i (alloc_count[1][2:0]),
    .retire_count_i(retire_count[1][2:0]),
    .req_i         (pick_req[1][PickEntries[1]-1:0])
  );

  formal_oldest_pick #(
    .N(PickEntries[2])
  ) u_pick8 (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .alloc_count_i (alloc_count[2]),
    .retire_count_i(retire_count[2]),
    .req_i         (pick_req[2])
  );

  // Count picks among more than one requester across the wrap
  always @(posedge clk) begin
    if (rst_n && $countones(u_pick4.req_i) > 1 && u_pick4.head_q != 0) pick_contested[0]++;
    if (rst_n && $countones(u_pick6.req_i) > 1 && u_pick6.head_q != 0) pick_contested[1]++;
    if (rst_n && $countones(u_pick8.req_i) > 1 && u_pick8.head_q != 0) pick_contested[2]++;
  end

  // Allocate into free entries, retire live ones and request only live ones
  task automatic drive_picks();
    int unsigned count[PickCount];
    logic [7:0] live[PickCount];
    count[0] = 32'(u_pick4.count_q);
    count[1] = 32'(u_pick6.count_q);
    count[2] = 32'(u_pick8.count_q);
    live[0]  = 8'(u_pick4.live);
    live[1]  = 8'(u_pick6.live);
    live[2]  = 8'(u_pick8.live);
    for (int k = 0; k < PickCount; k++) begin
      alloc_count[k]  = 4'($urandom_range(PickEntries[k] - count[k]) % 4);
      retire_count[k] = ($urandom_range(2) == 0) ? 4'($urandom_range(count[k]) % 3) : 4'd0;
      pick_req[k]     = 8'($urandom) & live[k];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Configuration apply harness
  // ---------------------------------------------------------------------------
  logic                               cfg_req_valid;
  cfg_req_t                           cfg_req;
  logic                               apply_req;
  logic        [      LQ_LIMIT_W-1:0] lq_count;
  logic        [      SQ_LIMIT_W-1:0] sq_count;
  logic                               sb_empty;
  logic        [    MSHR_LIMIT_W-1:0] mshr_busy_count;
  logic                               flush_req_ready;
  logic        [RELEASE_CREDIT_W-1:0] release_credit;
  logic                               ack_seen;
  int unsigned                        apply_accepted;
  int unsigned                        apply_rejected;
  int unsigned                        apply_waited;

  formal_cfg_apply #(
    .LQ_DEPTH  (CfgLqDepth),
    .SQ_DEPTH  (CfgSqDepth),
    .MSHR_COUNT(CfgMshrCount),
    .NUM_WAYS  (CfgWays)
  ) u_cfg (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_req_valid_i  (cfg_req_valid),
    .cfg_req_i        (cfg_req),
    .apply_req_i      (apply_req),
    .lq_count_i       (lq_count),
    .sq_count_i       (sq_count),
    .sb_empty_i       (sb_empty),
    .mshr_busy_count_i(mshr_busy_count),
    .flush_req_ready_i(flush_req_ready),
    .release_credit_i (release_credit)
  );

  always @(posedge clk) begin
    if (rst_n && u_cfg.ack_ok) apply_accepted++;
    if (rst_n && u_cfg.ack_rejected) apply_rejected++;
    if (rst_n && u_cfg.busy_q && !u_cfg.apply_ack && !u_cfg.drained) apply_waited++;
  end

  // Pick a register and a value, mostly in range
  function automatic cfg_req_t draw_write();
    cfg_req_t request;
    request.write = 1'b1;
    request.wdata = $urandom;
    case ($urandom_range(
        5
    ))
      0: request.addr = REG_MODEL;
      1: request.addr = REG_CTRL;
      2: begin
        request.addr = REG_LQ_LIMIT;
        request.wdata = ($urandom_range(7) == 0) ? 32'($urandom_range(127)) :
            32'($urandom_range(1, CfgLqDepth));
      end
      3: begin
        request.addr = REG_SQ_LIMIT;
        request.wdata = ($urandom_range(7) == 0) ? 32'($urandom_range(63)) :
            32'($urandom_range(1, CfgSqDepth));
      end
      4: begin
        request.addr = REG_MSHR_LIMIT;
        request.wdata = ($urandom_range(7) == 0) ? 32'($urandom_range(15)) :
            32'($urandom_range(1, CfgMshrCount));
      end
      default: begin
        request.addr  = REG_WAY_ENABLE;
        request.wdata = $urandom | 32'((1 << CfgWays) - 1);
      end
    endcase
    return request;
  endfunction

  // Hold a write until it is taken and an apply until its acknowledge, and
  // never start an apply while a write waits
  task automatic drive_cfg();
    logic drained_phase;
    if (cfg_req_valid && u_cfg.cfg_req_ready) cfg_req_valid = 1'b0;
    if (ack_seen) begin
      apply_req = 1'b0;
    end else if (!apply_req && !cfg_req_valid && $urandom_range(19) == 0) begin
      apply_req = 1'b1;
    end
    if (!cfg_req_valid && !(apply_req && !u_cfg.busy_q) && $urandom_range(3) == 0) begin
      cfg_req_valid = 1'b1;
      cfg_req       = draw_write();
    end
    drained_phase   = ($urandom_range(3) != 0);
    lq_count        = drained_phase ? '0 : LQ_LIMIT_W'($urandom_range(CfgLqDepth));
    sq_count        = drained_phase ? '0 : SQ_LIMIT_W'($urandom_range(CfgSqDepth));
    sb_empty        = drained_phase || ($urandom_range(1) == 0);
    mshr_busy_count = drained_phase ? '0 : MSHR_LIMIT_W'($urandom_range(CfgMshrCount));
    flush_req_ready = 1'($urandom_range(1));
    release_credit  = RELEASE_CREDIT_W'($urandom);
  endtask

  // ---------------------------------------------------------------------------
  // Store queue hand-off harness
  // ---------------------------------------------------------------------------
  logic        [1:0] sq_disp_count;
  logic              sq_issue_valid;
  sq_idx_t           sq_issue_slot;
  logic        [3:0] sq_issue_word;
  logic              sq_data_valid;
  sq_idx_t           sq_data_slot;
  logic        [7:0] sq_data;
  logic        [1:0] sq_commit_count;
  logic              sq_kill_valid;
  sq_idx_t           sq_kill_slot;
  logic              sq_kill_inclusive;
  int unsigned       sq_kills;
  logic              sq_write_ready;
  int unsigned       sq_writes;
  int unsigned       sq_full_cycles;

  formal_sq_drain #(
    .SQ_DEPTH(SqDepth),
    .LQ_DEPTH(16)
  ) u_sq (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .disp_count_i    (sq_disp_count),
    .issue_valid_i   (sq_issue_valid),
    .issue_slot_i    (sq_issue_slot),
    .issue_word_i    (sq_issue_word),
    .data_valid_i    (sq_data_valid),
    .data_slot_i     (sq_data_slot),
    .data_i          (sq_data),
    .commit_count_i  (sq_commit_count),
    .kill_valid_i    (sq_kill_valid),
    .kill_slot_i     (sq_kill_slot),
    .kill_inclusive_i(sq_kill_inclusive),
    .sb_write_ready_i(sq_write_ready)
  );

  always @(posedge clk) begin
    if (rst_n && u_sq.write_fire) sq_writes++;
    if (rst_n && sq_kill_valid && u_sq.kill_first != u_sq.tail_q) sq_kills++;
    if (rst_n && 32'(u_sq.live_count) == SqDepth) sq_full_cycles++;
  end

  // Dispatch into free slots, issue and give data to live stores in any
  // order, commit completed stores, and now and then kill uncommitted ones
  task automatic drive_sq();
    int unsigned free;
    int unsigned window;
    int unsigned offset;
    sq_ptr_t     ptr;
    free = SqDepth - ((32'(u_sq.sq_count) > 32'(u_sq.live_count)) ? 32'(u_sq.sq_count)
                                                                   : 32'(u_sq.live_count));
    if (!u_sq.out_of_reset_q) free = 0;
    sq_disp_count = 2'(($urandom_range(2) == 0) ? 0 : $urandom_range((free < 3) ? free : 3));
    window = u_sq.ptr_distance(u_sq.commit_q, u_sq.tail_q);

    sq_issue_valid = 1'b0;
    if (window > 0 && !u_sq.replay_valid && $urandom_range(1) == 0) begin
      offset = $urandom_range(window - 1);
      ptr = u_sq.ptr_add(u_sq.commit_q, offset);
      if (!u_sq.addr_given_q[ptr.idx]) begin
        sq_issue_valid = 1'b1;
        sq_issue_slot  = ptr.idx;
        sq_issue_word  = 4'($urandom);
      end
    end

    sq_data_valid = 1'b0;
    if (window > 0 && $urandom_range(1) == 0) begin
      offset = $urandom_range(window - 1);
      ptr = u_sq.ptr_add(u_sq.commit_q, offset);
      if (!u_sq.data_given_q[ptr.idx]) begin
        sq_data_valid = 1'b1;
        sq_data_slot  = ptr.idx;
        sq_data       = 8'($urandom);
      end
    end

    sq_commit_count = 2'($urandom_range(32'(u_sq.committable)));
    sq_write_ready  = ($urandom_range(3) != 0);

    // Kill from a live store on, with nothing else dispatched or issued
    sq_kill_valid   = 1'b0;
    if (window > 0 && !u_sq.kill_q && $urandom_range(39) == 0) begin
      offset            = $urandom_range(window - 1);
      ptr               = u_sq.ptr_add(u_sq.commit_q, offset);
      sq_kill_valid     = 1'b1;
      sq_kill_slot      = ptr.idx;
      sq_kill_inclusive = $urandom_range(1);
      sq_disp_count     = '0;
      sq_issue_valid    = 1'b0;
      sq_data_valid     = 1'b0;
      #0;
      if (32'(sq_commit_count) > u_sq.ptr_distance(u_sq.commit_q, u_sq.kill_first)) begin
        sq_commit_count = 2'(u_sq.ptr_distance(u_sq.commit_q, u_sq.kill_first));
      end
    end
    if (u_sq.kill_q) sq_disp_count = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Bit pick harnesses
  // ---------------------------------------------------------------------------
  logic [15:0] bits_vec;
  logic [3:0] bits_start12;
  logic [3:0] bits_start16;
  int unsigned bits_wrapped;

  formal_bit_pick #(
    .N(12)
  ) u_bits12 (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .vec_i  (bits_vec[11:0]),
    .start_i(bits_start12)
  );

  formal_bit_pick #(
    .N(16)
  ) u_bits16 (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .vec_i  (bits_vec),
    .start_i(bits_start16)
  );

  // Count picks that wrapped past the top bit
  always @(posedge clk) begin
    if (rst_n && u_bits12.from_found && 32'(u_bits12.from_index) < 32'(bits_start12))
      bits_wrapped++;
  end

  task automatic drive_bits();
    bits_vec     = 16'($urandom) & (($urandom_range(2) == 0) ? 16'($urandom) : 16'hffff);
    bits_start12 = 4'($urandom_range(11));
    bits_start16 = 4'($urandom);
  endtask

  // ---------------------------------------------------------------------------
  // LQ replay selection harness
  // ---------------------------------------------------------------------------
  logic                 [3:0] replay_alloc_count;
  logic                 [3:0] replay_retire_count;
  logic                 [7:0] replay_req;
  sfl_lq_pkg::lq_view_t [7:0] replay_entry;
  sq_idx_t              [7:0] replay_sq_idx;
  int unsigned                replay_pairs;

  formal_lq_replay #(
    .N(8)
  ) u_replay (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .alloc_count_i (replay_alloc_count),
    .retire_count_i(replay_retire_count),
    .req_i         (replay_req),
    .entry_i       (replay_entry),
    .sq_idx_i      (replay_sq_idx)
  );

  // Count cycles with a replay on both load pipes
  always @(posedge clk) begin
    if (rst_n && u_replay.replay_valid == '1) replay_pairs++;
  end

  // Allocate into free entries, retire live ones and request only live ones
  task automatic drive_replay();
    int unsigned count;
    count               = 32'(u_replay.count_q);
    replay_alloc_count  = 4'($urandom_range(8 - count) % 4);
    replay_retire_count = ($urandom_range(2) == 0) ? 4'($urandom_range(count) % 3) : 4'd0;
    replay_req          = 8'($urandom) & u_replay.live;
    for (int e = 0; e < 8; e++) begin
      replay_entry[e] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      replay_sq_idx[e] = sq_idx_t'($urandom);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic check_seen(input string name, input int unsigned count);
    if (count == 0) begin
      failures++;
      $display("[%0d] %s: never seen, so the assertions were not exercised", cycle, name);
    end else begin
      $display("[%0d] %s: %0d", cycle, name, count);
    end
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
      void'($urandom(seed));
    end
    flush         = '0;
    push_valid    = '0;
    push_data     = '0;
    pop_ready     = '0;
    arb_req       = '0;
    arb_advance   = '0;
    alloc_count   = '0;
    retire_count  = '0;
    pick_req      = '0;
    cfg_req_valid = 1'b0;
    cfg_req       = '0;
    apply_req     = 1'b0;
    ack_seen      = 1'b0;
    drive_cfg();
    sq_disp_count     = '0;
    sq_issue_valid    = 1'b0;
    sq_issue_slot     = '0;
    sq_issue_word     = '0;
    sq_data_valid     = 1'b0;
    sq_data_slot      = '0;
    sq_data           = '0;
    sq_commit_count   = '0;
    sq_kill_valid     = 1'b0;
    sq_kill_slot      = '0;
    sq_kill_inclusive = 1'b0;
    sq_write_ready    = 1'b0;
    drive_bits();
    replay_alloc_count  = '0;
    replay_retire_count = '0;
    replay_req          = '0;
    replay_entry        = '0;
    replay_sq_idx       = '0;
    rst_n               = 1'b0;
    $display("[%0d] reset", cycle);
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int unsigned i = 0; i < Cycles; i++) begin
      // Reset in mid-traffic, and drive the first cycle after it
      if (i == ResetCycle) begin
        $display("[%0d] reset in mid-traffic", cycle);
        rst_n           = 1'b0;
        sq_disp_count   = '0;
        sq_issue_valid  = 1'b0;
        sq_data_valid   = 1'b0;
        sq_commit_count = '0;
        sq_kill_valid   = 1'b0;
        cfg_req_valid   = 1'b0;
        apply_req       = 1'b0;
        ack_seen        = 1'b0;
        @(posedge clk);
        #1;
        rst_n = 1'b1;
      end

      // Drive this cycle's inputs, then take the arbiter grants
      drive_fifos();
      drive_arbiters_request();
      drive_picks();
      drive_cfg();
      drive_bits();
      drive_replay();
      #1;
      drive_arbiters_advance();
      drive_sq();

      // Sample the acknowledge before the edge
      #6;
      ack_seen = u_cfg.apply_ack;
      @(posedge clk);
      #1;
      if (i % 5000 == 0) begin
        $display("[%0d] %0d cycles driven", cycle, i);
      end
    end

    // Every harness must have reached its corner cases
    for (int g = 0; g < FifoCount; g++) begin
      check_seen($sformatf("fifo depth %0d cycles full", FifoDepth[g]), fifo_full_cycles[g]);
      check_seen($sformatf("fifo depth %0d pops", FifoDepth[g]), fifo_pops[g]);
    end
    for (int a = 0; a < ArbCount; a++) begin
      check_seen($sformatf("rr_arb %0d ports grants after the longest wait", ArbPorts[a]),
                 arb_full_waits[a]);
    end
    for (int k = 0; k < PickCount; k++) begin
      check_seen($sformatf("oldest_pick %0d entries contested picks past the wrap", PickEntries[k]),
                 pick_contested[k]);
    end
    check_seen("cfg applies accepted", apply_accepted);
    check_seen("cfg applies rejected", apply_rejected);
    check_seen("cfg apply cycles waiting on a drain", apply_waited);
    check_seen("sq stores handed to the store buffer", sq_writes);
    check_seen("sq cycles full", sq_full_cycles);
    check_seen("sq kills of uncommitted stores", sq_kills);
    check_seen("bit picks wrapped past the top bit", bits_wrapped);
    check_seen("lq replays on both load pipes", replay_pairs);

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d corner cases not reached", failures);
    end
    $finish;
  end

endmodule
