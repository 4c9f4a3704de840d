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
  input  logic        [    MSHR_COUNT-1:0] done_i,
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
  localparam int unsigned GROUPED = REQUESTERS - 1;

  typedef logic [GROUPED:0] rank_t;

  // The store buffer's ownership request is served first, then the load pipes
  // in order. The ownership answer then depends only on that request and on
  // registers, and never on a load pipe's miss of the same cycle, which
  // arrives late in the cycle. The atomics unit is kept out of the groups and
  // the grant chain, and takes the highest free entry on its own.
  function automatic int unsigned requester_at(int unsigned position);
    if (position == 0) begin
      return REQ_OWN;
    end else if (position <= LOAD_PIPES) begin
      return position - 1;
    end
    return REQ_AMO;
  endfunction

  logic       [  REQUESTERS-1:0][    MSHR_COUNT-1:0] hit_vector;
  logic       [  REQUESTERS-1:0]                     line_live;
  logic       [  REQUESTERS-1:0]                     line_open;
  mshr_id_t   [  REQUESTERS-1:0]                     hit_id;
  logic       [  REQUESTERS-1:0][WB_TRACK_DEPTH-1:0] track_match;
  logic       [  REQUESTERS-1:0]                     track_hit;
  track_idx_t [  REQUESTERS-1:0]                     track_id;
  logic       [  REQUESTERS-1:0]                     demand;
  logic       [  REQUESTERS-1:0]                     hit;
  logic       [  REQUESTERS-1:0]                     want;
  logic       [  REQUESTERS-1:0][    REQUESTERS-1:0] same_line;
  logic       [  REQUESTERS-1:0]                     leader;
  logic       [  REQUESTERS-1:0][    REQUESTERS-1:0] member;
  logic       [  REQUESTERS-1:0]                     group_read;
  logic       [  REQUESTERS-1:0]                     group_own;
  logic       [  REQUESTERS-1:0]                     group_unique;
  logic       [  REQUESTERS-1:0]                     group_demand;
  logic       [  MSHR_COUNT-1:0]                     free;
  logic       [  MSHR_COUNT-1:0][  MSHR_LIMIT_W-1:0] free_rank;
  logic       [  MSHR_COUNT-1:0]                     last_free;
  mshr_id_t                                          last_free_id;
  logic       [MSHR_LIMIT_W-1:0]                     in_use;
  logic       [MSHR_LIMIT_W-1:0]                     cap;
  logic       [MSHR_LIMIT_W-1:0]                     avail;
  logic       [  REQUESTERS-1:0]                     room_at;
  logic       [  REQUESTERS-1:0]                     prefetch_room_at;
  logic       [  REQUESTERS-1:0][    MSHR_COUNT-1:0] slot_at;
  mshr_id_t   [  REQUESTERS-1:0]                     slot_id_at;
  logic       [  REQUESTERS-1:0]                     leader_ok;
  rank_t      [  REQUESTERS-1:0]                     leader_rank;
  rank_t                                             leader_count;
  logic                                              amo_clash;
  logic       [  REQUESTERS-1:0][    MSHR_COUNT-1:0] slot_vector;
  mshr_id_t   [  REQUESTERS-1:0]                     slot_id;

  // Compare each request line with the MSHRs and the tracker. A line in the
  // tracker no longer refuses a miss, so its compare feeds only the new entry.
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      hit_id[r]   = '0;
      track_id[r] = '0;
      for (int i = 0; i < MSHR_COUNT; i++) begin
        hit_vector[r][i] = entries_i[i].valid && (entries_i[i].line == req_i[r].line);
        if (hit_vector[r][i]) begin
          hit_id[r] = hit_id[r] | mshr_id_t'(i);
        end
      end
      for (int t = 0; t < WB_TRACK_DEPTH; t++) begin
        track_match[r][t] = track_valid_i[t] && (track_line_i[t] == req_i[r].line);
        if (track_match[r][t]) begin
          track_id[r] = track_id[r] | track_idx_t'(t);
        end
      end
      track_hit[r] = track_match[r] != '0;
      line_live[r] = hit_vector[r] != '0;
      line_open[r] = (hit_vector[r] & ~done_i) != '0;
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
    last_free = '0;
    last_free_id = '0;
    for (int i = 0; i < MSHR_COUNT; i++) begin
      if (free[i]) begin
        last_free = '0;
        last_free[i] = 1'b1;
        last_free_id = mshr_id_t'(i);
      end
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

  // Split live requests into merges and new lines. A request for the line of
  // the entry that presents fill_done is neither, because the entry is freed
  // at the end of the cycle and would drop the merge.
  always_comb begin
    for (int r = 0; r < REQUESTERS; r++) begin
      hit[r]  = alive_i && req_valid_i[r] && line_open[r];
      want[r] = alive_i && req_valid_i[r] && !line_live[r];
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
    for (int k = 0; k < GROUPED; k++) begin
      int unsigned r;
      r = requester_at(k);
      leader[r] = want[r];
      for (int m = 0; m < k; m++) begin
        if (want[requester_at(m)] && same_line[r][requester_at(m)]) begin
          leader[r] = 1'b0;
        end
      end
    end
    for (int k = 0; k < GROUPED; k++) begin
      int unsigned r;
      r = requester_at(k);
      group_demand[r] = demand[r];
      for (int m = k; m < GROUPED; m++) begin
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
    leader[REQ_AMO] = want[REQ_AMO];
    member[REQ_AMO][REQ_AMO] = want[REQ_AMO];
    group_read[REQ_AMO] = want[REQ_AMO] && (req_i[REQ_AMO].kind == MISS_READ);
    group_own[REQ_AMO] = want[REQ_AMO] && (req_i[REQ_AMO].kind == MISS_OWN);
    group_unique[REQ_AMO] = want[REQ_AMO]
                            && (req_i[REQ_AMO].kind inside {MISS_OWN, MISS_PREFETCH_WRITE});
    group_demand[REQ_AMO] = demand[REQ_AMO];
  end

  // Grant free entries to leaders in service order. The rank is kept one-hot
  // so that each grant shifts it rather than adding to it.
  always_comb begin
    rank_t granted;
    granted = rank_t'(1);
    for (int k = 0; k < GROUPED; k++) begin
      int unsigned r;
      r = requester_at(k);
      leader_ok[r] = 1'b0;
      for (int n = 0; n < GROUPED; n++) begin
        if (granted[n] && room_at[n] && (group_demand[r] || prefetch_room_at[n])) begin
          leader_ok[r] = leader[r];
        end
      end
      leader_rank[r] = granted;
      if (leader_ok[r]) begin
        granted = granted << 1;
      end
    end

    // Give the AMO room only when the free count exceeds every other leader
    // of the cycle, granted or not, so its answer never waits for the grant
    // chain. It is refused when an earlier requester asks for its line as a
    // new line, and merges into that entry when it tries again.
    leader_count = rank_t'(1);
    amo_clash = 1'b0;
    for (int r = 0; r < REQUESTERS; r++) begin
      if ((r != REQ_AMO) && leader[r]) begin
        leader_count = leader_count << 1;
      end
      if ((r != REQ_AMO) && want[r] && same_line[REQ_AMO][r]) begin
        amo_clash = 1'b1;
      end
    end
    leader_ok[REQ_AMO] = 1'b0;
    for (int n = 0; n <= GROUPED; n++) begin
      if (leader_count[n] && room_at[n] && (demand[REQ_AMO] || prefetch_room_at[n])) begin
        leader_ok[REQ_AMO] = want[REQ_AMO] && !amo_clash;
      end
    end
    leader_rank[REQ_AMO] = leader_count;
  end

  // Pick the entry of each granted leader. The others take the lowest free
  // entries, at most as many as the AMO counted, so its highest free entry is
  // never one of them.
  always_comb begin
    for (int k = 0; k < GROUPED; k++) begin
      int unsigned r;
      r = requester_at(k);
      slot_vector[r] = '0;
      slot_id[r] = '0;
      for (int n = 0; n < GROUPED; n++) begin
        if (leader_rank[r][n]) begin
          slot_vector[r] = slot_vector[r] | (slot_at[n] & {MSHR_COUNT{leader_ok[r]}});
          slot_id[r] = slot_id[r] | slot_id_at[n];
        end
      end
    end
    slot_vector[REQ_AMO] = last_free & {MSHR_COUNT{leader_ok[REQ_AMO]}};
    slot_id[REQ_AMO] = last_free_id;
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
          alloc_entry_o[i].track_wait = track_hit[r];
          alloc_entry_o[i].track_idx = track_id[r];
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
    `SFL_ASSERT_ONEHOT0(a_one_release_per_line, track_match[r])
    `SFL_ASSERT(a_merge_not_tracked,
                hit[r] && track_hit[r] |-> entries_i[hit_id[r]].release_wait
                || entries_i[hit_id[r]].track_wait)
  end
  logic [MSHR_COUNT-1:0][REQUESTERS-1:0] entry_owner;
  always_comb begin
    for (int i = 0; i < MSHR_COUNT; i++) begin
      for (int r = 0; r < REQUESTERS; r++) begin
        entry_owner[i][r] = slot_vector[r][i];
      end
    end
  end
  for (genvar i = 0; i < MSHR_COUNT; i++) begin : g_alloc_checks
    `SFL_ASSERT_ONEHOT0(a_one_owner_per_entry, entry_owner[i])
  end
  `SFL_ASSERT(a_own_kind, req_valid_i[REQ_OWN] |-> (req_i[REQ_OWN].kind == MISS_OWN))
  `SFL_ASSERT(a_amo_alone, leader_ok[REQ_AMO] |-> !amo_clash)
  `SFL_ASSERT(a_alloc_free_only, (alloc_o & ~free) == '0)
  `SFL_ASSERT(a_alloc_under_limit, $countones(alloc_o) <= avail)

endmodule
