// Snoop sequencing
module sfl_mshr_snoop
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
#(
  parameter int unsigned MSHR_COUNT = 12
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             alive_i,
  input  logic                             l2_snp_valid_i,
  output logic                             l2_snp_ready_o,
  input  l2_snp_t                          l2_snp_i,
  output logic                             l2_snp_rsp_valid_o,
  input  logic                             l2_snp_rsp_ready_i,
  output l2_snp_rsp_t                      l2_snp_rsp_o,
  output logic                             snoop_req_valid_o,
  input  logic                             snoop_req_ready_i,
  output coh_req_t                         snoop_req_o,
  input  logic                             coh_rsp_valid_i,
  input  coh_rsp_t                         coh_rsp_i,
  input  mshr_entry_t [    MSHR_COUNT-1:0] entries_i,
  input  logic        [WB_TRACK_DEPTH-1:0] track_valid_i,
  input  line_addr_t  [WB_TRACK_DEPTH-1:0] track_line_i,
  input  logic                             done_clean_i,
  input  mshr_id_t                         done_id_i,
  input  line_event_t [         BANKS-1:0] line_write_i,
  input  line_event_t [   WRITE_KINDS-1:0] writing_i,
  input  logic                             fill_write_i,
  output logic        [     SNOOP_MAX-1:0] hold_valid_o,
  output line_addr_t  [     SNOOP_MAX-1:0] hold_line_o,
  output line_event_t [     SNOOP_MAX-1:0] wait_line_o,
  output line_event_t [     SNOOP_MAX-1:0] stop_line_o,
  output logic                             urgent_o,
  output logic                             response_holdoff_o
);

  `include "sfl_assert.svh"

  localparam int unsigned SlotW = $clog2(SNOOP_MAX);
  localparam logic [SNOOP_AGE_W-1:0] AgeMax = '1;
  localparam int unsigned BudgetLast = SNOOP_HOLD_MAX - SNOOP_LOOKUP_LEAD;
  localparam logic [HOLD_W-1:0] HoldMax = '1;
  localparam logic [HOLD_W-1:0] WindowHold = HOLD_W'(FILL_HOLD_WINDOW);
  localparam logic [WINDOW_W-1:0] WindowStart = WINDOW_W'(FILL_HOLD_WINDOW);
  localparam logic [WINDOW_W-1:0] WindowOne = WINDOW_W'(1);

  localparam int unsigned FlightMax = 2;
  localparam int unsigned FlightW = $clog2(FlightMax + 1);
  localparam logic [FlightW-1:0] FlightOne = FlightW'(1);

  typedef logic [SlotW-1:0] slot_t;

  // Snoop slots
  snoop_phase_e [  SNOOP_MAX-1:0]                  phase_q;
  snoop_phase_e [  SNOOP_MAX-1:0]                  phase_d;
  l2_snp_op_e   [  SNOOP_MAX-1:0]                  op_q;
  line_addr_t   [  SNOOP_MAX-1:0]                  line_q;
  snoop_id_t    [  SNOOP_MAX-1:0]                  id_q;
  logic         [  SNOOP_MAX-1:0][SNOOP_AGE_W-1:0] age_q;
  logic         [  SNOOP_MAX-1:0][     HOLD_W-1:0] held_q;
  logic         [  SNOOP_MAX-1:0]                  spent_q;
  logic         [  SNOOP_MAX-1:0]                  forced_sent_q;
  logic         [  SNOOP_MAX-1:0]                  forced_refused_q;
  mesi_e        [  SNOOP_MAX-1:0]                  after_q;
  logic         [  SNOOP_MAX-1:0]                  has_data_q;
  line_data_t                                      data_q             [SNOOP_MAX];

  // After-fill holds, one per MSHR, with the requesters not yet released
  logic         [ MSHR_COUNT-1:0]                  recent_valid_q;
  line_addr_t   [ MSHR_COUNT-1:0]                  recent_line_q;
  logic         [ MSHR_COUNT-1:0][   WINDOW_W-1:0] recent_count_q;
  logic         [ MSHR_COUNT-1:0]                  recent_loads_q;
  logic         [ MSHR_COUNT-1:0]                  recent_own_q;
  logic         [ MSHR_COUNT-1:0]                  recent_written;
  logic         [ MSHR_COUNT-1:0]                  recent_taken;

  logic         [  SNOOP_MAX-1:0]                  free;
  slot_t                                           free_slot;
  logic                                            accept;
  logic         [SNOOP_AGE_W-1:0]                  input_wait_q;
  logic         [  SNOOP_MAX-1:0]                  track_match;
  logic         [  SNOOP_MAX-1:0]                  fill_match;
  logic         [  SNOOP_MAX-1:0]                  beat_match;
  logic         [  SNOOP_MAX-1:0]                  recent_match;
  logic         [  SNOOP_MAX-1:0]                  write_match;
  logic         [  SNOOP_MAX-1:0]                  returning;
  logic         [  SNOOP_MAX-1:0]                  eligible;
  logic         [  SNOOP_MAX-1:0]                  spent;
  logic         [  SNOOP_MAX-1:0]                  spent_next;
  logic         [  SNOOP_MAX-1:0]                  spent_with_new;
  logic         [  SNOOP_MAX-1:0]                  stop_soon;
  logic         [  SNOOP_MAX-1:0]                  stop_q;
  logic         [  SNOOP_MAX-1:0]                  spent_waiting;
  logic         [  SNOOP_MAX-1:0]                  waiting;
  logic         [  SNOOP_MAX-1:0][  SNOOP_MAX-1:0] behind_q;
  logic         [  SNOOP_MAX-1:0][      SlotW:0] others;
  slot_t                                           req_slot_q;
  logic         [  SNOOP_MAX-1:0]                  lookup_grant;
  logic                                            lookup_grant_valid;
  slot_t                                           lookup_slot;
  logic                                            lookup_pick;
  logic         [  SNOOP_MAX-1:0][  SNOOP_MAX-1:0] older;
  logic         [    FlightW-1:0]                  flight_count_q;
  slot_t        [  FlightMax-1:0]                  flight_slot_q;
  slot_t                                           lookup_slot_q;
  logic                                            req_valid_q;
  coh_req_t                                        req_q;
  logic                                            lookup_done;
  logic         [  SNOOP_MAX-1:0]                  ready_to_send;
  logic         [  SNOOP_MAX-1:0]                  send_grant;
  logic                                            send_grant_valid;
  slot_t                                           send_slot;
  logic                                            out_load;
  logic                                            out_next_beat;
  logic                                            out_new;
  logic                                            out_valid_q;
  l2_snp_rsp_t                                     out_q;
  slot_t                                           out_slot_q;
  logic                                            out_stall;
  logic                                            out_finish;
  mesi_e                                           found_after;
  logic                                            found_data;

  // Accept a snoop into a free slot
  always_comb begin
    free_slot = '0;
    for (int s = SNOOP_MAX - 1; s >= 0; s--) begin
      free[s] = (phase_q[s] == SNP_FREE);
      if (free[s]) begin
        free_slot = slot_t'(s);
      end
    end
  end

  assign l2_snp_ready_o = alive_i && (free != '0);
  assign accept         = l2_snp_valid_i && l2_snp_ready_o;

  // Spend the hold budget. It runs from presentation, less a port share for
  // every other snoop held, and stays spent. A lookup that the port takes
  // after this point carries the force flag, which every hold obeys.
  always_comb begin
    for (int s = 0; s < SNOOP_MAX; s++) begin
      int unsigned used;
      others[s] = '0;
      for (int t = 0; t < SNOOP_MAX; t++) begin
        if ((t != s) && (phase_q[t] != SNP_FREE)) begin
          others[s] = others[s] + 1'b1;
        end
      end
      used              = 32'(age_q[s]) + SNOOP_PORT_SHARE * 32'(others[s]);
      spent[s]          = spent_q[s] || (used >= BudgetLast);
      spent_next[s]     = spent[s] || ((used + 1) >= BudgetLast);
      spent_with_new[s] = spent[s] || ((used + 1 + SNOOP_PORT_SHARE) >= BudgetLast);
      stop_soon[s]      = spent_next[s]
                          || ((used + 2 + (accept ? SNOOP_PORT_SHARE : 0)) >= BudgetLast);
    end
  end

  // Keep the coherence port for snoops from the cycle before a budget is
  // spent until that snoop's lookup is served. A victim, flush or atomics
  // request taken in those cycles would hold the read stage ahead of the
  // forced lookup, or take an AMO line lock that the forced lookup then
  // meets twice. The extra cycle covers a request taken just before the
  // snoop is picked.
  //
  // Pick only spent snoops while one waits, because holds can send the
  // lookups of a snoop with budget left back any number of times.
  always_comb begin
    urgent_o = 1'b0;
    for (int s = 0; s < SNOOP_MAX; s++) begin
      waiting[s]       = phase_q[s] inside {SNP_CHECK, SNP_LOOKUP};
      spent_waiting[s] = spent[s] && waiting[s];
      if (waiting[s] && spent_next[s]) begin
        urgent_o = 1'b1;
      end
    end
  end

  // Stop new store buffer entries of a snoop's line from the cycle before its
  // budget is spent until its lookup is served. The flag is worked out a
  // cycle ahead, assuming the age advances and a snoop is accepted, so that
  // the drain accept sees a register. It may rise a few cycles early.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stop_q <= '0;
    end else begin
      for (int s = 0; s < SNOOP_MAX; s++) begin
        stop_q[s] <= stop_soon[s] && !(accept && (free_slot == slot_t'(s)));
      end
    end
  end

  // Hold off L2 responses under the same rule a cycle ahead, so that fill
  // beats already accepted are written before the budget is spent and none
  // reaches a write under way or the line read of a forced lookup
  assign response_holdoff_o = (waiting & stop_soon) != '0;

  always_comb begin
    for (int s = 0; s < SNOOP_MAX; s++) begin
      wait_line_o[s].valid = waiting[s];
      wait_line_o[s].line  = line_q[s];
      stop_line_o[s].valid = waiting[s] && stop_q[s];
      stop_line_o[s].line  = line_q[s];
    end
  end

  // Place a new snoop behind every waiting snoop whose budget is spent by the
  // new one's first held cycle. A snoop counts as held only from the cycle
  // after its acceptance, so those budgets never had its port share. The
  // count with the new snoop is taken from registers, which keeps the snoop
  // input out of the budget and the force flag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      behind_q <= '0;
    end else begin
      for (int s = 0; s < SNOOP_MAX; s++) begin
        if (accept && (free_slot == slot_t'(s))) begin
          behind_q[s] <= spent_waiting | (spent_with_new & waiting);
        end else begin
          behind_q[s] <= behind_q[s] & spent_waiting;
        end
      end
    end
  end

  // Check each waiting snoop against the tracker, fills and recent fills. A
  // snoop whose lookup comes back with retry may be picked again in the same
  // cycle.
  always_comb begin
    for (int s = 0; s < SNOOP_MAX; s++) begin
      track_match[s]  = 1'b0;
      fill_match[s]   = 1'b0;
      beat_match[s]   = 1'b0;
      recent_match[s] = 1'b0;
      write_match[s]  = 1'b0;
      for (int kind = 0; kind < WRITE_KINDS; kind++) begin
        if (writing_i[kind].valid && (writing_i[kind].line == line_q[s])) begin
          write_match[s] = 1'b1;
        end
      end
      for (int t = 0; t < WB_TRACK_DEPTH; t++) begin
        if (track_valid_i[t] && (track_line_i[t] == line_q[s])) begin
          track_match[s] = 1'b1;
        end
      end
      for (int i = 0; i < MSHR_COUNT; i++) begin
        if (entries_i[i].valid && phase_filling(
                entries_i[i].phase
            ) && (entries_i[i].line == line_q[s])) begin
          fill_match[s] = 1'b1;
          beat_match[s] = (entries_i[i].phase == MSHR_FILL);
        end
        if (recent_valid_q[i] && (recent_line_q[i] == line_q[s])) begin
          recent_match[s] = 1'b1;
        end
      end
      returning[s] = lookup_done && coh_rsp_i.retry && (lookup_slot_q == slot_t'(s));
      eligible[s] = ((phase_q[s] == SNP_CHECK) || returning[s]) && !track_match[s] && !fill_match[s]
                    && !(recent_match[s] && (held_q[s] < WindowHold) && !spent[s])
                    && !((forced_refused_q[s] || (returning[s] && forced_sent_q[s])) && write_match[s])
                    && (spent[s] || (spent_waiting == '0)) && ((behind_q[s] & spent_waiting) == '0);
    end
  end

  // Age order of the slots, oldest first
  always_comb begin
    for (int j = 0; j < SNOOP_MAX; j++) begin
      for (int i = 0; i < SNOOP_MAX; i++) begin
        older[j][i] = (age_q[j] > age_q[i]) || ((age_q[j] == age_q[i]) && (j < i));
      end
    end
  end

  // Present snoops to the coherence port, oldest first. A second one may wait
  // in the request register while the first is served, so the port never idles
  // between snoops.
  sfl_oldest_pick #(
    .N(SNOOP_MAX)
  ) u_lookup_pick (
    .req_i        (eligible),
    .older_i      (older),
    .grant_o      (lookup_grant),
    .grant_valid_o(lookup_grant_valid)
  );

  always_comb begin
    lookup_slot = '0;
    for (int s = 0; s < SNOOP_MAX; s++) begin
      if (lookup_grant[s]) begin
        lookup_slot = lookup_slot | slot_t'(s);
      end
    end
  end

  assign lookup_done = coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_SNOOP);
  assign lookup_slot_q = flight_slot_q[0];
  assign lookup_pick = lookup_grant_valid && (!req_valid_q || snoop_req_ready_i)
                       && ((flight_count_q < FlightW'(FlightMax)) || lookup_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_count_q <= '0;
      flight_slot_q  <= '0;
      req_valid_q    <= 1'b0;
      req_slot_q     <= '0;
      req_q          <= '0;
    end else begin
      if (lookup_done && lookup_pick) begin
        flight_slot_q[0] <= (flight_count_q == FlightOne) ? lookup_slot : flight_slot_q[1];
        flight_slot_q[1] <= lookup_slot;
      end else if (lookup_done) begin
        flight_slot_q[0] <= flight_slot_q[1];
        flight_count_q   <= flight_count_q - 1'b1;
      end else if (lookup_pick) begin
        flight_slot_q[flight_count_q[0]] <= lookup_slot;
        flight_count_q <= flight_count_q + 1'b1;
      end
      if (lookup_pick) begin
        req_valid_q <= 1'b1;
        req_slot_q  <= lookup_slot;
        req_q       <= '0;
        req_q.op    <= (op_q[lookup_slot] == SNP_TO_SHARED) ? COH_SNOOP_SHARED : COH_SNOOP_INVALID;
        req_q.line  <= line_q[lookup_slot];
        req_q.set   <= line_set(line_q[lookup_slot]);
      end else if (snoop_req_ready_i) begin
        req_valid_q <= 1'b0;
      end
    end
  end

  // Decide the force flag in the cycle the port takes the request
  always_comb begin
    snoop_req_o        = req_q;
    snoop_req_o.forced = spent[req_slot_q];
  end

  assign snoop_req_valid_o = req_valid_q;

  // State after the snoop. Data comes from M, and from clean E on SnpToInvalid
  // so that an answer of I without data always means a release is in flight.
  always_comb begin
    found_after = MESI_I;
    if ((op_q[lookup_slot_q] == SNP_TO_SHARED) && (coh_rsp_i.state != MESI_I)) begin
      found_after = MESI_S;
    end
    found_data = (coh_rsp_i.state == MESI_M) ||
                 ((op_q[lookup_slot_q] == SNP_TO_INVALID) && (coh_rsp_i.state == MESI_E));
  end

  // Send finished snoops to the L2, two beats with data
  always_comb begin
    for (int s = 0; s < SNOOP_MAX; s++) begin
      ready_to_send[s] = (phase_q[s] == SNP_RESP);
    end
  end

  sfl_oldest_pick #(
    .N(SNOOP_MAX)
  ) u_send_pick (
    .req_i        (ready_to_send),
    .older_i      (older),
    .grant_o      (send_grant),
    .grant_valid_o(send_grant_valid)
  );

  always_comb begin
    send_slot = '0;
    for (int s = 0; s < SNOOP_MAX; s++) begin
      if (send_grant[s]) begin
        send_slot = send_slot | slot_t'(s);
      end
    end
  end

  assign out_load      = !out_valid_q || l2_snp_rsp_ready_i;
  assign out_next_beat = out_load && out_valid_q && !out_q.last;
  assign out_new       = out_load && !out_next_beat && send_grant_valid;
  assign out_finish    = out_valid_q && l2_snp_rsp_ready_i && out_q.last;
  assign out_stall     = out_valid_q && !l2_snp_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_q       <= '0;
      out_slot_q  <= '0;
    end else if (out_next_beat) begin
      out_q.beat <= 1'b1;
      out_q.last <= 1'b1;
      out_q.data <= data_q[out_slot_q][2*BEAT_W-1:BEAT_W];
    end else if (out_new) begin
      out_valid_q    <= 1'b1;
      out_slot_q     <= send_slot;
      out_q.id       <= id_q[send_slot];
      out_q.state    <= after_q[send_slot];
      out_q.has_data <= has_data_q[send_slot];
      out_q.beat     <= 1'b0;
      out_q.last     <= !has_data_q[send_slot];
      out_q.data     <= has_data_q[send_slot] ? data_q[send_slot][BEAT_W-1:0] : '0;
    end else if (out_load) begin
      out_valid_q <= 1'b0;
    end
  end

  assign l2_snp_rsp_valid_o = out_valid_q;
  assign l2_snp_rsp_o       = out_q;

  // Slot progress
  always_comb begin
    phase_d = phase_q;
    for (int s = 0; s < SNOOP_MAX; s++) begin
      if ((phase_q[s] == SNP_CHECK) && track_match[s]) begin
        phase_d[s] = SNP_RESP;
      end
    end
    if (lookup_done) begin
      phase_d[lookup_slot_q] = coh_rsp_i.retry ? SNP_CHECK : SNP_RESP;
    end
    if (lookup_pick) begin
      phase_d[lookup_slot] = SNP_LOOKUP;
    end
    if (out_finish) begin
      phase_d[out_slot_q] = SNP_FREE;
    end
    if (out_new) begin
      phase_d[send_slot] = SNP_SEND;
    end
    if (accept) begin
      phase_d[free_slot] = SNP_CHECK;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= '{default: SNP_FREE};
      op_q         <= '0;
      line_q       <= '0;
      id_q         <= '0;
      age_q        <= '0;
      held_q       <= '0;
      spent_q      <= '0;
      after_q      <= '{default: MESI_I};
      has_data_q   <= '0;
      input_wait_q <= '0;
    end else begin
      phase_q <= phase_d;

      // Count the cycles a presented snoop waits at the input
      if (accept || !l2_snp_valid_i) begin
        input_wait_q <= '0;
      end else if (!out_stall && (input_wait_q != AgeMax)) begin
        input_wait_q <= input_wait_q + 1'b1;
      end

      for (int s = 0; s < SNOOP_MAX; s++) begin
        if ((phase_q[s] != SNP_FREE) && !out_stall && (age_q[s] != AgeMax)) begin
          age_q[s] <= age_q[s] + 1'b1;
        end
        if ((phase_q[s] == SNP_CHECK) && (held_q[s] != HoldMax)) begin
          held_q[s] <= held_q[s] + 1'b1;
        end
        if (phase_q[s] != SNP_FREE) begin
          spent_q[s] <= spent[s];
        end
        if ((phase_q[s] == SNP_CHECK) && track_match[s]) begin
          after_q[s]    <= MESI_I;
          has_data_q[s] <= 1'b0;
        end
      end

      if (lookup_done && !coh_rsp_i.retry) begin
        after_q[lookup_slot_q]    <= found_after;
        has_data_q[lookup_slot_q] <= found_data;
      end

      if (accept) begin
        op_q[free_slot]   <= l2_snp_i.op;
        line_q[free_slot] <= l2_snp_i.addr;
        id_q[free_slot]   <= l2_snp_i.id;
        age_q[free_slot]  <= input_wait_q;
        held_q[free_slot] <= '0;
        spent_q[free_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_done && !coh_rsp_i.retry) begin
      data_q[lookup_slot_q] <= coh_rsp_i.data;
    end
  end

  // Note forced lookups and their refusals. A snoop whose forced lookup was
  // sent back is looked up again only after the word write on its line has
  // ended. No new one can start by then, because the port takes no atomics
  // request and a wait register stops later store buffer entries of the
  // line, so the second forced lookup always passes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forced_sent_q    <= '0;
      forced_refused_q <= '0;
    end else begin
      if (snoop_req_valid_o && snoop_req_ready_i) begin
        forced_sent_q[req_slot_q] <= snoop_req_o.forced;
      end
      if (lookup_done && coh_rsp_i.retry && forced_sent_q[lookup_slot_q]) begin
        forced_refused_q[lookup_slot_q] <= 1'b1;
      end
      if (accept) begin
        forced_sent_q[free_slot]    <= 1'b0;
        forced_refused_q[free_slot] <= 1'b0;
      end
    end
  end

  // Find holds whose line an owner has started to write
  always_comb begin
    for (int i = 0; i < MSHR_COUNT; i++) begin
      recent_written[i] = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (line_write_i[bank].valid && (line_write_i[bank].line == recent_line_q[i])) begin
          recent_written[i] = 1'b1;
        end
      end
    end
  end

  // Find holds whose line the atomics unit has read
  always_comb begin
    for (int i = 0; i < MSHR_COUNT; i++) begin
      recent_taken[i] = coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_AMO)
                        && !coh_rsp_i.retry && (coh_rsp_i.line == recent_line_q[i]);
    end
  end

  // Open a hold when a fill with waiting requesters completes. Merged loads
  // replay first and are released when the window ends. A store buffer entry
  // is released by its first word written into the line, after which the port
  // retries snoops on its busy line instead. An answer to the atomics unit
  // closes the whole hold, because its lock or reservation keeps the line
  // from then on and the two waits would otherwise add up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      recent_line_q  <= '0;
      recent_count_q <= '0;
      recent_loads_q <= '0;
      recent_own_q   <= '0;
    end else begin
      for (int i = 0; i < MSHR_COUNT; i++) begin
        if (done_clean_i && (done_id_i == mshr_id_t'(i))) begin
          recent_valid_q[i] <= entries_i[i].loads_waiting || entries_i[i].own_waiting;
          recent_line_q[i]  <= entries_i[i].line;
          recent_count_q[i] <= WindowStart;
          recent_loads_q[i] <= entries_i[i].loads_waiting;
          recent_own_q[i]   <= entries_i[i].own_waiting;
        end else if (recent_valid_q[i]) begin
          recent_count_q[i] <= recent_count_q[i] - 1'b1;
          if (recent_written[i]) begin
            recent_own_q[i] <= 1'b0;
          end
          if ((recent_count_q[i] == WindowOne) || recent_taken[i]
              || (!recent_loads_q[i] && (!recent_own_q[i] || recent_written[i]))) begin
            recent_valid_q[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Hold back releases of every line with a snoop not yet answered. The
  // snoop taken in this cycle counts too, because a release picked now is
  // presented from a register in the next cycle.
  always_comb begin
    for (int s = 0; s < SNOOP_MAX; s++) begin
      hold_valid_o[s] = !free[s] || (accept && (free_slot == slot_t'(s)));
      hold_line_o[s]  = free[s] ? l2_snp_i.addr : line_q[s];
    end
  end

  // Data comes back exactly when the line was found in M
  logic unused_coh_fields;
  assign unused_coh_fields = ^{coh_rsp_i.hit, coh_rsp_i.way, coh_rsp_i.line, coh_rsp_i.dirty, coh_rsp_i.released};

  // Checks
  for (genvar s = 0; s < SNOOP_MAX; s++) begin : g_slot_checks
    `SFL_ASSERT(a_snoop_bound, (phase_q[s] != SNP_FREE) |-> (32'(age_q[s]) < SNOOP_BOUND))
    `SFL_ASSERT(a_snoop_id_unique,
                accept |-> !((phase_q[s] != SNP_FREE) && (id_q[s] == l2_snp_i.id)))
  end
  for (genvar s = 0; s < SNOOP_MAX; s++) begin : g_stop_checks
    `SFL_ASSERT(a_stop_covers_urgent, waiting[s] && spent_next[s] |-> stop_q[s])
  end

  // Fill beats stop by the cycle a waiting snoop's budget is spent, and the
  // beats of a fill that the snoop waits for are in by then. A snoop accepted
  // in the cycle before can spend a budget that the hold-off did not yet see,
  // which allows one cycle more.
  for (genvar s = 0; s < SNOOP_MAX; s++) begin : g_holdoff_checks
    `SFL_ASSERT(a_no_fill_after_spent, fill_write_i && waiting[s] && spent_q[s]
                |-> !$past(spent_q[s]) && $past(accept, 2))
    `SFL_ASSERT(a_fill_wait_ends, (phase_q[s] == SNP_CHECK) && beat_match[s] && spent_q[s]
                |-> !$past(spent_q[s]) && $past(accept, 2))
  end
  `SFL_ASSERT(a_spent_first, lookup_pick && (spent_waiting != '0) |-> spent[lookup_slot])
  `SFL_ASSERT(a_at_most_four_snoops, l2_snp_valid_i |-> (free != '0))
  `SFL_ASSERT(a_response_stable,
              l2_snp_rsp_valid_o && !l2_snp_rsp_ready_i |=> l2_snp_rsp_valid_o && $stable
              (l2_snp_rsp_o))
  `SFL_ASSERT(a_request_stable,
              snoop_req_valid_o && !snoop_req_ready_i |=> snoop_req_valid_o && $stable(req_q)
              && (snoop_req_o.forced || !$past(snoop_req_o.forced)))
  `SFL_ASSERT(a_request_slot, snoop_req_valid_o |-> (phase_q[req_slot_q] == SNP_LOOKUP))
  `SFL_ASSERT(a_forced_refused_once, lookup_done && coh_rsp_i.retry && forced_sent_q[lookup_slot_q]
              |-> !forced_refused_q[lookup_slot_q])
  `SFL_ASSERT(a_lookup_response_expected,
              lookup_done |-> (flight_count_q > (req_valid_q ? FlightOne : '0)))
  `SFL_ASSERT(a_lookup_slot_waiting,
              (flight_count_q != '0) |-> (phase_q[lookup_slot_q] == SNP_LOOKUP))
  `SFL_ASSERT(a_flight_in_range, flight_count_q <= FlightW'(FlightMax))
  `SFL_ASSERT(a_send_slot_owned, out_valid_q |-> (phase_q[out_slot_q] == SNP_SEND))

endmodule
