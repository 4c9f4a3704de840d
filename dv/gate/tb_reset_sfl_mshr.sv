// Reset from X of the MSHR netlist
`timescale 1ns / 1ps

module tb_reset_sfl_mshr;

  `include "sfl_gate_reset.svh"

  // Hold every valid, ready, event and count at idle, the configuration at
  // zero and every data input at X
  sfl_mshr_netlist dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .active_cfg_i      ('0),
    .miss_valid_i      ('0),
    .miss_req_i        ('x),
    .miss_rsp_o        (),
    .own_miss_valid_i  (1'b0),
    .own_miss_req_i    ('x),
    .own_miss_rsp_o    (),
    .amo_miss_valid_i  (1'b0),
    .amo_miss_req_i    ('x),
    .amo_miss_rsp_o    (),
    .victim_set_o      (),
    .victim_exclude_o  (),
    .victim_way_i      ('x),
    .victim_found_i    (1'b0),
    .line_write_i      ('0),
    .snoop_req_valid_o (),
    .snoop_req_ready_i (1'b0),
    .snoop_req_o       (),
    .snoop_urgent_o    (),
    .snoop_wait_o      (),
    .snoop_stop_o      (),
    .writing_i         ('0),
    .victim_req_valid_o(),
    .victim_req_ready_i(1'b0),
    .victim_req_o      (),
    .coh_rsp_valid_i   (1'b0),
    .coh_rsp_i         ('x),
    .fill_wr_valid_o   (),
    .fill_wr_o         (),
    .install_valid_o   (),
    .install_o         (),
    .fill_done_o       (),
    .fill_error_o      (),
    .mshr_free_o       (),
    .busy_count_o      (),
    .l2_req_valid_o    (),
    .l2_req_ready_i    (1'b0),
    .l2_req_o          (),
    .l2_rsp_valid_i    (1'b0),
    .l2_rsp_ready_o    (),
    .l2_rsp_i          ('x),
    .l2_snp_valid_i    (1'b0),
    .l2_snp_ready_o    (),
    .l2_snp_i          ('x),
    .l2_snp_rsp_valid_o(),
    .l2_snp_rsp_ready_i(1'b0),
    .l2_snp_rsp_o      (),
    .bus_err_valid_o   (),
    .bus_err_line_o    (),
    .busy_set_i        ('x),
    .busy_ways_o       (),
    .flush_pending_i   ('0),
    .cbo_evict_valid_i (1'b0),
    .release_credit_o  (),
    .release_space_o   (),
    .amo_lock_i        (1'b0)
  );

  // A miss response leads with its accepted bit, and a line event with its valid bit
  localparam int unsigned LOAD_PIPES = $bits(dut.miss_valid_i);
  localparam int unsigned RSP_W = $bits(dut.own_miss_rsp_o);
  localparam int unsigned LINE_EVENT_W = $bits(dut.bus_err_line_o) + 1;
  localparam int unsigned SNOOPS = $bits(dut.snoop_wait_o) / LINE_EVENT_W;

  // Check the control outputs
  function automatic int check_controls(input int cycle);
    int unknown = 0;
    unknown += check_control(
        "miss_rsp_o.accepted", lead_bits(dut.miss_rsp_o, LOAD_PIPES, RSP_W), cycle
    );
    unknown += check_control(
        "own_miss_rsp_o.accepted", lead_bits(dut.own_miss_rsp_o, 1, RSP_W), cycle
    );
    unknown += check_control(
        "amo_miss_rsp_o.accepted", lead_bits(dut.amo_miss_rsp_o, 1, RSP_W), cycle
    );
    unknown += check_control("snoop_req_valid_o", dut.snoop_req_valid_o, cycle);
    unknown += check_control("snoop_urgent_o", dut.snoop_urgent_o, cycle);
    unknown += check_control(
        "snoop_wait_o.valid", lead_bits(dut.snoop_wait_o, SNOOPS, LINE_EVENT_W), cycle
    );
    unknown += check_control(
        "snoop_stop_o.valid", lead_bits(dut.snoop_stop_o, SNOOPS, LINE_EVENT_W), cycle
    );
    unknown += check_control("victim_req_valid_o", dut.victim_req_valid_o, cycle);
    unknown += check_control("fill_wr_valid_o", dut.fill_wr_valid_o, cycle);
    unknown += check_control("install_valid_o", dut.install_valid_o, cycle);
    unknown += check_control(
        "fill_done_o.valid", lead_bits(dut.fill_done_o, 1, $bits(dut.fill_done_o)), cycle
    );
    unknown += check_control("fill_error_o", dut.fill_error_o, cycle);
    unknown += check_control("mshr_free_o", dut.mshr_free_o, cycle);
    unknown += check_control("busy_count_o", dut.busy_count_o, cycle);
    unknown += check_control("l2_req_valid_o", dut.l2_req_valid_o, cycle);
    unknown += check_control("l2_rsp_ready_o", dut.l2_rsp_ready_o, cycle);
    unknown += check_control("l2_snp_ready_o", dut.l2_snp_ready_o, cycle);
    unknown += check_control("l2_snp_rsp_valid_o", dut.l2_snp_rsp_valid_o, cycle);
    unknown += check_control("bus_err_valid_o", dut.bus_err_valid_o, cycle);
    unknown += check_control("busy_ways_o", dut.busy_ways_o, cycle);
    unknown += check_control("release_credit_o", dut.release_credit_o, cycle);
    unknown += check_control("release_space_o", dut.release_space_o, cycle);
    return unknown;
  endfunction

  // Report the data outputs, which their valids qualify
  task automatic report_outputs();
    report_data("miss_rsp_o", dut.miss_rsp_o, $bits(dut.miss_rsp_o), "an accepted bit", |lead_bits(
                dut.miss_rsp_o, LOAD_PIPES, RSP_W));
    report_data("victim_set_o", dut.victim_set_o, $bits(dut.victim_set_o), "a miss valid", 1'b0);
    report_data("victim_exclude_o", dut.victim_exclude_o, $bits(dut.victim_exclude_o),
                "a miss valid", 1'b0);
    report_data("snoop_req_o", dut.snoop_req_o, $bits(dut.snoop_req_o), "snoop_req_valid_o",
                dut.snoop_req_valid_o);
    report_data("victim_req_o", dut.victim_req_o, $bits(dut.victim_req_o), "victim_req_valid_o",
                dut.victim_req_valid_o);
    report_data("fill_wr_o", dut.fill_wr_o, $bits(dut.fill_wr_o), "fill_wr_valid_o",
                dut.fill_wr_valid_o);
    report_data("install_o", dut.install_o, $bits(dut.install_o), "install_valid_o",
                dut.install_valid_o);
    report_data("l2_req_o", dut.l2_req_o, $bits(dut.l2_req_o), "l2_req_valid_o",
                dut.l2_req_valid_o);
    report_data("l2_snp_rsp_o", dut.l2_snp_rsp_o, $bits(dut.l2_snp_rsp_o), "l2_snp_rsp_valid_o",
                dut.l2_snp_rsp_valid_o);
    report_data("bus_err_line_o", dut.bus_err_line_o, $bits(dut.bus_err_line_o), "bus_err_valid_o",
                dut.bus_err_valid_o);
  endtask

endmodule
