// Sawfish-LSU testbench top
module sfl_tb_top
  import sfl_pkg::*;
  import sfl_tb_pkg::*;
#(
  parameter int unsigned MAX_HARTS = 4
);

  localparam int unsigned LOOPBACK_PORTS = 4;
  localparam int unsigned IDEAL_LQ_DEPTH = 64;
  localparam int unsigned IDEAL_SQ_DEPTH = 48;

  // Bench shape from the command line
  int unsigned num_harts;
  bit ideal;
  int unsigned lq_depth;
  int unsigned sq_depth;
  int unsigned mshr_count;
  int unsigned num_ways;

  function automatic int unsigned size_arg(string name, int unsigned default_value);
    int unsigned value = default_value;
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  initial begin
    num_harts  = size_arg("HARTS", 1);
    ideal      = $test$plusargs("IDEAL");
    lq_depth   = size_arg("LQ_DEPTH", 64);
    sq_depth   = size_arg("SQ_DEPTH", 48);
    mshr_count = size_arg("MSHR_COUNT", 12);
    num_ways   = size_arg("NUM_WAYS", 8);
  end

  // Gate every clock from one source with an enable set at time 0. An idle LSU
  // then sees no edge and costs nothing, and the LSUs, their port bundles and
  // the loopback ports all pass the same kind of gate.
  logic clk_source = 1'b0;
  always #5 clk_source = ~clk_source;

  logic loop_on;
  logic loop_clk;
  assign loop_clk = clk_source & loop_on;

  virtual sfl_lsu_if hart_vif[MAX_HARTS];
  virtual sfl_lsu_if loop_vif[LOOPBACK_PORTS];

  // Instantiate an RTL and a behavioral LSU per hart, and clock the chosen one
  for (genvar h = 0; h < MAX_HARTS; h++) begin : g_hart
    logic rtl_on;
    logic ideal_on;
    logic rtl_clk;
    logic ideal_clk;
    assign rtl_clk   = clk_source & rtl_on;
    assign ideal_clk = clk_source & ideal_on;

    sfl_lsu_if rtl_if (.clk(rtl_clk));
    sfl_lsu_if ideal_if (.clk(ideal_clk));

    // Give the asynchronous reset a falling edge before the first clock edge
    initial begin
      bit in_use;
      in_use = h < size_arg("HARTS", 1);
      rtl_on = in_use && !$test$plusargs("IDEAL");
      ideal_on = in_use && $test$plusargs("IDEAL");
      rtl_if.rst_n = 1'b1;
      ideal_if.rst_n = 1'b1;
      rtl_if.checks_on = rtl_on;
      ideal_if.checks_on = ideal_on;
      if (ideal_on) hart_vif[h] = ideal_if;
      else hart_vif[h] = rtl_if;
      #1;
      rtl_if.rst_n   = 1'b0;
      ideal_if.rst_n = 1'b0;
    end

    sfl_lsu u_lsu (
      .clk_i             (rtl_clk),
      .rst_ni            (rtl_if.rst_n),
      .dispatch_valid_i  (rtl_if.dispatch_valid),
      .dispatch_uop_i    (rtl_if.dispatch_uop),
      .dispatch_ready_o  (rtl_if.dispatch_ready),
      .ld_issue_valid_i  (rtl_if.ld_issue_valid),
      .ld_issue_ready_o  (rtl_if.ld_issue_ready),
      .ld_issue_i        (rtl_if.ld_issue),
      .st_issue_valid_i  (rtl_if.st_issue_valid),
      .st_issue_ready_o  (rtl_if.st_issue_ready),
      .st_issue_i        (rtl_if.st_issue),
      .std_valid_i       (rtl_if.std_valid),
      .std_ready_o       (rtl_if.std_ready),
      .std_i             (rtl_if.std),
      .st_commit_count_i (rtl_if.st_commit_count),
      .ld_retire_ptr_i   (rtl_if.ld_retire_ptr),
      .rob_head_i        (rtl_if.rob_head),
      .kill_valid_i      (rtl_if.kill_valid),
      .kill_i            (rtl_if.kill),
      .ld_wb_valid_o     (rtl_if.ld_wb_valid),
      .ld_wb_o           (rtl_if.ld_wb),
      .st_done_valid_o   (rtl_if.st_done_valid),
      .st_done_o         (rtl_if.st_done),
      .amo_done_valid_o  (rtl_if.amo_done_valid),
      .amo_done_o        (rtl_if.amo_done),
      .replay_valid_o    (rtl_if.replay_valid),
      .replay_rob_o      (rtl_if.replay_rob),
      .xlate_cfg_i       (rtl_if.xlate_cfg),
      .pmp_cfg_i         (rtl_if.pmp_cfg),
      .pmp_addr_i        (rtl_if.pmp_addr),
      .pma_i             (rtl_if.pma),
      .sfence_valid_i    (rtl_if.sfence_valid),
      .sfence_ready_o    (rtl_if.sfence_ready),
      .sfence_i          (rtl_if.sfence),
      .walk_req_valid_o  (rtl_if.walk_req_valid),
      .walk_req_ready_i  (rtl_if.walk_req_ready),
      .walk_req_o        (rtl_if.walk_req),
      .walk_fill_valid_i (rtl_if.walk_fill_valid),
      .walk_fill_ready_o (rtl_if.walk_fill_ready),
      .walk_fill_i       (rtl_if.walk_fill),
      .l2_req_valid_o    (rtl_if.l2_req_valid),
      .l2_req_ready_i    (rtl_if.l2_req_ready),
      .l2_req_o          (rtl_if.l2_req),
      .l2_rsp_valid_i    (rtl_if.l2_rsp_valid),
      .l2_rsp_ready_o    (rtl_if.l2_rsp_ready),
      .l2_rsp_i          (rtl_if.l2_rsp),
      .l2_snp_valid_i    (rtl_if.l2_snp_valid),
      .l2_snp_ready_o    (rtl_if.l2_snp_ready),
      .l2_snp_i          (rtl_if.l2_snp),
      .l2_snp_rsp_valid_o(rtl_if.l2_snp_rsp_valid),
      .l2_snp_rsp_ready_i(rtl_if.l2_snp_rsp_ready),
      .l2_snp_rsp_o      (rtl_if.l2_snp_rsp),
      .cfg_req_valid_i   (rtl_if.cfg_req_valid),
      .cfg_req_ready_o   (rtl_if.cfg_req_ready),
      .cfg_req_i         (rtl_if.cfg_req),
      .cfg_rsp_valid_o   (rtl_if.cfg_rsp_valid),
      .cfg_rsp_rdata_o   (rtl_if.cfg_rsp_rdata),
      .cfg_apply_req_i   (rtl_if.cfg_apply_req),
      .cfg_apply_ack_o   (rtl_if.cfg_apply_ack),
      .cfg_apply_status_o(rtl_if.cfg_apply_status),
      .bus_err_valid_o   (rtl_if.bus_err_valid),
      .bus_err_line_o    (rtl_if.bus_err_line)
    );

    sfl_tb_ideal_lsu #(
      .LQ_DEPTH(IDEAL_LQ_DEPTH),
      .SQ_DEPTH(IDEAL_SQ_DEPTH)
    ) u_ideal_lsu (
      .clk_i             (ideal_clk),
      .rst_ni            (ideal_if.rst_n),
      .dispatch_valid_i  (ideal_if.dispatch_valid),
      .dispatch_uop_i    (ideal_if.dispatch_uop),
      .dispatch_ready_o  (ideal_if.dispatch_ready),
      .ld_issue_valid_i  (ideal_if.ld_issue_valid),
      .ld_issue_ready_o  (ideal_if.ld_issue_ready),
      .ld_issue_i        (ideal_if.ld_issue),
      .st_issue_valid_i  (ideal_if.st_issue_valid),
      .st_issue_ready_o  (ideal_if.st_issue_ready),
      .st_issue_i        (ideal_if.st_issue),
      .std_valid_i       (ideal_if.std_valid),
      .std_ready_o       (ideal_if.std_ready),
      .std_i             (ideal_if.std),
      .st_commit_count_i (ideal_if.st_commit_count),
      .ld_retire_ptr_i   (ideal_if.ld_retire_ptr),
      .kill_valid_i      (ideal_if.kill_valid),
      .kill_i            (ideal_if.kill),
      .ld_wb_valid_o     (ideal_if.ld_wb_valid),
      .ld_wb_o           (ideal_if.ld_wb),
      .st_done_valid_o   (ideal_if.st_done_valid),
      .st_done_o         (ideal_if.st_done),
      .amo_done_valid_o  (ideal_if.amo_done_valid),
      .amo_done_o        (ideal_if.amo_done),
      .replay_valid_o    (ideal_if.replay_valid),
      .replay_rob_o      (ideal_if.replay_rob),
      .sfence_valid_i    (ideal_if.sfence_valid),
      .sfence_ready_o    (ideal_if.sfence_ready),
      .l2_snp_ready_o    (ideal_if.l2_snp_ready),
      .l2_snp_valid_i    (ideal_if.l2_snp_valid),
      .l2_snp_i          (ideal_if.l2_snp),
      .l2_snp_rsp_valid_o(ideal_if.l2_snp_rsp_valid),
      .l2_snp_rsp_ready_i(ideal_if.l2_snp_rsp_ready),
      .l2_snp_rsp_o      (ideal_if.l2_snp_rsp),
      .l2_rsp_ready_o    (ideal_if.l2_rsp_ready),
      .cfg_req_valid_i   (ideal_if.cfg_req_valid),
      .cfg_req_ready_o   (ideal_if.cfg_req_ready),
      .cfg_req_i         (ideal_if.cfg_req),
      .cfg_rsp_valid_o   (ideal_if.cfg_rsp_valid),
      .cfg_rsp_rdata_o   (ideal_if.cfg_rsp_rdata),
      .cfg_apply_req_i   (ideal_if.cfg_apply_req),
      .cfg_apply_ack_o   (ideal_if.cfg_apply_ack),
      .cfg_apply_status_o(ideal_if.cfg_apply_status)
    );
    assign ideal_if.walk_req_valid = 1'b0;
    assign ideal_if.walk_req = '0;
    assign ideal_if.walk_fill_ready = 1'b0;
    assign ideal_if.l2_req_valid = 1'b0;
    assign ideal_if.l2_req = '0;
    assign ideal_if.bus_err_valid = 1'b0;
    assign ideal_if.bus_err_line = '0;
  end

  // Loopback ports that let the L2 model serve behavioral L1 agents
  initial loop_on = 1'b1;
  for (genvar p = 0; p < LOOPBACK_PORTS; p++) begin : g_loop
    sfl_lsu_if port_if (.clk(loop_clk));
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
    if (num_harts < 1 || num_harts > MAX_HARTS)
      $fatal(1, "HARTS=%0d is outside 1 to %0d", num_harts, MAX_HARTS);
    if (ideal && (lq_depth != IDEAL_LQ_DEPTH || sq_depth != IDEAL_SQ_DEPTH))
      $fatal(1, "the behavioral LSU has LQ %0d and SQ %0d only", IDEAL_LQ_DEPTH, IDEAL_SQ_DEPTH);
    ports = new();
    for (int h = 0; h < num_harts; h++) ports.harts.push_back(hart_vif[h]);
    foreach (loop_vif[p]) ports.loops.push_back(loop_vif[p]);
    $display("[0] test %s, seed %0d, %0d harts, LQ %0d, SQ %0d, MSHR %0d, ways %0d", name, seed,
             num_harts, lq_depth, sq_depth, mshr_count, num_ways);
    tests = new(ports, lq_depth, sq_depth, name, seed);
    tests.ideal = ideal;
    tests.run();
  end

endmodule
