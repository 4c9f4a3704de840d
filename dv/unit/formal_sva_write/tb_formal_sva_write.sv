// Simulation of the write under way harness with its concurrent assertions
module tb_formal_sva_write;
  import sfl_pkg::*;

  localparam int unsigned Cycles = 100000;
  localparam int unsigned ResetCycle = Cycles / 2;
  localparam int unsigned WatchdogCycles = Cycles + 1000;
  localparam int unsigned PhaseCycles = 500;

  int unsigned failures = 0;

  `include "sfl_unit_clock.svh"

  // Count the cycles that the reports name
  always @(posedge clk) cycle <= cycle + 1;

  // Bias of the current phase, in percent
  int unsigned load_rate;
  int unsigned fill_rate;
  int unsigned coh_rate;
  int unsigned snoop_rate;

  // Pick a new traffic mix
  task automatic start_phase();
    load_rate  = $urandom_range(0, 90);
    fill_rate  = $urandom_range(0, 60);
    coh_rate   = $urandom_range(20, 80);
    snoop_rate = $urandom_range(0, 25);
  endtask

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Harness
  // ---------------------------------------------------------------------------
  mem_model_e                  model;
  logic                        entry_new;
  logic                        entry_line;
  logic       [LINE_WORDS-1:0] entry_word;
  logic       [LINE_WORDS-1:0] entry_full;
  logic                        entry_offer;
  logic                        drain_urgent;
  logic       [LOAD_PIPES-1:0] tag_read;
  pipe_e3_t   [LOAD_PIPES-1:0] e3;
  logic       [LOAD_PIPES-1:0] load_line;
  logic                        fill_start;
  logic       [           1:0] fill_way;
  logic                        holdoff_start;
  logic                        holdoff_end;
  logic                        victim_new;
  logic                        victim_line;
  logic                        install_valid;
  logic                        install_line;
  mesi_e                       install_state;
  logic                        snoop_new;
  logic                        snoop_invalid;
  logic                        snoop_line;
  logic                        snoop_spend;
  logic                        snoop_again;
  logic                        check_new;
  logic                        check_line;
  logic                        atomic_new;
  coh_op_e                     atomic_op;
  logic                        atomic_line;
  logic                        lock_end;

  formal_write_bound #(
    .NUM_WAYS(4)
  ) u_harness (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .model_i        (model),
    .entry_new_i    (entry_new),
    .entry_line_i   (entry_line),
    .entry_word_i   (entry_word),
    .entry_full_i   (entry_full),
    .entry_offer_i  (entry_offer),
    .drain_urgent_i (drain_urgent),
    .tag_read_i     (tag_read),
    .e3_i           (e3),
    .load_line_i    (load_line),
    .fill_start_i   (fill_start),
    .fill_way_i     (fill_way),
    .holdoff_start_i(holdoff_start),
    .holdoff_end_i  (holdoff_end),
    .victim_new_i   (victim_new),
    .victim_line_i  (victim_line),
    .install_valid_i(install_valid),
    .install_line_i (install_line),
    .install_state_i(install_state),
    .snoop_new_i    (snoop_new),
    .snoop_invalid_i(snoop_invalid),
    .snoop_line_i   (snoop_line),
    .snoop_spend_i  (snoop_spend),
    .snoop_again_i  (snoop_again),
    .check_new_i    (check_new),
    .check_line_i   (check_line),
    .atomic_new_i   (atomic_new),
    .atomic_op_i    (atomic_op),
    .atomic_line_i  (atomic_line),
    .lock_end_i     (lock_end)
  );

  // Drive every choice between clock edges
  always @(negedge clk) begin
    entry_new    = chance(60);
    entry_line   = 1'($urandom);
    entry_word   = LINE_WORDS'($urandom);
    entry_full   = LINE_WORDS'($urandom);
    entry_offer  = chance(70);
    drain_urgent = chance(10);
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      tag_read[pipe]      = chance(load_rate);
      e3[pipe]            = '0;
      e3[pipe].req.valid  = chance(load_rate);
      e3[pipe].req.mtype  = MOP_LOAD;
      e3[pipe].req.size   = mem_size_e'($urandom_range(0, 3));
      e3[pipe].req.lq_ptr = lq_ptr_t'($urandom);
      e3[pipe].req.mask   = byte_mask_t'($urandom);
      e3[pipe].pa         = paddr_t'({$urandom, $urandom}) & paddr_t'('h38);
      e3[pipe].cacheable  = 1'b1;
      load_line[pipe]     = 1'($urandom);
    end
    fill_start    = chance(fill_rate);
    fill_way      = 2'($urandom);
    holdoff_start = chance(5);
    holdoff_end   = chance(10);
    victim_new    = chance(10);
    victim_line   = 1'($urandom);
    install_valid = chance(30);
    install_line  = 1'($urandom);
    install_state = chance(85) ? mesi_e'($urandom_range(int'(MESI_E), int'(MESI_M))) : MESI_S;
    snoop_new     = chance(snoop_rate);
    snoop_invalid = chance(50);
    snoop_line    = chance(70) ? u_harness.entry_line_q : 1'($urandom);
    snoop_spend   = chance(20);
    snoop_again   = chance(50);
    check_new     = chance(coh_rate);
    check_line    = 1'($urandom);
    atomic_new    = chance(coh_rate / 4);
    atomic_op     = chance(70) ? COH_ATOMIC : COH_LOOKUP;
    atomic_line   = 1'($urandom);
    lock_end      = chance(30);
  end

  // Count the cases that the assertions must have met
  int unsigned first_words = 0;
  int unsigned younger_starts = 0;
  int unsigned longest_write = 0;
  int unsigned write_cycles = 0;
  int unsigned forced_back = 0;
  int unsigned forced_after_back = 0;
  int unsigned holdoff_writes = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_harness.first_word) begin
        first_words++;
        if (u_harness.next_starts) younger_starts++;
        write_cycles = 0;
      end else if (u_harness.under_way) begin
        write_cycles++;
        if (write_cycles > longest_write) longest_write = write_cycles;
      end
      if (u_harness.forced_back) forced_back++;
      if (u_harness.snoop_answer && !u_harness.rsp.retry && u_harness.snoop_forced_q
          && u_harness.back_once_q) begin
        forced_after_back++;
      end
      if (u_harness.under_way && u_harness.before_holdoff_q && u_harness.holdoff_q)
        holdoff_writes++;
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
    model = $test$plusargs("tso") ? MODEL_TSO : MODEL_RVWMO;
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
    check_seen("store buffer entries started", first_words);
    if (model == MODEL_TSO) begin
      check_seen("younger entries started behind the older one", younger_starts);
    end
    check_seen("forced lookups sent back", forced_back);
    check_seen("forced lookups served after one was sent back", forced_after_back);
    check_seen("writes under way in a hold-off", holdoff_writes);
    $display("[%0d] longest write under way %0d cycles after its first word", cycle, longest_write);

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d corner cases not reached", failures);
    end
    $finish;
  end

endmodule
