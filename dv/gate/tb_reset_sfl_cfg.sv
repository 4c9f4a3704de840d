// Reset from X of the configuration controller netlist
`timescale 1ns / 1ps

module tb_reset_sfl_cfg;

  `include "sfl_gate_reset.svh"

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
  function automatic int check_controls(input int cycle);
    int unknown = 0;
    unknown += check_control("cfg_req_ready_o", dut.cfg_req_ready_o, cycle);
    unknown += check_control("cfg_rsp_valid_o", dut.cfg_rsp_valid_o, cycle);
    unknown += check_control("apply_ack_o", dut.apply_ack_o, cycle);
    unknown += check_control("apply_status_o", dut.apply_status_o, cycle);
    unknown += check_control("active_cfg_o", dut.active_cfg_o, cycle);
    unknown += check_control("dispatch_stop_o", dut.dispatch_stop_o, cycle);
    unknown += check_control("flush_req_valid_o", dut.flush_req_valid_o, cycle);
    unknown += check_control("flush_pending_o", dut.flush_pending_o, cycle);
    return unknown;
  endfunction

  // Report the data outputs, which their valid qualifies
  task automatic report_outputs();
    report_data("cfg_rsp_rdata_o", dut.cfg_rsp_rdata_o, $bits(dut.cfg_rsp_rdata_o), "cfg_rsp_valid_o",
                dut.cfg_rsp_valid_o);
    report_data("flush_req_o", dut.flush_req_o, $bits(dut.flush_req_o), "flush_req_valid_o", dut.flush_req_valid_o);
  endtask

endmodule
