// Atomics ownership proof
module formal_amo_own
  import sfl_pkg::*;
(
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          head_valid_i,
  input mop_type_e                     head_type_i,
  input amo_op_e                       head_op_i,
  input logic                          head_line_i,
  input logic       [           2:0]   head_word_i,
  input xdata_t                        head_data_i,
  input logic                          coh_req_ready_i,
  input logic                          coh_rsp_valid_i,
  input coh_rsp_t                      coh_rsp_i,
  input logic                          release_space_i,
  input miss_rsp_t                     miss_rsp_i,
  input mshr_event_t                   fill_done_i,
  input logic                          fill_error_i,
  input line_event_t  [LOAD_PIPES-1:0] line_lost_i,
  input logic                          word_wr_ready_i
);

  // Build the head op on one of two lines, committed and without fault
  amo_head_t head;
  lsu_cfg_t  active_cfg;

  always_comb begin
    head           = '0;
    head.mtype     = head_type_i;
    head.amo_op    = head_op_i;
    head.size      = SIZE_D;
    head.committed = 1'b1;
    head.pa        = {line_addr_t'(head_line_i), head_word_i, 3'b000};
    head.va        = VA_W'(head.pa);
    head.data      = head_data_i;
  end

  always_comb begin
    active_cfg            = '0;
    active_cfg.model      = MODEL_RVWMO;
    active_cfg.lq_limit   = LQ_LIMIT_W'(LQ_DEPTH_MAX);
    active_cfg.sq_limit   = SQ_LIMIT_W'(SQ_DEPTH_MAX);
    active_cfg.mshr_limit = MSHR_LIMIT_W'(MSHR_COUNT_MAX);
    active_cfg.way_enable = '1;
  end

  logic        head_done;
  logic        amo_done_valid;
  amo_done_t   amo_done;
  logic        coh_req_valid;
  coh_req_t    coh_req;
  logic        miss_valid;
  miss_req_t   miss_req;
  drain_word_t word_wr;
  logic        cbo_done;
  line_event_t busy_line;

  sfl_amo u_amo (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .active_cfg_i    (active_cfg),
    .kill_valid_i    (1'b0),
    .kill_i          ('0),
    .head_valid_i    (head_valid_i),
    .head_i          (head),
    .head_done_o     (head_done),
    .sb_empty_i      (1'b1),
    .amo_done_valid_o(amo_done_valid),
    .amo_done_o      (amo_done),
    .coh_req_valid_o (coh_req_valid),
    .coh_req_ready_i (coh_req_ready_i),
    .coh_req_o       (coh_req),
    .coh_rsp_valid_i (coh_rsp_valid_i),
    .coh_rsp_i       (coh_rsp_i),
    .release_space_i (release_space_i),
    .miss_valid_o    (miss_valid),
    .miss_req_o      (miss_req),
    .miss_rsp_i      (miss_rsp_i),
    .fill_done_i     (fill_done_i),
    .fill_error_i    (fill_error_i),
    .line_lost_i     (line_lost_i),
    .word_wr_ready_i (word_wr_ready_i),
    .word_wr_o       (word_wr),
    .cbo_valid_i     (1'b0),
    .cbo_i           ('0),
    .cbo_done_o      (cbo_done),
    .busy_line_o     (busy_line)
  );

  // Follow the line that the last ownership answer gave, until it is lost
  logic       request_fire;
  logic       rsp_mine;
  logic       asked_q;
  line_addr_t asked_line_q;
  logic       owned_q;
  line_addr_t owned_line_q;
  logic       owned_lost;
  logic       word_fire;

  assign request_fire = coh_req_valid && coh_req_ready_i;
  assign rsp_mine     = coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_AMO);
  assign word_fire    = word_wr.valid && word_wr_ready_i;

  always_comb begin
    owned_lost = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      owned_lost |= line_lost_i[p].valid && (line_lost_i[p].line == owned_line_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q      <= 1'b0;
      asked_line_q <= '0;
      owned_q      <= 1'b0;
      owned_line_q <= '0;
    end else begin
      if (rsp_mine) begin
        asked_q <= 1'b0;
      end
      if (request_fire) begin
        asked_q      <= 1'b1;
        asked_line_q <= coh_req.line;
      end
      if (owned_lost) begin
        owned_q <= 1'b0;
      end
      if (rsp_mine && !coh_rsp_i.retry && coh_rsp_i.hit && (coh_rsp_i.state inside {MESI_E, MESI_M})) begin
        owned_q      <= 1'b1;
        owned_line_q <= asked_line_q;
      end
    end
  end

  // Hold the head op until it is done, answer only a request that waits, and
  // take no line that the unit names busy
  logic      held_q;
  mop_type_e type_q;
  amo_op_e   op_q;
  logic      line_q;
  logic [2:0] word_q;
  xdata_t    data_q;
  logic      lost_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      type_q <= MOP_AMO;
      op_q   <= amo_op_e'(0);
      line_q <= 1'b0;
      word_q <= '0;
      data_q <= '0;
    end else begin
      held_q <= head_valid_i && !head_done;
      type_q <= head_type_i;
      op_q   <= head_op_i;
      line_q <= head_line_i;
      word_q <= head_word_i;
      data_q <= head_data_i;
    end
  end

  always_comb begin
    lost_busy = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      lost_busy |= line_lost_i[p].valid && busy_line.valid && (line_lost_i[p].line == busy_line.line);
    end
  end

  logic environment_ok;

  assign environment_ok =
      (!held_q || (head_valid_i && (head_type_i == type_q) && (head_op_i == op_q) &&
                   (head_line_i == line_q) && (head_word_i == word_q) && (head_data_i == data_q))) &&
      (head_type_i inside {MOP_AMO, MOP_LR, MOP_SC}) &&
      (!rsp_mine || asked_q) && !lost_busy;

`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !rst_ni || environment_ok);

  // Write only a line that the L1 has answered as owned and not lost since
  assert property (@(posedge clk_i) !rst_ni || !word_fire || (owned_q && (owned_line_q == word_wr.line)));

  // Reach an AMO write and a successful SC
  cover property (@(posedge clk_i) rst_ni && word_fire && head_type_i == MOP_AMO);
  cover property (@(posedge clk_i) rst_ni && word_fire && head_type_i == MOP_SC);
`else
  m_environment :
  assume property (@(posedge clk_i) disable iff (!rst_ni) environment_ok);

  a_write_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    word_fire |-> owned_q && (owned_line_q == word_wr.line));
`endif

endmodule
