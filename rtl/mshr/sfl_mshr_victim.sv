// Victim selection and eviction
module sfl_mshr_victim
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
#(
  parameter int unsigned MSHR_COUNT = 12,
  parameter int unsigned NUM_WAYS   = 8
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  mshr_entry_t    [MSHR_COUNT-1:0] entries_i,
  input  logic                            release_space_i,
  input  logic                            done_valid_i,
  input  mshr_id_t                        done_id_i,
  input  way_mask_t                       way_enable_i,
  output set_idx_t                        victim_set_o,
  output way_mask_t                       victim_exclude_o,
  input  set_idx_t                        busy_set_i,
  output way_mask_t                       busy_ways_o,
  input  way_t                            victim_way_i,
  input  logic                            victim_found_i,
  output logic                            victim_req_valid_o,
  input  logic                            victim_req_ready_i,
  output coh_req_t                        victim_req_o,
  input  logic                            coh_rsp_valid_i,
  input  coh_rsp_t                        coh_rsp_i,
  output logic                            take_valid_o,
  output mshr_id_t                        take_id_o,
  output logic                            way_valid_o,
  output mshr_id_t                        way_id_o,
  output way_t                            way_o,
  output logic                            finish_valid_o,
  output mshr_id_t                        finish_id_o,
  output victim_result_e                  finish_result_o,
  output way_t                            finish_way_o,
  output logic                            busy_o,
  output logic                            release_valid_o,
  output line_addr_t                      release_line_o,
  output logic                            release_writeback_o,
  output line_data_t                      release_data_o
);

  `include "sfl_assert.svh"

  // The set is presented for two cycles before the way is sampled, so the
  // choice is right whether the data cache answers in the same cycle or
  // registers its pick.
  typedef enum logic [2:0] {
    VS_IDLE   = 3'd0,
    VS_SETTLE = 3'd1,
    VS_SELECT = 3'd2,
    VS_ISSUE  = 3'd3,
    VS_WAIT   = 3'd4
  } victim_state_e;

  victim_state_e                  state_q;
  victim_state_e                  state_d;
  mshr_id_t                       current_q;
  line_addr_t                     line_q;
  logic                           lookup_q;
  logic                           drop_q;
  logic                           shared_found;
  logic                           owned_found;
  logic                           req_valid_q;
  logic                           req_valid_d;
  coh_req_t                       req_q;
  coh_req_t                       req_d;
  logic          [MSHR_COUNT-1:0] candidate;
  logic          [MSHR_COUNT-1:0] grant;
  logic                           grant_valid;
  mshr_id_t                       grant_id;
  logic                           response;
  logic          [MSHR_COUNT-1:0] recent_valid_q;
  set_idx_t      [MSHR_COUNT-1:0] recent_set_q;
  way_t          [MSHR_COUNT-1:0] recent_way_q;
  logic          [MSHR_COUNT-1:0][WINDOW_W-1:0] recent_left_q;

  // Pick an MSHR that needs a way
  always_comb begin
    grant_id = '0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      candidate[i] = entries_i[i].valid && (entries_i[i].phase == MSHR_VICTIM)
                     && !entries_i[i].track_wait && (entries_i[i].lookup || release_space_i);
      if (grant[i]) begin
        grant_id = grant_id | mshr_id_t'(i);
      end
    end
  end

  sfl_rr_arb #(
    .N(MSHR_COUNT)
  ) u_pick (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (candidate),
    .advance_i    (take_valid_o),
    .grant_o      (grant),
    .grant_valid_o(grant_valid)
  );

  assign take_valid_o = (state_q == VS_IDLE) && grant_valid;
  assign take_id_o    = grant_id;

  // Find the ways of one set that a live MSHR will fill
  function automatic way_mask_t filling_ways(set_idx_t set);
    way_mask_t ways;
    ways = '0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (entries_i[i].valid && entries_i[i].way_valid && (line_set(entries_i[i].line) == set)) begin
        ways[entries_i[i].way] = 1'b1;
      end
    end
    return ways;
  endfunction

  // Keep a just-filled way out of victim selection for the fill hold window
  // when requesters waited on it. Another MSHR of the set would otherwise
  // evict it before the store buffer or the atomics unit has used it, and
  // two such misses in a one-way set then take the line from each other
  // forever.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      recent_set_q   <= '0;
      recent_way_q   <= '0;
      recent_left_q  <= '0;
    end else begin
      for (int i = 0; i < MSHR_COUNT; i++) begin
        if (done_valid_i && (done_id_i == mshr_id_t'(i))) begin
          recent_valid_q[i] <= entries_i[i].way_valid
                               && (entries_i[i].loads_waiting || entries_i[i].own_waiting);
          recent_set_q[i]   <= line_set(entries_i[i].line);
          recent_way_q[i]   <= entries_i[i].way;
          recent_left_q[i]  <= WINDOW_W'(FILL_HOLD_WINDOW - 1);
        end else if (recent_valid_q[i]) begin
          recent_valid_q[i] <= recent_left_q[i] != '0;
          recent_left_q[i]  <= recent_left_q[i] - 1'b1;
        end
      end
    end
  end

  function automatic way_mask_t recent_ways(set_idx_t set);
    way_mask_t ways;
    ways = '0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (recent_valid_q[i] && (recent_set_q[i] == set)) begin
        ways[recent_way_q[i]] = 1'b1;
      end
    end
    return ways;
  endfunction

  // Mark every way of a set busy while an ownership lookup in it is under
  // way. The MSHR records its way only from the lookup's answer, and a CBO
  // eviction or way flush taken in between would drop a line that is about
  // to be upgraded.
  function automatic way_mask_t busy_ways(set_idx_t set);
    logic looking;
    looking = 1'b0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (line_set(entries_i[i].line) == set) begin
        looking = looking || (entries_i[i].valid && entries_i[i].lookup
                              && (entries_i[i].phase == MSHR_VICTIM_BUSY));
      end
    end
    return looking ? '1 : filling_ways(set);
  endfunction

  // Exclude them from victim selection and from the way flush
  assign victim_set_o     = line_set(line_q);
  assign victim_exclude_o = filling_ways(victim_set_o) | recent_ways(victim_set_o);
  assign busy_ways_o      = busy_ways(busy_set_i);

  assign shared_found = coh_rsp_i.hit && (coh_rsp_i.state == MESI_S);
  assign owned_found = coh_rsp_i.hit && (coh_rsp_i.state inside {MESI_E, MESI_M});
  assign response = coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_VICTIM)
                    && (state_q == VS_WAIT);

  // Step the engine
  always_comb begin
    state_d         = state_q;
    req_valid_d     = req_valid_q;
    req_d           = req_q;
    way_valid_o     = 1'b0;
    way_id_o        = current_q;
    way_o           = victim_way_i;
    finish_valid_o  = 1'b0;
    finish_id_o     = current_q;
    finish_result_o = VICTIM_READY;
    finish_way_o    = coh_rsp_i.way;

    unique case (state_q)
      VS_IDLE: begin
        if (grant_valid) begin
          req_d = '0;
          req_d.line = entries_i[grant_id].line;
          req_d.set = line_set(entries_i[grant_id].line);
          if (entries_i[grant_id].lookup) begin
            req_d.op = COH_LOOKUP;
            req_valid_d = 1'b1;
            state_d = VS_ISSUE;
          end else begin
            state_d = VS_SETTLE;
          end
        end
      end
      VS_SETTLE: begin
        state_d = VS_SELECT;
      end
      VS_SELECT: begin
        if (victim_found_i && release_space_i) begin
          req_d.op = COH_EVICT;
          req_d.by_way = 1'b1;
          req_d.way = victim_way_i;
          req_d.new_tag_valid = 1'b1;
          req_d.new_tag = line_tag(line_q);
          req_valid_d = 1'b1;
          way_valid_o = 1'b1;
          state_d = VS_ISSUE;
        end else begin
          finish_valid_o = 1'b1;
          finish_result_o = VICTIM_RETRY;
          state_d = VS_IDLE;
        end
      end
      VS_ISSUE: begin
        if (victim_req_ready_i) begin
          req_valid_d = 1'b0;
          state_d = VS_WAIT;
        end
      end
      VS_WAIT: begin
        if (response) begin
          finish_valid_o = 1'b1;
          state_d = VS_IDLE;
          if (coh_rsp_i.retry) begin
            finish_result_o = VICTIM_RETRY;
          end else if (drop_q) begin
            finish_result_o = VICTIM_UNIQUE;
          end else if (lookup_q && owned_found) begin
            finish_result_o = VICTIM_OWNED;
          end else if (lookup_q && !shared_found) begin
            finish_result_o = VICTIM_UNIQUE;
          end else if (lookup_q && !way_enable_i[coh_rsp_i.way]) begin
            // The S copy sits in a way that is leaving the cache. Drop it
            // first, because an Upgrade into that way would be installed
            // after the flush engine has passed it.
            finish_valid_o  = !release_space_i;
            finish_result_o = VICTIM_RETRY;
            if (release_space_i) begin
              req_d.op = COH_EVICT;
              req_d.by_way = 1'b1;
              req_d.way = coh_rsp_i.way;
              req_valid_d = 1'b1;
              state_d = VS_ISSUE;
            end
          end
        end
      end
      default: begin
        state_d = VS_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= VS_IDLE;
      current_q   <= '0;
      line_q      <= '0;
      lookup_q    <= 1'b0;
      drop_q      <= 1'b0;
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else begin
      state_q     <= state_d;
      req_valid_q <= req_valid_d;
      req_q       <= req_d;
      if ((state_q == VS_WAIT) && (state_d == VS_ISSUE)) begin
        lookup_q <= 1'b0;
        drop_q   <= 1'b1;
      end
      if (take_valid_o) begin
        current_q <= grant_id;
        line_q    <= entries_i[grant_id].line;
        lookup_q  <= entries_i[grant_id].lookup;
        drop_q    <= 1'b0;
      end
    end
  end

  assign victim_req_valid_o = req_valid_q;
  assign busy_o = state_q != VS_IDLE;
  assign victim_req_o = req_q;

  // Release the line that the eviction dropped
  assign release_valid_o = response && coh_rsp_i.released;
  assign release_line_o = coh_rsp_i.line;
  assign release_writeback_o = (coh_rsp_i.state == MESI_M);
  assign release_data_o = coh_rsp_i.data;

  // Data comes back exactly when the line was found in M
  logic unused_dirty;
  assign unused_dirty = coh_rsp_i.dirty;

  // Checks
  `SFL_ASSERT(a_request_stable,
              victim_req_valid_o && !victim_req_ready_i |=> victim_req_valid_o && $stable
              (victim_req_o))
  `SFL_ASSERT(a_way_in_build, way_valid_o |-> (32'(victim_way_i) < NUM_WAYS))
  `SFL_ASSERT(a_way_not_excluded, way_valid_o |-> !victim_exclude_o[victim_way_i])
  `SFL_ASSERT(a_response_expected,
              coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_VICTIM) |-> (state_q == VS_WAIT))
  `SFL_ASSERT(a_release_on_evict, response && coh_rsp_i.released |-> !lookup_q)
  `SFL_ASSERT(a_victim_line_in_set, release_valid_o |-> (line_set(release_line_o) == line_set(
                                    line_q)))

endmodule
