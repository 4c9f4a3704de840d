// Reset from X of the dependence predictor netlist
`timescale 1ns / 1ps

module tb_reset_sfl_mdp;

  `include "sfl_gate_reset.svh"

  // Hold every valid and event at idle, the configuration at zero and every
  // data input at X
  sfl_mdp_netlist dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .active_cfg_i    ('0),
    .disp_valid_i    ('0),
    .disp_uop_i      ('x),
    .dep_o           (),
    .kill_valid_i    (1'b0),
    .kill_i          ('x),
    .sq_addr_evt_i   ('0),
    .sq_drain_evt_i  ('0),
    .train_valid_i   (1'b0),
    .train_load_pc_i ('x),
    .train_store_pc_i('x)
  );

  // One prediction per dispatch slot
  localparam int unsigned SLOTS = $bits(dut.disp_valid_i);
  localparam int unsigned DEP_W = $bits(dut.dep_o) / SLOTS;

  // Check the control outputs
  function automatic int check_controls(input int cycle);
    int unknown = 0;
    unknown += check_control("dep_o.valid", lead_bits(dut.dep_o, SLOTS, DEP_W), cycle);
    return unknown;
  endfunction

  // Report the data outputs, which their valids qualify
  task automatic report_outputs();
    report_data("dep_o", dut.dep_o, $bits(dut.dep_o), "a valid bit", |lead_bits(
                dut.dep_o, SLOTS, DEP_W));
  endtask

endmodule
