// Sawfish-LSU testbench top
module sfl_tb_top
  import sfl_pkg::*;
  import sfl_tb_pkg::*;
#(
  parameter int unsigned NUM_HARTS  = 1,
  parameter int unsigned LQ_DEPTH   = 64,
  parameter int unsigned SQ_DEPTH   = 48,
  parameter int unsigned MSHR_COUNT = 12,
  parameter int unsigned NUM_WAYS   = 8,
  parameter bit          IDEAL      = 1'b0
);

  localparam int unsigned LOOPBACK_PORTS = 4;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  virtual sfl_lsu_if hart_vif[NUM_HARTS];
  virtual sfl_lsu_if loop_vif[LOOPBACK_PORTS];

  // Instantiate the LSUs
  for (genvar h = 0; h < NUM_HARTS; h++) begin : g_hart
    sfl_lsu_if port_if (.clk(clk));

    // Give the asynchronous reset a falling edge before the first clock edge
    initial begin
      port_if.rst_n = 1'b1;
      port_if.checks_on = 1'b1;
      hart_vif[h] = port_if;
      #1 port_if.rst_n = 1'b0;
    end

    if (IDEAL) begin : g_ideal
      sfl_tb_ideal_lsu #(
        .LQ_DEPTH(LQ_DEPTH),
        .SQ_DEPTH(SQ_DEPTH)
      ) u_lsu (
        .clk_i             (clk),
        .rst_ni            (port_if.rst_n),
        .dispatch_valid_i  (port_if.dispatch_valid),
        .dispatch_uop_i    (port_if.dispatch_uop),
        .dispatch_ready_o  (port_if.dispatch_ready),
        .ld_issue_valid_i  (port_if.ld_issue_valid),
        .ld_issue_ready_o  (port_if.ld_issue_ready),
        .ld_issue_i        (port_if.ld_issue),
        .st_issue_valid_i  (port_if.st_issue_valid),
        .st_issue_ready_o  (port_if.st_issue_ready),
        .st_issue_i        (port_if.st_issue),
        .std_valid_i       (port_if.std_valid),
        .std_ready_o       (port_if.std_ready),
        .std_i             (port_if.std),
        .st_commit_count_i (port_if.st_commit_count),
        .ld_retire_ptr_i   (port_if.ld_retire_ptr),
        .kill_valid_i      (port_if.kill_valid),
        .kill_i            (port_if.kill),
        .ld_wb_valid_o     (port_if.ld_wb_valid),
        .ld_wb_o           (port_if.ld_wb),
        .st_done_valid_o   (port_if.st_done_valid),
        .st_done_o         (port_if.st_done),
        .amo_done_valid_o  (port_if.amo_done_valid),
        .amo_done_o        (port_if.amo_done),
        .replay_valid_o    (port_if.replay_valid),
        .replay_rob_o      (port_if.replay_rob),
        .sfence_valid_i    (port_if.sfence_valid),
        .sfence_ready_o    (port_if.sfence_ready),
        .l2_snp_ready_o    (port_if.l2_snp_ready),
        .l2_snp_valid_i    (port_if.l2_snp_valid),
        .l2_snp_i          (port_if.l2_snp),
        .l2_snp_rsp_valid_o(port_if.l2_snp_rsp_valid),
        .l2_snp_rsp_ready_i(port_if.l2_snp_rsp_ready),
        .l2_snp_rsp_o      (port_if.l2_snp_rsp),
        .l2_rsp_ready_o    (port_if.l2_rsp_ready)
      );
      assign port_if.walk_req_valid = 1'b0;
      assign port_if.walk_req = '0;
      assign port_if.walk_fill_ready = 1'b0;
      assign port_if.l2_req_valid = 1'b0;
      assign port_if.l2_req = '0;
      assign port_if.cfg_req_ready = 1'b0;
      assign port_if.cfg_rsp_valid = 1'b0;
      assign port_if.cfg_rsp_rdata = '0;
      assign port_if.cfg_apply_ack = 1'b0;
      assign port_if.cfg_apply_status = APPLY_OK;
      assign port_if.bus_err_valid = 1'b0;
      assign port_if.bus_err_line = '0;
    end else begin : g_rtl
    sfl_lsu #(
      .LQ_DEPTH  (LQ_DEPTH),
      .SQ_DEPTH  (SQ_DEPTH),
      .MSHR_COUNT(MSHR_COUNT),
      .NUM_WAYS  (NUM_WAYS)
    ) u_lsu (
      .clk_i             (clk),
      .rst_ni            (port_if.rst_n),
      .dispatch_valid_i  (port_if.dispatch_valid),
      .dispatch_uop_i    (port_if.dispatch_uop),
      .dispatch_ready_o  (port_if.dispatch_ready),
      .ld_issue_valid_i  (port_if.ld_issue_valid),
      .ld_issue_ready_o  (port_if.ld_issue_ready),
      .ld_issue_i        (port_if.ld_issue),
      .st_issue_valid_i  (port_if.st_issue_valid),
      .st_issue_ready_o  (port_if.st_issue_ready),
      .st_issue_i        (port_if.st_issue),
      .std_valid_i       (port_if.std_valid),
      .std_ready_o       (port_if.std_ready),
      .std_i             (port_if.std),
      .st_commit_count_i (port_if.st_commit_count),
      .ld_retire_ptr_i   (port_if.ld_retire_ptr),
      .rob_head_i        (port_if.rob_head),
      .kill_valid_i      (port_if.kill_valid),
      .kill_i            (port_if.kill),
      .ld_wb_valid_o     (port_if.ld_wb_valid),
      .ld_wb_o           (port_if.ld_wb),
      .st_done_valid_o   (port_if.st_done_valid),
      .st_done_o         (port_if.st_done),
      .amo_done_valid_o  (port_if.amo_done_valid),
      .amo_done_o        (port_if.amo_done),
      .replay_valid_o    (port_if.replay_valid),
      .replay_rob_o      (port_if.replay_rob),
      .xlate_cfg_i       (port_if.xlate_cfg),
      .pmp_cfg_i         (port_if.pmp_cfg),
      .pmp_addr_i        (port_if.pmp_addr),
      .pma_i             (port_if.pma),
      .sfence_valid_i    (port_if.sfence_valid),
      .sfence_ready_o    (port_if.sfence_ready),
      .sfence_i          (port_if.sfence),
      .walk_req_valid_o  (port_if.walk_req_valid),
      .walk_req_ready_i  (port_if.walk_req_ready),
      .walk_req_o        (port_if.walk_req),
      .walk_fill_valid_i (port_if.walk_fill_valid),
      .walk_fill_ready_o (port_if.walk_fill_ready),
      .walk_fill_i       (port_if.walk_fill),
      .l2_req_valid_o    (port_if.l2_req_valid),
      .l2_req_ready_i    (port_if.l2_req_ready),
      .l2_req_o          (port_if.l2_req),
      .l2_rsp_valid_i    (port_if.l2_rsp_valid),
      .l2_rsp_ready_o    (port_if.l2_rsp_ready),
      .l2_rsp_i          (port_if.l2_rsp),
      .l2_snp_valid_i    (port_if.l2_snp_valid),
      .l2_snp_ready_o    (port_if.l2_snp_ready),
      .l2_snp_i          (port_if.l2_snp),
      .l2_snp_rsp_valid_o(port_if.l2_snp_rsp_valid),
      .l2_snp_rsp_ready_i(port_if.l2_snp_rsp_ready),
      .l2_snp_rsp_o      (port_if.l2_snp_rsp),
      .cfg_req_valid_i   (port_if.cfg_req_valid),
      .cfg_req_ready_o   (port_if.cfg_req_ready),
      .cfg_req_i         (port_if.cfg_req),
      .cfg_rsp_valid_o   (port_if.cfg_rsp_valid),
      .cfg_rsp_rdata_o   (port_if.cfg_rsp_rdata),
      .cfg_apply_req_i   (port_if.cfg_apply_req),
      .cfg_apply_ack_o   (port_if.cfg_apply_ack),
      .cfg_apply_status_o(port_if.cfg_apply_status),
      .bus_err_valid_o   (port_if.bus_err_valid),
      .bus_err_line_o    (port_if.bus_err_line)
    );
    end
  end

  // Loopback ports that let the L2 model serve behavioral L1 agents
  for (genvar p = 0; p < LOOPBACK_PORTS; p++) begin : g_loop
    sfl_lsu_if port_if (.clk(clk));
    initial begin
      port_if.rst_n = 1'b0;
      port_if.checks_on = 1'b0;
      loop_vif[p] = port_if;
    end
  end

  // Run the test named on the command line
  initial begin
    sfl_tb_tests tests;
    sfl_tb_ports ports;
    string name;
    int unsigned seed = 1;
    if (!$value$plusargs("TEST=%s", name)) name = "lsu_random";
    if (!$value$plusargs("SEED=%d", seed)) void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if ($test$plusargs("VERBOSE")) sfl_tb_log::verbose = 1;
    #1;
    ports = new();
    foreach (hart_vif[h]) ports.harts.push_back(hart_vif[h]);
    foreach (loop_vif[p]) ports.loops.push_back(loop_vif[p]);
    $display("[0] test %s, seed %0d, %0d harts, LQ %0d, SQ %0d, MSHR %0d, ways %0d", name, seed, NUM_HARTS, LQ_DEPTH,
             SQ_DEPTH, MSHR_COUNT, NUM_WAYS);
    tests = new(ports, LQ_DEPTH, SQ_DEPTH, name, seed);
    tests.ideal = IDEAL;
    tests.run();
  end

endmodule
