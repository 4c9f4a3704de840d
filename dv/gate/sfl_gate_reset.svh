// Reset from X check, shared by the unit benches

`ifndef SFL_GATE_CHECK_CYCLES
`define SFL_GATE_CHECK_CYCLES 32
`endif

  localparam int RESET_CYCLES = 5;
  localparam int CHECK_CYCLES = `SFL_GATE_CHECK_CYCLES;
  localparam real HALF_PERIOD = 1.302;

  logic clk = 1'b0;
  logic rst_n = 1'bx;
  int   unknown_cycles = 0;
  int   check_cycle = -1;

  always #(HALF_PERIOD) clk = ~clk;

  localparam int unsigned MAX_WIDTH = 2048;

  // Check one control output
  function automatic int check_control(input string name, input logic [MAX_WIDTH-1:0] value, input int cycle);
    if (!$isunknown(value)) return 0;
    $display("gate: cycle %0d %s is unknown", cycle, name);
    return 1;
  endfunction

  // Count the unknown bits of a data output
  function automatic int unknown_bits(input logic [MAX_WIDTH-1:0] value, input int width);
    int count = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) count++;
    end
    return count;
  endfunction

  // Report a data output beside the valid that qualifies it
  task automatic report_data(input string name, input logic [MAX_WIDTH-1:0] value, input int width,
                             input string valid_name, input logic valid);
    if (width > MAX_WIDTH) begin
      $display("gate: %s is %0d bits wide, more than the %0d that the bench reads", name, width, MAX_WIDTH);
      unknown_cycles++;
    end
    $display("gate: %s has %0d unknown bits while %s is %b", name, unknown_bits(value, width), valid_name, valid);
  endtask

  // Build an idle payload array, X but for the leading valid bit of each element
  function automatic logic [MAX_WIDTH-1:0] idle_payload(input int count, input int width);
    logic [MAX_WIDTH-1:0] value = 'x;
    for (int element = 0; element < count; element++) value[element*width+width-1] = 1'b0;
    return value;
  endfunction

  // Gather the leading valid bit of each element of a payload array
  function automatic logic [63:0] lead_bits(input logic [MAX_WIDTH-1:0] value, input int count, input int width);
    logic [63:0] bits = '0;
    for (int element = 0; element < count; element++) bits[element] = value[element*width+width-1];
    return bits;
  endfunction

  initial begin
    // Start with every flop and the reset at X, then assert the reset
    $display("gate: starting from X");
    #(3 * HALF_PERIOD);
    rst_n = 1'b0;
    $display("gate: reset asserted for %0d cycles", RESET_CYCLES);
    repeat (RESET_CYCLES) @(negedge clk);

    // Release the reset away from the rising edge
    rst_n = 1'b1;
    $display("gate: reset released at %0t", $time);
    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      check_cycle = cycle;
      if (check_controls(cycle) != 0) unknown_cycles++;
      @(negedge clk);
    end

    // Report the data outputs and the result
    report_outputs();
    if (unknown_cycles == 0) begin
      $display("gate: every control output known for %0d cycles after reset", CHECK_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("gate: a control output was unknown or wrong in %0d of %0d cycles", unknown_cycles, CHECK_CYCLES);
      $display("TEST FAILED");
    end
    $finish;
  end
