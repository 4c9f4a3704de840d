// Reset from X of the AGU netlist
`timescale 1ns / 1ps

module tb_reset_sfl_agu;

  `include "sfl_gate_reset.svh"

  // Hold every valid, stop and count at idle, the configuration at zero and
  // every data input at X, so that an X on a data bus that reaches a control
  // output is caught
  sfl_agu_netlist dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .active_cfg_i     ('0),
    .dispatch_stop_i  (1'b0),
    .dispatch_valid_i ('0),
    .dispatch_uop_i   ('x),
    .dispatch_ready_o (),
    .disp_valid_o     (),
    .disp_uop_o       (),
    .lq_count_i       ('0),
    .sq_count_i       ('0),
    .kill_valid_i     (1'b0),
    .kill_i           ('x),
    .ld_issue_valid_i ('0),
    .ld_issue_ready_o (),
    .ld_issue_i       ('x),
    .st_issue_valid_i (1'b0),
    .st_issue_ready_o (),
    .st_issue_i       ('x),
    .lq_replay_valid_i('0),
    .lq_replay_i      ('x),
    .sq_replay_valid_i(1'b0),
    .sq_replay_i      ('x),
    .lq_info_idx_o    (),
    .lq_info_i        ('x),
    .sq_info_idx_o    (),
    .sq_info_i        ('x),
    .tag_rd_valid_o   (),
    .tag_rd_index_o   (),
    .e2_o             ()
  );

  // Name the valid bits of the E2 payloads, which lead their packed structs
  localparam int unsigned E2_PIPES = $bits(dut.ld_issue_ready_o) + 1;
  localparam int unsigned E2_W = $bits(dut.e2_o) / E2_PIPES;

  logic [E2_PIPES-1:0] e2_valid;

  always_comb begin
    for (int pipe = 0; pipe < E2_PIPES; pipe++) e2_valid[pipe] = dut.e2_o[pipe*E2_W+E2_W-1];
  end

  // Check the control outputs
  function automatic int check_controls(input int cycle);
    int unknown = 0;
    unknown += check_control("dispatch_ready_o", dut.dispatch_ready_o, cycle);
    unknown += check_control("disp_valid_o", dut.disp_valid_o, cycle);
    unknown += check_control("ld_issue_ready_o", dut.ld_issue_ready_o, cycle);
    unknown += check_control("st_issue_ready_o", dut.st_issue_ready_o, cycle);
    unknown += check_control("tag_rd_valid_o", dut.tag_rd_valid_o, cycle);
    unknown += check_control("e2_o.valid", e2_valid, cycle);
    return unknown;
  endfunction

  // Report the data outputs, which their valids qualify
  task automatic report_outputs();
    report_data("disp_uop_o", dut.disp_uop_o, $bits(dut.disp_uop_o), "disp_valid_o", |dut.disp_valid_o);
    report_data("tag_rd_index_o", dut.tag_rd_index_o, $bits(dut.tag_rd_index_o), "tag_rd_valid_o",
                |dut.tag_rd_valid_o);
    report_data("e2_o", dut.e2_o, $bits(dut.e2_o), "a valid bit", |e2_valid);
    report_data("lq_info_idx_o", dut.lq_info_idx_o, $bits(dut.lq_info_idx_o), "ld_issue_valid_i", 1'b0);
    report_data("sq_info_idx_o", dut.sq_info_idx_o, $bits(dut.sq_info_idx_o), "st_issue_valid_i", 1'b0);
  endtask

endmodule
