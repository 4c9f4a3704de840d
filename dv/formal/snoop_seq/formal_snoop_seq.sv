// Snoop answer bound of the snoop sequencer
module formal_snoop_seq
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
#(
  parameter int unsigned MSHR_COUNT = 2,
  // Snoops that the L2 keeps outstanding at most
  parameter int unsigned SNOOPS     = SNOOP_MAX
) (
  input logic                          clk_i,
  input logic                          rst_ni,
  input logic                          snoop_start_i,
  input logic                          snoop_invalid_i,
  input logic                          snoop_line_i,
  input snoop_id_t                     snoop_id_i,
  input logic                          snoop_rsp_ready_i,
  input logic                          other_valid_i,
  input coh_client_e                   other_client_i,
  input logic                          other_line_i,
  input logic                          answer_retry_i,
  input mesi_e                         answer_state_i,
  input logic        [WRITE_KINDS-1:0] write_valid_i,
  input logic        [WRITE_KINDS-1:0] write_line_i,
  input logic        [ MSHR_COUNT-1:0] entry_valid_i,
  input mshr_phase_e [ MSHR_COUNT-1:0] entry_phase_i,
  input logic        [ MSHR_COUNT-1:0] entry_line_i,
  input logic        [ MSHR_COUNT-1:0] entry_loads_i,
  input logic        [ MSHR_COUNT-1:0] entry_own_i,
  input logic                          done_clean_i,
  input logic                          done_id_i,
  input logic                          track_valid_i,
  input logic                          track_line_i,
  input logic                          line_write_i,
  input logic                          line_write_line_i,
  input logic                          fill_beat_i
);

  localparam int unsigned Lines = 2;
  localparam int unsigned AgeW = 6;
  localparam int unsigned SinceW = AgeW;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam logic [SinceW-1:0] SinceMax = '1;

  // Longest write under way and fill wait after the budget is spent, in
  // cycles of the answer time (Forced lookups, Fills that meet a snoop)
  localparam int unsigned StoreWriteEnd = 5;
  // Allow an atomic write one cycle longer for the match and single snoop
  // tasks, which is the limit of a snoop alone. The deadline of stacked
  // snoops still counts the shorter one.
`ifdef SNOOP_ATOMIC_LIMIT
  localparam int unsigned AtomicWriteEnd = 8;
`else
  localparam int unsigned AtomicWriteEnd = 7;
`endif
  localparam int unsigned FillWaitEnd = 3;

  // Every address is one of two lines of one set
  function automatic line_addr_t line_of(logic pick);
    line_addr_t line;
    line    = '0;
    line[0] = pick;
    return line;
  endfunction

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  logic                             alive_q;
  logic                             l2_snp_valid;
  logic                             l2_snp_ready;
  l2_snp_t                          l2_snp;
  logic                             l2_snp_rsp_valid;
  l2_snp_rsp_t                      l2_snp_rsp;
  logic                             snoop_req_valid;
  logic                             snoop_req_ready;
  coh_req_t                         snoop_req;
  logic                             coh_rsp_valid;
  coh_rsp_t                         coh_rsp;
  mshr_entry_t [    MSHR_COUNT-1:0] entries;
  logic        [WB_TRACK_DEPTH-1:0] track_valid;
  line_addr_t  [WB_TRACK_DEPTH-1:0] track_line;
  mshr_id_t                         done_id;
  line_event_t [         BANKS-1:0] line_write;
  line_event_t [   WRITE_KINDS-1:0] writing;
  logic        [     SNOOP_MAX-1:0] hold_valid;
  line_addr_t  [     SNOOP_MAX-1:0] hold_line;
  line_event_t [     SNOOP_MAX-1:0] wait_line;
  line_event_t [     SNOOP_MAX-1:0] stop_line;
  logic                             urgent;
  logic                             response_holdoff;
  logic        [         Lines-1:0] line_filling;
  logic                             fill_ready_q;
  logic                             fill_second_q;
  logic                             fill_write_q;
  logic                             fill_accept;

  sfl_mshr_snoop #(
    .MSHR_COUNT(MSHR_COUNT)
  ) u_snoop (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .alive_i           (alive_q),
    .l2_snp_valid_i    (l2_snp_valid),
    .l2_snp_ready_o    (l2_snp_ready),
    .l2_snp_i          (l2_snp),
    .l2_snp_rsp_valid_o(l2_snp_rsp_valid),
    .l2_snp_rsp_ready_i(snoop_rsp_ready_i),
    .l2_snp_rsp_o      (l2_snp_rsp),
    .snoop_req_valid_o (snoop_req_valid),
    .snoop_req_ready_i (snoop_req_ready),
    .snoop_req_o       (snoop_req),
    .coh_rsp_valid_i   (coh_rsp_valid),
    .coh_rsp_i         (coh_rsp),
    .entries_i         (entries),
    .track_valid_i     (track_valid),
    .track_line_i      (track_line),
    .done_clean_i      (done_clean_i),
    .done_id_i         (done_id),
    .line_write_i      (line_write),
    .writing_i         (writing),
    .hold_valid_o      (hold_valid),
    .hold_line_o       (hold_line),
    .wait_line_o       (wait_line),
    .stop_line_o       (stop_line),
`ifdef SNOOP_HOLDOFF
    .fill_write_i      (fill_write_q),
    .urgent_o          (urgent),
    .response_holdoff_o(response_holdoff)
`else
    .urgent_o          (urgent)
`endif
  );

  // Drive the MSHR entries, the tracker, the line writes and the writes under
  // way from free inputs
  always_comb begin
    for (int i = 0; i < MSHR_COUNT; i++) begin
      entries[i]               = '0;
      entries[i].valid         = entry_valid_i[i];
      entries[i].phase         = entry_phase_i[i];
      entries[i].line          = line_of(entry_line_i[i]);
      entries[i].loads_waiting = entry_loads_i[i];
      entries[i].own_waiting   = entry_own_i[i];
    end
    track_valid         = '0;
    track_line          = '0;
    track_valid[0]      = track_valid_i;
    track_line[0]       = line_of(track_line_i);
    line_write          = '0;
    line_write[0].valid = line_write_i;
    line_write[0].line  = line_of(line_write_line_i);
    for (int k = 0; k < WRITE_KINDS; k++) begin
      writing[k].valid = write_valid_i[k];
      writing[k].line  = line_of(write_line_i[k]);
    end
  end

  assign done_id = mshr_id_t'(done_id_i);

  // ---------------------------------------------------------------------------
  // L2 snoop channel
  // ---------------------------------------------------------------------------
  // Present nothing before the second cycle after reset, and a snoop only
  // under an ID with none outstanding (Reset, Coherent L2 port)
  logic [SNOOP_MAX-1:0] pending_q;
  logic [SNOOP_MAX-1:0] pending_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  // Use the lowest free ID. The sequencer does not look at the ID, so this
  // loses no case and keeps each ID in the slot of the same number.
  snoop_id_t free_id;

  always_comb begin
    free_id = '0;
    for (int i = SNOOP_MAX - 1; i >= 0; i--) begin
      if (!pending_q[i]) free_id = snoop_id_t'(i);
    end
  end

  assign l2_snp_valid = alive_q && snoop_start_i && !pending_q[snoop_id_i] && (snoop_id_i == free_id)
                        && (32'(free_id) < SNOOPS);

  always_comb begin
    l2_snp      = '0;
    l2_snp.op   = snoop_invalid_i ? SNP_TO_INVALID : SNP_TO_SHARED;
    l2_snp.addr = line_of(snoop_line_i);
    l2_snp.id   = snoop_id_i;
  end

  // ---------------------------------------------------------------------------
  // Answer time and budget of each snoop ID
  // ---------------------------------------------------------------------------
  // Count from the cycle the snoop is presented, less every later cycle in
  // which the L2 holds off the snoop response channel. age_q holds the cycle
  // of the answer time less one, from the cycle after acceptance. The budget
  // is spent in the first cycle c with c + 6 n(c) >= 23, n(c) the other
  // snoops held.
  logic [SNOOP_MAX-1:0][  AgeW-1:0] age_q;
  logic [SNOOP_MAX-1:0]             spent_q;
  logic [SNOOP_MAX-1:0][SinceW-1:0] since_q;
  logic [SNOOP_MAX-1:0]             spent_now;
  logic [SNOOP_MAX-1:0][       2:0] others;
  logic                             snoop_take;
  logic                             answer_last;
  logic                             holdoff;

  assign snoop_take  = l2_snp_valid && l2_snp_ready;
  assign holdoff     = l2_snp_rsp_valid && !snoop_rsp_ready_i;
  assign answer_last = l2_snp_rsp_valid && snoop_rsp_ready_i && l2_snp_rsp.last;

  always_comb begin
    for (int i = 0; i < SNOOP_MAX; i++) begin
      others[i] = '0;
      for (int j = 0; j < SNOOP_MAX; j++) begin
        if ((j != i) && pending_q[j]) others[i] = others[i] + 3'd1;
      end
      spent_now[i] = pending_q[i]
                     && (spent_q[i]
                         || ((32'(age_q[i]) + SNOOP_PORT_SHARE * 32'(others[i]))
                             >= (SNOOP_HOLD_MAX - 2)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q      <= '0;
      pending_line_q <= '0;
      age_q          <= '0;
      spent_q        <= '0;
      since_q        <= '0;
    end else begin
      for (int i = 0; i < SNOOP_MAX; i++) begin
        if (pending_q[i] && !holdoff && (age_q[i] != AgeMax)) begin
          age_q[i] <= age_q[i] + AgeW'(1);
          if (spent_now[i]) since_q[i] <= since_q[i] + SinceW'(1);
        end
        if (pending_q[i]) spent_q[i] <= spent_now[i];
      end
      if (answer_last) begin
        pending_q[l2_snp_rsp.id] <= 1'b0;
        age_q[l2_snp_rsp.id]     <= '0;
        spent_q[l2_snp_rsp.id]   <= 1'b0;
        since_q[l2_snp_rsp.id]   <= '0;
      end
      if (snoop_take) begin
        pending_q[l2_snp.id]      <= 1'b1;
        pending_line_q[l2_snp.id] <= snoop_line_i;
        age_q[l2_snp.id]          <= '0;
        spent_q[l2_snp.id]        <= 1'b0;
        since_q[l2_snp.id]        <= '0;
      end
    end
  end

  // Cycles since the budget of a held snoop of each line was spent, the
  // longest one
  logic [Lines-1:0][SinceW-1:0] line_since;
  logic [Lines-1:0]             line_spent;
  logic [Lines-1:0]             line_pending;

  always_comb begin
    line_since   = '0;
    line_spent   = '0;
    line_pending = '0;
    for (int i = 0; i < SNOOP_MAX; i++) begin
      if (pending_q[i]) line_pending[pending_line_q[i]] = 1'b1;
      if (spent_now[i]) begin
        line_spent[pending_line_q[i]] = 1'b1;
        if (since_q[i] > line_since[pending_line_q[i]]) line_since[pending_line_q[i]] = since_q[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Coherence port
  // ---------------------------------------------------------------------------
  // Take one request a cycle, the snoop client first. A request that reads the
  // line holds the read stage, so the port takes nothing in the next three
  // cycles. While urgent is high only the snoop client and ownership checks
  // are taken.
  logic [1:0] port_block_q;
  logic       port_free;
  logic       take_snoop;
  logic       take_other;
  logic       other_reads;

  assign port_free = (port_block_q == '0);
  assign take_snoop = port_free && snoop_req_valid;
  assign take_other      = port_free && !snoop_req_valid && other_valid_i
                           && (other_client_i inside {COH_CLIENT_VICTIM, COH_CLIENT_SB,
                                                      COH_CLIENT_FLUSH, COH_CLIENT_AMO})
                           && ((other_client_i == COH_CLIENT_SB) || !urgent);
  assign other_reads = take_other && (other_client_i != COH_CLIENT_SB);
  assign snoop_req_ready = take_snoop;

  // Send a lookup of a snoop with budget left back at will. Send a forced
  // lookup back only while a write under way of its line is in its lookup
  // cycle, and at most once while snoops of its line are held.
  logic [Lines-1:0] forced_refused_q;
  logic             snoop_retry;
  logic             snoop_data;
  logic             forced_retry;

  assign forced_retry = take_snoop && snoop_req.forced && answer_retry_i
                        && !forced_refused_q[snoop_req.line[0]];
  assign snoop_retry = snoop_req.forced ? forced_retry : answer_retry_i;
  assign snoop_data   = !snoop_retry && ((answer_state_i == MESI_M)
                        || ((answer_state_i == MESI_E) && (snoop_req.op == COH_SNOOP_INVALID)));

  // Answer in the cycle after the lookup, or four cycles after it with data
  typedef struct packed {
    coh_client_e client;
    logic        retry;
    mesi_e       state;
    logic        line;
  } answer_t;

  localparam int unsigned AnswerStages = 5;

  logic      [AnswerStages-1:0] stage_valid_q;
  answer_t   [AnswerStages-1:0] stage_q;
  snoop_id_t [AnswerStages-1:0] stage_slot_q;
  answer_t                      answer;
  logic                         answer_data;
  logic                         retry_line_q;
  logic                         retry_wait_q;

  always_comb begin
    answer      = '0;
    answer_data = 1'b0;
    if (take_snoop) begin
      answer.client = COH_CLIENT_SNOOP;
      answer.retry  = snoop_retry;
      answer.state  = snoop_retry ? MESI_I : answer_state_i;
      answer.line   = snoop_req.line[0];
      answer_data   = snoop_data;
    end else begin
      answer.client = other_client_i;
      answer.state  = answer_state_i;
      answer.line   = other_line_i;
      answer_data   = other_reads;
    end
  end

  always_comb begin
    coh_rsp        = '0;
    coh_rsp.client = stage_q[0].client;
    coh_rsp.hit    = stage_q[0].state != MESI_I;
    coh_rsp.retry  = stage_q[0].retry;
    coh_rsp.state  = stage_q[0].state;
    coh_rsp.dirty  = stage_q[0].state == MESI_M;
    coh_rsp.line   = line_of(stage_q[0].line);
  end

  assign coh_rsp_valid = stage_valid_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q    <= '0;
      stage_q          <= '0;
      stage_slot_q     <= '0;
      port_block_q     <= '0;
      forced_refused_q <= '0;
      retry_wait_q     <= 1'b0;
      retry_line_q     <= 1'b0;
    end else begin
      for (int s = 0; s < AnswerStages - 1; s++) begin
        stage_valid_q[s] <= stage_valid_q[s+1];
        stage_q[s]       <= stage_q[s+1];
        stage_slot_q[s]  <= stage_slot_q[s+1];
      end
      stage_valid_q[AnswerStages-1] <= 1'b0;
      stage_q[AnswerStages-1]       <= '0;
      stage_slot_q[AnswerStages-1]  <= '0;
      if (take_snoop || take_other) begin
        stage_valid_q[answer_data?4 : 1] <= 1'b1;
        stage_q[answer_data?4 : 1]       <= answer;
        stage_slot_q[answer_data?4 : 1]  <= u_snoop.req_slot_q;
      end
      if ((take_snoop || take_other) && answer_data) port_block_q <= 2'd3;
      else if (!port_free) port_block_q <= port_block_q - 2'd1;

      forced_refused_q <= forced_refused_q & line_pending;
      if (forced_retry) forced_refused_q[snoop_req.line[0]] <= 1'b1;
      retry_wait_q <= forced_retry;
      retry_line_q <= snoop_req.line[0];
    end
  end

  // ---------------------------------------------------------------------------
  // Holds, writes under way and fills within their limits
  // ---------------------------------------------------------------------------
  logic limits_kept;

  always_comb begin
    line_filling = '0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (entry_valid_i[i] && phase_filling(entry_phase_i[i])) line_filling[entry_line_i[i]] = 1'b1;
    end
    limits_kept = 1'b1;
    // A forced lookup sent back found a write under way of its line
    if (retry_wait_q && !(write_valid_i != '0 && (
        (write_valid_i[0] && (write_line_i[0] == retry_line_q)) ||
        (write_valid_i[1] && (write_line_i[1] == retry_line_q)) ||
        (write_valid_i[2] && (write_line_i[2] == retry_line_q))))) begin
      limits_kept = 1'b0;
    end
    for (int l = 0; l < Lines; l++) begin
      // Writes under way end by c + 5, an atomic write by c + 7
      for (int k = 0; k < WRITE_KINDS; k++) begin
        if (write_valid_i[k] && (write_line_i[k] == 1'(l)) && line_spent[l] &&
            (32'(line_since[l]) >= ((k == WRITE_ATOMIC) ? AtomicWriteEnd : StoreWriteEnd))) begin
          limits_kept = 1'b0;
        end
      end
      // A fill of the line ends its wait by c + 3
      if (line_filling[l] && line_spent[l] && (32'(line_since[l]) >= FillWaitEnd)) begin
        limits_kept = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic [SNOOP_MAX-1:0] over_bound;
  logic                 rsp_unknown;
  logic                 refused_unwritten;

  always_comb begin
    for (int i = 0; i < SNOOP_MAX; i++) begin
      over_bound[i] = pending_q[i] && (age_q[i] >= AgeW'(SNOOP_BOUND));
    end
  end

  assign rsp_unknown = l2_snp_rsp_valid && !pending_q[l2_snp_rsp.id];

  // Relate the port's answers in flight to the sequencer's lookups in
  // flight, oldest first, and the response register to its slot. The
  // stage of each snoop answer notes the sequencer slot for this only.
  logic flight_matches;
  logic stages_ordered;
  logic phases_known;
  logic output_matches;

  always_comb begin
    int unsigned count;
    int unsigned expected;
    logic [SNOOP_MAX-1:0] in_flight;
    count          = 0;
    flight_matches = 1'b1;
    in_flight      = '0;
    expected       = 32'(u_snoop.flight_count_q);
    for (int k = 0; k < AnswerStages; k++) begin
      if (stage_valid_q[k] && (stage_q[k].client == COH_CLIENT_SNOOP)) begin
        if ((count >= 2) || (u_snoop.flight_slot_q[count] != stage_slot_q[k]))
          flight_matches = 1'b0;
        count++;
      end
    end
    if (u_snoop.req_valid_q) begin
      if ((count >= 2) || (u_snoop.flight_slot_q[count] != u_snoop.req_slot_q))
        flight_matches = 1'b0;
      count++;
    end
    if (count != expected) flight_matches = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (k < expected) in_flight[u_snoop.flight_slot_q[k]] = 1'b1;
    end
    if ((expected == 2) && (u_snoop.flight_slot_q[0] == u_snoop.flight_slot_q[1]))
      flight_matches = 1'b0;
    phases_known = 1'b1;
    for (int i = 0; i < SNOOP_MAX; i++) begin
      if (u_snoop.phase_q[i] > SNP_SEND) phases_known = 1'b0;
      if ((u_snoop.phase_q[i] == SNP_LOOKUP) != in_flight[i]) flight_matches = 1'b0;
      if ((u_snoop.phase_q[i] == SNP_SEND) != (u_snoop.out_valid_q && (u_snoop.out_slot_q == i))) begin
        phases_known = 1'b0;
      end
    end
    stages_ordered = 1'b1;
    for (int k = 2; k < AnswerStages; k++) begin
      if (stage_valid_q[k] && !((port_block_q != '0) && (k == 32'(port_block_q) + 1)))
        stages_ordered = 1'b0;
    end
    if ((port_block_q != '0) && !stage_valid_q[32'(port_block_q)+1]) stages_ordered = 1'b0;
    output_matches = !u_snoop.out_valid_q || (u_snoop.out_q.id == snoop_id_t'(u_snoop.out_slot_q));
  end

  // Allow the response hold-off in cycle t only for a snoop held in t whose
  // response was not presented by t, and whose budget is spent or
  // c + 2 + 6 (n + a) >= 23 (Response hold-off)
  logic [SNOOP_MAX-1:0] rsp_seen_q;
  logic                 holdoff_allowed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_seen_q <= '0;
    end else begin
      if (l2_snp_rsp_valid) rsp_seen_q[l2_snp_rsp.id] <= 1'b1;
      if (snoop_take) rsp_seen_q[l2_snp.id] <= 1'b0;
    end
  end

  always_comb begin
    holdoff_allowed = 1'b0;
    for (int i = 0; i < SNOOP_MAX; i++) begin
      if (pending_q[i] && !rsp_seen_q[i] && !(l2_snp_rsp_valid && (l2_snp_rsp.id == snoop_id_t'(i)))
          && (spent_now[i] || ((32'(age_q[i]) + 3 + SNOOP_PORT_SHARE * (32'(others[i])
                                + (snoop_take ? 1 : 0))) >= SNOOP_HOLD_MAX - 1))) begin
        holdoff_allowed = 1'b1;
      end
    end
  end

`ifndef SNOOP_HOLDOFF
  assign response_holdoff = 1'b0;
`endif

  // Write fill beats as the response channel lets them in: a first beat
  // only while the channel is open, its second beat in the next cycle, and
  // each written in the cycle after it is accepted. The sequencer only
  // checks them against its hold-off.
  assign fill_accept = fill_ready_q && (fill_second_q || fill_beat_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ready_q  <= 1'b0;
      fill_second_q <= 1'b0;
      fill_write_q  <= 1'b0;
    end else begin
      fill_ready_q  <= !response_holdoff || (fill_accept && !fill_second_q);
      fill_second_q <= fill_accept && !fill_second_q;
      fill_write_q  <= fill_accept;
    end
  end

  // Each held snoop sits in the sequencer slot of its ID number, with the
  // same answer time count, budget state and line
  logic [SNOOP_MAX-1:0] slot_busy;
  logic [SNOOP_MAX-1:0] slot_matches;

  always_comb begin
    for (int i = 0; i < SNOOP_MAX; i++) begin
      slot_busy[i] = u_snoop.phase_q[i] != SNP_FREE;
      slot_matches[i] = (u_snoop.id_q[i] == snoop_id_t'(i)) && (u_snoop.age_q[i] == age_q[i])
                        && (u_snoop.spent_q[i] == spent_q[i])
                        && (u_snoop.line_q[i] == line_of(pending_line_q[i]));
    end
  end

  // Invariants of every reachable state, which the k-induction of the bound
  // needs because an unreachable start state can stall a snoop at any count
  logic [SNOOP_MAX-1:0] slot_at_rest;
  logic [SNOOP_MAX-1:0] spent_by_count;
  logic [SNOOP_MAX-1:0] since_by_count;
  logic [SNOOP_MAX-1:0][SNOOP_MAX-1:0][AgeW-1:0] arrival;
  logic [SNOOP_MAX-1:0] refusal_noted;
  logic [SNOOP_MAX-1:0] behind_older;
  logic [SNOOP_MAX-1:0] behind_spent;
  logic [SNOOP_MAX-1:0] behind_unpicked;
  logic [SNOOP_MAX-1:0] spent_in_order;
  logic                 refusal_early;
  logic [SNOOP_MAX-1:0] taken_q;
  logic                 output_consistent;
  logic                 input_unused;
  logic                 stages_consistent;

  // Note the snoop accepted in the cycle before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      taken_q <= '0;
      if (snoop_take) taken_q[l2_snp.id] <= 1'b1;
    end
  end

  // A snoop placed behind another one was accepted when that one's budget
  // was spent, or nearly so
  localparam int unsigned BehindLead = SNOOP_HOLD_MAX - SNOOP_LOOKUP_LEAD - 1 - SNOOP_PORT_SHARE
                                       * (SNOOP_MAX - 1);

  always_comb begin
    for (int i = 0; i < SNOOP_MAX; i++) begin
      int unsigned used;
      used = 32'(age_q[i]) + SNOOP_PORT_SHARE * ((others[i] == '0) ? 0 : 32'(others[i]) - 1);
      slot_at_rest[i] = pending_q[i] || ((age_q[i] == '0) && !spent_q[i] && (since_q[i] == '0));
      spent_by_count[i] = !pending_q[i]
                          || (spent_q[i] ? (32'(age_q[i]) + SNOOP_PORT_SHARE * (SNOOP_MAX - 1)
                                            >= SNOOP_HOLD_MAX - 2)
                                         : (used < (SNOOP_HOLD_MAX - 1)));
      since_by_count[i] = !pending_q[i]
                          || (((since_q[i] == '0) || (spent_q[i] && (32'(since_q[i]) + 4 <= 32'(age_q[i]))))
                              && ((32'(age_q[i]) < SNOOP_HOLD_MAX - 2)
                                  || (32'(since_q[i]) >= 32'(age_q[i]) - (SNOOP_HOLD_MAX - 2))
                                  || (since_q[i] == SinceMax)));
      // Bound the age at which the budget was spent from the snoops held
      // now. Snoop j has been held since age_q[i] - age_q[j], and m snoops
      // held from age y on spend it by age y when y + 6 m reaches 22.
      for (int j = 0; j < SNOOP_MAX; j++) begin
        arrival[i][j] = (age_q[j] < age_q[i]) ? age_q[i] - age_q[j] : '0;
      end
      for (int m = 1; m < SNOOP_MAX; m++) begin
        for (int c = 0; c <= SNOOP_MAX; c++) begin
          logic [AgeW-1:0] spend_age;
          logic [     2:0] present;
          spend_age = AgeW'(SNOOP_HOLD_MAX - SNOOP_LOOKUP_LEAD - SNOOP_PORT_SHARE * m);
          if ((c < SNOOP_MAX) && (c != i) && pending_q[c] && (arrival[i][c] > spend_age)) begin
            spend_age = arrival[i][c];
          end
          present = '0;
          for (int j = 0; j < SNOOP_MAX; j++) begin
            if ((j != i) && pending_q[j] && (arrival[i][j] <= spend_age)) present = present + 3'd1;
          end
          if (pending_q[i] && (32'(present) >= m) && (age_q[i] > spend_age) && (age_q[i] != AgeMax)
              && (!spent_q[i] || ((since_q[i] != SinceMax)
                                  && (AgeW'(since_q[i]) < age_q[i] - spend_age)))) begin
            since_by_count[i] = 1'b0;
          end
        end
      end
      refusal_noted[i] = !pending_q[i] || !u_snoop.forced_refused_q[i]
                         || forced_refused_q[pending_line_q[i]];
      // Keep a snoop placed behind another one out of the port, behind a
      // snoop spent at least as long as it has been held
      behind_older[i] = 1'b1;
      behind_spent[i] = 1'b1;
      behind_unpicked[i] = !pending_q[i] || (u_snoop.behind_q[i] == '0)
                           || (u_snoop.phase_q[i] != SNP_LOOKUP);
      // Spend the older budgets first
      spent_in_order[i] = 1'b1;
      for (int j = 0; j < SNOOP_MAX; j++) begin
        if (pending_q[i] && pending_q[j] && spent_q[i] && !spent_q[j] && (age_q[j] >= age_q[i])) begin
          spent_in_order[i] = 1'b0;
        end
      end
      for (int j = 0; j < SNOOP_MAX; j++) begin
        if (pending_q[i] && !taken_q[i] && u_snoop.behind_q[i][j]
            && (!u_snoop.spent_q[j]
                || ((since_q[j] < age_q[i]) && (since_q[j] != SinceMax) && (age_q[j] != AgeMax)))) begin
          behind_spent[i] = 1'b0;
        end
        if (pending_q[i] && pending_q[j] && u_snoop.behind_q[i][j]
            && ((j == i) || ((32'(age_q[j]) < 32'(age_q[i]) + BehindLead) && (age_q[j] != AgeMax)))) begin
          behind_older[i] = 1'b0;
        end
      end
    end
    // A forced lookup is sent back only for a write under way, which ends
    // by cycle c + 7, so its answer comes back by then. An answer that
    // sends a lookup back never carries data.
    refusal_early = 1'b1;
    for (int k = 0; k < AnswerStages; k++) begin
      if (stage_valid_q[k] && stage_q[k].retry
          && ((k >= 2) || ((stage_q[k].client == COH_CLIENT_SNOOP) && u_snoop.forced_sent_q[stage_slot_q[k]]
                           && (since_q[stage_slot_q[k]] > SinceW'(7 - k))))) begin
        refusal_early = 1'b0;
      end
    end
    output_consistent = !u_snoop.out_valid_q
                        || ((!u_snoop.out_q.beat || u_snoop.out_q.last)
                            && (u_snoop.out_q.last || u_snoop.has_data_q[u_snoop.out_slot_q])
                            && (u_snoop.out_q.has_data == u_snoop.has_data_q[u_snoop.out_slot_q])
                            && (u_snoop.out_q.last == (!u_snoop.out_q.has_data || u_snoop.out_q.beat)));
    input_unused = (u_snoop.input_wait_q == '0);
    stages_consistent = !u_snoop.req_valid_q
                        || (u_snoop.req_q.line == line_of(pending_line_q[u_snoop.req_slot_q]));
    for (int k = 0; k < AnswerStages; k++) begin
      if (stage_valid_q[k] && (stage_q[k].client == COH_CLIENT_SNOOP)) begin
        if (stage_q[k].line != pending_line_q[stage_slot_q[k]]) stages_consistent = 1'b0;
        if (stage_q[k].retry && (stage_q[k].state != MESI_I)) stages_consistent = 1'b0;
        if (stage_q[k].retry && u_snoop.forced_sent_q[stage_slot_q[k]]
            && !forced_refused_q[pending_line_q[stage_slot_q[k]]]) begin
          stages_consistent = 1'b0;
        end
      end
    end
  end

  // Cycle counts of the deadline, wide enough for every chain of snoops
  typedef logic [9:0] cycles_t;

  // Cycles each spent snoop may still need, at worst, to its last transfer.
  // A snoop placed behind another one waits for that one's lookup to be
  // answered. Older spent snoops take their port work ahead of it.
  logic [SNOOP_MAX-1:0] only_configured;
  logic [SNOOP_MAX-1:0] placed_behind;
  logic [SNOOP_MAX-1:0] retry_forced;
  logic [SNOOP_MAX-1:0] deadline_kept;
  logic [SNOOP_MAX-1:0] final_lookup;
  cycles_t              remaining [SNOOP_MAX];
  cycles_t              port_work [SNOOP_MAX];
  cycles_t              ahead_work[SNOOP_MAX];
  cycles_t              block_end [SNOOP_MAX];
  logic [SNOOP_MAX-1:0] needs_port;
  logic [SNOOP_MAX-1:0] answer_due;
  logic [SNOOP_MAX-1:0] request_ahead;
  cycles_t              ready_in  [SNOOP_MAX];
  cycles_t              out_block [SNOOP_MAX];
  cycles_t              late_beats[SNOOP_MAX];
  cycles_t              shared_work[SNOOP_MAX];
  cycles_t              ahead_of  [SNOOP_MAX][SNOOP_MAX];

  function automatic cycles_t larger(cycles_t a, cycles_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic cycles_t smaller(cycles_t a, cycles_t b);
    return (a < b) ? a : b;
  endfunction

  // Last transfer of a lookup taken in cycle take, after the end of a write
  // that can still send it back
  function automatic cycles_t lookup_end(cycles_t take, logic final_one, cycles_t write_wait);
    return (final_one || (take + 1 >= write_wait)) ? take + 8 : larger(take + 2, write_wait) + 9;
  endfunction

  always_comb begin
    for (int i = 0; i < SNOOP_MAX; i++) begin
      // No write under way of the line is left from cycle c + 7, so no
      // later lookup is sent back
      final_lookup[i]    = u_snoop.forced_refused_q[i] || forced_refused_q[pending_line_q[i]]
                           || (since_q[i] >= SinceW'(AtomicWriteEnd));
      only_configured[i] = (i < SNOOPS) || !pending_q[i];
      retry_forced[i]    = 1'b1;

      // A lookup sent back more than two counted cycles after the budget
      // was spent was taken with the force flag
      for (int k = 0; k < AnswerStages; k++) begin
        if (stage_valid_q[k] && (stage_q[k].client == COH_CLIENT_SNOOP) && (stage_slot_q[k] == i)
            && stage_q[k].retry && pending_q[i] && (since_q[i] >= 3) && !u_snoop.forced_sent_q[i]) begin
          retry_forced[i] = 1'b0;
        end
      end

      // Every snoop accepted after this one's budget was spent waits behind
      // it while it waits for its lookup. So does one accepted in the cycle
      // before, unless the budget was spent during a response hold-off that
      // followed. The spend count plus the shares of the new snoop and of
      // the older ones held is then still below 22.
      placed_behind[i] = 1'b1;
      for (int j = 0; j < SNOOP_MAX; j++) begin
        int unsigned held_before;
        held_before = 1;
        for (int k = 0; k < SNOOP_MAX; k++) begin
          if ((k != i) && (k != j) && pending_q[k] && (age_q[k] > age_q[j])) held_before++;
        end
        if ((j != i) && pending_q[i] && pending_q[j] && spent_q[i] && u_snoop.waiting[i]
            && (since_q[i] != SinceMax) && (age_q[i] != AgeMax) && !u_snoop.behind_q[j][i]
            && ((since_q[i] > age_q[j])
                || ((since_q[i] == age_q[j])
                    && (32'(age_q[i] - since_q[i]) + SNOOP_PORT_SHARE * held_before
                        >= SNOOP_HOLD_MAX - 2)))) begin
          placed_behind[i] = 1'b0;
        end
      end
      block_end[i]       = 0;
      shared_work[i]     = 0;
      ahead_of[i]        = '{default: 0};
      out_block[i]       = 0;
      late_beats[i]      = 0;
      ready_in[i]        = 0;
      remaining[i]       = 0;
      port_work[i]       = 0;
      ahead_work[i]      = 0;
      request_ahead[i]   = 1'b0;
    end

    for (int pass = 0; pass < SNOOP_MAX; pass++) begin
      // Work out each snoop's own steps, given when its blocks end
      for (int i = 0; i < SNOOP_MAX; i++) begin
        cycles_t since;
        cycles_t fill_wait;
        cycles_t write_wait;
        cycles_t eligible_in;
        cycles_t take_in;
        since        = 32'(since_q[i]);
        fill_wait    = (since < 3) ? 3 - since : 0;
        write_wait   = (since < 7) ? 7 - since : 0;
        remaining[i]  = 0;
        port_work[i]  = 0;
        needs_port[i] = u_snoop.phase_q[i] == SNP_CHECK;
        answer_due[i] = 1'b0;
        case (u_snoop.phase_q[i])
          SNP_SEND: remaining[i] = u_snoop.out_q.last ? 0 : 1;
          SNP_RESP: begin
            ready_in[i]  = 0;
            remaining[i] = larger(1 + 32'(u_snoop.has_data_q[i])
                                  + ((u_snoop.out_valid_q && !u_snoop.out_q.last) ? 1 : 0),
                                  out_block[i] + 1 + 32'(u_snoop.has_data_q[i])) + late_beats[i];
          end
          SNP_LOOKUP: begin
            if (u_snoop.req_valid_q && (u_snoop.req_slot_q == i)) begin
              take_in       = 32'(port_block_q);
              needs_port[i] = 1'b1;
              remaining[i]  = (final_lookup[i] || (take_in + 1 >= write_wait)) ? take_in + 8
                              : larger(larger(take_in + 2, write_wait), block_end[i]) + 9;
              port_work[i] = final_lookup[i] ? 4 : 6;
            end
            for (int k = 0; k < AnswerStages; k++) begin
              if (stage_valid_q[k] && (stage_q[k].client == COH_CLIENT_SNOOP)
                  && (stage_slot_q[k] == i)) begin
                needs_port[i] = stage_q[k].retry;
                answer_due[i] = !stage_q[k].retry;
                if (!stage_q[k].retry) begin
                  ready_in[i]  = k + 1;
                  remaining[i] = larger(k + 3, out_block[i] + 2) + late_beats[i];
                end else if (u_snoop.forced_sent_q[i] || final_lookup[i]) begin
                  remaining[i] = larger(larger(k, write_wait), block_end[i]) + 9;
                  port_work[i] = 4;
                end else begin
                  remaining[i] = larger(larger(k + 3, write_wait), block_end[i]) + 9;
                  port_work[i] = 6;
                end
              end
            end
          end
          default: begin
            cycles_t own_in;
            cycles_t own_end;
            own_in       = u_snoop.forced_refused_q[i] ? larger(fill_wait, write_wait) : fill_wait;
            eligible_in  = larger(own_in, block_end[i]);
            take_in      = larger(eligible_in + 1, 32'(port_block_q) + (request_ahead[i] ? 4 : 0));
            remaining[i] = lookup_end(take_in, final_lookup[i], write_wait);
            // The port work that every snoop in front already counted is
            // taken once, unless the snoop's own waits end later
            own_end = lookup_end(larger(own_in + 1, 32'(port_block_q) + (request_ahead[i] ? 4 : 0)),
                                 final_lookup[i], write_wait);
            remaining[i] = larger(remaining[i] - smaller(shared_work[i], remaining[i]), own_end);
            port_work[i] = final_lookup[i] ? 4 : 6;
          end
        endcase
      end

      // Add the work of the snoops ahead
      for (int i = 0; i < SNOOP_MAX; i++) begin
        ahead_work[i]    = 0;
        ahead_of[i]      = '{default: 0};
        out_block[i]     = 0;
        late_beats[i]    = 0;
        request_ahead[i] = 1'b0;
        for (int j = 0; j < SNOOP_MAX; j++) begin
          if ((j != i) && pending_q[j]) begin
            if (needs_port[i]) begin
              if (!(u_snoop.behind_q[i][j] && spent_q[j] && u_snoop.waiting[j])
                  && !u_snoop.behind_q[j][i] && needs_port[j]) begin
                // An older forced lookup in the request register that cannot
                // be sent back again is taken when the port is next free, as
                // a younger one is
                if (spent_q[j] && u_snoop.older[j][i]
                    && !(final_lookup[j] && u_snoop.req_valid_q && (u_snoop.req_slot_q == j))) begin
                  ahead_work[i] += port_work[j];
                  ahead_of[i][j] = port_work[j];
                end else if (u_snoop.req_valid_q && (u_snoop.req_slot_q == j)) begin
                  // The port takes that lookup when it is next free, so a
                  // waiting snoop is taken no earlier than 4 cycles later
                  if (u_snoop.phase_q[i] == SNP_CHECK) begin
                    request_ahead[i] = 1'b1;
                  end else begin
                    ahead_work[i] += 4;
                    ahead_of[i][j] = 4;
                  end
                end
              end
            end else if ((u_snoop.phase_q[i] == SNP_RESP) || answer_due[i]) begin
              // A younger answer goes first only if picked before this one
              // is ready, so it holds the channel at most to that cycle
              // plus its second beat. A snoop that may overtake the answer
              // in front later is older than this one or goes first only
              // before this one is ready, so its beats are left out of
              // that answer's count.
              if (((u_snoop.phase_q[j] == SNP_RESP) || answer_due[j]) && u_snoop.older[j][i]
                  && (ready_in[j] <= ready_in[i])) begin
                out_block[i] = larger(out_block[i], remaining[j] - smaller(late_beats[j], remaining[j]));
              end else if (((u_snoop.phase_q[j] == SNP_RESP) || answer_due[j]) && (ready_in[j] < ready_in[i])) begin
                out_block[i] = larger(out_block[i],
                                      smaller(remaining[j] - smaller(late_beats[j], remaining[j]),
                                              ready_in[i] + (answer_due[j] ? 1 : 32'(u_snoop.has_data_q[j]))));
              end
              // An older snoop answered later, from the tracker or its own
              // lookup, still goes first if it is ready before this one is
              // picked
              if (u_snoop.older[j][i] && ((u_snoop.phase_q[j] == SNP_CHECK)
                                          || ((u_snoop.phase_q[j] == SNP_LOOKUP)
                                              && !(answer_due[j] && (ready_in[j] <= ready_in[i]))))) begin
                late_beats[i] += 2;
              end
            end
          end
        end
      end

      // End each block when the snoop in front leaves its lookup, and note
      // the port work that every snoop in front counted as well
      for (int i = 0; i < SNOOP_MAX; i++) begin
        cycles_t counted[SNOOP_MAX];
        block_end[i]   = 0;
        shared_work[i] = 0;
        counted        = ahead_of[i];
        for (int j = 0; j < SNOOP_MAX; j++) begin
          if ((j != i) && pending_q[j] && needs_port[i] && u_snoop.behind_q[i][j] && spent_q[j]
              && u_snoop.waiting[j]) begin
            block_end[i] = larger(block_end[i], remaining[j] + ahead_work[j] - 1);
            for (int k = 0; k < SNOOP_MAX; k++) counted[k] = smaller(counted[k], ahead_of[j][k]);
          end
        end
        if (block_end[i] != 0) begin
          for (int k = 0; k < SNOOP_MAX; k++) shared_work[i] += counted[k];
        end
      end
    end

    for (int i = 0; i < SNOOP_MAX; i++) begin
      deadline_kept[i] = !pending_q[i] || !spent_q[i]
                         || (32'(age_q[i]) + remaining[i] + ahead_work[i] < SNOOP_BOUND);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{fill_write_q, hold_valid, hold_line, wait_line, stop_line, l2_snp_rsp.data,
                            l2_snp_rsp.state, l2_snp_rsp.has_data, l2_snp_rsp.beat};

`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Start in reset, and reset again in any cycle
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !rst_ni || limits_kept);

`ifdef SNOOP_MATCH
  // Accept every snoop when presented and answer only one that is held
  assert property (@(posedge clk_i) !rst_ni || !l2_snp_valid || l2_snp_ready);
  assert property (@(posedge clk_i) !rst_ni || !rsp_unknown);

  // Keep the harness's count of each snoop in step with the sequencer's slot
  // of the same number
  for (genvar i = 0; i < SNOOP_MAX; i++) begin : g_match
    assert property (@(posedge clk_i) !rst_ni || (pending_q[i] == slot_busy[i]));
    assert property (@(posedge clk_i) !rst_ni || !pending_q[i] || slot_matches[i]);
  end
  assert property (@(posedge clk_i) !rst_ni || flight_matches);
  assert property (@(posedge clk_i) !rst_ni || stages_ordered);
  assert property (@(posedge clk_i) !rst_ni || phases_known);
  assert property (@(posedge clk_i) !rst_ni || output_matches);
  assert property (@(posedge clk_i) !rst_ni || (slot_at_rest == '1));
  assert property (@(posedge clk_i) !rst_ni || (spent_by_count == '1));
  assert property (@(posedge clk_i) !rst_ni || (since_by_count == '1));
  assert property (@(posedge clk_i) !rst_ni || (refusal_noted == '1));
  assert property (@(posedge clk_i) !rst_ni || (behind_older == '1));
  assert property (@(posedge clk_i) !rst_ni || output_consistent);
  assert property (@(posedge clk_i) !rst_ni || input_unused);
  assert property (@(posedge clk_i) !rst_ni || stages_consistent);
`else
  // Take the properties of the match task as proved, and answer each snoop
  // within the bound
  assume property (@(posedge clk_i) !rst_ni || !l2_snp_valid || l2_snp_ready);
  assume property (@(posedge clk_i) !rst_ni || !rsp_unknown);
  for (genvar i = 0; i < SNOOP_MAX; i++) begin : g_match
    assume property (@(posedge clk_i) !rst_ni || (pending_q[i] == slot_busy[i]));
    assume property (@(posedge clk_i) !rst_ni || !pending_q[i] || slot_matches[i]);
  end
  assume property (@(posedge clk_i) !rst_ni || flight_matches);
  assume property (@(posedge clk_i) !rst_ni || stages_ordered);
  assume property (@(posedge clk_i) !rst_ni || phases_known);
  assume property (@(posedge clk_i) !rst_ni || output_matches);
  // Take the invariants as proved only where the deadline needs them,
  // because they slow down the cover task
`ifdef SNOOP_INVARIANTS
  assume property (@(posedge clk_i) !rst_ni || (slot_at_rest == '1));
  assume property (@(posedge clk_i) !rst_ni || (spent_by_count == '1));
  assume property (@(posedge clk_i) !rst_ni || (since_by_count == '1));
  assume property (@(posedge clk_i) !rst_ni || (refusal_noted == '1));
  assume property (@(posedge clk_i) !rst_ni || (behind_older == '1));
  assume property (@(posedge clk_i) !rst_ni || output_consistent);
  assume property (@(posedge clk_i) !rst_ni || input_unused);
  assume property (@(posedge clk_i) !rst_ni || stages_consistent);
`endif
`ifdef SNOOP_DEADLINE
  assume property (@(posedge clk_i) !rst_ni || (behind_spent == '1));
  assume property (@(posedge clk_i) !rst_ni || (behind_unpicked == '1));
  assume property (@(posedge clk_i) !rst_ni || (spent_in_order == '1));
  assume property (@(posedge clk_i) !rst_ni || refusal_early);
`endif
`ifdef SNOOP_ORDER
  // Prove the invariants of the placement and spend order on top of the
  // match task's
  assert property (@(posedge clk_i) !rst_ni || (behind_spent == '1));
  assert property (@(posedge clk_i) !rst_ni || (behind_unpicked == '1));
  assert property (@(posedge clk_i) !rst_ni || (spent_in_order == '1));
  assert property (@(posedge clk_i) !rst_ni || refusal_early);
`elsif SNOOP_HOLDOFF_ONLY
  assert property (@(posedge clk_i) !rst_ni || !response_holdoff || holdoff_allowed);
`else
  assert property (@(posedge clk_i) !rst_ni || (over_bound == '0));
`ifdef SNOOP_DEADLINE
  assert property (@(posedge clk_i) !rst_ni || (only_configured == '1));
  assert property (@(posedge clk_i) !rst_ni || (placed_behind == '1));
  assert property (@(posedge clk_i) !rst_ni || (retry_forced == '1));
  assert property (@(posedge clk_i) !rst_ni || (deadline_kept == '1));
`endif
`endif
`endif

  // Reach a forced lookup sent back and a late answer
  cover property (@(posedge clk_i) rst_ni && forced_retry);
  cover property (@(posedge clk_i) rst_ni && answer_last && (age_q[l2_snp_rsp.id] >= AgeW'(29)));
`else
  m_limits_kept :
  assume property (@(posedge clk_i) disable iff (!rst_ni) limits_kept);

  a_snoop_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l2_snp_valid |-> l2_snp_ready);

  a_snoop_rsp_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) l2_snp_rsp_valid |-> pending_q[l2_snp_rsp.id]);

  a_flight_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flight_matches);

  a_stages_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stages_ordered);

  a_phases_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phases_known);

  a_output_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) output_matches);

  a_slot_at_rest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_at_rest == '1);

  a_spent_by_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spent_by_count == '1);

  a_since_by_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) since_by_count == '1);

  a_refusal_noted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refusal_noted == '1);

  a_behind_older :
  assert property (@(posedge clk_i) disable iff (!rst_ni) behind_older == '1);

  a_behind_spent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) behind_spent == '1);

  a_behind_unpicked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) behind_unpicked == '1);

  a_spent_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) spent_in_order == '1);

  a_refusal_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refusal_early);

  a_output_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) output_consistent);

  a_input_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) input_unused);

  a_stages_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stages_consistent);

  a_holdoff_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) response_holdoff |-> holdoff_allowed);

  for (genvar i = 0; i < SNOOP_MAX; i++) begin : g_bound
    a_slot_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q[i] == slot_busy[i]);

    a_slot_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q[i] |-> slot_matches[i]);

    a_retry_forced :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retry_forced[i]);

    a_placed_behind :
    assert property (@(posedge clk_i) disable iff (!rst_ni) placed_behind[i]);

    a_deadline_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni) deadline_kept[i]);

    a_snoop_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q[i] |-> age_q[i] < AgeW'(SNOOP_BOUND));
  end
`endif

endmodule
