// Reset from X of the DTLB netlist
`timescale 1ns / 1ps

module tb_reset_sfl_dtlb;

  `include "sfl_gate_reset.svh"

  // Two load pipes and the store pipe
  localparam int unsigned PIPES = 3;

  logic [MAX_WIDTH-1:0] e2_idle;

  // Hold every valid and ready at idle, the translation, PMP and PMA settings
  // at zero, the queues empty and every data input at X. The E2 payloads are
  // X but for their valid bits.
  sfl_dtlb_netlist dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .xlate_cfg_i      ('0),
    .pmp_cfg_i        ('0),
    .pmp_addr_i       ('x),
    .pma_i            ('0),
    .sfence_valid_i   (1'b0),
    .sfence_ready_o   (),
    .sfence_i         ('x),
    .sq_commit_empty_i(1'b1),
    .sb_empty_i       (1'b1),
    .rob_head_i       ('x),
    .kill_valid_i     (1'b0),
    .kill_i           ('x),
    .e2_i             (e2_idle),
    .e3_o             (),
    .walk_req_valid_o (),
    .walk_req_ready_i (1'b0),
    .walk_req_o       (),
    .walk_fill_valid_i(1'b0),
    .walk_fill_ready_o(),
    .walk_fill_i      ('x),
    .walk_done_o      ()
  );

  localparam int unsigned E2_W = $bits(dut.e2_i) / PIPES;
  localparam int unsigned E3_W = $bits(dut.e3_o) / PIPES;

  initial e2_idle = idle_payload(PIPES, E2_W);

  // Check the control outputs
  function automatic int check_controls(input int cycle);
    int unknown = 0;
    unknown += check_control("sfence_ready_o", dut.sfence_ready_o, cycle);
    unknown += check_control("e3_o.req.valid", lead_bits(dut.e3_o, PIPES, E3_W), cycle);
    unknown += check_control("walk_req_valid_o", dut.walk_req_valid_o, cycle);
    unknown += check_control("walk_fill_ready_o", dut.walk_fill_ready_o, cycle);
    unknown += check_control(
        "walk_done_o.valid", lead_bits(dut.walk_done_o, 1, $bits(dut.walk_done_o)), cycle
    );
    return unknown;
  endfunction

  // Report the data outputs, which their valids qualify
  task automatic report_outputs();
    report_data("e3_o", dut.e3_o, $bits(dut.e3_o), "a valid bit", |lead_bits(dut.e3_o, PIPES, E3_W
                ));
    report_data("walk_req_o", dut.walk_req_o, $bits(dut.walk_req_o), "walk_req_valid_o",
                dut.walk_req_valid_o);
    report_data("walk_done_o", dut.walk_done_o, $bits(dut.walk_done_o), "its valid", lead_bits(
                dut.walk_done_o, 1, $bits(dut.walk_done_o)) != 0);
  endtask

endmodule
