// Simulation of the snoop sequencer harness with its concurrent assertions
module tb_formal_sva_snoop_seq;
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam int unsigned ResetCycle = Cycles / 2;
  localparam int unsigned WatchdogCycles = Cycles + 1000;
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned MshrCount = 2;

  int unsigned failures = 0;
  bit          stacked;

  `include "sfl_unit_clock.svh"

  // Count the cycles that the reports name
  always @(posedge clk) cycle <= cycle + 1;

  // Bias of the current phase, in percent
  int unsigned snoop_rate;
  int unsigned retry_rate;
  int unsigned ready_rate;
  int unsigned write_rate;
  int unsigned fill_rate;

  // Pick a new traffic mix
  task automatic start_phase();
    if (stacked) begin
      snoop_rate = 60;
      retry_rate = $urandom_range(70, 100);
      ready_rate = $urandom_range(60, 100);
      write_rate = $urandom_range(30, 90);
      fill_rate  = $urandom_range(10, 60);
    end else begin
      snoop_rate = $urandom_range(2, 40);
      retry_rate = $urandom_range(0, 95);
      ready_rate = $urandom_range(30, 100);
      write_rate = $urandom_range(0, 40);
      fill_rate  = $urandom_range(0, 30);
    end
  endtask

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Harness
  // ---------------------------------------------------------------------------
  logic                          snoop_start;
  logic                          snoop_invalid;
  logic                          snoop_line;
  snoop_id_t                     snoop_id;
  logic                          snoop_rsp_ready;
  logic                          other_valid;
  coh_client_e                   other_client;
  logic                          other_line;
  logic                          answer_retry;
  mesi_e                         answer_state;
  logic        [WRITE_KINDS-1:0] write_valid;
  logic        [WRITE_KINDS-1:0] write_line;
  logic        [  MshrCount-1:0] entry_valid;
  mshr_phase_e [  MshrCount-1:0] entry_phase;
  logic        [  MshrCount-1:0] entry_line;
  logic        [  MshrCount-1:0] entry_loads;
  logic        [  MshrCount-1:0] entry_own;
  logic                          done_clean;
  logic                          done_id;
  logic                          track_valid;
  logic                          track_line;
  logic                          line_write;
  logic                          line_write_line;
  logic                          fill_beat;

  formal_snoop_seq #(
    .MSHR_COUNT(MshrCount)
  ) u_harness (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .snoop_start_i    (snoop_start),
    .snoop_invalid_i  (snoop_invalid),
    .snoop_line_i     (snoop_line),
    .snoop_id_i       (snoop_id),
    .snoop_rsp_ready_i(snoop_rsp_ready),
    .other_valid_i    (other_valid),
    .other_client_i   (other_client),
    .other_line_i     (other_line),
    .answer_retry_i   (answer_retry),
    .answer_state_i   (answer_state),
    .write_valid_i    (write_valid),
    .write_line_i     (write_line),
    .entry_valid_i    (entry_valid),
    .entry_phase_i    (entry_phase),
    .entry_line_i     (entry_line),
    .entry_loads_i    (entry_loads),
    .entry_own_i      (entry_own),
    .done_clean_i     (done_clean),
    .done_id_i        (done_id),
    .track_valid_i    (track_valid),
    .track_line_i     (track_line),
    .line_write_i     (line_write),
    .line_write_line_i(line_write_line),
    .fill_beat_i      (fill_beat)
  );

  // Drive every choice between clock edges, within the limits that the
  // harness assumes: no write under way of a line past c + 5 (c + 7 for an
  // atomic write), no fill of it past c + 3, and a forced lookup sent back
  // only when its write can still be under way in the next cycle
  always @(negedge clk) begin
    logic line;
    snoop_start     = chance(snoop_rate);
    snoop_invalid   = chance(50);
    snoop_line      = 1'($urandom);
    snoop_id        = u_harness.free_id;
    snoop_rsp_ready = chance(ready_rate);
    other_valid     = chance(30);
    other_client    = coh_client_e'($urandom_range(int'(COH_CLIENT_VICTIM), int'(COH_CLIENT_AMO)));
    other_line      = 1'($urandom);
    answer_state    = mesi_e'($urandom);

    answer_retry    = chance(retry_rate);
    if (u_harness.take_snoop && u_harness.snoop_req.forced) begin
      line = u_harness.snoop_req.line[0];
      if (u_harness.line_spent[line] && (u_harness.line_since[line] > 3)) answer_retry = 1'b0;
    end

    for (int k = 0; k < WRITE_KINDS; k++) begin
      int unsigned limit;
      limit          = (k == WRITE_ATOMIC) ? 7 : 5;
      write_valid[k] = chance(write_rate);
      write_line[k]  = 1'($urandom);
      if (u_harness.line_spent[write_line[k]] && (u_harness.line_since[write_line[k]] >= limit)) begin
        write_valid[k] = 1'b0;
      end
    end
    if (u_harness.retry_wait_q) begin
      write_valid[WRITE_SB_ENTRY] = 1'b1;
      write_line[WRITE_SB_ENTRY]  = u_harness.retry_line_q;
    end

    for (int i = 0; i < MshrCount; i++) begin
      entry_valid[i] = chance(fill_rate);
      entry_phase[i] = mshr_phase_e'($urandom_range(int'(MSHR_VICTIM), int'(MSHR_DONE)));
      entry_line[i]  = 1'($urandom);
      entry_loads[i] = chance(50);
      entry_own[i]   = chance(50);
      if (u_harness.line_spent[entry_line[i]] && ((u_harness.line_since[entry_line[i]] >= 3)
          || (entry_phase[i] == MSHR_FILL))) begin
        entry_phase[i] = MSHR_WAIT;
      end
    end
    done_clean      = chance(5);
    done_id         = 1'($urandom);
    track_valid     = chance(3);
    track_line      = 1'($urandom);
    line_write      = chance(10);
    line_write_line = 1'($urandom);
    fill_beat       = chance(fill_rate);
  end

  // Count the cases that the assertions must have met
  int unsigned snoops_answered = 0;
  int unsigned forced_refused = 0;
  int unsigned forced_served = 0;
  int unsigned holdoff_cycles = 0;
  int unsigned urgent_cycles = 0;
  int unsigned stacked_cycles = 0;
  int unsigned longest_answer = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.answer_last) begin
        snoops_answered++;
        if (32'(u_harness.age_q[u_harness.l2_snp_rsp.id]) + 1 > longest_answer) begin
          longest_answer = 32'(u_harness.age_q[u_harness.l2_snp_rsp.id]) + 1;
        end
      end
      if (u_harness.take_snoop && u_harness.snoop_req.forced) begin
        if (u_harness.forced_retry) forced_refused++;
        else forced_served++;
      end
      if (u_harness.holdoff) holdoff_cycles++;
      if (u_harness.urgent) urgent_cycles++;
      if (u_harness.pending_q == '1) stacked_cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  `include "sfl_unit_check_seen.svh"

  initial begin
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
      void'($urandom(seed));
    end
    stacked = $test$plusargs("stacked");
    if (stacked) $display("four snoops stacked on two lines, most lookups sent back");
    start_phase();

    // Reset, then run with the mix changing every phase
    rst_n = 1'b0;
    $display("[%0d] reset", cycle);
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;

    for (int unsigned i = 0; i < Cycles; i++) begin
      if (i % PhaseCycles == 0) start_phase();

      // Reset in mid-traffic
      if (i == ResetCycle) begin
        $display("[%0d] reset in mid-traffic", cycle);
        rst_n = 1'b0;
        @(posedge clk);
        #1;
        rst_n = 1'b1;
      end

      @(posedge clk);
      #1;
      if (i % 10000 == 0) begin
        $display("[%0d] %0d cycles driven", cycle, i);
      end
    end

    // The run must have reached the corner cases
    check_seen("snoops answered", snoops_answered);
    check_seen("forced lookups sent back", forced_refused);
    check_seen("forced lookups served", forced_served);
    check_seen("response cycles held off", holdoff_cycles);
    check_seen("urgent cycles", urgent_cycles);
    check_seen("cycles with four snoops held", stacked_cycles);
    $display("[%0d] longest answer time %0d cycles", cycle, longest_answer);

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d corner cases not reached", failures);
    end
    $finish;
  end

endmodule
