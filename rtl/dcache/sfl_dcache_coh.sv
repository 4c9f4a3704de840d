// Data cache coherence port
module sfl_dcache_coh
  import sfl_pkg::*;
#(
  parameter  int unsigned NUM_WAYS = 8,
  localparam int unsigned RowSets  = SETS / TAG_ROWS
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic                                        active_i,
  input  logic        [COH_CLIENTS-1:0]               req_valid_i,
  output logic        [COH_CLIENTS-1:0]               req_ready_o,
  input  coh_req_t    [COH_CLIENTS-1:0]               req_i,
  input  logic                                        snoop_urgent_i,
  output logic                                        rsp_valid_o,
  output coh_rsp_t                                    rsp_o,
  input  line_event_t                                 sb_busy_line_i,
  input  line_event_t                                 amo_busy_line_i,
  input  logic                                        amo_lock_i,
  input  line_event_t                                 merge_line_i,
  input  line_event_t                                 sb_open_i,
  input  line_event_t [      BANKS-1:0]               line_write_i,
  output logic        [SB_SNOOP_WAITS-1:0]            drain_stop_valid_o,
  output set_idx_t    [SB_SNOOP_WAITS-1:0]            drain_stop_set_o,
  output way_t        [SB_SNOOP_WAITS-1:0]            drain_stop_way_o,
  output line_event_t [   WRITE_KINDS-1:0]            writing_o,
  input  way_mask_t                                   mshr_busy_ways_i,
  output logic                                        lookup_active_o,
  output set_idx_t                                    lookup_set_o,
  input  mesi_e       [   NUM_WAYS-1:0]               state_i,
  output logic                                        update_valid_o,
  output set_idx_t                                    update_set_o,
  output way_t                                        update_way_o,
  output mesi_e                                       update_state_o,
  output logic                                        tag_write_valid_o,
  output set_idx_t                                    tag_write_set_o,
  output way_t                                        tag_write_way_o,
  output tag_t                                        tag_write_tag_o,
  output logic                                        read_o,
  output way_t                                        read_way_o,
  output bank_row_t                                   read_row_o,
  input  logic                                        read_go_i,
  input  xdata_t      [      BANKS-1:0][NUM_WAYS-1:0] rdata_i,
  output line_event_t                                 line_lost_o
);

  `include "sfl_assert.svh"

  typedef struct packed {
    coh_client_e client;
    logic        hit;
    logic        retry;
    logic        released;
    way_t        way;
    mesi_e       state;
    line_addr_t  line;
  } response_t;

  // Lookup stage and line read stage
  logic                                        lookup_q;
  logic                                        read_valid_q;
  logic                                        read_half_q;
  logic                                        read_free_next;

  // Arbitration
  logic        [COH_CLIENTS-1:0]               request;
  logic        [COH_CLIENTS-1:0]               grant;
  logic                                        accept;
  logic                                        lookup_only;
  logic                                        read_overlap;
  coh_req_t                                    granted_req;
  coh_client_e                                 granted_client;
  set_idx_t                                    granted_set;

  // Request held through the operation
  coh_req_t                                    req_q;
  coh_client_e                                 client_q;
  set_idx_t                                    set_q;

  // Lookup
  tag_t        [    RowSets-1:0][NUM_WAYS-1:0] row_tags;
  tag_t        [   NUM_WAYS-1:0]               set_tags;
  logic        [   NUM_WAYS-1:0]               match;
  way_t                                        match_way;
  way_t                                        found_way;
  logic                                        found;
  mesi_e                                       found_state;
  line_addr_t                                  found_line;
  logic                                        busy;
  logic                                        forced;
  logic                                        sb_line_busy;
  logic                                        sb_started;
  logic                                        sb_holds;
  logic                                        amo_holds;
  logic                                        sb_passed;
  logic                                        sb_retry;
  logic                                        merge_holds;
  logic                                        changes_state;
  logic                                        retry;
  logic                                        flush_blocked;
  logic                                        cbo_blocked;
  logic                                        act;
  logic                                        needs_data;
  logic                                        read_start;
  logic                                        loses_line;
  mesi_e                                       next_state;
  response_t                                   lookup_rsp;
  logic                                        tag_write_valid_q;
  set_idx_t                                    tag_write_set_q;
  way_t                                        tag_write_way_q;
  tag_t                                        tag_write_tag_q;

  // Snoops waiting for one SB entry of their line, one line each
  logic        [SB_SNOOP_WAITS-1:0]            wait_valid_q;
  logic        [SB_SNOOP_WAITS-1:0]            wait_started_q;
  logic        [SB_SNOOP_WAITS-1:0]            wait_block_q;
  line_addr_t  [SB_SNOOP_WAITS-1:0]            wait_line_q;
  set_idx_t    [SB_SNOOP_WAITS-1:0]            wait_set_q;
  way_t        [SB_SNOOP_WAITS-1:0]            wait_way_q;
  logic        [SB_SNOOP_WAITS-1:0]            wait_written;
  logic        [SB_SNOOP_WAITS-1:0]            wait_open;
  logic        [SB_SNOOP_WAITS-1:0]            wait_block;
  logic        [SB_SNOOP_WAITS-1:0]            wait_clear;
  logic        [SB_SNOOP_WAITS-1:0]            wait_match;
  logic        [SB_SNOOP_WAITS-1:0]            wait_take;

  // Line read and response
  set_idx_t                                    read_set_q;
  coh_op_e                                     read_op_q;
  response_t                                   read_rsp_q;
  logic                                        capture_q;
  logic                                        capture_half_q;
  way_t                                        capture_way_q;
  response_t                                   capture_rsp_q;
  logic                                        rsp_valid_q;
  logic                                        read_rsp_valid_q;
  response_t                                   rsp_q;
  line_data_t                                  data_q;
  line_event_t                                 line_lost_q;

  // Serve only snoops and ownership checks while a snoop whose hold budget is
  // spent waits. An ownership check is a lookup only, so the port takes the
  // snoop right behind it, and the store buffer keeps draining.
  always_comb begin
    request = req_valid_i;
    if (snoop_urgent_i) begin
      request = '0;
      request[COH_CLIENT_SNOOP] = req_valid_i[COH_CLIENT_SNOOP];
      request[COH_CLIENT_SB]    = req_valid_i[COH_CLIENT_SB];
    end
  end

  // Grant the lowest client number: snoop, victim, SB, flush, AMO
  always_comb begin
    grant          = '0;
    granted_client = COH_CLIENT_SNOOP;
    for (int client = COH_CLIENTS - 1; client >= 0; client--) begin
      if (request[client]) begin
        grant          = '0;
        grant[client]  = 1'b1;
        granted_client = coh_client_e'(client);
      end
    end
  end

  // Take the next request behind a lookup that reads no data, so that
  // ownership checks can run one a cycle
  assign lookup_only = lookup_q && !read_valid_q && (req_q.op inside {COH_OWN_CHECK, COH_LOOKUP});

  // Look up a flush line while the first half of the previous line is read,
  // so that a dirty way streams at one line every two cycles. Other clients
  // wait for the read, which keeps their answers in request order. The
  // stream pauses during a line lock, because its reads of the locked way
  // would refuse the atomic word in every cycle.
  assign read_overlap = read_valid_q && !read_half_q && !lookup_q && !amo_lock_i
                        && (granted_client == COH_CLIENT_FLUSH);
  assign req_ready_o = (active_i && ((!lookup_q && !read_valid_q) || lookup_only || read_overlap))
                       ? grant : '0;
  assign accept      = req_ready_o != '0;
  assign granted_req = req_i[granted_client];
  assign granted_set = granted_req.by_way ? granted_req.set : granted_req.line[SET_W-1:0];

  sfl_dcache_tag_copy #(
    .NUM_WAYS(NUM_WAYS)
  ) u_tags (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .read_valid_i (accept),
    .read_row_i   (granted_set[TAG_ROW_W-1:0]),
    .read_tags_o  (row_tags),
    .write_valid_i(tag_write_valid_o),
    .write_set_i  (tag_write_set_o),
    .write_way_i  (tag_write_way_o),
    .write_tag_i  (tag_write_tag_o)
  );

  // Compare the tags of the addressed set
  assign lookup_active_o = lookup_q;
  assign lookup_set_o    = set_q;
  assign set_tags        = row_tags[set_q[SET_W-1:TAG_ROW_W]];

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_match
    assign match[way] = (state_i[way] != MESI_I)
                        && (set_tags[way] == req_q.line[LINE_ADDR_W-1:SET_W]);
  end

  always_comb begin
    match_way = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (match[way]) begin
        match_way = way_t'(way);
      end
    end
  end

  // Pick the line by address or by set and way
  always_comb begin
    if (req_q.by_way) begin
      found_way  = req_q.way;
      found      = state_i[req_q.way] != MESI_I;
      found_line = {set_tags[req_q.way], set_q};
    end else begin
      found_way  = match_way;
      found      = match != '0;
      found_line = req_q.line;
    end
    found_state = found ? state_i[found_way] : MESI_I;
  end

  // Retry a state change on a line that a drain or an AMO is writing. A snoop
  // that has already waited for one SB entry of its line is not retried for
  // the next one, because the entries of a line written byte by byte would
  // otherwise hold it past its answer bound. A snoop whose hold budget is
  // spent is held only by a word write under way: an SB entry that has begun
  // to write, a partial word waiting for its merge, or the AMO line lock.
  assign forced = req_q.forced && (client_q == COH_CLIENT_SNOOP);
  assign sb_line_busy = sb_busy_line_i.valid && (sb_busy_line_i.line == found_line);
  assign sb_started = sb_open_i.valid && (sb_open_i.line == found_line);
  assign sb_passed = (client_q == COH_CLIENT_SNOOP) && ((wait_match & wait_block) != '0);
  assign sb_holds = sb_line_busy && !sb_passed && (!forced || sb_started);
  assign amo_holds = amo_busy_line_i.valid && (amo_busy_line_i.line == found_line)
                     && (client_q != COH_CLIENT_AMO) && (!forced || amo_lock_i);
  assign busy = sb_holds || amo_holds || merge_holds;
  assign changes_state = req_q.op inside {COH_SNOOP_SHARED, COH_SNOOP_INVALID, COH_EVICT};
  // Hold a flush of a way that a live MSHR will fill or upgrade, because the
  // fill would otherwise land in the way after the flush has passed it
  assign flush_blocked = (client_q == COH_CLIENT_FLUSH) && req_q.by_way &&
                         mshr_busy_ways_i[req_q.way];
  // Hold a CBO eviction of a line that a live MSHR fills or upgrades
  assign cbo_blocked = (client_q == COH_CLIENT_AMO) && (req_q.op == COH_EVICT) && found &&
                       mshr_busy_ways_i[found_way];
  // Retry a line that needs the read stage while an earlier line still holds it
  assign read_free_next = !read_valid_q || (read_half_q && read_go_i);
  assign retry = lookup_q && ((found && busy && changes_state) || flush_blocked || cbo_blocked
                              || (found && needs_data && !read_free_next));
  assign act = lookup_q && found && !retry;
  assign read_start = act && needs_data;

  // Work out the new state. A downgrade to S is reported as a lost line as
  // well, because SB entries that counted the line as owned must ask again.
  always_comb begin
    next_state = found_state;
    needs_data = 1'b0;
    loses_line = 1'b0;
    unique case (req_q.op)
      COH_SNOOP_SHARED: begin
        if (found_state inside {MESI_E, MESI_M}) begin
          next_state = MESI_S;
          loses_line = 1'b1;
        end
        needs_data = found_state == MESI_M;
      end
      // Return clean E data too, so the L2 can tell it from a release in flight
      COH_SNOOP_INVALID: begin
        next_state = MESI_I;
        needs_data = found_state inside {MESI_E, MESI_M};
        loses_line = 1'b1;
      end
      COH_EVICT: begin
        next_state = MESI_I;
        needs_data = found_state == MESI_M;
        loses_line = 1'b1;
      end
      // Read an owned line for an AMO, LR or SC without changing its state
      COH_ATOMIC: begin
        needs_data = found_state inside {MESI_E, MESI_M};
      end
      default: begin
        next_state = found_state;
      end
    endcase
  end

  assign update_valid_o = act && changes_state && (next_state != found_state);
  assign update_set_o = set_q;
  assign update_way_o = found_way;
  assign update_state_o = next_state;

  // Follow a snoop that the SB busy line or a held merge has sent back, one
  // line per wait register. The entry that held it may finish, and once it
  // has, later entries of the line are kept from the arrays until a snoop
  // lookup of the line is served or the line leaves. There is a register for
  // every snoop slot, so a refused snoop always finds one.
  assign merge_holds = merge_line_i.valid && (merge_line_i.line == found_line);
  assign sb_retry = lookup_q && (client_q == COH_CLIENT_SNOOP) && found && changes_state
                    && (sb_holds || merge_holds);

  always_comb begin
    for (int w = 0; w < SB_SNOOP_WAITS; w++) begin
      wait_written[w] = 1'b0;
      for (int bank = 0; bank < BANKS; bank++) begin
        if (line_write_i[bank].valid && (line_write_i[bank].line == wait_line_q[w])) begin
          wait_written[w] = 1'b1;
        end
      end
      wait_match[w] = wait_valid_q[w] && (wait_line_q[w] == found_line);
      wait_open[w] = (sb_open_i.valid && (sb_open_i.line == wait_line_q[w]))
                     || (merge_line_i.valid && (merge_line_i.line == wait_line_q[w]));
      wait_block[w] = wait_block_q[w] || ((wait_started_q[w] || wait_written[w]) && !wait_open[w]);
      wait_clear[w] = (lookup_q && (client_q == COH_CLIENT_SNOOP) && !retry && wait_match[w])
                      || (act && loses_line && wait_match[w]);
    end
  end

  // Take the lowest free register for a line that no register follows yet
  always_comb begin
    wait_take = '0;
    if (sb_retry && (wait_match == '0)) begin
      for (int w = SB_SNOOP_WAITS - 1; w >= 0; w--) begin
        if (!wait_valid_q[w]) begin
          wait_take    = '0;
          wait_take[w] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q   <= '0;
      wait_started_q <= '0;
      wait_block_q   <= '0;
      wait_line_q    <= '0;
      wait_set_q     <= '0;
      wait_way_q     <= '0;
    end else begin
      for (int w = 0; w < SB_SNOOP_WAITS; w++) begin
        if (wait_valid_q[w]) begin
          wait_valid_q[w]   <= !wait_clear[w];
          wait_started_q[w] <= wait_started_q[w] || wait_written[w];
          wait_block_q[w]   <= wait_block[w];
        end else if (wait_take[w]) begin
          wait_valid_q[w]   <= 1'b1;
          wait_started_q[w] <= sb_started || merge_holds;
          wait_block_q[w]   <= 1'b0;
          wait_line_q[w]    <= found_line;
          wait_set_q[w]     <= set_q;
          wait_way_q[w]     <= found_way;
        end
      end
    end
  end

  // Report the lines with a word write under way. A forced snoop that one of
  // them has sent back waits for it to end before its next lookup.
  assign writing_o[WRITE_SB_ENTRY]     = sb_open_i;
  assign writing_o[WRITE_MERGE]        = merge_line_i;
  assign writing_o[WRITE_ATOMIC].valid = amo_busy_line_i.valid && amo_lock_i;
  assign writing_o[WRITE_ATOMIC].line  = amo_busy_line_i.line;

  for (genvar w = 0; w < SB_SNOOP_WAITS; w++) begin : g_drain_stop
    assign drain_stop_valid_o[w] = wait_valid_q[w] && wait_block[w];
    assign drain_stop_set_o[w]   = wait_set_q[w];
    assign drain_stop_way_o[w]   = wait_way_q[w];
  end

  // Write the new tag when an eviction makes room for a fill. The write is
  // registered and lands one cycle after the lookup, because the retry
  // decision is too late in the cycle to drive the tag copies of the load
  // pipes. The way is already I by then, so no lookup can match the old tag.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_write_valid_q <= 1'b0;
      tag_write_set_q   <= '0;
      tag_write_way_q   <= '0;
      tag_write_tag_q   <= '0;
    end else begin
      tag_write_valid_q <= lookup_q && (req_q.op == COH_EVICT) && req_q.new_tag_valid
                           && req_q.by_way && !retry;
      if (lookup_q) begin
        tag_write_set_q <= set_q;
        tag_write_way_q <= req_q.way;
        tag_write_tag_q <= req_q.new_tag;
      end
    end
  end

  assign tag_write_valid_o = tag_write_valid_q;
  assign tag_write_set_o   = tag_write_set_q;
  assign tag_write_way_o   = tag_write_way_q;
  assign tag_write_tag_o   = tag_write_tag_q;

  // Read the line one row of four words a cycle
  assign read_o = read_valid_q;
  assign read_way_o = read_rsp_q.way;
  assign read_row_o = {read_set_q, read_half_q};

  // Answer of the lookup. A flush by set and way gets its set back even when
  // the way is empty, so that it can present a retried line again.
  always_comb begin
    lookup_rsp.client   = client_q;
    lookup_rsp.hit      = found;
    lookup_rsp.retry    = retry;
    lookup_rsp.way      = found_way;
    // Report a dropped line so that the MSHRs send its WriteBack or Evict
    lookup_rsp.released = found && !retry && (req_q.op == COH_EVICT);
    lookup_rsp.state    = found_state;
    lookup_rsp.line     = (found || !req_q.by_way) ? found_line : line_addr_t'(set_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q         <= 1'b0;
      read_valid_q     <= 1'b0;
      read_half_q      <= 1'b0;
      read_set_q       <= '0;
      read_op_q        <= COH_LOOKUP;
      read_rsp_q       <= '0;
      req_q            <= '0;
      client_q         <= COH_CLIENT_SNOOP;
      set_q            <= '0;
      capture_q        <= 1'b0;
      capture_half_q   <= 1'b0;
      capture_way_q    <= '0;
      capture_rsp_q    <= '0;
      rsp_valid_q      <= 1'b0;
      read_rsp_valid_q <= 1'b0;
      rsp_q            <= '0;
      line_lost_q      <= '0;
    end else begin
      lookup_q          <= accept;
      rsp_valid_q       <= lookup_q && !read_start;
      capture_q         <= read_o && read_go_i;
      capture_half_q    <= read_half_q;
      read_rsp_valid_q  <= capture_q && capture_half_q;
      line_lost_q.valid <= act && loses_line;
      line_lost_q.line  <= found_line;
      if (accept) begin
        req_q    <= granted_req;
        client_q <= granted_client;
        set_q    <= granted_set;
      end
      if (lookup_q) begin
        rsp_q <= lookup_rsp;
      end

      // Step the read stage, and hand it the next line as the last row goes
      if (read_o && read_go_i) begin
        capture_way_q <= read_rsp_q.way;
        if (read_half_q) begin
          read_valid_q  <= 1'b0;
          capture_rsp_q <= read_rsp_q;
        end
        read_half_q <= 1'b1;
      end
      if (read_start) begin
        read_valid_q <= 1'b1;
        read_half_q  <= 1'b0;
        read_set_q   <= set_q;
        read_op_q    <= req_q.op;
        read_rsp_q   <= lookup_rsp;
      end
    end
  end

  // Capture each row in the cycle after its read
  always_ff @(posedge clk_i) begin
    if (capture_q) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        data_q[(32'(capture_half_q)*BANKS+bank)*XLEN+:XLEN] <= rdata_i[bank][capture_way_q];
      end
    end
  end

  // Present a finished line read, or else a lookup answer
  assign rsp_valid_o = rsp_valid_q || read_rsp_valid_q;
  always_comb begin
    response_t answer;
    answer         = read_rsp_valid_q ? capture_rsp_q : rsp_q;
    rsp_o.client   = answer.client;
    rsp_o.hit      = answer.hit;
    rsp_o.retry    = answer.retry;
    rsp_o.released = answer.released;
    rsp_o.way      = answer.way;
    rsp_o.state    = answer.state;
    rsp_o.dirty    = answer.state == MESI_M;
    rsp_o.line     = answer.line;
    rsp_o.data     = data_q;
  end
  assign line_lost_o = line_lost_q;

  // The set of a request is held in set_q, which also covers lookups by address
  logic unused_request;
  assign unused_request = ^req_q.set;

  // Checks
  `SFL_ASSERT_ONEHOT0(a_one_grant, req_ready_o)
  `SFL_ASSERT(a_ready_when_valid, (req_ready_o & ~req_valid_i) == '0)
  `SFL_ASSERT(a_accept_when_free,
              accept |-> ((!lookup_q && !read_valid_q) || lookup_only || read_overlap))
  `SFL_ASSERT(a_lookup_follows_accept, accept |=> lookup_q)
  `SFL_ASSERT(a_overlap_flush_only,
              accept && read_valid_q |-> (granted_client == COH_CLIENT_FLUSH))
  `SFL_ASSERT(a_no_overlap_in_lock, accept && read_valid_q |-> !amo_lock_i)
  `SFL_ASSERT(a_one_answer_a_cycle, !(rsp_valid_q && read_rsp_valid_q))
  `SFL_ASSERT(a_read_stage_free, read_start |-> read_free_next)
  `SFL_ASSERT(
      a_read_needs_data_state,
      read_o |-> ((read_rsp_q.state == MESI_M) ||
                  ((read_op_q inside {COH_SNOOP_INVALID, COH_ATOMIC}) && (read_rsp_q.state == MESI_E))))
  `SFL_ASSERT(a_new_tag_by_way,
              lookup_q && (req_q.op == COH_EVICT) && req_q.new_tag_valid |-> req_q.by_way)
  `SFL_ASSERT(a_way_in_range, lookup_q && req_q.by_way |-> (32'(req_q.way) < NUM_WAYS))
  `SFL_ASSERT_ONEHOT0(a_one_match, match & {NUM_WAYS{lookup_q}})
  for (genvar w = 0; w < SB_SNOOP_WAITS; w++) begin : g_wait_checks
    `SFL_ASSERT(a_stop_after_entry,
                drain_stop_valid_o[w] |-> !(sb_open_i.valid && (sb_open_i.line == wait_line_q[w])))
    for (genvar v = w + 1; v < SB_SNOOP_WAITS; v++) begin : g_pairs
      `SFL_ASSERT(a_wait_lines_differ,
                  wait_valid_q[w] && wait_valid_q[v] |-> (wait_line_q[w] != wait_line_q[v]))
    end
  end
  `SFL_ASSERT(a_wait_register_found, sb_retry |-> ((wait_match != '0) || (wait_take != '0)))
  `SFL_ASSERT(a_urgent_no_read,
              snoop_urgent_i && accept |-> (granted_client inside {COH_CLIENT_SNOOP, COH_CLIENT_SB}))
  `SFL_ASSERT(a_sb_lookup_only, req_valid_i[COH_CLIENT_SB] |-> (req_i[COH_CLIENT_SB].op == COH_OWN_CHECK))
  `SFL_ASSERT(a_forced_snoop_only, lookup_q && req_q.forced |-> (client_q == COH_CLIENT_SNOOP))
  `SFL_ASSERT(a_forced_held_by_write,
              lookup_q && forced && retry |-> (sb_started && sb_line_busy) || (amo_holds && amo_lock_i)
              || (merge_line_i.valid && (merge_line_i.line == found_line)))
  `SFL_ASSERT(a_open_line_kept, act && changes_state |-> !(sb_open_i.valid && (sb_open_i.line == found_line)))
  `SFL_ASSERT(a_stopped_line_not_offered_busy, lookup_q && sb_passed |-> !(sb_open_i.valid
              && (sb_open_i.line == found_line)))
  `SFL_ASSERT_KNOWN(a_stages_known, {lookup_q, read_valid_q})
  `SFL_ASSERT_KNOWN(a_grant_known, req_ready_o)

endmodule
