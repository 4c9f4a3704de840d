// Simulation of the snoop bound harnesses with their concurrent assertions
module tb_formal_sva_snoop;
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam int unsigned ResetCycle = Cycles / 2;
  localparam int unsigned WatchdogCycles = Cycles + 1000;
  localparam int unsigned PhaseCycles = 400;
  localparam int unsigned Harnesses = 2;

  logic        clk;
  logic        rst_n;
  int unsigned cycle = 0;
  int unsigned failures = 0;
  bit          stacked;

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

  // Bias of the current phase, in percent
  int unsigned snoop_rate;
  int unsigned retry_rate;
  int unsigned ready_rate;
  int unsigned write_rate;

  // Pick a new traffic mix
  task automatic start_phase();
    if (stacked) begin
      snoop_rate = 60;
      retry_rate = $urandom_range(70, 100);
      ready_rate = $urandom_range(60, 100);
      write_rate = $urandom_range(20, 60);
    end else begin
      snoop_rate = $urandom_range(2, 40);
      retry_rate = $urandom_range(0, 95);
      ready_rate = $urandom_range(30, 100);
      write_rate = $urandom_range(0, 30);
    end
  endtask

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Harnesses, with and without port clients outside the MSHRs
  // ---------------------------------------------------------------------------
  int unsigned snoops_answered[Harnesses];
  int unsigned forced_refused [Harnesses];
  int unsigned forced_served  [Harnesses];
  int unsigned data_answers   [Harnesses];
  int unsigned holdoff_cycles [Harnesses];
  int unsigned longest_answer [Harnesses];
  int unsigned urgent_cycles  [Harnesses];
  int unsigned atomic_locks   [Harnesses];

  for (genvar g = 0; g < Harnesses; g++) begin : g_harness
    logic              snoop_start;
    logic              snoop_invalid;
    logic        [1:0] snoop_line;
    snoop_id_t         snoop_id;
    logic              snoop_rsp_ready;
    logic              port_other;
    coh_client_e       port_other_client;
    logic              port_retry;
    logic              port_hit;
    mesi_e             port_state;
    logic        [1:0] port_line;
    way_t              port_way;
    logic              line_fill;
    logic        [1:0] write_start;
    logic        [1:0] write_line;
    logic        [2:0] write_end;

    formal_snoop_mshr #(
      .MSHR_COUNT   (4),
      .NUM_WAYS     (4),
      .OTHER_CLIENTS(g == 0)
    ) u_harness (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .snoop_start_i      (snoop_start),
      .snoop_invalid_i    (snoop_invalid),
      .snoop_line_i       (snoop_line),
      .snoop_id_i         (snoop_id),
      .snoop_rsp_ready_i  (snoop_rsp_ready),
      .port_other_i       (port_other),
      .port_other_client_i(port_other_client),
      .port_retry_i       (port_retry),
      .port_hit_i         (port_hit),
      .port_state_i       (port_state),
      .port_line_i        (port_line),
      .port_way_i         (port_way),
      .line_fill_i        (line_fill),
      .write_start_i      (write_start),
      .write_line_i       (write_line),
      .write_end_i        (write_end)
    );

    // Drive every choice between clock edges
    always @(negedge clk) begin
      snoop_start       = chance(snoop_rate);
      snoop_invalid     = chance(50);
      snoop_line        = 2'($urandom);
      snoop_id          = snoop_id_t'($urandom);
      snoop_rsp_ready   = chance(ready_rate);
      port_other        = chance(30);
      port_other_client = coh_client_e'($urandom_range(int'(COH_CLIENT_SB), int'(COH_CLIENT_AMO)));
      port_retry        = chance(retry_rate);
      port_hit          = chance(80);
      port_state        = mesi_e'($urandom);
      port_line         = 2'($urandom);
      port_way          = way_t'($urandom_range(3));
      line_fill         = chance(5);
      write_start       = {chance(write_rate), chance(write_rate)};
      write_line        = 2'($urandom);
      write_end         = {chance(50), chance(20), chance(10)};
    end

    // Count the cases that the assertions must have met
    always @(posedge clk) begin
      if (rst_n) begin
        if (u_harness.answer_last) begin
          snoops_answered[g]++;
          if (32'(u_harness.age_q[u_harness.l2_snp_rsp.id]) > longest_answer[g]) begin
            longest_answer[g] = 32'(u_harness.age_q[u_harness.l2_snp_rsp.id]);
          end
        end
        if (u_harness.take_snoop && u_harness.snoop_req.forced) begin
          if (u_harness.answer.retry) forced_refused[g]++;
          else forced_served[g]++;
        end
        if (u_harness.l2_snp_rsp_valid && u_harness.snoop_rsp_ready_i && !u_harness.l2_snp_rsp.last) begin
          data_answers[g]++;
        end
        if (u_harness.holdoff) holdoff_cycles[g]++;
        if (u_harness.snoop_urgent) urgent_cycles[g]++;
        if (u_harness.atomic_lock) atomic_locks[g]++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  `include "sfl_unit_check_seen.svh"

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) begin
      $display("seed %0d", seed);
      void'($urandom(seed));
    end
    stacked = $test$plusargs("stacked");
    if (stacked) $display("four snoops stacked on four lines, most lookups sent back");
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

    // Every harness must have reached its corner cases
    for (int g = 0; g < Harnesses; g++) begin
      string name;
      name = (g == 0) ? "shared port" : "port kept to the MSHRs";
      check_seen($sformatf("%s: snoops answered", name), snoops_answered[g]);
      check_seen($sformatf("%s: forced lookups sent back", name), forced_refused[g]);
      check_seen($sformatf("%s: forced lookups served", name), forced_served[g]);
      check_seen($sformatf("%s: answers with data", name), data_answers[g]);
      check_seen($sformatf("%s: response cycles held off", name), holdoff_cycles[g]);
      check_seen($sformatf("%s: urgent cycles", name), urgent_cycles[g]);
      if (g == 0) check_seen($sformatf("%s: atomic line locks", name), atomic_locks[g]);
      $display("[%0d] %s: longest answer time %0d cycles", cycle, name, longest_answer[g]);
    end

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d corner cases not reached", failures);
    end
    $finish;
  end

endmodule
