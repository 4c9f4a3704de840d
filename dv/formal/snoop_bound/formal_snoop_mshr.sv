// Snoop answer bound of the MSHRs
module formal_snoop_mshr
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
#(
  parameter int unsigned MSHR_COUNT    = 4,
  parameter int unsigned NUM_WAYS      = 4,
  // Let port clients outside the MSHRs take the coherence port
  parameter bit          OTHER_CLIENTS = 1'b1
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              snoop_start_i,
  input logic              snoop_invalid_i,
  input logic        [1:0] snoop_line_i,
  input snoop_id_t         snoop_id_i,
  input logic              snoop_rsp_ready_i,
  input logic              port_other_i,
  input coh_client_e       port_other_client_i,
  input logic              port_retry_i,
  input logic              port_hit_i,
  input mesi_e             port_state_i,
  input logic        [1:0] port_line_i,
  input way_t              port_way_i,
  input logic              line_fill_i,
  input logic        [1:0] write_start_i,
  input logic        [1:0] write_line_i,
  input logic        [2:0] write_end_i
);

  localparam int unsigned Lines = 4;
  localparam int unsigned AgeW = 6;

  // Every address is one of four lines in two sets
  function automatic line_addr_t line_of(logic [1:0] pick);
    line_addr_t line;
    line        = '0;
    line[0]     = pick[0];
    line[SET_W] = pick[1];
    return line;
  endfunction

  function automatic logic [1:0] pick_of(line_addr_t line);
    return {line[SET_W], line[0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  lsu_cfg_t active_cfg;

  always_comb begin
    active_cfg            = '0;
    active_cfg.model      = MODEL_RVWMO;
    active_cfg.lq_limit   = LQ_LIMIT_W'(LQ_DEPTH_MAX);
    active_cfg.sq_limit   = SQ_LIMIT_W'(SQ_DEPTH_MAX);
    active_cfg.mshr_limit = MSHR_LIMIT_W'(MSHR_COUNT);
    active_cfg.way_enable = way_mask_t'((1 << NUM_WAYS) - 1);
  end

  miss_rsp_t     [      LOAD_PIPES-1:0] load_miss_rsp;
  miss_rsp_t                            own_miss_rsp;
  miss_rsp_t                            amo_miss_rsp;
  set_idx_t                             victim_set;
  way_mask_t                            victim_exclude;
  logic                                 snoop_req_valid;
  logic                                 snoop_req_ready;
  coh_req_t                             snoop_req;
  logic                                 snoop_urgent;
  line_event_t   [       SNOOP_MAX-1:0] snoop_wait;
  line_event_t   [       SNOOP_MAX-1:0] snoop_stop;
  line_event_t   [     WRITE_KINDS-1:0] writing;
  logic                                 victim_req_valid;
  logic                                 victim_req_ready;
  coh_req_t                             victim_req;
  logic                                 coh_rsp_valid;
  coh_rsp_t                             coh_rsp;
  logic                                 fill_wr_valid;
  fill_write_t                          fill_wr;
  logic                                 install_valid;
  line_install_t                        install;
  mshr_event_t                          fill_done;
  logic                                 fill_error;
  logic                                 mshr_free;
  logic          [    MSHR_LIMIT_W-1:0] busy_count;
  logic                                 l2_req_valid;
  l2_req_t                              l2_req;
  logic                                 l2_rsp_ready;
  logic                                 l2_snp_valid;
  logic                                 l2_snp_ready;
  l2_snp_t                              l2_snp;
  logic                                 l2_snp_rsp_valid;
  l2_snp_rsp_t                          l2_snp_rsp;
  logic                                 bus_err_valid;
  line_addr_t                           bus_err_line;
  way_mask_t                            busy_ways;
  logic          [RELEASE_CREDIT_W-1:0] release_credit;
  logic                                 release_space;

  // No miss is made, so no fill, writeback or after-fill hold takes part
  sfl_mshr #(
    .MSHR_COUNT(MSHR_COUNT),
    .NUM_WAYS  (NUM_WAYS)
  ) u_mshr (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .active_cfg_i      (active_cfg),
    .miss_valid_i      ('0),
    .miss_req_i        ('0),
    .miss_rsp_o        (load_miss_rsp),
    .own_miss_valid_i  (1'b0),
    .own_miss_req_i    ('0),
    .own_miss_rsp_o    (own_miss_rsp),
    .amo_miss_valid_i  (1'b0),
    .amo_miss_req_i    ('0),
    .amo_miss_rsp_o    (amo_miss_rsp),
    .victim_set_o      (victim_set),
    .victim_exclude_o  (victim_exclude),
    .victim_way_i      ('0),
    .victim_found_i    (1'b0),
    .line_write_i      ('0),
    .snoop_req_valid_o (snoop_req_valid),
    .snoop_req_ready_i (snoop_req_ready),
    .snoop_req_o       (snoop_req),
    .snoop_urgent_o    (snoop_urgent),
    .snoop_wait_o      (snoop_wait),
    .snoop_stop_o      (snoop_stop),
    .writing_i         (writing),
    .victim_req_valid_o(victim_req_valid),
    .victim_req_ready_i(victim_req_ready),
    .victim_req_o      (victim_req),
    .coh_rsp_valid_i   (coh_rsp_valid),
    .coh_rsp_i         (coh_rsp),
    .fill_wr_valid_o   (fill_wr_valid),
    .fill_wr_o         (fill_wr),
    .install_valid_o   (install_valid),
    .install_o         (install),
    .fill_done_o       (fill_done),
    .fill_error_o      (fill_error),
    .mshr_free_o       (mshr_free),
    .busy_count_o      (busy_count),
    .l2_req_valid_o    (l2_req_valid),
    .l2_req_ready_i    (1'b1),
    .l2_req_o          (l2_req),
    .l2_rsp_valid_i    (1'b0),
    .l2_rsp_ready_o    (l2_rsp_ready),
    .l2_rsp_i          ('0),
    .l2_snp_valid_i    (l2_snp_valid),
    .l2_snp_ready_o    (l2_snp_ready),
    .l2_snp_i          (l2_snp),
    .l2_snp_rsp_valid_o(l2_snp_rsp_valid),
    .l2_snp_rsp_ready_i(snoop_rsp_ready_i),
    .l2_snp_rsp_o      (l2_snp_rsp),
    .bus_err_valid_o   (bus_err_valid),
    .bus_err_line_o    (bus_err_line),
    .busy_set_i        ('0),
    .busy_ways_o       (busy_ways),
    .flush_pending_i   ('0),
    .cbo_evict_valid_i (1'b0),
    .release_credit_o  (release_credit),
    .release_space_o   (release_space)
  );

  // ---------------------------------------------------------------------------
  // L2 snoop channel
  // ---------------------------------------------------------------------------
  // Present nothing before the second cycle after reset (Reset)
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // Present a snoop only under an ID with no snoop outstanding, so at most
  // four are outstanding (Coherent L2 port)
  logic [SNOOP_MAX-1:0]      pending_q;
  logic [SNOOP_MAX-1:0][1:0] pending_line_q;

  assign l2_snp_valid = alive_q && snoop_start_i && !pending_q[snoop_id_i];

  always_comb begin
    l2_snp      = '0;
    l2_snp.op   = snoop_invalid_i ? SNP_TO_INVALID : SNP_TO_SHARED;
    l2_snp.addr = line_of(snoop_line_i);
    l2_snp.id   = snoop_id_i;
  end

  // ---------------------------------------------------------------------------
  // Coherence port
  // ---------------------------------------------------------------------------
  // Take one request a cycle, the snoop client first (Data cache and
  // coherence port). A line that returns data holds the read stage, so the
  // port takes nothing in the next three cycles, which is the 4-cycle share
  // that Snoop answer time charges for each snoop. While snoop_urgent is high
  // only the snoop client and store buffer ownership checks are taken (Snoop
  // answer time).
  logic [1:0] port_block_q;
  logic       port_free;
  logic       take_snoop;
  logic       take_victim;
  logic       take_other;
  logic       port_take;
  logic       other_atomic;
  logic       other_allowed;
  logic       store_writing;

  assign port_free = (port_block_q == '0);
  assign other_atomic = !(port_other_client_i inside {COH_CLIENT_SB, COH_CLIENT_FLUSH});

  // Hold atomics back until the store buffer is empty (Atomics and
  // cache-block operations)
  assign other_allowed = (port_other_client_i == COH_CLIENT_SB) ||
                         (!snoop_urgent && !(other_atomic && store_writing));
  assign take_snoop = port_free && snoop_req_valid;
  assign take_victim = port_free && !snoop_req_valid && victim_req_valid && !snoop_urgent;
  assign take_other = OTHER_CLIENTS && port_free && !snoop_req_valid &&
                      !(victim_req_valid && !snoop_urgent) && port_other_i && other_allowed;
  assign port_take = take_snoop || take_victim || take_other;
  assign snoop_req_ready = take_snoop;
  assign victim_req_ready = take_victim;

  // Word writes under way
  localparam int unsigned LeftW = 3;

  logic [WRITE_KINDS-1:0]            write_valid_q;
  logic [WRITE_KINDS-1:0][      1:0] write_line_q;
  logic [WRITE_KINDS-1:0][LeftW-1:0] write_left_q;
  logic [WRITE_KINDS-1:0]            write_ending;
  logic [      Lines-1:0]            line_writing;
  logic [      Lines-1:0]            line_writing_next;

  assign store_writing = write_valid_q[WRITE_SB_ENTRY] || write_valid_q[WRITE_MERGE];

  // End a store write when told, or when its deadline runs out. An AMO ends
  // on its own count, and an LR one cycle earlier (Snoop answer time).
  always_comb begin
    for (int k = 0; k < WRITE_KINDS; k++) begin
      if (k == WRITE_ATOMIC) begin
        write_ending[k] = (write_left_q[k] == LeftW'(1)) ||
                          (write_end_i[k] && (write_left_q[k] == LeftW'(2)));
      end else begin
        write_ending[k] = write_end_i[k] || (write_left_q[k] == LeftW'(1));
      end
    end
  end

  always_comb begin
    line_writing      = '0;
    line_writing_next = '0;
    for (int k = 0; k < WRITE_KINDS; k++) begin
      writing[k].valid = write_valid_q[k];
      writing[k].line  = line_of(write_line_q[k]);
      if (write_valid_q[k]) line_writing[write_line_q[k]] = 1'b1;
      if (write_valid_q[k] && !write_ending[k]) line_writing_next[write_line_q[k]] = 1'b1;
    end
  end

  // Send a forced lookup back only while a word write of its line is still
  // under way in the lookup cycle, and at most once while snoops of the line
  // are outstanding (Snoop answer time)
  logic [Lines-1:0] forced_refused_q;
  logic [Lines-1:0] write_blocked_q;
  logic [Lines-1:0] line_pending;
  logic [      1:0] snoop_pick;
  logic             forced_refuse;

  always_comb begin
    line_pending = '0;
    for (int i = 0; i < SNOOP_MAX; i++) begin
      if (pending_q[i]) line_pending[pending_line_q[i]] = 1'b1;
    end
  end

  assign snoop_pick    = pick_of(snoop_req.line);
  assign forced_refuse = line_writing_next[snoop_pick] && !forced_refused_q[snoop_pick];

  // Answers carry no line data, because the snoop answer time does not
  // depend on it
  typedef struct packed {
    coh_client_e client;
    logic        hit;
    logic        retry;
    way_t        way;
    mesi_e       state;
    line_addr_t  line;
  } answer_t;

  // Start every line in any state, as after fills before the first snoop,
  // and keep what a served snoop leaves: SnpToInvalid leaves I and
  // SnpToShared at most S. A line may come back in any state later, as after
  // a fill that the MSHRs of this harness do not make.
  logic  [Lines-1:0] line_gone_q;
  logic  [Lines-1:0] line_shared_q;
  logic              snoop_gone;
  logic              snoop_shared;
  mesi_e             snoop_state;

  assign snoop_gone   = line_gone_q[snoop_pick];
  assign snoop_shared = line_shared_q[snoop_pick];
  assign snoop_state  = snoop_shared ? MESI_S : port_state_i;

  answer_t answer;
  logic    answer_data;
  logic    present;
  logic    owned;

  assign present = port_hit_i && (port_state_i != MESI_I) && !(take_snoop && snoop_gone);
  assign owned   = present && (port_state_i inside {MESI_E, MESI_M});

  // Build the answer, sending back only a present line. A store write under
  // way refuses every snoop of its line that is not forced (Holds).
  always_comb begin
    answer       = '0;
    answer.hit   = present;
    answer.state = !present ? MESI_I : take_snoop ? snoop_state : port_state_i;
    answer.way   = port_way_i;
    answer.line  = line_of(port_line_i);
    answer_data  = 1'b0;
    if (take_snoop) begin
      answer.client = COH_CLIENT_SNOOP;
      answer.line   = snoop_req.line;
      if (snoop_req.forced) answer.retry = present && forced_refuse;
      else answer.retry = present && (port_retry_i || line_writing[snoop_pick]);
      answer_data   = !answer.retry && present &&
                      ((snoop_state == MESI_M) ||
                       (snoop_state == MESI_E && snoop_req.op == COH_SNOOP_INVALID));
    end else if (take_victim) begin
      answer.client = COH_CLIENT_VICTIM;
      answer.line   = victim_req.line;
    end else if (take_other) begin
      answer.client = other_atomic ? COH_CLIENT_AMO : port_other_client_i;
      if (port_other_client_i != COH_CLIENT_SB) begin
        answer.retry = present && (port_retry_i || line_writing[port_line_i]);
        answer_data  = !answer.retry && present;
      end
    end
  end

  // Lock the line of an AMO, LR or SC from its read, which is the lookup
  // after the take, until its word is written (Line lock)
  logic atomic_lock;

  assign atomic_lock = take_other && other_atomic && !answer.retry && owned;

  // Start a store write only on a line held in E or M with no atomic op
  // under way, none in the set of a snoop whose budget is about to be spent,
  // and none on a line whose forced lookup a write has sent back until a
  // snoop of it is served (Snoop answer time)
  logic [1:0] write_start;
  logic       refused_now;
  logic [1:0] set_stopped;

  always_comb begin
    set_stopped = '0;
    for (int i = 0; i < SNOOP_MAX; i++) begin
      if (snoop_stop[i].valid) set_stopped[snoop_stop[i].line[0]] = 1'b1;
    end
  end

  assign refused_now = take_snoop && snoop_req.forced && answer.retry &&
                       (snoop_pick == write_line_i);

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      write_start[k] = write_start_i[k] && !write_valid_q[k] &&
                       !write_valid_q[WRITE_ATOMIC] && !atomic_lock &&
                       !line_gone_q[write_line_i] && !line_shared_q[write_line_i] &&
                       !write_blocked_q[write_line_i] && !refused_now &&
                       !set_stopped[write_line_i[0]];
    end
  end

  // Bring a line back only while no snoop of it is outstanding. A fill that
  // the L2 sends after a snoop of its line puts that snoop outside the
  // answer time count (Snoop answer time).
  logic line_back;

  assign line_back = line_fill_i && !line_pending[port_line_i];

  // Answer in the cycle after the lookup, or two cycles after the second row
  // when the line returns data (Data cache and coherence port)
  localparam int unsigned AnswerStages = 5;

  logic    [AnswerStages-1:0] stage_valid_q;
  answer_t [AnswerStages-1:0] stage_q;

  assign coh_rsp_valid = stage_valid_q[0];

  always_comb begin
    coh_rsp        = '0;
    coh_rsp.client = stage_q[0].client;
    coh_rsp.hit    = stage_q[0].hit;
    coh_rsp.retry  = stage_q[0].retry;
    coh_rsp.way    = stage_q[0].way;
    coh_rsp.state  = stage_q[0].state;
    coh_rsp.dirty  = (stage_q[0].state == MESI_M);
    coh_rsp.line   = stage_q[0].line;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q    <= '0;
      stage_q          <= '0;
      port_block_q     <= '0;
      forced_refused_q <= '0;
      write_blocked_q  <= '0;
      line_gone_q      <= '0;
      line_shared_q    <= '0;
      write_valid_q    <= '0;
      write_line_q     <= '0;
      write_left_q     <= '0;
    end else begin
      for (int s = 0; s < AnswerStages - 1; s++) begin
        stage_valid_q[s] <= stage_valid_q[s+1];
        stage_q[s]       <= stage_q[s+1];
      end
      stage_valid_q[AnswerStages-1] <= 1'b0;
      stage_q[AnswerStages-1]       <= '0;
      if (port_take) begin
        stage_valid_q[answer_data?4 : 1] <= 1'b1;
        stage_q[answer_data?4 : 1]       <= answer;
      end
      if (port_take && answer_data) port_block_q <= 2'd3;
      else if (!port_free) port_block_q <= port_block_q - 2'd1;

      // Track word writes
      for (int k = 0; k < WRITE_KINDS; k++) begin
        if (write_left_q[k] != '0) write_left_q[k] <= write_left_q[k] - LeftW'(1);
        if (write_ending[k]) begin
          write_valid_q[k] <= 1'b0;
          write_left_q[k]  <= '0;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (write_start[k]) begin
          write_valid_q[k] <= 1'b1;
          write_line_q[k]  <= write_line_i;
        end
      end

      // Write the AMO word 2 cycles after the read's answer, which comes 4
      // cycles after the take with data (Snoop answer time)
      if (atomic_lock) begin
        write_valid_q[WRITE_ATOMIC] <= 1'b1;
        write_line_q[WRITE_ATOMIC]  <= port_line_i;
        write_left_q[WRITE_ATOMIC]  <= LeftW'(6);
      end

      // Finish a store write by the third cycle after the refused lookup
      // (Snoop answer time)
      forced_refused_q <= forced_refused_q & line_pending;
      if (take_snoop && snoop_req.forced && answer.retry) begin
        forced_refused_q[snoop_pick] <= 1'b1;
        write_blocked_q[snoop_pick]  <= 1'b1;
        for (int k = 0; k < 2; k++) begin
          if (write_valid_q[k] && !write_ending[k] && (write_line_q[k] == snoop_pick) &&
              (write_left_q[k] == '0)) begin
            write_left_q[k] <= LeftW'(3);
          end
        end
      end
      if (take_snoop && !answer.retry) write_blocked_q[snoop_pick] <= 1'b0;

      if (line_back) begin
        line_gone_q[port_line_i]   <= 1'b0;
        line_shared_q[port_line_i] <= 1'b0;
      end
      if (take_snoop && !answer.retry) begin
        if (snoop_req.op == COH_SNOOP_INVALID) line_gone_q[snoop_pick] <= 1'b1;
        else line_shared_q[snoop_pick] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Answer time of each snoop ID
  // ---------------------------------------------------------------------------
  // Count from the cycle the snoop is presented, and skip every later cycle in
  // which the L2 holds off the snoop response channel (Snoop answer time)
  logic [SNOOP_MAX-1:0][AgeW-1:0] age_q;
  logic                           snoop_take;
  logic                           answer_last;
  logic                           holdoff;

  assign snoop_take  = l2_snp_valid && l2_snp_ready;
  assign holdoff     = l2_snp_rsp_valid && !snoop_rsp_ready_i;
  assign answer_last = l2_snp_rsp_valid && snoop_rsp_ready_i && l2_snp_rsp.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      pending_line_q <= '0;
      age_q          <= '0;
    end else begin
      for (int i = 0; i < SNOOP_MAX; i++) begin
        if (pending_q[i] && !holdoff && (age_q[i] != '1)) age_q[i] <= age_q[i] + AgeW'(1);
      end
      if (answer_last) pending_q[l2_snp_rsp.id] <= 1'b0;
      if (snoop_take) begin
        pending_q[l2_snp.id]      <= 1'b1;
        pending_line_q[l2_snp.id] <= snoop_line_i;
        age_q[l2_snp.id]          <= AgeW'(1);
      end
    end
  end

  logic [SNOOP_MAX-1:0] over_bound;
  logic                 rsp_unknown;

  always_comb begin
    for (int i = 0; i < SNOOP_MAX; i++) begin
      over_bound[i] = pending_q[i] && (age_q[i] > AgeW'(SNOOP_BOUND));
    end
  end

  assign rsp_unknown = l2_snp_rsp_valid && !pending_q[l2_snp_rsp.id];

  // The drain priority that the held snoops give is not modelled
  logic unused_wait;
  assign unused_wait = ^snoop_wait;

`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Reset in the first cycle only
  assume property (@(posedge clk_i) started_q ^ !rst_ni);

`ifdef SNOOP_HANDSHAKE
  // Accept every snoop when presented
  assert property (@(posedge clk_i) !rst_ni || !l2_snp_valid || l2_snp_ready);

  // Answer only a snoop that is outstanding
  assert property (@(posedge clk_i) !rst_ni || !rsp_unknown);
`else
  // Answer every snoop within the bound
  assert property (@(posedge clk_i) !rst_ni || (over_bound == '0));
`endif

  // Reach a forced lookup sent back, and a late answer
  cover property (@(posedge clk_i) rst_ni && take_snoop && snoop_req.forced && answer.retry);
  cover property (@(posedge clk_i) rst_ni && answer_last && (age_q[l2_snp_rsp.id] >= AgeW'(30)));
`else
  a_snoop_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l2_snp_valid |-> l2_snp_ready);

  for (genvar i = 0; i < SNOOP_MAX; i++) begin : g_bound
    a_snoop_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q[i] |-> age_q[i] <= AgeW'(SNOOP_BOUND));
  end

  a_snoop_rsp_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    l2_snp_rsp_valid |-> pending_q[l2_snp_rsp.id]);
`endif

endmodule
