// Reset from X of the load queue netlist
`timescale 1ns / 1ps

module tb_reset_sfl_lq;

  `include "sfl_gate_reset.svh"

  // Two load pipes and the store pipe
  localparam int unsigned PIPES = 3;
  localparam int unsigned LOAD_PIPES = 2;

  logic [MAX_WIDTH-1:0] e2_idle;
  logic [MAX_WIDTH-1:0] e3_idle;
  logic [MAX_WIDTH-1:0] result_idle;

  // Hold every valid, event and count at idle, the retire pointer and the
  // configuration at zero and every data input at X. The pipe payloads are X
  // but for their valid bits.
  sfl_lq_netlist dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .active_cfg_i      ('0),
    .disp_valid_i      ('0),
    .disp_uop_i        ('x),
    .mdp_dep_i         ('0),
    .lq_count_o        (),
    .info_idx_i        ('x),
    .info_o            (),
    .replay_valid_o    (),
    .replay_o          (),
    .e2_i              (e2_idle),
    .e3_i              (e3_idle),
    .ld_result_i       (result_idle),
    .split_data_o      (),
    .prefetch_write_o  (),
    .line_lost_i       ('0),
    .fill_done_i       ('0),
    .fill_error_i      (1'b0),
    .mshr_free_i       (1'b0),
    .sq_data_evt_i     ('0),
    .sq_addr_evt_i     ('0),
    .sq_drain_evt_i    ('0),
    .amo_free_i        ('0),
    .sq_order_block_i  ('0),
    .sb_release_evt_i  ('0),
    .walk_done_i       ('0),
    .retire_ptr_i      ('0),
    .kill_valid_i      (1'b0),
    .kill_i            ('x),
    .violation_valid_o (),
    .violation_rob_o   (),
    .mdp_train_valid_o (),
    .mdp_train_pc_o    (),
    .mdp_train_sq_idx_o()
  );

  localparam int unsigned E2_W = $bits(dut.e2_i) / PIPES;
  localparam int unsigned E3_W = $bits(dut.e3_i) / PIPES;
  localparam int unsigned RESULT_W = $bits(dut.ld_result_i) / LOAD_PIPES;

  initial begin
    e2_idle = idle_payload(PIPES, E2_W);
    e3_idle = idle_payload(PIPES, E3_W);
    result_idle = idle_payload(LOAD_PIPES, RESULT_W);
  end

  // Check the control outputs. prefetch_write_o is the bit of the entry that
  // the op in E3 names, so it is data and follows the X index of an idle op.
  function automatic int check_controls(input int cycle);
    int unknown = 0;
    unknown += check_control("lq_count_o", dut.lq_count_o, cycle);
    unknown += check_control("replay_valid_o", dut.replay_valid_o, cycle);
    unknown += check_control("violation_valid_o", dut.violation_valid_o, cycle);
    unknown += check_control("mdp_train_valid_o", dut.mdp_train_valid_o, cycle);
    return unknown;
  endfunction

  // Report the data outputs, which their valids qualify
  task automatic report_outputs();
    report_data("info_o", dut.info_o, $bits(dut.info_o), "a known info_idx_i", 1'b0);
    report_data("replay_o", dut.replay_o, $bits(dut.replay_o), "replay_valid_o",
                |dut.replay_valid_o);
    report_data("prefetch_write_o", dut.prefetch_write_o, $bits(dut.prefetch_write_o),
                "an E3 valid", |lead_bits(dut.e3_i, PIPES, E3_W));
    report_data("split_data_o", dut.split_data_o, $bits(dut.split_data_o), "any result valid",
                1'b0);
    report_data("violation_rob_o", dut.violation_rob_o, $bits(dut.violation_rob_o),
                "violation_valid_o", dut.violation_valid_o);
    report_data("mdp_train_pc_o", dut.mdp_train_pc_o, $bits(dut.mdp_train_pc_o),
                "mdp_train_valid_o", dut.mdp_train_valid_o);
    report_data("mdp_train_sq_idx_o", dut.mdp_train_sq_idx_o, $bits(dut.mdp_train_sq_idx_o),
                "mdp_train_valid_o", dut.mdp_train_valid_o);
  endtask

endmodule
