// Reset from X of the atomics unit netlist
`timescale 1ns / 1ps

module tb_reset_sfl_amo;

  localparam int RESET_CYCLES = 5;
  localparam int CHECK_CYCLES = 32;
  localparam real HALF_PERIOD = 1.302;

  logic clk = 1'b0;
  logic rst_n = 1'bx;
  int   unknown_cycles = 0;

  always #(HALF_PERIOD) clk = ~clk;

  // Hold every valid, ready and event at idle, the configuration at zero and
  // every data input at X, so that an X on a data bus that reaches a control
  // output is caught
  sfl_amo_netlist dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .active_cfg_i    ('0),
    .kill_valid_i    (1'b0),
    .kill_i          ('x),
    .head_valid_i    (1'b0),
    .head_i          ('x),
    .head_done_o     (),
    .sb_empty_i      (1'b1),
    .amo_done_valid_o(),
    .amo_done_o      (),
    .coh_req_valid_o (),
    .coh_req_ready_i (1'b0),
    .coh_req_o       (),
    .coh_rsp_valid_i (1'b0),
    .coh_rsp_i       ('x),
    .release_space_i (1'b0),
    .miss_valid_o    (),
    .miss_req_o      (),
    .miss_rsp_i      ('0),
    .fill_done_i     ('0),
    .fill_error_i    (1'b0),
    .line_lost_i     ('0),
    .word_wr_ready_i (1'b0),
    .word_wr_o       (),
    .cbo_valid_i     (1'b0),
    .cbo_i           ('x),
    .cbo_done_o      (),
    .busy_line_o     (),
    .lock_o          ()
  );

  // Name the valid bits, which lead their packed structs
  wire word_wr_valid = dut.word_wr_o[$bits(dut.word_wr_o)-1];
  wire busy_line_valid = dut.busy_line_o[$bits(dut.busy_line_o)-1];

  // Check one control output
  function automatic int check_control(input string name, input logic value, input int cycle);
    if (!$isunknown(value)) return 0;
    $display("gate: cycle %0d %s is %b", cycle, name, value);
    return 1;
  endfunction

  // Check the control outputs
  task automatic check_controls(input int cycle);
    int unknown = 0;
    unknown += check_control("head_done_o", dut.head_done_o, cycle);
    unknown += check_control("amo_done_valid_o", dut.amo_done_valid_o, cycle);
    unknown += check_control("coh_req_valid_o", dut.coh_req_valid_o, cycle);
    unknown += check_control("miss_valid_o", dut.miss_valid_o, cycle);
    unknown += check_control("word_wr_o.valid", word_wr_valid, cycle);
    unknown += check_control("cbo_done_o", dut.cbo_done_o, cycle);
    unknown += check_control("busy_line_o.valid", busy_line_valid, cycle);
    unknown += check_control("lock_o", dut.lock_o, cycle);
    if (unknown != 0) unknown_cycles++;
  endtask

  // Count the unknown bits of a data output
  function automatic int unknown_bits(input logic [1023:0] value, input int width);
    int count = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if ($isunknown(value[bit_index])) count++;
    end
    return count;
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
      check_controls(cycle);
      @(negedge clk);
    end

    // Report the data outputs, which their valids qualify
    $display("gate: amo_done_o has %0d unknown bits while amo_done_valid_o is %b", unknown_bits(
             dut.amo_done_o, $bits(dut.amo_done_o)), dut.amo_done_valid_o);
    $display("gate: coh_req_o has %0d unknown bits while coh_req_valid_o is %b", unknown_bits(
             dut.coh_req_o, $bits(dut.coh_req_o)), dut.coh_req_valid_o);
    $display("gate: miss_req_o has %0d unknown bits while miss_valid_o is %b", unknown_bits(
             dut.miss_req_o, $bits(dut.miss_req_o)), dut.miss_valid_o);
    $display("gate: word_wr_o has %0d unknown bits while its valid is %b", unknown_bits(
             dut.word_wr_o, $bits(dut.word_wr_o)), word_wr_valid);
    $display("gate: busy_line_o has %0d unknown bits while its valid is %b", unknown_bits(
             dut.busy_line_o, $bits(dut.busy_line_o)), busy_line_valid);

    if (unknown_cycles == 0) begin
      $display("gate: every control output known for %0d cycles after reset", CHECK_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("gate: a control output was unknown in %0d of %0d cycles", unknown_cycles,
               CHECK_CYCLES);
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
