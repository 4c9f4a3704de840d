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
  logic                               flush_rsp_valid;
  coh_rsp_t                           flush_rsp;
  logic        [RELEASE_CREDIT_W-1:0] release_credit;
  logic                               cfg_amo_req;
  set_idx_t                           watch_set;
  way_t                               watch_way;
  logic                               ack_seen;
  set_idx_t                           flush_set_queue [$];
  way_t                               flush_way_queue [$];
  int unsigned                        flush_answers;
  int unsigned                        apply_flushed;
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
    .coh_rsp_valid_i  (flush_rsp_valid),
    .coh_rsp_i        (flush_rsp),
    .release_credit_i (release_credit),
    .amo_req_valid_i  (cfg_amo_req),
    .watch_set_i      (watch_set),
    .watch_way_i      (watch_way)
  );

  // Keep the flush lines that the L1 holds until they are answered
  always @(posedge clk) begin
    if (!rst_n) begin
      flush_set_queue.delete();
      flush_way_queue.delete();
    end else if (u_cfg.flush_fire) begin
      flush_set_queue.push_back(u_cfg.flush_req.set);
      flush_way_queue.push_back(u_cfg.flush_req.way);
    end
  end

  always @(posedge clk) begin
    if (rst_n && u_cfg.flush_rsp && !u_cfg.coh_rsp_i.retry) flush_answers++;
    if (rst_n && u_cfg.ack_ok && u_cfg.leaving_ways != '0) apply_flushed++;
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
        request.wdata = ($urandom_range(3) == 0) ? 32'($urandom) : 32'((1 << CfgWays) - 1);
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
    cfg_amo_req     = ($urandom_range(9) == 0);

    // Answer one held flush line now and then, sometimes with a retry
    flush_rsp_valid = 1'b0;
    flush_rsp       = '0;
    if (flush_set_queue.size() != 0 && $urandom_range(2) == 0) begin
      int unsigned pick;
      pick                      = $urandom_range(flush_set_queue.size() - 1);
      flush_rsp_valid           = 1'b1;
      flush_rsp.client          = COH_CLIENT_FLUSH;
      flush_rsp.retry           = ($urandom_range(7) == 0);
      flush_rsp.line[SET_W-1:0] = flush_set_queue[pick];
      flush_rsp.way             = flush_way_queue[pick];
      flush_rsp.state           = mesi_e'($urandom_range(3));
      flush_set_queue.delete(pick);
      flush_way_queue.delete(pick);
    end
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
  // Store buffer drain harness
  // ---------------------------------------------------------------------------
  localparam int unsigned SbSeqW = 8;
  localparam int unsigned SbRunCycles = 700;

  logic                         sb_rst_n;
  logic                         sb_loss_after_accept;
  logic                         sb_run_reset = 1'b0;
  mem_model_e                   sb_model;
  logic                         sb_write_valid;
  mop_type_e                    sb_write_type;
  logic                         sb_write_close;
  logic                         sb_write_line;
  logic        [           2:0] sb_write_word;
  byte_mask_t                   sb_write_mask;
  logic                         sb_own_ready;
  logic                         sb_rsp_valid;
  coh_rsp_t                     sb_rsp;
  miss_rsp_t                    sb_miss_rsp;
  mshr_event_t                  sb_fill_done;
  line_event_t [LOAD_PIPES-1:0] sb_line_lost;
  logic                         sb_drain_wait;
  logic        [     BANKS-1:0] sb_accept;
  logic                         sb_watch_line;
  logic        [           2:0] sb_watch_word;
  logic        [           2:0] sb_watch_byte;
  logic        [           2:0] sb_other_word;
  logic        [           2:0] sb_other_byte;
  logic        [           1:0] sb_miss_pending;
  mshr_id_t    [           1:0] sb_miss_id;
  int unsigned                  sb_run_cycle;
  int unsigned                  sb_watch_writes        [2];
  int unsigned                  sb_cross_writes;
  int unsigned                  sb_drained_runs;
  int unsigned                  sb_lost_owned;
  int unsigned                  sb_accept_age          [2];
  int unsigned                  sb_losses_after_accept;

  formal_sb_drain #(
    .SEQ_W(SbSeqW)
  ) u_sb (
    .clk_i          (clk),
    .rst_ni         (sb_rst_n),
    .model_i        (sb_model),
    .write_valid_i  (sb_write_valid),
    .write_type_i   (sb_write_type),
    .write_close_i  (sb_write_close),
    .write_line_i   (sb_write_line),
    .write_word_i   (sb_write_word),
    .write_mask_i   (sb_write_mask),
    .own_req_ready_i(sb_own_ready),
    .coh_rsp_valid_i(sb_rsp_valid),
    .coh_rsp_i      (sb_rsp),
    .own_miss_rsp_i (sb_miss_rsp),
    .fill_done_i    (sb_fill_done),
    .fill_error_i   (1'b0),
    .line_lost_i    (sb_line_lost),
    .drain_wait_i   (sb_drain_wait),
    .drain_accept_i (sb_accept),
    .watch_line_i   (sb_watch_line),
    .watch_word_i   (sb_watch_word),
    .watch_byte_i   (sb_watch_byte),
    .other_word_i   (sb_other_word),
    .other_byte_i   (sb_other_byte)
  );

  // Track the SB's own misses per line, so a line keeps one MSHR
  always @(posedge clk) begin
    if (!sb_rst_n) begin
      sb_miss_pending <= '0;
    end else begin
      if (sb_fill_done.valid) begin
        for (int l = 0; l < 2; l++) begin
          if (sb_miss_pending[l] && sb_miss_id[l] == sb_fill_done.mshr_id)
            sb_miss_pending[l] <= 1'b0;
        end
      end
      if (u_sb.miss_fire) begin
        sb_miss_pending[u_sb.own_miss_req.line[0]] <= 1'b1;
        sb_miss_id[u_sb.own_miss_req.line[0]]      <= sb_miss_rsp.mshr_id;
      end
    end
  end

  always @(posedge clk) begin
    if (sb_rst_n && u_sb.watch_written) sb_watch_writes[sb_model]++;
    if (sb_rst_n && sb_model == MODEL_TSO && u_sb.watch_written && u_sb.other_written_q != '0)
      sb_cross_writes++;
    if (sb_rst_n && u_sb.held_q && u_sb.lost_watch) sb_lost_owned++;
    for (int l = 0; l < 2; l++) begin
      if (sb_accept_age[l] < 2) sb_accept_age[l]++;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (sb_rst_n && u_sb.accepted[b]) sb_accept_age[u_sb.drain.word[b].line[0]] = 0;
    end
  end

  // Draw the watched bytes and the mode for a new run
  task automatic start_sb_run();
    sb_watch_line = $urandom_range(1);
    sb_watch_word = 3'($urandom);
    sb_watch_byte = 3'($urandom);
    sb_other_word = ($urandom_range(1) == 0) ? sb_watch_word : 3'($urandom);
    sb_other_byte = 3'($urandom);
    sb_model      = mem_model_e'($urandom_range(1));
    sb_run_cycle  = 0;
  endtask

  // Drive the SQ side and the L1 side of the SB within the harness's rules
  task automatic drive_sb();
    logic [BANKS-1:0] rank_ok;
    logic             chain;
    sb_run_cycle++;

    // Commit stores until the sequence numbers run low, holding a refused one
    if (!u_sb.write_held_q) begin
      sb_write_valid = (32'(u_sb.seq_q) < (1 << SbSeqW) - 2) && ($urandom_range(2) == 0);
      sb_write_type  = ($urandom_range(9) == 0) ? MOP_FENCE : MOP_STORE;
      sb_write_close = ($urandom_range(7) == 0);
      sb_write_line  = $urandom_range(1);
      sb_write_word  = 3'($urandom);
      sb_write_mask  = byte_mask_t'($urandom_range(255, 1));
    end

    // Answer the oldest ownership check, owned while the tracker holds the line
    sb_own_ready = ($urandom_range(3) != 0);
    sb_rsp_valid = 1'b0;
    sb_rsp       = '0;
    if (u_sb.check_count_q != '0 && $urandom_range(1) == 0) begin
      sb_rsp_valid  = 1'b1;
      sb_rsp.client = COH_CLIENT_SB;
      sb_rsp.retry  = ($urandom_range(7) == 0);
      sb_rsp.hit    = 1'b1;
      sb_rsp.way    = way_t'($urandom);
      sb_rsp.state  = mesi_e'($urandom_range(3));
      if (u_sb.check_watch_q[0] && u_sb.held_q) sb_rsp.state = MESI_M;
    end

    // Take misses with one MSHR per line, and fill them later
    sb_miss_rsp.accepted = ($urandom_range(1) == 0);
    sb_miss_rsp.mshr_id  = mshr_id_t'($urandom_range(3));
    if (u_sb.own_miss_valid) begin
      if (sb_miss_pending[u_sb.own_miss_req.line[0]]) begin
        sb_miss_rsp.mshr_id = sb_miss_id[u_sb.own_miss_req.line[0]];
      end else begin
        sb_miss_rsp.mshr_id = mshr_id_t'(4 * u_sb.own_miss_req.line[0] + $urandom_range(3));
      end
    end
    sb_fill_done = '0;
    for (int l = 0; l < 2; l++) begin
      if (!sb_fill_done.valid && sb_miss_pending[l] && $urandom_range(5) == 0) begin
        sb_fill_done.valid   = 1'b1;
        sb_fill_done.mshr_id = sb_miss_id[l];
      end
    end

    // Accept whole ranks, and under TSO only after whole, finished earlier
    // ranks. Under RVWMO a later rank goes only when it finishes its entry.
    rank_ok = '0;
    chain   = 1'b1;
    for (int r = 0; r < 4; r++) begin
      logic present;
      logic finished;
      logic take;
      present  = 1'b0;
      finished = 1'b1;
      for (int b = 0; b < BANKS; b++) begin
        if (u_sb.drain.word[b].valid && u_sb.drain.word[b].rank == 2'(r)) begin
          present = 1'b1;
          finished &= u_sb.drain.word[b].last;
        end
      end
      take = present && ($urandom_range(3) != 0) && (!u_sb.drain.in_order || chain) &&
          (u_sb.drain.in_order || (r == 0) || finished);
      rank_ok[r] = take;
      if (present && !(take && finished)) chain = 1'b0;
    end
    for (int b = 0; b < BANKS; b++) begin
      sb_accept[b] = u_sb.drain.word[b].valid && rank_ok[u_sb.drain.word[b].rank];
    end

    // Lose lines now and then, never the one the SB names busy and never one
    // with a word accepted in this cycle or the one before, as the L1 does.
    // The loss test also aims one loss in 16 cycles at a line with a word
    // accepted two cycles before, the earliest loss the L1 can report.
    for (int p = 0; p < LOAD_PIPES; p++) begin
      sb_line_lost[p].valid = ($urandom_range(39) == 0);
      sb_line_lost[p].line  = line_addr_t'($urandom_range(1));
      if (sb_loss_after_accept && ($urandom_range(15) == 0)) begin
        for (int l = 0; l < 2; l++) begin
          if (sb_accept_age[l] == 1) begin
            sb_line_lost[p].valid = 1'b1;
            sb_line_lost[p].line  = line_addr_t'(l);
          end
        end
      end
      if (u_sb.busy_line.valid && sb_line_lost[p].line == u_sb.busy_line.line) begin
        sb_line_lost[p].valid = 1'b0;
      end
      for (int b = 0; b < BANKS; b++) begin
        if (sb_accept[b] && u_sb.drain.word[b].line == sb_line_lost[p].line) begin
          sb_line_lost[p].valid = 1'b0;
        end
        if (u_sb.accepted_q[b] && u_sb.accepted_line_q[b] == sb_line_lost[p].line) begin
          sb_line_lost[p].valid = 1'b0;
        end
      end
      if (sb_line_lost[p].valid && sb_accept_age[sb_line_lost[p].line[0]] == 1) begin
        sb_losses_after_accept++;
      end
    end
    sb_drain_wait = ($urandom_range(19) == 0);
  endtask

  // ---------------------------------------------------------------------------
  // Atomics ownership harness
  // ---------------------------------------------------------------------------
  logic                         amo_head_valid;
  mop_type_e                    amo_head_type;
  amo_op_e                      amo_head_op;
  logic                         amo_head_line;
  logic        [           2:0] amo_head_word;
  xdata_t                       amo_head_data;
  logic                         amo_coh_ready;
  logic                         amo_rsp_valid;
  coh_rsp_t                     amo_rsp;
  logic                         amo_release_space;
  miss_rsp_t                    amo_miss_rsp;
  mshr_event_t                  amo_fill_done;
  line_event_t [LOAD_PIPES-1:0] amo_line_lost;
  logic                         amo_word_ready;
  logic                         amo_done_seen;
  int unsigned                  amo_ask_wait;
  int unsigned                  amo_word_wait;
  int unsigned                  amo_writes;
  int unsigned                  amo_sc_writes;

  formal_amo_own u_amo (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .head_valid_i   (amo_head_valid),
    .head_type_i    (amo_head_type),
    .head_op_i      (amo_head_op),
    .head_line_i    (amo_head_line),
    .head_word_i    (amo_head_word),
    .head_data_i    (amo_head_data),
    .coh_req_ready_i(amo_coh_ready),
    .coh_rsp_valid_i(amo_rsp_valid),
    .coh_rsp_i      (amo_rsp),
    .release_space_i(amo_release_space),
    .miss_rsp_i     (amo_miss_rsp),
    .fill_done_i    (amo_fill_done),
    .fill_error_i   (1'b0),
    .line_lost_i    (amo_line_lost),
    .word_wr_ready_i(amo_word_ready)
  );

  always @(posedge clk) begin
    amo_done_seen <= rst_n && u_amo.head_done;
    if (rst_n && u_amo.word_fire) amo_writes++;
    if (rst_n && u_amo.word_fire && amo_head_type == MOP_SC) amo_sc_writes++;
  end

  // Present a new op once the last one is done, and keep it until then
  task automatic drive_amo();
    if (!amo_head_valid || amo_done_seen) begin
      amo_head_valid = ($urandom_range(2) == 0);
      case ($urandom_range(
          2
      ))
        0: amo_head_type = MOP_AMO;
        1: amo_head_type = MOP_LR;
        default: amo_head_type = MOP_SC;
      endcase
      amo_head_op   = amo_op_e'($urandom);
      amo_head_line = $urandom_range(1);
      amo_head_word = 3'($urandom);
      amo_head_data = {$urandom, $urandom};
    end
    amo_coh_ready     = ($urandom_range(3) != 0);
    amo_release_space = ($urandom_range(1) == 0);
    amo_word_ready    = ($urandom_range(2) != 0);
    // Answer a lookup and take a word write within a few cycles, as the L1
    // does, so that the line lock keeps its bound
    amo_word_wait     = u_amo.word_wr.valid ? amo_word_wait + 1 : 0;
    if (amo_word_wait > 2) amo_word_ready = 1'b1;
    amo_ask_wait  = u_amo.asked_q ? amo_ask_wait + 1 : 0;
    amo_rsp_valid = 1'b0;
    amo_rsp       = '0;
    if (u_amo.asked_q && ($urandom_range(1) == 0 || amo_ask_wait > 2)) begin
      amo_rsp_valid  = 1'b1;
      amo_rsp.client = COH_CLIENT_AMO;
      amo_rsp.retry  = ($urandom_range(7) == 0);
      amo_rsp.hit    = ($urandom_range(3) != 0);
      amo_rsp.state  = mesi_e'($urandom_range(3));
      amo_rsp.way    = way_t'($urandom);
      amo_rsp.data   = {16{$urandom}};
    end
    amo_miss_rsp.accepted = ($urandom_range(1) == 0);
    amo_miss_rsp.mshr_id  = mshr_id_t'($urandom_range(3));
    amo_fill_done.valid   = ($urandom_range(3) == 0);
    amo_fill_done.mshr_id = mshr_id_t'($urandom_range(3));
    // Refuse a miss for the MSHR that presents fill_done, as the MSHRs do
    if (amo_fill_done.valid && (amo_fill_done.mshr_id == amo_miss_rsp.mshr_id)) begin
      amo_miss_rsp.accepted = 1'b0;
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      amo_line_lost[p].valid = ($urandom_range(29) == 0);
      amo_line_lost[p].line  = line_addr_t'($urandom_range(1));
      if (u_amo.busy_line.valid && amo_line_lost[p].line == u_amo.busy_line.line) begin
        amo_line_lost[p].valid = 1'b0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cache ownership harness
  // ---------------------------------------------------------------------------
  localparam int unsigned CacheWays = 4;

  mem_model_e                                     cache_model;
  tag_t                                           cache_tag0;
  tag_t                                           cache_tag1;
  logic         [COH_CLIENTS-1:0]                 cache_req_valid;
  coh_op_e      [COH_CLIENTS-1:0]                 cache_req_op;
  logic         [COH_CLIENTS-1:0]                 cache_req_line;
  logic         [COH_CLIENTS-1:0]                 cache_req_forced;
  logic         [            1:0]                 cache_victim_way;
  drain_write_t                                   cache_drain;
  drain_word_t                                    cache_amo_wr;
  logic                                           cache_lock_drop;
  line_event_t                                    cache_sb_busy;
  line_event_t                                    cache_reserve;
  logic                                           cache_fill_valid;
  logic                                           cache_fill_beat;
  logic         [            1:0]                 cache_fill_way;
  logic                                           cache_install_valid;
  logic                                           cache_install_line;
  logic         [            1:0]                 cache_install_way;
  mesi_e                                          cache_install_state;
  logic                                           cache_alloc_drop;
  set_idx_t                                       cache_victim_set;
  way_mask_t                                      cache_victim_exclude;
  int unsigned                                    cache_drain_writes;
  int unsigned                                    cache_amo_writes;
  int unsigned                                    cache_modified_takes;
  int unsigned                                    cache_written_lookups;
  int unsigned                                    cache_takes_after_write;
  int unsigned                                    cache_writes_behind;

  // Store buffer entry of each line: the words left to write, whether it has
  // written any, and the rank it began with
  logic         [            1:0][LINE_WORDS-1:0] entry_left;
  logic         [            1:0]                 entry_begun;
  logic         [            1:0][           1:0] entry_rank;
  byte_mask_t   [            1:0][LINE_WORDS-1:0] entry_mask;
  xdata_t       [            1:0][LINE_WORDS-1:0] entry_data;

  formal_cache_own #(
    .NUM_WAYS(CacheWays)
  ) u_cache (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .model_i           (cache_model),
    .tag0_i            (cache_tag0),
    .tag1_i            (cache_tag1),
    .req_valid_i       (cache_req_valid),
    .req_op_i          (cache_req_op),
    .req_line_i        (cache_req_line),
    .req_forced_i      (cache_req_forced),
    .victim_way_i      (cache_victim_way),
    .drain_i           (cache_drain),
    .amo_wr_i          (cache_amo_wr),
    .amo_lock_drop_i   (cache_lock_drop),
    .sb_busy_line_i    (cache_sb_busy),
    .amo_reserve_line_i(cache_reserve),
    .fill_wr_valid_i   (cache_fill_valid),
    .fill_wr_beat_i    (cache_fill_beat),
    .fill_wr_way_i     (cache_fill_way),
    .install_valid_i   (cache_install_valid),
    .install_line_i    (cache_install_line),
    .install_way_i     (cache_install_way),
    .install_state_i   (cache_install_state),
    .alloc_drop_i      (cache_alloc_drop),
    .victim_set_i      (cache_victim_set),
    .victim_exclude_i  (cache_victim_exclude)
  );

  always @(posedge clk) begin
    if (rst_n && |u_cache.drain_taken) cache_drain_writes++;
    if (rst_n && |u_cache.amo_taken) cache_amo_writes++;
    if (rst_n && u_cache.answer_usable && u_cache.answer_takes && u_cache.rsp.state == MESI_M) begin
      cache_modified_takes++;
    end
    if (rst_n && u_cache.answer_usable && u_cache.slot_written_before_q[u_cache.head_q]) begin
      cache_written_lookups++;
    end
    if (rst_n && u_cache.answer_usable && u_cache.answer_takes && u_cache.slot_age_q[u_cache.head_q] <= 2'd1 &&
        |u_cache.written_q) begin
      cache_takes_after_write++;
    end
  end


  // Draw the two lines and the mode
  task automatic start_cache_run();
    cache_model = mem_model_e'($urandom_range(1));
    cache_tag0  = tag_t'({$urandom, $urandom});
    cache_tag1  = tag_t'({$urandom, $urandom});
    if (cache_tag1 == cache_tag0) cache_tag1 = ~cache_tag0;
    cache_req_valid     = '0;
    cache_amo_wr        = '0;
    cache_drain         = '0;
    cache_install_valid = 1'b0;
    entry_left          = '0;
    entry_begun         = '0;
    entry_rank          = '0;
  endtask

  // Fill a new entry with random words and byte masks
  task automatic new_cache_entry(int line);
    entry_left[line]  = LINE_WORDS'($urandom_range((1 << LINE_WORDS) - 1, 1));
    entry_begun[line] = 1'b0;
    for (int w = 0; w < LINE_WORDS; w++) begin
      entry_data[line][w] = {$urandom, $urandom};
      entry_mask[line][w] = ($urandom_range(3) == 0) ? byte_mask_t'($urandom_range(254, 1)) : '1;
    end
  endtask

  // Offer the next word of the entry in each free bank, marked last when
  // no word of the entry is left behind them
  task automatic offer_cache_entry(int line, logic [1:0] rank);
    logic [LINE_WORDS-1:0] left;
    logic [LINE_WORDS-1:0] offered;
    left    = entry_left[line];
    offered = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (!cache_drain.word[b].valid && (left[b] || left[b+BANKS])) begin
        int unsigned w;
        w = left[b] ? b : b + BANKS;
        offered[w] = 1'b1;
        cache_drain.word[b].valid = 1'b1;
        cache_drain.word[b].line = u_cache.line_addr[line];
        cache_drain.word[b].way = way_t'(u_cache.sb_way_q[line]);
        cache_drain.word[b].word = 3'(w);
        cache_drain.word[b].rank = rank;
        cache_drain.word[b].data = entry_data[line][w];
        cache_drain.word[b].mask = entry_mask[line][w];
      end
    end
    for (int b = 0; b < BANKS; b++) begin
      if (cache_drain.word[b].valid && cache_drain.word[b].line == u_cache.line_addr[line]) begin
        cache_drain.word[b].last = (offered == left);
      end
    end
  endtask

  // Take the accepted words out of their entries before the clock edge, and
  // count the cycles that write an entry behind a write under way
  task automatic note_cache_accepts();
    logic [1:0] open;
    logic       behind;
    if (!rst_n) return;
    behind = 1'b0;
    for (int l = 0; l < 2; l++) begin
      open[l] = entry_begun[l] && (entry_left[l] != '0);
    end
    for (int b = 0; b < BANKS; b++) begin
      if (cache_drain.word[b].valid && u_cache.drain_accept[b]) begin
        int line;
        line = u_cache.is_line(cache_drain.word[b].line, 1'b1) ? 1 : 0;
        if (open[1-line]) behind = 1'b1;
        entry_left[line][cache_drain.word[b].word] = 1'b0;
        if (!entry_begun[line]) entry_rank[line] = cache_drain.word[b].rank;
        entry_begun[line] = 1'b1;
      end
    end
    if (behind) cache_writes_behind++;
  endtask

  // Drive the coherence clients, the MSHR installs and the two writers
  // within the harness's contracts
  task automatic drive_cache();
    logic       victim_line;
    logic       found;
    int         open_line;
    int         other_line;
    logic       behind;
    logic       atomic_held;
    logic       store_pause;
    int         first;
    logic [1:0] rank;

    // Keep a refused request, or draw a new one
    for (int c = 0; c < COH_CLIENTS; c++) begin
      if (!(u_cache.req_valid_q[c] && !u_cache.req_ready_q[c])) begin
        cache_req_valid[c]  = ($urandom_range(2) == 0);
        cache_req_line[c]   = $urandom_range(1);
        cache_req_forced[c] = ($urandom_range(3) == 0);
        case (c)
          COH_CLIENT_SNOOP:
          cache_req_op[c] = ($urandom_range(1) == 0) ? COH_SNOOP_INVALID : COH_SNOOP_SHARED;
          COH_CLIENT_SB: cache_req_op[c] = COH_OWN_CHECK;
          COH_CLIENT_AMO: begin
            case ($urandom_range(
                3
            ))
              0, 1:    cache_req_op[c] = COH_ATOMIC;
              2:       cache_req_op[c] = COH_LOOKUP;
              default: cache_req_op[c] = COH_EVICT;
            endcase
          end
          default: cache_req_op[c] = COH_EVICT;
        endcase
      end
    end
    cache_req_valid[COH_CLIENT_FLUSH] = 1'b0;
    if (u_cache.lock_q) cache_req_valid[COH_CLIENT_AMO] = 1'b0;

    // Start an AMO, LR or SC only with the store buffer empty, and keep the
    // buffer empty while the op holds its line
    if (!(u_cache.req_valid_q[COH_CLIENT_AMO] && !u_cache.req_ready_q[COH_CLIENT_AMO]) &&
        cache_req_op[COH_CLIENT_AMO] == COH_ATOMIC && entry_left != '0) begin
      cache_req_valid[COH_CLIENT_AMO] = 1'b0;
    end
    atomic_held = u_cache.lock_q ||
        (cache_req_valid[COH_CLIENT_AMO] && cache_req_op[COH_CLIENT_AMO] == COH_ATOMIC);

    // Allocate a line that is in no way into a way no MSHR holds
    if (!(u_cache.req_valid_q[COH_CLIENT_VICTIM] && !u_cache.req_ready_q[COH_CLIENT_VICTIM])) begin
      victim_line      = cache_req_line[COH_CLIENT_VICTIM];
      cache_victim_way = 2'($urandom_range(CacheWays - 1));
      if (u_cache.alloc_q[victim_line]) cache_req_valid[COH_CLIENT_VICTIM] = 1'b0;
      for (int l = 0; l < 2; l++) begin
        if (u_cache.alloc_q[l] && u_cache.alloc_way_q[l] == cache_victim_way) begin
          cache_req_valid[COH_CLIENT_VICTIM] = 1'b0;
        end
      end
      for (int w = 0; w < CacheWays; w++) begin
        if (u_cache.tag_valid_q[w] && u_cache.tag_line_q[w] == victim_line && u_cache.live_q[w]) begin
          cache_req_valid[COH_CLIENT_VICTIM] = 1'b0;
        end
      end
    end

    // Install a filled line in its way, or upgrade a line in place
    cache_install_valid = 1'b0;
    cache_install_line  = $urandom_range(1);
    cache_install_state = mesi_e'($urandom_range(3, 1));
    if ($urandom_range(3) == 0) begin
      if (u_cache.alloc_q[cache_install_line]) begin
        cache_install_valid = u_cache.alloc_done_q[cache_install_line];
        cache_install_way   = u_cache.alloc_way_q[cache_install_line];
      end else if (!(cache_req_valid[COH_CLIENT_VICTIM] && cache_req_line[COH_CLIENT_VICTIM] == cache_install_line)) begin
        found = 1'b0;
        for (int w = 0; w < CacheWays; w++) begin
          if (!found && u_cache.tag_valid_q[w] && u_cache.tag_line_q[w] == cache_install_line &&
              !(u_cache.alloc_q[!cache_install_line] && u_cache.alloc_way_q[!cache_install_line] == 2'(w))) begin
            found             = 1'b1;
            cache_install_way = 2'(w);
          end
        end
        for (int w = 0; w < CacheWays; w++) begin
          if (found && 2'(w) != cache_install_way && u_cache.tag_valid_q[w] &&
              u_cache.tag_line_q[w] == cache_install_line && u_cache.live_q[w]) begin
            found = 1'b0;
          end
        end
        cache_install_valid = found && !u_cache.maybe_owned_q[cache_install_line];
        cache_install_state = ($urandom_range(1) == 0) ? MESI_E : MESI_M;
      end
    end
    // The snoop unit holds a snoop of a line that is being installed, so
    // no lookup that changes the line's state meets its install
    for (int s = 0; s < 8; s++) begin
      if (cache_install_valid && u_cache.slot_valid_q[s] && u_cache.slot_age_q[s] == 2'd0 &&
          u_cache.slot_op_q[s] inside {COH_SNOOP_SHARED, COH_SNOOP_INVALID, COH_EVICT} &&
          ((u_cache.slot_has_line_q[s] && u_cache.slot_line_q[s] == cache_install_line) ||
           (u_cache.slot_client_q[s] == COH_CLIENT_VICTIM && u_cache.slot_way_q[s] == cache_install_way))) begin
        cache_install_valid = 1'b0;
      end
    end
    cache_alloc_drop     = ($urandom_range(31) == 0);

    // Offer the entries of the lines the store buffer owns. An entry that
    // has begun to write offers the rest of its words in every cycle, alone
    // and at its first rank, as the store buffer does with refused words.
    cache_drain          = '0;
    cache_drain.in_order = (cache_model == MODEL_TSO);
    cache_drain.urgent   = ($urandom_range(3) == 0);
    open_line            = -1;
    for (int l = 0; l < 2; l++) begin
      if (entry_begun[l] && entry_left[l] != '0) open_line = l;
    end
    if (open_line >= 0) begin
      if (u_cache.sb_owned_q[open_line]) offer_cache_entry(open_line, entry_rank[open_line]);

      // Offer the other line's entry behind it now and then
      other_line = 1 - open_line;
      behind     = u_cache.sb_owned_q[open_line] && u_cache.sb_owned_q[other_line] &&
          entry_rank[open_line] != 2'd3 && ($urandom_range(3) != 0);
      if (behind) begin
        if (entry_left[other_line] == '0) new_cache_entry(other_line);
        offer_cache_entry(other_line, entry_rank[open_line] + 2'd1);
      end
    end else if (!atomic_held) begin
      // Start no new entry in one window of three, so that the buffer
      // empties and atomic ops can go
      store_pause = ((cycle / 200) % 3 == 0);
      first       = $urandom_range(1);
      rank        = '0;
      for (int k = 0; k < 2; k++) begin
        int l;
        l = k ^ first;
        if (u_cache.sb_owned_q[l] && $urandom_range(
                1
            ) == 0 && !(store_pause && entry_left[l] == '0)) begin
          if (entry_left[l] == '0) new_cache_entry(l);
          offer_cache_entry(l, rank);
          rank++;
        end
      end
    end

    // Write the locked line once it is owned, and keep a refused write
    if (!(u_cache.amo_wr_q.valid && !u_cache.amo_ready_q)) begin
      cache_amo_wr = '0;
      if (u_cache.lock_q && u_cache.amo_owned_q[u_cache.lock_line_q] && $urandom_range(
              1
          ) == 0) begin
        cache_amo_wr.valid = 1'b1;
        cache_amo_wr.line  = u_cache.line_addr[u_cache.lock_line_q];
        cache_amo_wr.way   = way_t'(u_cache.amo_way_q[u_cache.lock_line_q]);
        cache_amo_wr.word  = 3'($urandom);
        cache_amo_wr.last  = 1'b1;
        cache_amo_wr.data  = {$urandom, $urandom};
        cache_amo_wr.mask  = '1;
      end
    end
    cache_lock_drop = !cache_amo_wr.valid && ($urandom_range(15) == 0);

    // Name the entry that has begun to write as the busy line, or else the
    // first entry offered
    cache_sb_busy   = '0;
    if (open_line >= 0) begin
      cache_sb_busy.valid = 1'b1;
      cache_sb_busy.line  = u_cache.line_addr[open_line];
    end else begin
      for (int b = BANKS - 1; b >= 0; b--) begin
        if (cache_drain.word[b].valid && cache_drain.word[b].rank == 2'd0) begin
          cache_sb_busy.valid = 1'b1;
          cache_sb_busy.line  = cache_drain.word[b].line;
        end
      end
    end

    // Name reserved lines now and then, and write fill beats
    cache_reserve.valid = ($urandom_range(7) == 0);
    cache_reserve.line  = $urandom_range(1) == 0 ? u_cache.line_addr[0] : u_cache.line_addr[1];
    cache_fill_valid    = 1'b0;
    cache_fill_beat     = $urandom_range(1);
    cache_fill_way      = 2'($urandom_range(CacheWays - 1));
    for (int l = 0; l < 2; l++) begin
      if (u_cache.alloc_q[l] && u_cache.alloc_done_q[l] && $urandom_range(3) == 0) begin
        cache_fill_valid = 1'b1;
        cache_fill_way   = u_cache.alloc_way_q[l];
      end
    end
    cache_victim_set     = set_idx_t'($urandom);
    cache_victim_exclude = way_mask_t'($urandom);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  `include "sfl_unit_check_seen.svh"

  initial begin
    int unsigned seed;

    // Start out of reset, so that the first reset has a falling edge. A
    // reset that starts low from the random initial state would clear the
    // asynchronously reset flops only at the first clock edge.
    rst_n    = 1'b1;
    sb_rst_n = 1'b1;
    #1;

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
    watch_set     = set_idx_t'($urandom);
    watch_way     = way_t'($urandom_range(CfgWays - 1));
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
    replay_alloc_count   = '0;
    replay_retire_count  = '0;
    replay_req           = '0;
    replay_entry         = '0;
    replay_sq_idx        = '0;
    sb_rst_n             = 1'b0;
    sb_loss_after_accept = $test$plusargs("sb_loss_after_accept");
    sb_write_valid       = 1'b0;
    start_sb_run();
    drive_sb();
    sb_write_valid = 1'b0;
    amo_head_valid = 1'b0;
    drive_amo();
    amo_head_valid = 1'b0;
    start_cache_run();
    drive_cache();
    start_cache_run();
    rst_n = 1'b0;
    $display("[%0d] reset", cycle);
    repeat (4) @(posedge clk);
    #1;
    rst_n    = 1'b1;
    sb_rst_n = 1'b1;

    for (int unsigned i = 0; i < Cycles; i++) begin
      // Start a new store buffer run with its own reset, after a drained
      // buffer was checked. Hold the reset across one clock edge, because a
      // pulse between edges clears the state under checks that are already
      // running and never sees their disable.
      if (sb_run_reset) begin
        sb_rst_n     = 1'b1;
        sb_run_reset = 1'b0;
        start_sb_run();
      end else if (sb_run_cycle >= SbRunCycles && (u_sb.empty || sb_run_cycle >= 2 * SbRunCycles)) begin
        if (u_sb.empty && u_sb.watch_last_q != '0) sb_drained_runs++;
        sb_rst_n       = 1'b0;
        sb_write_valid = 1'b0;
        sb_run_reset   = 1'b1;
      end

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
        sb_rst_n        = 1'b0;
        sb_write_valid  = 1'b0;
        amo_head_valid  = 1'b0;
        start_cache_run();
        @(posedge clk);
        #1;
        rst_n    = 1'b1;
        sb_rst_n = 1'b1;
        start_sb_run();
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
      drive_sb();
      drive_amo();
      drive_cache();

      // Sample the acknowledge before the edge
      #6;
      ack_seen = u_cfg.apply_ack;
      note_cache_accepts();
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
    check_seen("cfg flush lines answered", flush_answers);
    check_seen("cfg applies acknowledged after a way flush", apply_flushed);
    check_seen("sq stores handed to the store buffer", sq_writes);
    check_seen("sq cycles full", sq_full_cycles);
    check_seen("sq kills of uncommitted stores", sq_kills);
    check_seen("bit picks wrapped past the top bit", bits_wrapped);
    check_seen("lq replays on both load pipes", replay_pairs);
    check_seen("sb watched byte writes under RVWMO", sb_watch_writes[MODEL_RVWMO]);
    check_seen("sb watched byte writes under TSO", sb_watch_writes[MODEL_TSO]);
    check_seen("sb TSO writes after the other line", sb_cross_writes);
    check_seen("sb runs drained and checked", sb_drained_runs);
    check_seen("sb owned lines lost", sb_lost_owned);
    if (sb_loss_after_accept) begin
      check_seen("sb lines lost two cycles after an accept", sb_losses_after_accept);
    end
    check_seen("amo word writes", amo_writes);
    check_seen("amo SC writes", amo_sc_writes);
    check_seen("cache drain words written", cache_drain_writes);
    check_seen("cache atomic words written", cache_amo_writes);
    check_seen("cache modified lines taken", cache_modified_takes);
    check_seen("cache lookups of written lines", cache_written_lookups);
    check_seen("cache takes right after a write", cache_takes_after_write);

    // Report the writes behind a write under way without requiring them,
    // because an entry goes behind one only in a few cycles of a run
    $display("[%0d] cache writes behind a write under way: %0d", cycle, cache_writes_behind);

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d corner cases not reached", failures);
    end
    $finish;
  end

endmodule
