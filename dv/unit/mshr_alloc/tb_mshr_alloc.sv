// MSHR allocation testbench
`include "sfl_assert.svh"

module tb_mshr_alloc
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
  import tb_unit_pkg::*;
#(
  parameter int unsigned MshrCount = 12
);

  localparam longint WatchdogCycles = 100000;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned PoolLines = 16;

  `include "sfl_unit_clock.svh"

  UnitChecker                       check = new();

  // ---------------------------------------------------------------------------
  // Allocator alone, driven with random entries and tracker contents
  // ---------------------------------------------------------------------------
  logic                             alive;
  logic        [  MSHR_LIMIT_W-1:0] limit;
  logic        [    REQUESTERS-1:0] req_valid;
  miss_req_t   [    REQUESTERS-1:0] req;
  mshr_entry_t [     MshrCount-1:0] entries;
  logic        [     MshrCount-1:0] done;
  logic        [WB_TRACK_DEPTH-1:0] track_valid;
  line_addr_t  [WB_TRACK_DEPTH-1:0] track_line;
  miss_rsp_t   [    REQUESTERS-1:0] rsp;
  logic        [     MshrCount-1:0] alloc;
  mshr_entry_t [     MshrCount-1:0] alloc_entry;
  logic        [     MshrCount-1:0] merge_load;
  logic        [     MshrCount-1:0] merge_own;

  sfl_mshr_alloc #(
    .MSHR_COUNT(MshrCount)
  ) u_alloc (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .alive_i      (alive),
    .limit_i      (limit),
    .req_valid_i  (req_valid),
    .req_i        (req),
    .entries_i    (entries),
    .done_i       (done),
    .track_valid_i(track_valid),
    .track_line_i (track_line),
    .rsp_o        (rsp),
    .alloc_o      (alloc),
    .alloc_entry_o(alloc_entry),
    .merge_load_o (merge_load),
    .merge_own_o  (merge_own)
  );

  // ---------------------------------------------------------------------------
  // Allocator and entry table together, for the waits across cycles
  // ---------------------------------------------------------------------------
  logic                             pair_alive;
  logic        [  MSHR_LIMIT_W-1:0] pair_limit;
  logic        [    REQUESTERS-1:0] pair_req_valid;
  miss_req_t   [    REQUESTERS-1:0] pair_req;
  logic        [WB_TRACK_DEPTH-1:0] pair_track_valid;
  line_addr_t  [WB_TRACK_DEPTH-1:0] pair_track_line;
  miss_rsp_t   [    REQUESTERS-1:0] pair_rsp;
  mshr_entry_t [     MshrCount-1:0] pair_entries;
  logic        [     MshrCount-1:0] pair_alloc;
  mshr_entry_t [     MshrCount-1:0] pair_alloc_entry;
  logic        [     MshrCount-1:0] pair_merge_load;
  logic        [     MshrCount-1:0] pair_merge_own;
  logic                             pair_release_valid;
  line_addr_t                       pair_release_line;
  track_idx_t                       pair_release_idx;
  logic                             pair_ack_valid;
  track_idx_t                       pair_ack_idx;
  logic        [  MSHR_LIMIT_W-1:0] pair_busy_count;

  sfl_mshr_alloc #(
    .MSHR_COUNT(MshrCount)
  ) u_pair_alloc (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .alive_i      (pair_alive),
    .limit_i      (pair_limit),
    .req_valid_i  (pair_req_valid),
    .req_i        (pair_req),
    .entries_i    (pair_entries),
    .done_i       ('0),
    .track_valid_i(pair_track_valid),
    .track_line_i (pair_track_line),
    .rsp_o        (pair_rsp),
    .alloc_o      (pair_alloc),
    .alloc_entry_o(pair_alloc_entry),
    .merge_load_o (pair_merge_load),
    .merge_own_o  (pair_merge_own)
  );

  sfl_mshr_table #(
    .MSHR_COUNT(MshrCount)
  ) u_pair_table (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .alloc_i        (pair_alloc),
    .alloc_entry_i  (pair_alloc_entry),
    .merge_load_i   (pair_merge_load),
    .merge_own_i    (pair_merge_own),
    .take_valid_i   (1'b0),
    .take_id_i      ('0),
    .way_valid_i    (1'b0),
    .way_id_i       ('0),
    .way_i          ('0),
    .finish_valid_i (1'b0),
    .finish_id_i    ('0),
    .finish_result_i(VICTIM_READY),
    .finish_way_i   ('0),
    .send_valid_i   (1'b0),
    .send_id_i      ('0),
    .start_valid_i  (1'b0),
    .start_id_i     ('0),
    .last_valid_i   (1'b0),
    .last_id_i      ('0),
    .install_valid_i(1'b0),
    .install_id_i   ('0),
    .done_valid_i   (1'b0),
    .done_id_i      ('0),
    .release_valid_i(pair_release_valid),
    .release_line_i (pair_release_line),
    .release_idx_i  (pair_release_idx),
    .ack_valid_i    (pair_ack_valid),
    .ack_idx_i      (pair_ack_idx),
    .entries_o      (pair_entries),
    .busy_count_o   (pair_busy_count)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic line_addr_t pool_line(int unsigned k);
    return line_addr_t'(64'h3_5000 + 64'(k) * 64'd37);
  endfunction

  function automatic string rsp_text(miss_rsp_t value);
    return $sformatf("accepted=%0d id=%0d", value.accepted, value.mshr_id);
  endfunction

  // Shuffle the pool indices
  function automatic void shuffle(ref int unsigned order[PoolLines]);
    for (int k = 0; k < PoolLines; k++) order[k] = k;
    for (int k = PoolLines - 1; k > 0; k--) begin
      int unsigned j = $urandom_range(k, 0);
      int unsigned keep = order[k];
      order[k] = order[j];
      order[j] = keep;
    end
  endfunction

  task automatic next_cycle();
    @(posedge clk);
    #1;
    cycle++;
    check.cycle = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Reference allocation
  // ---------------------------------------------------------------------------
  // Serves the SB's ownership miss, then the load pipes, grouping same-line
  // new lines behind their first requester, and then the AMO on its own.
  miss_rsp_t   [REQUESTERS-1:0] expect_rsp;
  logic        [ MshrCount-1:0] expect_alloc;
  mshr_entry_t [ MshrCount-1:0] expect_entry;
  logic        [ MshrCount-1:0] expect_merge_load;
  logic        [ MshrCount-1:0] expect_merge_own;

  function automatic void reference();
    int unsigned served   [LOAD_PIPES + 1];
    int          hit_entry[    REQUESTERS];
    bit          new_line [    REQUESTERS];
    int          leaders  [             $];
    int          free_list[             $];
    int unsigned in_use;
    int unsigned cap;
    int unsigned avail;
    int unsigned granted;

    expect_rsp = '0;
    expect_alloc = '0;
    expect_entry = '0;
    expect_merge_load = '0;
    expect_merge_own = '0;

    served[0] = REQ_OWN;
    for (int p = 0; p < LOAD_PIPES; p++) served[p+1] = p;

    // Count the room under the limit
    in_use = 0;
    for (int i = 0; i < MshrCount; i++) begin
      if (entries[i].valid) in_use++;
      else free_list.push_back(i);
    end
    cap   = (int'(limit) < MshrCount) ? int'(limit) : MshrCount;
    avail = (cap > in_use) ? cap - in_use : 0;

    // Merge into live entries, refusing the entry that presents fill_done
    for (int r = 0; r < REQUESTERS; r++) begin
      hit_entry[r] = -1;
      new_line[r]  = 1'b0;
      if (!alive || !req_valid[r]) continue;
      for (int i = 0; i < MshrCount; i++) begin
        if (entries[i].valid && (entries[i].line == req[r].line)) hit_entry[r] = i;
      end
      if (hit_entry[r] < 0) begin
        new_line[r] = 1'b1;
      end else if (!done[hit_entry[r]]) begin
        expect_rsp[r].accepted = 1'b1;
        expect_rsp[r].mshr_id  = mshr_id_t'(hit_entry[r]);
        if (req[r].kind == MISS_READ) expect_merge_load[hit_entry[r]] = 1'b1;
        if (req[r].kind == MISS_OWN) expect_merge_own[hit_entry[r]] = 1'b1;
      end
    end

    // Find the group leaders
    for (int k = 0; k <= LOAD_PIPES; k++) begin
      bit first = new_line[served[k]];
      for (int m = 0; m < k; m++) begin
        if (new_line[served[m]] && (req[served[m]].line == req[served[k]].line)) first = 1'b0;
      end
      if (first) leaders.push_back(served[k]);
    end

    // Grant the lowest free entries in service order
    granted = 0;
    foreach (leaders[n]) begin
      int unsigned lead = leaders[n];
      bit demand = 1'b0;
      bit read = 1'b0;
      bit own = 1'b0;
      bit unique_line = 1'b0;
      bit ok;
      for (int k = 0; k <= LOAD_PIPES; k++) begin
        int unsigned r = served[k];
        if (new_line[r] && (req[r].line == req[lead].line)) begin
          demand |= (req[r].kind == MISS_READ) || (req[r].kind == MISS_OWN);
          read |= (req[r].kind == MISS_READ);
          own |= (req[r].kind == MISS_OWN);
          unique_line |= (req[r].kind == MISS_OWN) || (req[r].kind == MISS_PREFETCH_WRITE);
        end
      end
      ok = (granted < avail) && (demand || (avail >= granted + 2));
      if (ok) begin
        int slot = free_list[granted];
        granted++;
        expect_alloc[slot] = 1'b1;
        expect_entry[slot] = new_entry(req[lead].line, read, own, unique_line);
        for (int k = 0; k <= LOAD_PIPES; k++) begin
          int unsigned r = served[k];
          if (new_line[r] && (req[r].line == req[lead].line)) begin
            expect_rsp[r].accepted = 1'b1;
            expect_rsp[r].mshr_id  = mshr_id_t'(slot);
          end
        end
      end
    end

    // Give the AMO the highest free entry when it stands alone
    if (new_line[REQ_AMO]) begin
      bit clash = 1'b0;
      bit demand = (req[REQ_AMO].kind == MISS_READ) || (req[REQ_AMO].kind == MISS_OWN);
      for (int k = 0; k <= LOAD_PIPES; k++) begin
        if (new_line[served[k]] && (req[served[k]].line == req[REQ_AMO].line)) clash = 1'b1;
      end
      if (!clash && (avail > leaders.size()) && (demand || (avail >= leaders.size() + 2))) begin
        int slot = free_list[$];
        expect_alloc[slot] = 1'b1;
        expect_entry[slot] = new_entry(
            req[REQ_AMO].line,
            req[REQ_AMO].kind == MISS_READ,
            req[REQ_AMO].kind == MISS_OWN,
            req[REQ_AMO].kind inside {MISS_OWN, MISS_PREFETCH_WRITE}
        );
        expect_rsp[REQ_AMO].accepted = 1'b1;
        expect_rsp[REQ_AMO].mshr_id = mshr_id_t'(slot);
      end
    end
  endfunction

  // Build the entry that a new line allocates, with its tracker wait
  function automatic mshr_entry_t new_entry(line_addr_t line, bit read, bit own, bit unique_line);
    mshr_entry_t entry = '0;
    entry.valid = 1'b1;
    entry.phase = MSHR_VICTIM;
    entry.line = line;
    entry.op = unique_line ? L2_READ_UNIQUE : L2_READ_SHARED;
    entry.lookup = unique_line;
    entry.loads_waiting = read;
    entry.own_waiting = own;
    for (int t = 0; t < WB_TRACK_DEPTH; t++) begin
      if (track_valid[t] && (track_line[t] == line)) begin
        entry.track_wait = 1'b1;
        entry.track_idx  = track_idx_t'(t);
      end
    end
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Random allocation against the reference
  // ---------------------------------------------------------------------------
  task automatic randomize_inputs();
    int unsigned entry_order[PoolLines];
    int unsigned track_order[PoolLines];
    int unsigned fill_pct = $urandom_range(100, 0);
    int unsigned track_pct = $urandom_range(60, 0);

    shuffle(entry_order);
    shuffle(track_order);
    alive = ($urandom_range(99, 0) < 95);
    limit = MSHR_LIMIT_W'($urandom_range((1 << MSHR_LIMIT_W) - 1, 0));

    // Keep one entry per line, and mark an entry whose line is tracked
    // as waiting, as the table does
    entries = '0;
    done = '0;
    for (int i = 0; i < MshrCount; i++) begin
      entries[i].valid = ($urandom_range(99, 0) < fill_pct);
      entries[i].line = pool_line(entry_order[i]);
      entries[i].phase = mshr_phase_e'($urandom_range(6, 0));
      entries[i].op = l2_req_op_e'($urandom_range(2, 0));
    end
    track_valid = '0;
    track_line  = '0;
    for (int t = 0; t < WB_TRACK_DEPTH; t++) begin
      track_valid[t] = ($urandom_range(99, 0) < track_pct);
      track_line[t]  = pool_line(track_order[t]);
      for (int i = 0; i < MshrCount; i++) begin
        if (track_valid[t] && entries[i].valid && (entries[i].line == track_line[t])) begin
          entries[i].track_wait = 1'b1;
          entries[i].track_idx  = track_idx_t'(t);
        end
      end
    end
    if ($urandom_range(3, 0) == 0) begin
      int unsigned pick = $urandom_range(MshrCount - 1, 0);
      done[pick] = entries[pick].valid;
    end

    // Requests, often on one another's lines
    for (int r = 0; r < REQUESTERS; r++) begin
      req_valid[r] = ($urandom_range(99, 0) < 70);
      req[r] = '0;
      req[r].line = pool_line($urandom_range(PoolLines - 1, 0));
      if ((r > 0) && ($urandom_range(99, 0) < 35)) req[r].line = req[$urandom_range(r-1, 0)].line;
      req[r].kind = miss_kind_e'($urandom_range(3, 0));
      req[r].have_shared = 1'($urandom_range(1, 0));
      req[r].way = way_t'($urandom_range((1 << $bits(way_t)) - 1, 0));
    end
    req[REQ_OWN].kind = MISS_OWN;
    req[REQ_AMO].kind = MISS_OWN;
  endtask

  function automatic bit line_in_entries(line_addr_t line);
    for (int i = 0; i < MshrCount; i++) begin
      if (entries[i].valid && (entries[i].line == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic compare_outputs(string operation);
    for (int r = 0; r < REQUESTERS; r++) begin
      check.expect_true(rsp[r].accepted == expect_rsp[r].accepted, $sformatf(
                        "%s rsp[%0d].accepted", operation, r), rsp_text(expect_rsp[r]), rsp_text(
                        rsp[r]));
      if (expect_rsp[r].accepted) begin
        check.expect_true(rsp[r].mshr_id == expect_rsp[r].mshr_id, $sformatf(
                          "%s rsp[%0d].mshr_id", operation, r), rsp_text(expect_rsp[r]), rsp_text(
                          rsp[r]));
      end
    end
    check.expect_true(alloc == expect_alloc, {operation, " alloc"}, $sformatf("%b", expect_alloc),
                      $sformatf("%b", alloc));
    check.expect_true(merge_load == expect_merge_load, {operation, " merge_load"}, $sformatf(
                      "%b", expect_merge_load), $sformatf("%b", merge_load));
    check.expect_true(merge_own == expect_merge_own, {operation, " merge_own"}, $sformatf(
                      "%b", expect_merge_own), $sformatf("%b", merge_own));
    for (int i = 0; i < MshrCount; i++) begin
      check.expect_true(alloc_entry[i] == expect_entry[i], $sformatf(
                        "%s alloc_entry[%0d]", operation, i), $sformatf("%p", expect_entry[i]),
                        $sformatf("%p", alloc_entry[i]));
    end
  endtask

  int unsigned amo_refused_for_clash;
  int unsigned amo_refused_for_room;
  int unsigned amo_granted;
  int unsigned tracked_allocs;

  task automatic test_random();
    $display("[%0d] random allocation: %0d cycles at %0d MSHRs", cycle, RandomCycles, MshrCount);
    for (int n = 0; n < RandomCycles; n++) begin
      randomize_inputs();
      #2;
      reference();
      compare_outputs("random");
      for (int i = 0; i < MshrCount; i++) begin
        if (expect_alloc[i] && expect_entry[i].track_wait) tracked_allocs++;
      end
      if (alive && req_valid[REQ_AMO] && !line_in_entries(req[REQ_AMO].line)) begin
        bit clash = 1'b0;
        for (int r = 0; r < REQUESTERS; r++) begin
          if ((r != REQ_AMO) && req_valid[r] && (req[r].line == req[REQ_AMO].line)) clash = 1'b1;
        end
        if (expect_rsp[REQ_AMO].accepted) amo_granted++;
        else if (clash) amo_refused_for_clash++;
        else amo_refused_for_room++;
      end
      next_cycle();
      if ((n + 1) % 5000 == 0) $display("[%0d] random allocation: %0d cycles done", cycle, n + 1);
    end
    $display(
        "[%0d] random allocation: AMO granted %0d, refused beside a same-line miss %0d, refused otherwise %0d, tracked allocations %0d",
        cycle, amo_granted, amo_refused_for_clash, amo_refused_for_room, tracked_allocs);
    check.expect_that(amo_granted > 0, "random: an AMO was granted a new entry");
    check.expect_that(amo_refused_for_clash > 0, "random: an AMO met a same-line miss");
    check.expect_that(tracked_allocs > 0, "random: a tracked line was allocated");
    check.close_group("random allocation");
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases on the allocator and the table
  // ---------------------------------------------------------------------------
  task automatic pair_quiet();
    pair_req_valid = '0;
    pair_req = '0;
    pair_release_valid = 1'b0;
    pair_release_line = '0;
    pair_release_idx = '0;
    pair_ack_valid = 1'b0;
    pair_ack_idx = '0;
  endtask

  task automatic pair_reset();
    pair_quiet();
    pair_track_valid = '0;
    pair_track_line = '0;
    pair_limit = MSHR_LIMIT_W'(MshrCount);
    pair_alive = 1'b1;
    rst_n = 1'b0;
    next_cycle();
    rst_n = 1'b1;
    next_cycle();
  endtask

  task automatic pair_miss(int unsigned r, line_addr_t line, miss_kind_e kind);
    pair_req_valid[r] = 1'b1;
    pair_req[r] = '0;
    pair_req[r].line = line;
    pair_req[r].kind = kind;
  endtask

  task automatic expect_pair_rsp(string operation, int unsigned r, bit accepted, int id);
    check.expect_true(pair_rsp[r].accepted == accepted, {operation, " accepted"}, $sformatf(
                      "%0d", accepted), rsp_text(pair_rsp[r]));
    if (accepted && (id >= 0)) begin
      check.expect_true(pair_rsp[r].mshr_id == mshr_id_t'(id), {operation, " mshr_id"}, $sformatf(
                        "%0d", id), rsp_text(pair_rsp[r]));
    end
  endtask

  task automatic expect_wait(string operation, int unsigned i, bit track_wait, bit release_wait);
    check.expect_true(pair_entries[i].valid, {operation, " valid"}, "1", "0");
    check.expect_true(pair_entries[i].track_wait == track_wait, {operation, " track_wait"},
                      $sformatf("%0d", track_wait), $sformatf("%0d", pair_entries[i].track_wait));
    check.expect_true(pair_entries[i].release_wait == release_wait, {operation, " release_wait"},
                      $sformatf("%0d", release_wait), $sformatf("%0d", pair_entries[i].release_wait
                      ));
    check.expect_true(pair_entries[i].phase == MSHR_VICTIM, {operation, " phase"}, "MSHR_VICTIM",
                      pair_entries[i].phase.name());
  endtask

  // Allocate a tracked line in the cycle its release is acknowledged
  task automatic test_ack_at_allocation();
    line_addr_t x = pool_line(1);
    $display("[%0d] ack in the allocation cycle", cycle);
    pair_reset();
    pair_track_valid[5] = 1'b1;
    pair_track_line[5]  = x;
    pair_miss(0, x, MISS_READ);
    pair_ack_valid = 1'b1;
    pair_ack_idx   = track_idx_t'(5);
    #1;
    expect_pair_rsp("ack at allocation", 0, 1'b1, 0);
    next_cycle();
    pair_quiet();
    pair_track_valid[5] = 1'b0;
    expect_wait("ack at allocation", 0, 1'b0, 1'b0);
    check.close_group("ack in the allocation cycle");
  endtask

  // Wait for the recorded tracker entry, taking merges meanwhile
  task automatic test_wait_until_ack();
    line_addr_t y = pool_line(2);
    $display("[%0d] wait until the acknowledge", cycle);
    pair_reset();
    pair_track_valid[3] = 1'b1;
    pair_track_line[3]  = y;
    pair_miss(1, y, MISS_READ);
    #1;
    expect_pair_rsp("tracked miss", 1, 1'b1, 0);
    next_cycle();
    pair_quiet();
    expect_wait("tracked miss", 0, 1'b1, 1'b0);
    check.expect_true(pair_entries[0].track_idx == track_idx_t'(3), "tracked miss track_idx", "3",
                      $sformatf("%0d", pair_entries[0].track_idx));
    check.expect_true(pair_entries[0].op == L2_READ_SHARED, "tracked miss op", "L2_READ_SHARED",
                      pair_entries[0].op.name());

    // Merge a load and an ownership miss into the waiting entry
    pair_miss(0, y, MISS_READ);
    pair_miss(REQ_OWN, y, MISS_OWN);
    #1;
    expect_pair_rsp("merge into waiting entry, load", 0, 1'b1, 0);
    expect_pair_rsp("merge into waiting entry, own", REQ_OWN, 1'b1, 0);
    next_cycle();
    pair_quiet();
    expect_wait("after merges", 0, 1'b1, 1'b0);
    check.expect_true(
        pair_entries[0].own_waiting && pair_entries[0].loads_waiting, "after merges waiting bits",
        "own and loads", $sformatf(
        "own=%0d loads=%0d", pair_entries[0].own_waiting, pair_entries[0].loads_waiting));
    check.expect_true(pair_entries[0].op == L2_READ_UNIQUE, "after merges op", "L2_READ_UNIQUE",
                      pair_entries[0].op.name());

    // Acknowledge another release, then this one
    pair_ack_valid = 1'b1;
    pair_ack_idx   = track_idx_t'(7);
    next_cycle();
    pair_quiet();
    expect_wait("other acknowledge", 0, 1'b1, 1'b0);
    pair_ack_valid = 1'b1;
    pair_ack_idx   = track_idx_t'(3);
    next_cycle();
    pair_quiet();
    pair_track_valid[3] = 1'b0;
    expect_wait("own acknowledge", 0, 1'b0, 1'b0);
    check.close_group("wait until the acknowledge");
  endtask

  // Allocate in the cycle the line's release is pushed
  task automatic test_release_at_allocation();
    line_addr_t z = pool_line(3);
    $display("[%0d] release pushed in the allocation cycle", cycle);
    pair_reset();
    pair_miss(0, z, MISS_READ);
    pair_release_valid = 1'b1;
    pair_release_line  = z;
    pair_release_idx   = track_idx_t'(9);
    #1;
    expect_pair_rsp("release at allocation", 0, 1'b1, 0);
    next_cycle();
    pair_quiet();
    expect_wait("release at allocation", 0, 1'b0, 1'b1);
    check.expect_true(pair_entries[0].release_idx == track_idx_t'(9),
                      "release at allocation release_idx", "9", $sformatf(
                      "%0d", pair_entries[0].release_idx));
    pair_ack_valid = 1'b1;
    pair_ack_idx   = track_idx_t'(9);
    next_cycle();
    pair_quiet();
    expect_wait("release acknowledged", 0, 1'b0, 1'b0);
    check.close_group("release pushed in the allocation cycle");
  endtask

  // Refuse the AMO beside a load of its line, then merge it
  task automatic test_amo_beside_load();
    line_addr_t w = pool_line(4);
    $display("[%0d] AMO beside a load miss of its line", cycle);
    pair_reset();
    pair_miss(0, w, MISS_READ);
    pair_miss(REQ_AMO, w, MISS_OWN);
    #1;
    expect_pair_rsp("load beside AMO", 0, 1'b1, 0);
    expect_pair_rsp("AMO beside load", REQ_AMO, 1'b0, -1);
    next_cycle();
    pair_quiet();
    check.expect_true(
        !pair_entries[0].own_waiting && pair_entries[0].loads_waiting, "load entry waiting bits",
        "loads only", $sformatf(
        "own=%0d loads=%0d", pair_entries[0].own_waiting, pair_entries[0].loads_waiting));
    pair_miss(REQ_AMO, w, MISS_OWN);
    #1;
    expect_pair_rsp("AMO retry", REQ_AMO, 1'b1, 0);
    next_cycle();
    pair_quiet();
    check.expect_true(pair_entries[0].own_waiting, "AMO merged", "own_waiting=1", "own_waiting=0");
    check.close_group("AMO beside a load miss of its line");
  endtask

  // Count the other leaders against the room, granted or not
  task automatic test_amo_room();
    $display("[%0d] AMO room and entry", cycle);

    // Three other leaders and room for three
    pair_reset();
    pair_limit = MSHR_LIMIT_W'(3);
    pair_miss(REQ_OWN, pool_line(5), MISS_OWN);
    pair_miss(0, pool_line(6), MISS_READ);
    pair_miss(1, pool_line(7), MISS_READ);
    pair_miss(REQ_AMO, pool_line(8), MISS_OWN);
    #1;
    expect_pair_rsp("room for three, own", REQ_OWN, 1'b1, 0);
    expect_pair_rsp("room for three, load 0", 0, 1'b1, 1);
    expect_pair_rsp("room for three, load 1", 1, 1'b1, 2);
    expect_pair_rsp("room for three, AMO", REQ_AMO, 1'b0, -1);

    // Room for four gives the AMO the highest entry
    pair_limit = MSHR_LIMIT_W'(4);
    #1;
    expect_pair_rsp("room for four, load 1", 1, 1'b1, 2);
    expect_pair_rsp("room for four, AMO", REQ_AMO, 1'b1, MshrCount - 1);
    next_cycle();
    pair_quiet();
    check.expect_true(pair_entries[MshrCount-1].valid && pair_entries[MshrCount-1].own_waiting,
                      "AMO entry", "valid own_waiting", $sformatf("%p", pair_entries[MshrCount-1]));

    // A prefetch leader refused for prefetch room still counts
    pair_reset();
    pair_limit = MSHR_LIMIT_W'(2);
    pair_miss(REQ_OWN, pool_line(5), MISS_OWN);
    pair_miss(0, pool_line(6), MISS_PREFETCH);
    pair_miss(REQ_AMO, pool_line(8), MISS_OWN);
    #1;
    expect_pair_rsp("prefetch leader, own", REQ_OWN, 1'b1, 0);
    expect_pair_rsp("prefetch leader, prefetch", 0, 1'b0, -1);
    expect_pair_rsp("prefetch leader, AMO", REQ_AMO, 1'b0, -1);
    next_cycle();
    pair_quiet();
    check.close_group("AMO room and entry");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    seed = take_seed();
    check.reseed(seed);
    $display("[0] MSHR allocation bench, seed %0d, %0d MSHRs", seed, MshrCount);
    alive = 1'b0;
    limit = '0;
    req_valid = '0;
    req = '0;
    entries = '0;
    done = '0;
    track_valid = '0;
    track_line = '0;
    pair_reset();

    test_random();
    test_ack_at_allocation();
    test_wait_until_ack();
    test_release_at_allocation();
    test_amo_beside_load();
    test_amo_room();

    check.summary();
    $finish;
  end

endmodule
