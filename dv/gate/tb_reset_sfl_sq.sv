// Reset from X of the store queue netlist
`timescale 1ns / 1ps

module tb_reset_sfl_sq;

  `include "sfl_gate_reset.svh"

  // Two load pipes and the store pipe
  localparam int unsigned PIPES = 3;
  localparam int unsigned LOAD_PIPES = 2;

  logic [MAX_WIDTH-1:0] e2_idle;
  logic [MAX_WIDTH-1:0] e3_idle;

  // Hold every valid, ready, event and count at idle, the configuration at
  // zero, the store buffer empty and every data input at X. The pipe payloads
  // are X but for their valid bits.
  sfl_sq_netlist dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .active_cfg_i    ('0),
    .disp_valid_i    ('0),
    .disp_uop_i      ('x),
    .sq_count_o      (),
    .info_idx_i      ('x),
    .info_o          (),
    .replay_valid_o  (),
    .replay_o        (),
    .e2_i            (e2_idle),
    .e3_i            (e3_idle),
    .fwd_o           (),
    .std_valid_i     (1'b0),
    .std_ready_o     (),
    .std_i           ('x),
    .st_done_valid_o (),
    .st_done_o       (),
    .commit_count_i  ('0),
    .kill_valid_i    (1'b0),
    .kill_i          ('x),
    .walk_done_i     ('0),
    .data_evt_o      (),
    .addr_evt_o      (),
    .drain_evt_o     (),
    .order_block_o   (),
    .commit_empty_o  (),
    .sb_empty_i      (1'b1),
    .sb_write_valid_o(),
    .sb_write_ready_i(1'b0),
    .sb_write_o      (),
    .amo_head_valid_o(),
    .amo_head_o      (),
    .amo_head_done_i (1'b0),
    .pc_read_idx_i   ('x),
    .pc_read_o       ()
  );

  localparam int unsigned E2_W = $bits(dut.e2_i) / PIPES;
  localparam int unsigned E3_W = $bits(dut.e3_i) / PIPES;
  localparam int unsigned FWD_W = $bits(dut.fwd_o) / LOAD_PIPES;
  localparam int unsigned FWD_STATUS_W = 3;

  initial begin
    e2_idle = idle_payload(PIPES, E2_W);
    e3_idle = idle_payload(PIPES, E3_W);
  end

  // Gather the forwarding status of both load pipes, which leads each result
  function automatic logic [2*FWD_STATUS_W-1:0] fwd_status();
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      fwd_status[pipe*FWD_STATUS_W+:FWD_STATUS_W] = dut.fwd_o[pipe*FWD_W+FWD_W-FWD_STATUS_W+:FWD_STATUS_W];
    end
  endfunction

  // Check the control outputs
  function automatic int check_controls(input int cycle);
    int unknown = 0;
    unknown += check_control("sq_count_o", dut.sq_count_o, cycle);
    unknown += check_control("replay_valid_o", dut.replay_valid_o, cycle);
    unknown += check_control("fwd_o.status", fwd_status(), cycle);
    unknown += check_control("std_ready_o", dut.std_ready_o, cycle);
    unknown += check_control("st_done_valid_o", dut.st_done_valid_o, cycle);
    unknown += check_control(
        "data_evt_o.valid", lead_bits(dut.data_evt_o, 1, $bits(dut.data_evt_o)), cycle
    );
    unknown += check_control(
        "addr_evt_o.valid", lead_bits(dut.addr_evt_o, 1, $bits(dut.addr_evt_o)), cycle
    );
    unknown += check_control(
        "drain_evt_o.valid", lead_bits(dut.drain_evt_o, 1, $bits(dut.drain_evt_o)), cycle
    );
    unknown += check_control(
        "order_block_o.valid", lead_bits(dut.order_block_o, 1, $bits(dut.order_block_o)), cycle
    );
    unknown += check_control("commit_empty_o", dut.commit_empty_o, cycle);
    unknown += check_control("sb_write_valid_o", dut.sb_write_valid_o, cycle);
    unknown += check_control("amo_head_valid_o", dut.amo_head_valid_o, cycle);
    return unknown;
  endfunction

  // Report the data outputs, which their valids qualify
  task automatic report_outputs();
    report_data("info_o", dut.info_o, $bits(dut.info_o), "a known info_idx_i", 1'b0);
    report_data("replay_o", dut.replay_o, $bits(dut.replay_o), "replay_valid_o",
                dut.replay_valid_o);
    report_data("fwd_o", dut.fwd_o, $bits(dut.fwd_o), "a status other than none", |fwd_status());
    report_data("st_done_o", dut.st_done_o, $bits(dut.st_done_o), "st_done_valid_o",
                dut.st_done_valid_o);
    report_data("sb_write_o", dut.sb_write_o, $bits(dut.sb_write_o), "sb_write_valid_o",
                dut.sb_write_valid_o);
    report_data("amo_head_o", dut.amo_head_o, $bits(dut.amo_head_o), "amo_head_valid_o",
                dut.amo_head_valid_o);
    report_data("pc_read_o", dut.pc_read_o, $bits(dut.pc_read_o), "a known pc_read_idx_i", 1'b0);
  endtask

endmodule
