// Reset from X of the store buffer netlist
`timescale 1ns / 1ps

module tb_reset_sfl_sb;

  `include "sfl_gate_reset.svh"

  // Two load pipes and the store pipe
  localparam int unsigned PIPES = 3;
  localparam int unsigned LOAD_PIPES = 2;

  logic [MAX_WIDTH-1:0] e2_idle;
  logic [MAX_WIDTH-1:0] e3_idle;

  // Hold every valid, ready, event and accept at idle, the configuration at
  // zero and every data input at X. The pipe payloads are X but for their
  // valid bits.
  sfl_sb_netlist dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .active_cfg_i    ('0),
    .write_valid_i   (1'b0),
    .write_ready_o   (),
    .write_i         ('x),
    .e2_i            (e2_idle),
    .e3_i            (e3_idle),
    .fwd_o           (),
    .own_req_valid_o (),
    .own_req_ready_i (1'b0),
    .own_req_o       (),
    .coh_rsp_valid_i (1'b0),
    .coh_rsp_i       ('x),
    .own_miss_valid_o(),
    .own_miss_req_o  (),
    .own_miss_rsp_i  ('0),
    .fill_done_i     ('0),
    .fill_error_i    (1'b0),
    .line_lost_i     ('0),
    .drain_wait_i    (1'b0),
    .drain_o         (),
    .drain_accept_i  ('0),
    .cbo_valid_o     (),
    .cbo_o           (),
    .cbo_done_i      (1'b0),
    .release_evt_o   (),
    .busy_line_o     (),
    .empty_o         ()
  );

  localparam int unsigned E2_W = $bits(dut.e2_i) / PIPES;
  localparam int unsigned E3_W = $bits(dut.e3_i) / PIPES;
  localparam int unsigned FWD_W = $bits(dut.fwd_o) / LOAD_PIPES;
  localparam int unsigned BANKS = $bits(dut.drain_accept_i);
  localparam int unsigned DRAIN_WORD_W = ($bits(dut.drain_o) - 2) / BANKS;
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

  // Check the control outputs. The drain offer leads with its urgent and
  // in-order bits, and each bank's word with its valid bit.
  function automatic int check_controls(input int cycle);
    int unknown = 0;
    unknown += check_control("write_ready_o", dut.write_ready_o, cycle);
    unknown += check_control("fwd_o.status", fwd_status(), cycle);
    unknown += check_control("own_req_valid_o", dut.own_req_valid_o, cycle);
    unknown += check_control("own_miss_valid_o", dut.own_miss_valid_o, cycle);
    unknown += check_control("drain_o.urgent", dut.drain_o[$bits(dut.drain_o)-1], cycle);
    unknown += check_control("drain_o.in_order", dut.drain_o[$bits(dut.drain_o)-2], cycle);
    unknown += check_control(
        "drain_o.word.valid", lead_bits(dut.drain_o, BANKS, DRAIN_WORD_W), cycle
    );
    unknown += check_control("cbo_valid_o", dut.cbo_valid_o, cycle);
    unknown += check_control(
        "release_evt_o.valid", lead_bits(dut.release_evt_o, 1, $bits(dut.release_evt_o)), cycle
    );
    unknown += check_control(
        "busy_line_o.valid", lead_bits(dut.busy_line_o, 1, $bits(dut.busy_line_o)), cycle
    );
    unknown += check_control("empty_o", dut.empty_o, cycle);
    return unknown;
  endfunction

  // Report the data outputs, which their valids qualify
  task automatic report_outputs();
    report_data("fwd_o", dut.fwd_o, $bits(dut.fwd_o), "a status other than none", |fwd_status());
    report_data("own_req_o", dut.own_req_o, $bits(dut.own_req_o), "own_req_valid_o",
                dut.own_req_valid_o);
    report_data("own_miss_req_o", dut.own_miss_req_o, $bits(dut.own_miss_req_o), "own_miss_valid_o",
                dut.own_miss_valid_o);
    report_data("drain_o", dut.drain_o, $bits(dut.drain_o), "a word valid", |lead_bits(
                dut.drain_o, BANKS, DRAIN_WORD_W));
    report_data("cbo_o", dut.cbo_o, $bits(dut.cbo_o), "cbo_valid_o", dut.cbo_valid_o);
    report_data("busy_line_o", dut.busy_line_o, $bits(dut.busy_line_o), "its valid", lead_bits(
                dut.busy_line_o, 1, $bits(dut.busy_line_o)) != 0);
  endtask

endmodule
