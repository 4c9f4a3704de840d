// Reset from X of the configuration controller netlist
`timescale 1ns / 1ps

module tb_reset_sfl_cfg;

  localparam int RESET_CYCLES = 5;
  localparam int CHECK_CYCLES = 32;
  localparam real HALF_PERIOD = 1.302;

  logic clk = 1'b0;
  logic rst_n = 1'bx;
  int   unknown_cycles = 0;

  always #(HALF_PERIOD) clk = ~clk;

  // Hold every valid, request and count at idle, and every data input at X,
  // so that an X on a data bus that reaches a control output is caught
  sfl_cfg_netlist dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .cfg_req_valid_i  (1'b0),
    .cfg_req_ready_o  (),
    .cfg_req_i        ('x),
    .cfg_rsp_valid_o  (),
    .cfg_rsp_rdata_o  (),
    .apply_req_i      (1'b0),
    .apply_ack_o      (),
    .apply_status_o   (),
    .active_cfg_o     (),
    .dispatch_stop_o  (),
    .lq_count_i       ('0),
    .sq_count_i       ('0),
    .sb_empty_i       (1'b1),
    .mshr_busy_count_i('0),
    .flush_req_valid_o(),
    .flush_req_ready_i(1'b0),
    .flush_req_o      (),
    .coh_rsp_valid_i  (1'b0),
    .coh_rsp_i        ('x),
    .release_credit_i ('0),
    .amo_req_valid_i  (1'b0),
    .flush_pending_o  ()
  );

  // Check the control outputs
  task automatic check_controls(input int cycle);
    int unknown = 0;
    if ($isunknown(dut.cfg_req_ready_o)) begin
      $display("gate: cycle %0d cfg_req_ready_o is %b", cycle, dut.cfg_req_ready_o);
      unknown++;
    end
    if ($isunknown(dut.cfg_rsp_valid_o)) begin
      $display("gate: cycle %0d cfg_rsp_valid_o is %b", cycle, dut.cfg_rsp_valid_o);
      unknown++;
    end
    if ($isunknown(dut.apply_ack_o)) begin
      $display("gate: cycle %0d apply_ack_o is %b", cycle, dut.apply_ack_o);
      unknown++;
    end
    if ($isunknown(dut.apply_status_o)) begin
      $display("gate: cycle %0d apply_status_o is %b", cycle, dut.apply_status_o);
      unknown++;
    end
    if ($isunknown(dut.active_cfg_o)) begin
      $display("gate: cycle %0d active_cfg_o is %b", cycle, dut.active_cfg_o);
      unknown++;
    end
    if ($isunknown(dut.dispatch_stop_o)) begin
      $display("gate: cycle %0d dispatch_stop_o is %b", cycle, dut.dispatch_stop_o);
      unknown++;
    end
    if ($isunknown(dut.flush_req_valid_o)) begin
      $display("gate: cycle %0d flush_req_valid_o is %b", cycle, dut.flush_req_valid_o);
      unknown++;
    end
    if ($isunknown(dut.flush_pending_o)) begin
      $display("gate: cycle %0d flush_pending_o is %b", cycle, dut.flush_pending_o);
      unknown++;
    end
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

    // Report the data outputs, which their valid qualifies
    $display("gate: cfg_rsp_rdata_o has %0d unknown bits while cfg_rsp_valid_o is %b",
             unknown_bits(dut.cfg_rsp_rdata_o, $bits(dut.cfg_rsp_rdata_o)), dut.cfg_rsp_valid_o);
    $display("gate: flush_req_o has %0d unknown bits while flush_req_valid_o is %b", unknown_bits(
             dut.flush_req_o, $bits(dut.flush_req_o)), dut.flush_req_valid_o);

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
