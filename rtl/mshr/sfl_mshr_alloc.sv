// MSHR allocation and merging
module sfl_mshr_alloc
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
#(
  parameter int unsigned MSHR_COUNT = 12
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             alive_i,
  input  logic        [  MSHR_LIMIT_W-1:0] limit_i,
  input  logic        [    REQUESTERS-1:0] req_valid_i,
  input  miss_req_t   [    REQUESTERS-1:0] req_i,
  input  mshr_entry_t [    MSHR_COUNT-1:0] entries_i,
  input  logic        [WB_TRACK_DEPTH-1:0] track_valid_i,
  input  line_addr_t  [WB_TRACK_DEPTH-1:0] track_line_i,
  output miss_rsp_t   [    REQUESTERS-1:0] rsp_o,
  output logic        [    MSHR_COUNT-1:0] alloc_o,
  output mshr_entry_t [    MSHR_COUNT-1:0] alloc_entry_o,
  output logic        [    MSHR_COUNT-1:0] merge_load_o,
  output logic        [    MSHR_COUNT-1:0] merge_own_o
);

  `include "sfl_assert.svh"

  localparam logic [MSHR_LIMIT_W-1:0] Capacity = MSHR_LIMIT_W'(MSHR_COUNT);
  localparam logic [MSHR_LIMIT_W-1:0] PrefetchRoom = MSHR_LIMIT_W'(2);
  localparam int unsigned RankW = $clog2(REQUESTERS);

  typedef logic [RankW-1:0] rank_t;

  // The store buffer's ownership request is served first, then the load pipes
  // in order, then the atomics unit. The ownership answer then depends only on
  // that request and on registers, and never on a load pipe's miss of the
  // same cycle, which arrives late in the cycle.
  function automatic int unsigned requester_at(int unsigned position);
    if (position == 0) begin
      return REQ_OWN;
    end else if (position <= LOAD_PIPES) begin
      return position - 1;
    end
    return REQ_AMO;
  endfunction

  logic     [  REQUESTERS-1:0][  MSHR_COUNT-1:0] hit_vector;
  logic     [  REQUESTERS-1:0]                   line_live;
  mshr_id_t [  REQUESTERS-1:0]                   hit_id;
  logic     [  REQUESTERS-1:0]                   track_hit;
  logic     [  REQUESTERS-1:0]                   demand;
  logic     [  REQUESTERS-1:0]                   hit;
  logic     [  REQUESTERS-1:0]                   want;
  logic     [  REQUESTERS-1:0][  REQUESTERS-1:0] same_line;
  logic     [  REQUESTERS-1:0]                   leader;
  logic     [  REQUESTERS-1:0][  REQUESTERS-1:0] member;
  logic     [  REQUESTERS-1:0]                   group_read;
  logic     [  REQUESTERS-1:0]                   group_own;
  logic     [  REQUESTERS-1:0]                   group_unique;
  logic     [  REQUESTERS-1:0]                   group_demand;
  logic     [  MSHR_COUNT-1:0]                   free;
  logic     [  MSHR_COUNT-1:0][MSHR_LIMIT_W-1:0] free_rank;
  logic     [MSHR_LIMIT_W-1:0]                   in_use;
  logic     [MSHR_LIMIT_W-1:0]                   cap;
  logic     [MSHR_LIMIT_W-1:0]                   avail;
  logic     [  REQUESTERS-1:0]                   room_at;
  logic     [  REQUESTERS-1:0]                   prefetch_room_at;
  logic     [  REQUESTERS-1:0][  MSHR_COUNT-1:0] slot_at;
  mshr_id_t [  REQUESTERS-1:0]                   slot_id_at;
  logic     [  REQUESTERS-1:0]                   leader_ok;
  rank_t    [  REQUESTERS-1:0]                   leader_rank;
  logic     [  REQUESTERS-1:0][  MSHR_COUNT-1:0] slot_vector;
  mshr_id_t [  REQUESTERS-1:0]                   slot_id;

  // Compare each request line with the MSHRs and the tracker
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      hit_id[r] = '0;
      track_hit[r] = 1'b0;
      for (int i = 0; i < MSHR_COUNT; i++) begin
        hit_vector[r][i] = entries_i[i].valid && (entries_i[i].line == req_i[r].line);
        if (hit_vector[r][i]) begin
          hit_id[r] = hit_id[r] | mshr_id_t'(i);
        end
      end
      for (int t = 0; t < WB_TRACK_DEPTH; t++) begin
        if (track_valid_i[t] && (track_line_i[t] == req_i[r].line)) begin
          track_hit[r] = 1'b1;
        end
      end
      line_live[r] = hit_vector[r] != '0;
      demand[r] = (r == REQ_OWN) || (req_i[r].kind inside {MISS_READ, MISS_OWN});
      for (int j = 0; j < REQUESTERS; j++) begin
        same_line[r][j] = (req_i[r].line == req_i[j].line);
      end
    end
  end

  // Count free entries under the active limit
  always_comb begin
    in_use = '0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      free[i] = !entries_i[i].valid;
      free_rank[i] = '0;
      for (int j = 0; j < i; j++) begin
        free_rank[i] = free_rank[i] + MSHR_LIMIT_W'(!entries_i[j].valid);
      end
      in_use = in_use + MSHR_LIMIT_W'(entries_i[i].valid);
    end
    cap   = (limit_i < Capacity) ? limit_i : Capacity;
    avail = (cap > in_use) ? cap - in_use : '0;
  end

  // List the room and the free entry for each grant count ahead of the
  // requests, so that a late request only selects among them
  always_comb begin
    for (int n = 0; n < REQUESTERS; n++) begin
      room_at[n] = avail > MSHR_LIMIT_W'(n);
      prefetch_room_at[n] = avail >= MSHR_LIMIT_W'(n) + PrefetchRoom;
      slot_id_at[n] = '0;
      for (int i = 0; i < MSHR_COUNT; i++) begin
        slot_at[n][i] = free[i] && (free_rank[i] == MSHR_LIMIT_W'(n));
        if (slot_at[n][i]) begin
          slot_id_at[n] = slot_id_at[n] | mshr_id_t'(i);
        end
      end
    end
  end

  // Split live requests into merges and new lines
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      hit[r]  = alive_i && req_valid_i[r] && line_live[r];
      want[r] = alive_i && req_valid_i[r] && !line_live[r] && !track_hit[r];
    end
  end

  // Group same-line requests behind the first one in service order
  always_comb begin
    leader = '0;
    member = '0;
    group_read = '0;
    group_own = '0;
    group_unique = '0;
    group_demand = '0;
    for (int k = 0; k < REQUESTERS; k++) begin
      int unsigned r;
      r = requester_at(k);
      leader[r] = want[r];
      for (int m = 0; m < k; m++) begin
        if (want[requester_at(m)] && same_line[r][requester_at(m)]) begin
          leader[r] = 1'b0;
        end
      end
    end
    for (int k = 0; k < REQUESTERS; k++) begin
      int unsigned r;
      r = requester_at(k);
      group_demand[r] = demand[r];
      for (int m = k; m < REQUESTERS; m++) begin
        int unsigned j;
        j = requester_at(m);
        member[r][j] = leader[r] && want[j] && ((m == k) || same_line[r][j]);
        if (member[r][j]) begin
          group_read[r] = group_read[r] || (req_i[j].kind == MISS_READ);
          group_own[r] = group_own[r] || (req_i[j].kind == MISS_OWN);
          group_unique[r] = group_unique[r] || (req_i[j].kind inside {MISS_OWN, MISS_PREFETCH_WRITE});
        end
        if ((m > k) && member[r][j] && demand[j]) begin
          group_demand[r] = 1'b1;
        end
      end
    end
  end

  // Grant free entries to leaders in service order
  always_comb begin
    rank_t granted;
    granted = '0;
    leader_ok = '0;
    leader_rank = '0;
    for (int k = 0; k < REQUESTERS; k++) begin
      int unsigned r;
      r = requester_at(k);
      leader_ok[r] = leader[r] && room_at[granted]
                     && (group_demand[r] || prefetch_room_at[granted]);
      leader_rank[r] = granted;
      if (leader_ok[r]) begin
        granted = granted + rank_t'(1);
      end
    end
  end

  // Pick the entry of each granted leader
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      slot_vector[r] = slot_at[leader_rank[r]] & {MSHR_COUNT{leader_ok[r]}};
      slot_id[r] = slot_id_at[leader_rank[r]];
    end
  end

  // Build new entries
  always_comb begin
    for (int i = 0; i < MSHR_COUNT; i++) begin
      alloc_o[i] = 1'b0;
      alloc_entry_o[i] = '0;
      for (int r = 0; r < REQUESTERS; r++) begin
        if (slot_vector[r][i]) begin
          alloc_o[i] = 1'b1;
          alloc_entry_o[i].valid = 1'b1;
          alloc_entry_o[i].phase = MSHR_VICTIM;
          alloc_entry_o[i].line = req_i[r].line;
          alloc_entry_o[i].op = group_unique[r] ? L2_READ_UNIQUE : L2_READ_SHARED;
          alloc_entry_o[i].lookup = group_unique[r];
          alloc_entry_o[i].loads_waiting = group_read[r];
          alloc_entry_o[i].own_waiting = group_own[r];
        end
      end
    end
  end

  // Merge into live entries
  always_comb begin
    for (int i = 0; i < MSHR_COUNT; i++) begin
      merge_load_o[i] = 1'b0;
      merge_own_o[i]  = 1'b0;
      for (int r = 0; r < REQUESTERS; r++) begin
        if (hit[r] && hit_vector[r][i]) begin
          merge_load_o[i] = merge_load_o[i] || (req_i[r].kind == MISS_READ);
          merge_own_o[i]  = merge_own_o[i] || (req_i[r].kind == MISS_OWN);
        end
      end
    end
  end

  // Answer every requester from its own group leader, which is never behind
  // it in service order
  always_comb begin
    for (int k = 0; k < REQUESTERS; k++) begin
      int unsigned r;
      r = requester_at(k);
      rsp_o[r] = '0;
      if (hit[r]) begin
        rsp_o[r].accepted = 1'b1;
        rsp_o[r].mshr_id  = hit_id[r];
      end else if (want[r]) begin
        for (int m = 0; m <= k; m++) begin
          if (member[requester_at(m)][r]) begin
            rsp_o[r].accepted = leader_ok[requester_at(m)];
            rsp_o[r].mshr_id  = slot_id[requester_at(m)];
          end
        end
      end
    end
  end

  // The S hint and way of an ownership request are not used. The victim
  // engine looks the line up again, because the requester's view may be
  // stale by the time the request is accepted.
  logic unused_hint;
  always_comb begin
    unused_hint = 1'b0;
    for (int r = 0; r < REQUESTERS; r++) begin
      unused_hint = unused_hint ^ req_i[r].have_shared ^ (^req_i[r].way);
    end
  end

  // Checks
  for (genvar r = 0; r < REQUESTERS; r++) begin : g_checks
    `SFL_ASSERT_ONEHOT0(a_one_entry_per_line, hit_vector[r])
    `SFL_ASSERT(a_merge_not_tracked, hit[r] |-> !track_hit[r] || entries_i[hit_id[r]].release_wait)
  end
  `SFL_ASSERT(a_own_kind, req_valid_i[REQ_OWN] |-> (req_i[REQ_OWN].kind == MISS_OWN))
  `SFL_ASSERT(a_alloc_free_only, (alloc_o & ~free) == '0)
  `SFL_ASSERT(a_alloc_under_limit, $countones(alloc_o) <= avail)

endmodule
