// Reset from X of the atomics unit netlist
`timescale 1ns / 1ps

module tb_reset_sfl_amo;

  `include "sfl_gate_reset.svh"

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

  // Check the control outputs
  function automatic int check_controls(input int cycle);
    int unknown = 0;
    unknown += check_control("head_done_o", dut.head_done_o, cycle);
    unknown += check_control("amo_done_valid_o", dut.amo_done_valid_o, cycle);
    unknown += check_control("coh_req_valid_o", dut.coh_req_valid_o, cycle);
    unknown += check_control("miss_valid_o", dut.miss_valid_o, cycle);
    unknown += check_control("word_wr_o.valid", word_wr_valid, cycle);
    unknown += check_control("cbo_done_o", dut.cbo_done_o, cycle);
    unknown += check_control("busy_line_o.valid", busy_line_valid, cycle);
    unknown += check_control("lock_o", dut.lock_o, cycle);
    return unknown;
  endfunction

  // Report the data outputs, which their valids qualify
  task automatic report_outputs();
    report_data("amo_done_o", dut.amo_done_o, $bits(dut.amo_done_o), "amo_done_valid_o", dut.amo_done_valid_o);
    report_data("coh_req_o", dut.coh_req_o, $bits(dut.coh_req_o), "coh_req_valid_o", dut.coh_req_valid_o);
    report_data("miss_req_o", dut.miss_req_o, $bits(dut.miss_req_o), "miss_valid_o", dut.miss_valid_o);
    report_data("word_wr_o", dut.word_wr_o, $bits(dut.word_wr_o), "its valid", word_wr_valid);
    report_data("busy_line_o", dut.busy_line_o, $bits(dut.busy_line_o), "its valid", busy_line_valid);
  endtask

endmodule
