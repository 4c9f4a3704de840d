// DTLB unit testbench
`include "sfl_assert.svh"

module tb_dtlb
  import sfl_pkg::*;
  import tb_unit_pkg::*;
;

  localparam longint WatchdogCycles = 200000;
  localparam int unsigned Pipes = LOAD_PIPES + 1;
  localparam int unsigned StorePipe = LOAD_PIPES;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  `include "sfl_unit_clock.svh"

  UnitChecker scoreboard;

  // Count every clock, as the walk timing and the ROB head follow it
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  xlate_cfg_t                   xlate_cfg;
  pmp_cfg_t    [PMP_ENTRIES-1:0] pmp_cfg;
  pmp_addr_t   [PMP_ENTRIES-1:0] pmp_addr;
  pma_region_t [PMA_REGIONS-1:0] pma;
  logic                          sfence_valid;
  logic                          sfence_ready;
  sfence_t                       sfence;
  logic                          sq_commit_empty;
  logic                          sb_empty;
  rob_idx_t                      rob_head;
  logic                          kill_valid;
  kill_t                         kill;
  pipe_e2_t    [Pipes-1:0]       e2;
  pipe_e3_t    [Pipes-1:0]       e3;
  logic                          walk_req_valid;
  logic                          walk_req_ready;
  walk_req_t                     walk_req;
  logic                          walk_fill_valid;
  logic                          walk_fill_ready;
  walk_fill_t                    walk_fill;
  walk_event_t                   walk_done;

  sfl_dtlb u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .xlate_cfg_i      (xlate_cfg),
    .pmp_cfg_i        (pmp_cfg),
    .pmp_addr_i       (pmp_addr),
    .pma_i            (pma),
    .sfence_valid_i   (sfence_valid),
    .sfence_ready_o   (sfence_ready),
    .sfence_i         (sfence),
    .sq_commit_empty_i(sq_commit_empty),
    .sb_empty_i       (sb_empty),
    .rob_head_i       (rob_head),
    .kill_valid_i     (kill_valid),
    .kill_i           (kill),
    .e2_i             (e2),
    .e3_o             (e3),
    .walk_req_valid_o (walk_req_valid),
    .walk_req_ready_i (walk_req_ready),
    .walk_req_o       (walk_req),
    .walk_fill_valid_i(walk_fill_valid),
    .walk_fill_ready_o(walk_fill_ready),
    .walk_fill_i      (walk_fill),
    .walk_done_o      (walk_done)
  );

  // ---------------------------------------------------------------------------
  // Page-table walker model
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [35:0] vpn;
    page_level_e level;
    logic [43:0] ppn;
    pte_flags_t  flags;
  } leaf_t;

  leaf_t leaves[$];
  walk_fill_t fill_queue[$];
  longint fill_due[$];
  int unsigned walk_latency = 6;
  bit walker_hold;
  int unsigned requests;
  int unsigned dirty_requests;
  int unsigned refused_requests;
  walk_req_t last_req;
  longint done_cycle[WALK_SLOTS];
  int unsigned done_count[WALK_SLOTS];

  function automatic logic covers(leaf_t leaf, logic [35:0] vpn);
    logic [35:0] mask = ~((36'(1) << (9 * int'(leaf.level))) - 1);
    return ((leaf.vpn ^ vpn) & mask) == 0;
  endfunction

  // Check a leaf against the privilege, SUM, MXR and access type of a request
  function automatic bit leaf_permits(pte_flags_t flags, walk_req_t req);
    bit user_ok = (req.priv == PRIV_U) ? flags.u : (!flags.u || req.sum);
    bit type_ok = req.is_manage ? (flags.r || flags.w || (req.mxr && flags.x)) :
                  req.is_store ? flags.w : (flags.r || (req.mxr && flags.x));
    return user_ok && type_ok;
  endfunction

  // Set A and D only in a leaf that permits the request, and return the leaf as it stands
  function automatic walk_fill_t walk(walk_req_t req);
    walk_fill_t fill = '0;
    fill.id = req.id;
    fill.page_fault = 1'b1;
    foreach (leaves[i]) begin
      if (covers(leaves[i], req.vpn)) begin
        if (leaf_permits(leaves[i].flags, req)) begin
          if (req.set_accessed) leaves[i].flags.a = 1'b1;
          if (req.set_dirty) leaves[i].flags.d = 1'b1;
        end else begin
          refused_requests++;
        end
        fill.page_fault = 1'b0;
        fill.ppn = leaves[i].ppn;
        fill.flags = leaves[i].flags;
        fill.level = leaves[i].level;
      end
    end
    return fill;
  endfunction

  assign walk_req_ready = !walker_hold;

  always @(posedge clk) begin
    if (rst_n) begin
      if (walk_fill_valid && walk_fill_ready) begin
        void'(fill_queue.pop_front());
        void'(fill_due.pop_front());
      end
      if (walk_req_valid && walk_req_ready) begin
        requests++;
        if (walk_req.set_dirty) dirty_requests++;
        last_req = walk_req;
        fill_queue.push_back(walk(walk_req));
        fill_due.push_back(cycle + walk_latency);
      end
      if (walk_done.valid) begin
        done_cycle[walk_done.walk_id] = cycle;
        done_count[walk_done.walk_id]++;
      end
    end
  end

  always @(negedge clk) begin
    walk_fill_valid = fill_queue.size() != 0 && fill_due[0] <= cycle && !walker_hold;
    walk_fill = fill_queue.size() != 0 ? fill_queue[0] : '0;
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void check(bit ok, string what);
    scoreboard.cycle = cycle;
    scoreboard.expect_that(ok, what);
  endfunction

  function automatic rob_idx_t rob(int n);
    return '{wrap: 1'b0, idx: 8'(n)};
  endfunction

  function automatic pipe_e2_t part(mop_type_e mtype, logic [63:0] va, int rob_n);
    pipe_e2_t p = '0;
    p.valid = 1'b1;
    p.rob = rob(rob_n);
    p.mtype = mtype;
    p.size = SIZE_D;
    p.va = va;
    p.mask = 8'hFF;
    return p;
  endfunction

  task automatic tick(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // The DTLB registers its settings, so a part in E2 uses the values of the cycle before
  xlate_cfg_t cfg_applied;

  always @(posedge clk) cfg_applied <= xlate_cfg;

  // Present parts in E2 for one cycle and return their E3 results
  task automatic present(pipe_e2_t parts[Pipes], output pipe_e3_t results[Pipes]);
    @(negedge clk);
    if (cfg_applied != xlate_cfg) @(negedge clk);
    for (int p = 0; p < Pipes; p++) e2[p] = parts[p];
    @(posedge clk);
    #1;
    for (int p = 0; p < Pipes; p++) begin
      results[p] = e3[p];
      e2[p] = '0;
    end
  endtask

  task automatic access(int pipe, mop_type_e mtype, logic [63:0] va, int rob_n, output pipe_e3_t result);
    pipe_e2_t parts[Pipes];
    pipe_e3_t results[Pipes];
    foreach (parts[p]) parts[p] = '0;
    parts[pipe] = part(mtype, va, rob_n);
    present(parts, results);
    result = results[pipe];
  endtask

  // Wait for the walk to end and check that it is reported no earlier than two cycles after the part
  task automatic wait_done(walk_id_t id, longint since);
    int unsigned start_count = done_count[id];
    longint limit = cycle + 200;
    while (done_count[id] == start_count && cycle < limit) tick();
    check(done_count[id] != start_count, $sformatf("walk %0d reported done", id));
    check(done_cycle[id] >= since + 2, $sformatf("walk %0d done at %0d, part attached at %0d", id,
                                                 done_cycle[id], since));
  endtask

  task automatic expect_hit(int pipe, mop_type_e mtype, logic [63:0] va, logic [47:0] pa, string what);
    pipe_e3_t r;
    access(pipe, mtype, va, 1, r);
    check(r.req.valid && !r.tlb_miss && !r.fault.valid && r.cacheable && r.pa == pa,
          $sformatf("%s: va %h miss %0d fault %0d/%0d pa %h, expected %h", what, va, r.tlb_miss,
                    r.fault.valid, r.fault.cause, r.pa, pa));
  endtask

  task automatic expect_fault(int pipe, mop_type_e mtype, logic [63:0] va, exc_cause_e cause, string what);
    pipe_e3_t r;
    access(pipe, mtype, va, 1, r);
    check(r.req.valid && !r.tlb_miss && r.fault.valid && r.fault.cause == cause,
          $sformatf("%s: va %h miss %0d fault %0d cause %0d, expected %0d", what, va, r.tlb_miss,
                    r.fault.valid, r.fault.cause, cause));
  endtask

  // Miss, walk, and check the result after the walk
  task automatic walk_in(int pipe, mop_type_e mtype, logic [63:0] va, string what);
    pipe_e3_t r;
    longint at;
    access(pipe, mtype, va, 1, r);
    at = cycle - 1;
    check(r.tlb_miss && !r.fault.valid, $sformatf("%s: va %h misses", what, va));
    if (r.tlb_miss) wait_done(r.walk_id, at);
  endtask

  task automatic do_fence(bit by_addr, logic [63:0] va, bit by_asid, asid_t asid);
    @(negedge clk);
    sfence_valid = 1'b1;
    sfence = '{by_addr: by_addr, vaddr: va, by_asid: by_asid, asid: asid};
    do @(posedge clk); while (!sfence_ready);
    #1;
    @(negedge clk);
    sfence_valid = 1'b0;
  endtask

  function automatic void map(logic [63:0] va, page_level_e level, logic [43:0] ppn, bit u, bit r, bit w,
                              bit x, bit g, bit a, bit d);
    leaf_t leaf;
    leaf.vpn = va[47:12];
    leaf.level = level;
    leaf.ppn = ppn;
    leaf.flags = '{d: d, a: a, g: g, u: u, x: x, w: w, r: r, v: 1'b1};
    leaves.push_back(leaf);
  endfunction

  function automatic bit leaf_accessed(logic [63:0] va);
    foreach (leaves[i]) if (covers(leaves[i], va[47:12])) return leaves[i].flags.a;
    return 1'b0;
  endfunction

  function automatic void unmap_all();
    leaves.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_bare();
    $display("dtlb: Bare and M-mode accesses");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h0, priv: PRIV_M, sum: 1'b0, mxr: 1'b0};
    expect_hit(0, MOP_LOAD, 64'h8000_1238, 48'h8000_1238, "M mode passes the address");
    xlate_cfg.mode = SATP_BARE;
    xlate_cfg.priv = PRIV_S;
    expect_hit(StorePipe, MOP_STORE, 64'h9000_0010, 48'h9000_0010, "Bare S mode");
    expect_fault(1, MOP_LOAD, 64'h0001_0000_0000_0000, EXC_LOAD_ACCESS, "Bare wide address");
    check(requests == 0, "no walk in Bare");
  endtask

  task automatic test_walk_and_hit();
    pipe_e2_t parts[Pipes];
    pipe_e3_t results[Pipes];
    int unsigned start_requests;
    $display("dtlb: Sv39 miss, merge, walk and hit");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    map(64'h4000_3000, LEVEL_4K, 44'h8_0123, 0, 1, 1, 0, 0, 1, 1);
    start_requests = requests;
    parts[0] = part(MOP_LOAD, 64'h4000_3010, 1);
    parts[1] = part(MOP_LOAD, 64'h4000_3FF8, 2);
    parts[2] = part(MOP_STORE, 64'h4000_3100, 3);
    present(parts, results);
    check(results[0].tlb_miss && results[1].tlb_miss && results[2].tlb_miss, "three misses");
    check(results[0].walk_id == results[1].walk_id && results[1].walk_id == results[2].walk_id,
          "misses to one page share a walk");
    wait_done(results[0].walk_id, cycle - 1);
    check(requests == start_requests + 1, $sformatf("one request for one page, saw %0d", requests - start_requests));
    check(last_req.vpn == 36'h4_0003 && last_req.asid == 16'h5 && last_req.mode == SATP_SV39 &&
          last_req.set_accessed && !last_req.set_dirty, "request fields");
    expect_hit(0, MOP_LOAD, 64'h4000_3010, 48'h8012_3010, "load hit");
    expect_hit(StorePipe, MOP_STORE, 64'h4000_3108, 48'h8012_3108, "store hit");
    xlate_cfg.asid = 16'h6;
    walk_in(1, MOP_LOAD, 64'h4000_3010, "other ASID misses");
    xlate_cfg.asid = 16'h5;
  endtask

  task automatic test_superpage();
    $display("dtlb: superpages in Sv39 and Sv48");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    map(64'h0060_0000, LEVEL_2M, 44'h9_0200, 0, 1, 1, 0, 0, 1, 1);
    walk_in(0, MOP_LOAD, 64'h0060_1000, "2 MiB leaf");
    expect_hit(1, MOP_LOAD, 64'h007F_F008, 48'h0000_903F_F008, "other page of the 2 MiB leaf");
    map(64'h8000_0000, LEVEL_1G, 44'hC_0000, 0, 1, 1, 0, 1, 1, 1);
    walk_in(0, MOP_LOAD, 64'h8123_4560, "1 GiB global leaf");
    expect_hit(StorePipe, MOP_STORE, 64'hBFFF_FFF0, 48'hFFFF_FFF0, "far end of the 1 GiB leaf");
    xlate_cfg.asid = 16'h77;
    expect_hit(0, MOP_LOAD, 64'h8000_0000, 48'h0000_C000_0000, "global leaf under another ASID");
    xlate_cfg = '{mode: SATP_SV48, asid: 16'h9, priv: PRIV_U, sum: 1'b0, mxr: 1'b0};
    map(64'h0000_7F00_0000_0000, LEVEL_512G, 44'h0, 1, 1, 1, 0, 0, 1, 1);
    walk_in(0, MOP_LOAD, 64'h0000_7F12_3456_7000, "512 GiB leaf in Sv48");
    expect_hit(1, MOP_LOAD, 64'h0000_7F12_3456_7008, 48'h0012_3456_7008, "512 GiB leaf hit");
    expect_fault(0, MOP_LOAD, 64'h0000_8000_0000_0000, EXC_LOAD_PAGE, "Sv48 non-canonical address");
    xlate_cfg.mode = SATP_SV39;
    expect_fault(1, MOP_LOAD, 64'h0000_0040_0000_0000, EXC_LOAD_PAGE, "Sv39 non-canonical address");
  endtask

  task automatic test_permissions();
    $display("dtlb: permissions, SUM and MXR");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    map(64'h1000_0000, LEVEL_4K, 44'h1_0000, 1, 1, 1, 0, 0, 1, 1);  // user page
    map(64'h1000_1000, LEVEL_4K, 44'h1_0001, 0, 1, 0, 0, 0, 1, 1);  // read-only
    map(64'h1000_2000, LEVEL_4K, 44'h1_0002, 0, 0, 0, 1, 0, 1, 1);  // execute-only
    walk_in(0, MOP_LOAD, 64'h1000_0000, "user page");
    walk_in(0, MOP_LOAD, 64'h1000_1000, "read-only page");
    walk_in(0, MOP_LOAD, 64'h1000_2000, "execute-only page");
    expect_fault(0, MOP_LOAD, 64'h1000_0008, EXC_LOAD_PAGE, "S mode on a user page without SUM");
    xlate_cfg.sum = 1'b1;
    expect_hit(0, MOP_LOAD, 64'h1000_0008, 48'h1000_0008, "S mode on a user page with SUM");
    xlate_cfg.priv = PRIV_U;
    expect_hit(1, MOP_LOAD, 64'h1000_0010, 48'h1000_0010, "U mode on a user page");
    expect_fault(1, MOP_LOAD, 64'h1000_1010, EXC_LOAD_PAGE, "U mode on a supervisor page");
    xlate_cfg.priv = PRIV_S;
    expect_fault(StorePipe, MOP_STORE, 64'h1000_1010, EXC_STORE_PAGE, "store to a read-only page");
    expect_fault(0, MOP_AMO, 64'h1000_1010, EXC_STORE_PAGE, "AMO to a read-only page");
    expect_hit(1, MOP_LR, 64'h1000_1010, 48'h1_0001_010, "LR from a read-only page");
    expect_fault(0, MOP_LOAD, 64'h1000_2000, EXC_LOAD_PAGE, "load from execute-only without MXR");
    xlate_cfg.mxr = 1'b1;
    expect_hit(0, MOP_LOAD, 64'h1000_2000, 48'h1_0002_000, "load from execute-only with MXR");
    xlate_cfg.mxr = 1'b0;
    begin
      pipe_e3_t r;
      access(0, MOP_PREFETCH, 64'h1000_2000, 1, r);
      check(!r.fault.valid && !r.cacheable, "a prefetch that would fault is dropped");
    end
  endtask

  task automatic test_page_fault();
    pipe_e3_t r;
    $display("dtlb: page fault fills and kills");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    walk_in(0, MOP_LOAD, 64'h2000_0000, "unmapped page");
    expect_fault(1, MOP_LOAD, 64'h2000_0008, EXC_LOAD_PAGE, "load after a page-fault fill");
    expect_fault(StorePipe, MOP_STORE, 64'h2000_0010, EXC_STORE_PAGE, "store after a page-fault fill");
    @(negedge clk);
    kill_valid = 1'b1;
    kill = '{rob: rob(100), inclusive: 1'b0};
    @(negedge clk);
    kill_valid = 1'b0;
    map(64'h2000_0000, LEVEL_4K, 44'h2_0000, 0, 1, 1, 0, 0, 1, 1);
    walk_in(0, MOP_LOAD, 64'h2000_0000, "page mapped after the kill walks again");
    expect_hit(0, MOP_LOAD, 64'h2000_0008, 48'h2000_0008, "hit after the new walk");
  endtask

  task automatic test_dirty();
    pipe_e3_t r;
    pipe_e3_t r2;
    int unsigned start_requests;
    longint at;
    $display("dtlb: A and D updates at the ROB head");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    map(64'h3000_0000, LEVEL_4K, 44'h3_0000, 0, 1, 1, 0, 0, 0, 0);
    walk_in(0, MOP_LOAD, 64'h3000_0000, "clean page");
    expect_hit(0, MOP_LOAD, 64'h3000_0008, 48'h3000_0008, "load needs no D");
    start_requests = dirty_requests;
    rob_head = rob(3);
    access(StorePipe, MOP_STORE, 64'h3000_0010, 20, r);
    at = cycle - 1;
    check(r.tlb_miss && !r.fault.valid, "store to a clean page waits");
    access(0, MOP_AMO, 64'h3000_0020, 10, r2);
    check(r2.tlb_miss && r2.walk_id == r.walk_id, "older AMO joins the D update");
    tick(20);
    check(dirty_requests == start_requests, "no D update start_requests the head");
    rob_head = rob(20);
    tick(10);
    check(dirty_requests == start_requests, "no D update for a younger op at the head");
    rob_head = rob(10);
    wait_done(r.walk_id, at);
    check(dirty_requests == start_requests + 1 && last_req.set_dirty && last_req.is_store, "one D update");
    expect_hit(StorePipe, MOP_STORE, 64'h3000_0010, 48'h3000_0010, "store hits after the update");

    // A killed store never sends its D update
    map(64'h3000_1000, LEVEL_4K, 44'h3_0001, 0, 1, 1, 0, 0, 1, 0);
    walk_in(0, MOP_LOAD, 64'h3000_1000, "second clean page");
    start_requests = dirty_requests;
    rob_head = rob(3);
    access(StorePipe, MOP_STORE, 64'h3000_1010, 30, r);
    at = cycle - 1;
    check(r.tlb_miss, "second store waits");
    @(negedge clk);
    kill_valid = 1'b1;
    kill = '{rob: rob(25), inclusive: 1'b0};
    @(negedge clk);
    kill_valid = 1'b0;
    rob_head = rob(30);
    wait_done(r.walk_id, at);
    tick(20);
    check(dirty_requests == start_requests, "killed store sent no D update");
    rob_head = rob(3);
  endtask

  task automatic test_split_superpage();
    pipe_e3_t r;
    int unsigned start_requests;
    $display("dtlb: superpage split by PMP, and SFENCE.VMA by leaf size");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    // TOR boundary at PA 0x5000_4000 inside the 2 MiB page at PA 0x5000_0000
    pmp_cfg[0] = '{lock: 1'b0, reserved: '0, match_mode: PMP_TOR, x: 1'b0, w: 1'b1, r: 1'b1};
    pmp_addr[0] = pmp_addr_t'(48'h5000_4000 >> 2);
    pmp_cfg[1] = '{lock: 1'b0, reserved: '0, match_mode: PMP_TOR, x: 1'b0, w: 1'b0, r: 1'b1};
    pmp_addr[1] = pmp_addr_t'(48'h5020_0000 >> 2);
    pmp_cfg[2] = '{lock: 1'b0, reserved: '0, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b1, r: 1'b1};
    pmp_addr[2] = '1;
    tick(2);
    map(64'h4000_0000, LEVEL_2M, 44'h5_0000, 0, 1, 1, 0, 0, 1, 1);
    start_requests = requests;
    walk_in(0, MOP_LOAD, 64'h4000_0000, "first piece");
    walk_in(0, MOP_LOAD, 64'h4000_5000, "second piece walks again");
    check(requests == start_requests + 2, "each piece has its own walk");
    expect_hit(StorePipe, MOP_STORE, 64'h4000_0008, 48'h5000_0008, "writable piece");
    expect_fault(StorePipe, MOP_STORE, 64'h4000_5008, EXC_STORE_ACCESS, "read-only piece");
    expect_hit(1, MOP_LOAD, 64'h4000_5010, 48'h5000_5010, "readable piece");
    // Move the leaf to another frame; a fence at its base must remove both pieces
    foreach (leaves[i]) if (leaves[i].vpn == 36'h4_0000) leaves[i].ppn = 44'h6_0000;
    do_fence(1'b1, 64'h4000_0000, 1'b0, '0);
    access(StorePipe, MOP_STORE, 64'h4000_5008, 1, r);
    check(r.tlb_miss, "fence at the leaf base removes the far piece");
    if (r.tlb_miss) wait_done(r.walk_id, cycle - 1);
    expect_hit(StorePipe, MOP_STORE, 64'h4000_5008, 48'h6000_5008, "store uses the new frame");
    expect_hit(0, MOP_LOAD, 64'h4000_0008, 48'h6000_0008, "first piece uses the new frame");
    foreach (leaves[i]) if (leaves[i].vpn == 36'h4_0000) leaves[i].ppn = 44'h5_0000;
    do_fence(1'b0, '0, 1'b0, '0);
    pmp_cfg = '0;
    pmp_addr = '0;
    pmp_cfg[0] = '{lock: 1'b0, reserved: '0, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b1, r: 1'b1};
    pmp_addr[0] = '1;
    tick(2);
    access(1, MOP_LOAD, 64'h4000_5000, 1, r);
    check(r.tlb_miss, "a PMP change removes every entry");
    if (r.tlb_miss) wait_done(r.walk_id, cycle - 1);
    expect_hit(0, MOP_LOAD, 64'h4010_0000, 48'h5010_0000, "uniform leaf is one entry");
  endtask

  task automatic test_fences();
    pipe_e3_t r;
    $display("dtlb: SFENCE.VMA by ASID, by address and in full");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    unmap_all();
    do_fence(1'b0, '0, 1'b0, '0);
    map(64'h6000_0000, LEVEL_4K, 44'h6_0000, 0, 1, 1, 0, 1, 1, 1);  // global
    map(64'h6000_1000, LEVEL_4K, 44'h6_0001, 0, 1, 1, 0, 0, 1, 1);
    map(64'h6000_2000, LEVEL_4K, 44'h6_0002, 0, 1, 1, 0, 0, 1, 1);
    walk_in(0, MOP_LOAD, 64'h6000_0000, "global page");
    walk_in(0, MOP_LOAD, 64'h6000_1000, "page one");
    walk_in(0, MOP_LOAD, 64'h6000_2000, "page two");

    // A fence waits while a committed store has not drained
    @(negedge clk);
    sq_commit_empty = 1'b0;
    sfence_valid = 1'b1;
    sfence = '{by_addr: 1'b0, vaddr: '0, by_asid: 1'b0, asid: '0};
    repeat (5) begin
      @(posedge clk);
      #1;
      check(!sfence_ready, "fence held while a committed store waits");
    end
    @(negedge clk);
    sfence_valid = 1'b0;
    sq_commit_empty = 1'b1;
    expect_hit(1, MOP_LOAD, 64'h6000_1000, 48'h6000_1000, "entries kept until the fence is accepted");
    do_fence(1'b1, 64'h6000_1234, 1'b1, 16'h5);
    access(0, MOP_LOAD, 64'h6000_1000, 1, r);
    check(r.tlb_miss, "fence by address and ASID removes its page");
    if (r.tlb_miss) wait_done(r.walk_id, cycle - 1);
    expect_hit(1, MOP_LOAD, 64'h6000_2000, 48'h6000_2000, "fence by address keeps other pages");
    do_fence(1'b0, '0, 1'b1, 16'h5);
    expect_hit(0, MOP_LOAD, 64'h6000_0000, 48'h6000_0000, "fence by ASID keeps global pages");
    access(1, MOP_LOAD, 64'h6000_2000, 1, r);
    check(r.tlb_miss, "fence by ASID removes its pages");
    if (r.tlb_miss) wait_done(r.walk_id, cycle - 1);
    do_fence(1'b0, '0, 1'b0, '0);
    access(0, MOP_LOAD, 64'h6000_0000, 1, r);
    check(r.tlb_miss, "full fence removes global pages");
    if (r.tlb_miss) wait_done(r.walk_id, cycle - 1);
  endtask

  task automatic test_stale_and_full();
    pipe_e3_t r;
    pipe_e3_t first;
    walk_id_t ids[$];
    int unsigned start_requests;
    $display("dtlb: stale walks and a full walk table");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    for (int i = 0; i < 6; i++) map(64'h7000_0000 + 64'(i) * 64'h1000, LEVEL_4K, 44'h7_0000 + 44'(i), 0, 1, 1,
                                    0, 0, 1, 1);
    walker_hold = 1'b1;
    start_requests = requests;
    for (int i = 0; i < 4; i++) begin
      access(i % 2, MOP_LOAD, 64'h7000_0000 + 64'(i) * 64'h1000, 1, r);
      check(r.tlb_miss, "miss with walks outstanding");
      ids.push_back(r.walk_id);
    end
    for (int i = 0; i < 4; i++) for (int j = i + 1; j < 4; j++) check(ids[i] != ids[j], "four walks");
    access(0, MOP_LOAD, 64'h7000_4000, 1, first);
    check(first.tlb_miss, "fifth miss waits on a busy walk");
    walker_hold = 1'b0;
    tick(3);
    walker_hold = 1'b1;
    tick(1);
    // Walks already accepted are stale after a fence
    do_fence(1'b0, '0, 1'b0, '0);
    walker_hold = 1'b0;
    wait_done(first.walk_id, cycle);
    tick(40);
    access(1, MOP_LOAD, 64'h7000_0000, 1, r);
    check(r.tlb_miss, "fill of a walk overtaken by a fence is dropped");
    if (r.tlb_miss) wait_done(r.walk_id, cycle - 1);
    expect_hit(1, MOP_LOAD, 64'h7000_0008, 48'h7000_0008, "walk after the fence fills");
  endtask


  // CBO.CLEAN, CBO.FLUSH and CBO.INVAL need load or store permission and A, never D
  task automatic cbo_access(cbo_op_e op, logic [63:0] va, output pipe_e3_t result);
    pipe_e2_t parts[Pipes];
    pipe_e3_t results[Pipes];
    foreach (parts[p]) parts[p] = '0;
    parts[StorePipe] = part(MOP_CBO, va, 1);
    parts[StorePipe].cbo_op = op;
    present(parts, results);
    result = results[StorePipe];
  endtask

  task automatic expect_cbo(cbo_op_e op, logic [63:0] va, bit fault, exc_cause_e cause, string what);
    pipe_e3_t r;
    cbo_access(op, va, r);
    if (fault) begin
      check(r.req.valid && !r.tlb_miss && r.fault.valid && r.fault.cause == cause,
            $sformatf("%s %s: miss %0d fault %0d cause %0d, expected cause %0d", op.name(), what,
                      r.tlb_miss, r.fault.valid, r.fault.cause, cause));
    end else begin
      check(r.req.valid && !r.tlb_miss && !r.fault.valid && r.pa == {va[47:12] + 36'h1_0000, va[11:0]},
            $sformatf("%s %s: miss %0d fault %0d cause %0d pa %h", op.name(), what, r.tlb_miss,
                      r.fault.valid, r.fault.cause, r.pa));
    end
  endtask

  task automatic test_cbo_permissions();
    pipe_e3_t r;
    int unsigned start_dirty;
    cbo_op_e manage_ops[3] = '{CBO_CLEAN, CBO_FLUSH, CBO_INVAL};
    $display("dtlb: CBO permissions");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};

    // PMP: read-only at PA 0xB000_4000, nothing at 0xB000_5000, read and write elsewhere
    pmp_cfg = '0;
    pmp_addr = '0;
    pmp_cfg[0] = '{lock: 1'b0, reserved: '0, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b0, r: 1'b1};
    pmp_addr[0] = pmp_addr_t'(48'hB000_4000 >> 2) | pmp_addr_t'('h1ff);
    pmp_cfg[1] = '{lock: 1'b0, reserved: '0, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b0, r: 1'b0};
    pmp_addr[1] = pmp_addr_t'(48'hB000_5000 >> 2) | pmp_addr_t'('h1ff);
    pmp_cfg[2] = '{lock: 1'b0, reserved: '0, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b1, r: 1'b0};
    pmp_addr[2] = pmp_addr_t'(48'hB000_8000 >> 2) | pmp_addr_t'('h7ff);
    pmp_cfg[3] = '{lock: 1'b0, reserved: '0, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b1, r: 1'b1};
    pmp_addr[3] = '1;
    tick(2);

    // Pages at VA 0xA000_x000, PA 0xB000_x000
    map(64'hA000_0000, LEVEL_4K, 44'hB_0000, 0, 1, 0, 0, 0, 1, 0);  // read-only
    map(64'hA000_1000, LEVEL_4K, 44'hB_0001, 0, 1, 1, 0, 0, 1, 0);  // writable, D clear
    map(64'hA000_2000, LEVEL_4K, 44'hB_0002, 0, 0, 0, 1, 0, 1, 1);  // execute-only
    map(64'hA000_3000, LEVEL_4K, 44'hB_0003, 1, 1, 1, 0, 0, 1, 1);  // user page
    map(64'hA000_4000, LEVEL_4K, 44'hB_0004, 0, 1, 1, 0, 0, 1, 1);  // PMP read-only
    map(64'hA000_5000, LEVEL_4K, 44'hB_0005, 0, 1, 1, 0, 0, 1, 1);  // PMP no access
    map(64'hA000_6000, LEVEL_4K, 44'hB_0006, 0, 1, 0, 0, 0, 0, 0);  // A clear
    map(64'hA000_8000, LEVEL_4K, 44'hB_0008, 0, 1, 0, 0, 0, 1, 1);  // read-only, PMP write-only
    map(64'hA000_9000, LEVEL_4K, 44'hB_0009, 0, 0, 0, 1, 0, 1, 1);  // execute-only, PMP write-only
    map(64'hA000_A000, LEVEL_4K, 44'hB_000A, 0, 1, 1, 0, 0, 1, 1);  // writable, PMP write-only
    for (int page = 0; page < 6; page++) walk_in(0, MOP_LOAD, 64'hA000_0000 + 64'(page) * 64'h1000, "CBO page");
    for (int page = 8; page < 11; page++) walk_in(0, MOP_LOAD, 64'hA000_0000 + 64'(page) * 64'h1000, "CBO page");

    start_dirty = dirty_requests;
    foreach (manage_ops[i]) begin
      expect_cbo(manage_ops[i], 64'hA000_0040, 0, EXC_STORE_PAGE, "read-only page");
      expect_cbo(manage_ops[i], 64'hA000_1040, 0, EXC_STORE_PAGE, "clean writable page, no D update");
      expect_cbo(manage_ops[i], 64'hA000_2040, 1, EXC_STORE_PAGE, "execute-only page without MXR");
      expect_cbo(manage_ops[i], 64'hA000_3040, 1, EXC_STORE_PAGE, "user page in S mode without SUM");
      expect_cbo(manage_ops[i], 64'hA000_4040, 0, EXC_STORE_PAGE, "PMP read-only");
      expect_cbo(manage_ops[i], 64'hA000_5040, 1, EXC_STORE_ACCESS, "PMP no access");
      expect_cbo(manage_ops[i], 64'hA000_8040, 1, EXC_STORE_ACCESS, "read-only page, PMP write-only");
      expect_cbo(manage_ops[i], 64'hA000_9040, 1, EXC_STORE_PAGE,
                 "execute-only page without MXR, PMP write-only");
      expect_cbo(manage_ops[i], 64'hA000_A040, 0, EXC_STORE_PAGE, "writable page, PMP write-only");
    end
    check(dirty_requests == start_dirty, "CBO.CLEAN, CBO.FLUSH and CBO.INVAL request no D update");
    xlate_cfg.mxr = 1'b1;
    expect_cbo(CBO_FLUSH, 64'hA000_2080, 0, EXC_STORE_PAGE, "execute-only page with MXR");
    expect_cbo(CBO_FLUSH, 64'hA000_9080, 1, EXC_STORE_ACCESS, "execute-only page with MXR, PMP write-only");
    xlate_cfg.mxr = 1'b0;

    // CBO.ZERO is a store
    expect_cbo(CBO_ZERO, 64'hA000_0040, 1, EXC_STORE_PAGE, "read-only page");
    expect_cbo(CBO_ZERO, 64'hA000_4040, 1, EXC_STORE_ACCESS, "PMP read-only");
    cbo_access(CBO_ZERO, 64'hA000_1040, r);
    check(r.tlb_miss && !r.fault.valid, "CBO.ZERO on a clean writable page waits for its D update");

    // A is set by a walk without D
    begin
      int unsigned start_requests = requests;
      cbo_access(CBO_INVAL, 64'hA000_6000, r);
      check(r.tlb_miss && !r.fault.valid, "CBO.INVAL on a page with A clear walks");
      if (r.tlb_miss) wait_done(r.walk_id, cycle - 1);
      check(requests == start_requests + 1 && last_req.set_accessed && !last_req.set_dirty,
            "the A walk of a CBO sets no D");
      expect_cbo(CBO_INVAL, 64'hA000_6000, 0, EXC_STORE_PAGE, "page after its A walk");
    end

    // Bare S mode uses PMP directly
    xlate_cfg.mode = SATP_BARE;
    begin
      pipe_e3_t bare;
      cbo_access(CBO_CLEAN, 64'hB000_4000, bare);
      check(!bare.fault.valid && !bare.tlb_miss && bare.pa == 48'hB000_4000, "Bare CBO.CLEAN on PMP read-only");
      cbo_access(CBO_CLEAN, 64'hB000_5000, bare);
      check(bare.fault.valid && bare.fault.cause == EXC_STORE_ACCESS, "Bare CBO.CLEAN on PMP no access");
      cbo_access(CBO_ZERO, 64'hB000_4000, bare);
      check(bare.fault.valid && bare.fault.cause == EXC_STORE_ACCESS, "Bare CBO.ZERO on PMP read-only");
      cbo_access(CBO_FLUSH, 64'hB000_8000, bare);
      check(!bare.fault.valid && !bare.tlb_miss, "Bare CBO.FLUSH on PMP write-only");
    end

    // Restore the open PMP
    pmp_cfg = '0;
    pmp_addr = '0;
    pmp_cfg[0] = '{lock: 1'b0, reserved: '0, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b1, r: 1'b1};
    pmp_addr[0] = '1;
    xlate_cfg.mode = SATP_SV39;
    tick(2);
  endtask

  // Ops in program order, each on a fixed pipe. A part that waits on a walk
  // executes again a fixed delay after its walk_done, per pipe kind.
  typedef struct {
    int          pipe;
    mop_type_e   mtype;
    cbo_op_e     cbo_op;
    logic [63:0] va;
    longint      ready;
    bit          waiting;
    walk_id_t    id;
    longint      joined;
    bit          done;
  } queued_op_t;

  function automatic queued_op_t queued_op(int pipe, mop_type_e mtype, logic [63:0] va, longint ready);
    return '{pipe: pipe, mtype: mtype, cbo_op: CBO_ZERO, va: va, ready: ready, waiting: 0, id: '0, joined: 0,
             done: 0};
  endfunction

  // Run the ops until all complete or the limit passes, retiring in program
  // order from ROB index first_rob, and return how many completed
  task automatic run_queue(ref queued_op_t ops[$], input int first_rob, int load_delay, int store_delay,
                           int limit, output int completed);
    int head = 0;
    longint start = cycle;
    rob_head = rob(first_rob);

    while (head < ops.size() && cycle < start + limit) begin
      int chosen[Pipes];

      // Present the oldest ready op of each pipe
      @(negedge clk);
      foreach (chosen[p]) chosen[p] = -1;
      foreach (ops[i]) begin
        if (!ops[i].done && !ops[i].waiting && ops[i].ready <= cycle && chosen[ops[i].pipe] < 0) begin
          chosen[ops[i].pipe] = i;
        end
      end
      for (int p = 0; p < Pipes; p++) begin
        e2[p] = '0;
        if (chosen[p] >= 0) begin
          e2[p] = part(ops[chosen[p]].mtype, ops[chosen[p]].va, first_rob + chosen[p]);
          e2[p].cbo_op = ops[chosen[p]].cbo_op;
        end
      end
      @(posedge clk);
      #1;

      // Take the results, and wake the parts of a walk that ended
      for (int p = 0; p < Pipes; p++) begin
        if (chosen[p] >= 0) begin
          int i = chosen[p];
          check(e3[p].req.valid && !e3[p].fault.valid, $sformatf("op %0d executes without a fault", i));
          if (e3[p].tlb_miss) begin
            ops[i].waiting = 1;
            ops[i].id = e3[p].walk_id;
            ops[i].joined = cycle - 1;
          end else begin
            ops[i].done = 1;
          end
        end
      end
      if (walk_done.valid) begin
        foreach (ops[i]) begin
          if (ops[i].waiting && ops[i].id == walk_done.walk_id && ops[i].joined + 2 <= cycle) begin
            ops[i].waiting = 0;
            ops[i].ready = cycle + ((ops[i].pipe == StorePipe) ? store_delay : load_delay);
          end
        end
      end

      // Retire in program order
      while (head < ops.size() && ops[head].done) head++;
      rob_head = rob(first_rob + head);
    end
    @(negedge clk);
    e2 = '0;
    completed = head;
    if (head < ops.size()) begin
      foreach (ops[i]) begin
        if (!ops[i].done) begin
          $display("dtlb: op %0d not done, waiting %0d on walk %0d since cycle %0d", i, ops[i].waiting,
                   ops[i].id, ops[i].joined);
        end
      end
    end
  endtask

  // Five stores and AMOs to clean pages whose oldest issues last, when every
  // walk ID is held for a younger D update
  task automatic run_head_release(logic [63:0] base, int first_rob, int load_delay, int store_delay,
                                  int oldest_issue);
    queued_op_t ops[$];
    int pipes[5] = '{StorePipe, StorePipe, 0, StorePipe, 1};
    int issue[5] = '{oldest_issue, 1, 0, 2, 1};
    int unsigned start_dirty = dirty_requests;
    int completed;
    $display("dtlb: oldest store issued %0d cycles late, load replay %0d, store replay %0d", oldest_issue,
             load_delay, store_delay);
    for (int i = 0; i < 5; i++) begin
      map(base + 64'(i) * 64'h1000, LEVEL_4K, 44'(base[55:12]) + 44'(i), 0, 1, 1, 0, 0, 1, 0);
      walk_in(0, MOP_LOAD, base + 64'(i) * 64'h1000, "clean page");
    end
    for (int i = 0; i < 5; i++) begin
      ops.push_back(queued_op(pipes[i], (i == 2 || i == 4) ? MOP_AMO : MOP_STORE,
                              base + 64'(i) * 64'h1000 + 64'h10, cycle + 1 + issue[i]));
    end
    run_queue(ops, first_rob, load_delay, store_delay, 2000, completed);
    check(completed == 5, $sformatf("every op completes, %0d of 5", completed));
    check(dirty_requests == start_dirty + 5, $sformatf("five D updates, saw %0d", dirty_requests - start_dirty));
  endtask

  // A load misses on walk ID 0 and three older stores hold IDs 1 to 3 for
  // their D updates. An older store-like op on the store pipe and a younger
  // AMO or SC on a load pipe both need D and wait on ID 0, then execute again
  // in one cycle after its fill, when the younger one takes the free ID first.
  // The older one must take that D update over, not wait on it.
  task automatic run_pair_after_fill(logic [63:0] base, int first_rob, int younger_pipe, mop_type_e older_type,
                                     mop_type_e younger_type);
    queued_op_t ops[$];
    int unsigned start_dirty = dirty_requests;
    int unsigned saved_latency = walk_latency;
    int load_pipe = 1 - younger_pipe;
    int completed;
    $display("dtlb: %s on the store pipe and younger %s on load pipe %0d after a fill", older_type.name(),
             younger_type.name(), younger_pipe);

    // Drop any D update that an earlier run left waiting
    @(negedge clk);
    kill_valid = 1'b1;
    kill = '{rob: rob(0), inclusive: 1'b0};
    @(negedge clk);
    kill_valid = 1'b0;
    tick(4);

    // Map five clean pages into the DTLB, and a page with A and D set that is not in it
    for (int i = 1; i <= 5; i++) begin
      map(base + 64'(i) * 64'h1000, LEVEL_4K, 44'(base[55:12]) + 44'(i), 0, 1, 1, 0, 0, 1, 0);
      walk_in(0, MOP_LOAD, base + 64'(i) * 64'h1000, "clean page");
    end
    map(base, LEVEL_4K, 44'(base[55:12]), 0, 1, 1, 0, 0, 1, 1);
    walk_latency = 20;

    // Queue the load, three stores, the older op and the younger op
    ops.push_back(queued_op(load_pipe, MOP_LOAD, base + 64'h40, cycle + 1));
    for (int i = 1; i <= 3; i++) ops.push_back(queued_op(StorePipe, MOP_STORE, base + 64'(i) * 64'h1000 + 64'h10,
                                                         cycle + 1 + i));
    ops.push_back(queued_op(StorePipe, older_type, base + 64'h4000 + 64'h40, cycle + 5));
    ops.push_back(queued_op(younger_pipe, younger_type, base + 64'h5000 + 64'h10, cycle + 5));
    if (older_type == MOP_CBO) ops[4].va[5:0] = '0;

    run_queue(ops, first_rob, 4, 4, 1000, completed);
    walk_latency = saved_latency;
    check(completed == 6, $sformatf("every op completes, %0d of 6", completed));
    check(dirty_requests == start_dirty + 5, $sformatf("five D updates, saw %0d", dirty_requests - start_dirty));
  endtask

  task automatic test_head_release();
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};

    // Drop the D updates that earlier tests left waiting
    @(negedge clk);
    kill_valid = 1'b1;
    kill = '{rob: rob(0), inclusive: 1'b0};
    @(negedge clk);
    kill_valid = 1'b0;
    tick(4);

    run_head_release(64'h6200_0000, 40, 4, 4, 12);
    run_head_release(64'h6201_0000, 50, 3, 5, 12);
    run_head_release(64'h6202_0000, 60, 5, 3, 12);
    run_head_release(64'h6203_0000, 70, 4, 4, 5);
    rob_head = rob(0);
  endtask

  task automatic test_pair_after_fill();
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    run_pair_after_fill(64'h6300_0000, 80, 1, MOP_STORE, MOP_AMO);
    run_pair_after_fill(64'h6301_0000, 90, 0, MOP_STORE, MOP_AMO);
    run_pair_after_fill(64'h6302_0000, 100, 1, MOP_CBO, MOP_SC);
    rob_head = rob(0);
  endtask

  // A setting presented in cycle c applies to parts in E2 from cycle c+1 on
  task automatic test_apply_point();
    pipe_e3_t r;
    $display("dtlb: apply point of SUM and PMP changes");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    map(64'hC000_0000, LEVEL_4K, 44'hC_0000, 1, 1, 1, 0, 0, 1, 1);
    walk_in(0, MOP_LOAD, 64'hC000_0000, "user page");

    // Set SUM in the E2 cycle of one part and keep it for the next
    @(negedge clk);
    xlate_cfg.sum = 1'b1;
    e2[0] = part(MOP_LOAD, 64'hC000_0008, 1);
    @(posedge clk);
    #1;
    r = e3[0];
    check(r.fault.valid && r.fault.cause == EXC_LOAD_PAGE, "a part in the cycle of a SUM change uses the old SUM");
    @(negedge clk);
    e2[0] = part(MOP_LOAD, 64'hC000_0010, 2);
    @(posedge clk);
    #1;
    r = e3[0];
    check(!r.fault.valid && !r.tlb_miss && r.pa == 48'hC000_0010, "a part in the next cycle uses the new SUM");

    // Change an unused PMP entry in the E2 cycle of one part
    @(negedge clk);
    pmp_addr[PMP_ENTRIES-1] = pmp_addr[PMP_ENTRIES-1] + 46'h400;
    e2[0] = part(MOP_LOAD, 64'hC000_0018, 3);
    @(posedge clk);
    #1;
    r = e3[0];
    check(!r.tlb_miss && !r.fault.valid, "a lookup in the cycle of a PMP change still hits");
    @(negedge clk);
    e2[0] = part(MOP_LOAD, 64'hC000_0020, 4);
    @(posedge clk);
    #1;
    r = e3[0];
    check(r.tlb_miss, "the first lookup that uses the new PMP misses");
    @(negedge clk);
    e2[0] = '0;
    if (r.tlb_miss) wait_done(r.walk_id, cycle - 1);
    expect_hit(0, MOP_LOAD, 64'hC000_0028, 48'hC000_0028, "hit after the walk under the new PMP");
  endtask

  // A part that joins a walk in the cycle its fill is written is still woken
  task automatic test_join_at_fill();
    pipe_e3_t r;
    pipe_e3_t late;
    $display("dtlb: parts joining a walk in its fill cycle");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    for (int pipe = 0; pipe < Pipes; pipe++) begin
      logic [63:0] va = 64'h5800_0000 + 64'(pipe) * 64'h1000;
      map(va, LEVEL_4K, 44'h5_8000 + 44'(pipe), 0, 1, 1, 0, 0, 1, 1);
      access(0, MOP_LOAD, va, 1, r);
      check(r.tlb_miss, "first part misses");
      do @(posedge clk); while (!(walk_fill_valid && walk_fill_ready));
      #1;
      access(pipe, pipe == StorePipe ? MOP_STORE : MOP_LOAD, va + 64'h8, 2, late);
      check(late.tlb_miss && late.walk_id == r.walk_id, "part in the fill cycle joins the walk");
      wait_done(late.walk_id, cycle - 1);
    end
  endtask

  // A walk sets A only for an access that the leaf permits. A part that
  // merged into a refused walk finds A clear and walks again on its own.
  task automatic test_accessed_on_fault();
    pipe_e2_t parts[Pipes];
    pipe_e3_t results[Pipes];
    pipe_e3_t r;
    int unsigned start_requests;
    $display("dtlb: A set only for permitted accesses");
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};
    map(64'h6100_0000, LEVEL_4K, 44'h6_1000, 0, 1, 0, 0, 0, 0, 0);  // read-only
    map(64'h6100_1000, LEVEL_4K, 44'h6_1001, 1, 1, 1, 0, 0, 0, 0);  // user page
    map(64'h6100_2000, LEVEL_4K, 44'h6_1002, 0, 0, 0, 1, 0, 0, 0);  // execute-only
    map(64'h6100_3000, LEVEL_4K, 44'h6_1003, 0, 1, 1, 0, 0, 0, 0);  // supervisor page
    map(64'h6100_4000, LEVEL_4K, 44'h6_1004, 0, 1, 0, 0, 0, 0, 0);  // read-only
    map(64'h6100_5000, LEVEL_4K, 44'h6_1005, 0, 1, 0, 0, 0, 0, 0);  // read-only

    // Store to a read-only page, then a load
    walk_in(StorePipe, MOP_STORE, 64'h6100_0010, "store to a read-only page");
    check(last_req.is_store && !last_req.is_manage && last_req.priv == PRIV_S && !last_req.sum &&
          !last_req.mxr, "store request carries its settings");
    check(!leaf_accessed(64'h6100_0000), "refused store leaves A clear");
    expect_fault(StorePipe, MOP_STORE, 64'h6100_0010, EXC_STORE_PAGE, "store after the refused walk");
    walk_in(0, MOP_LOAD, 64'h6100_0018, "load to the read-only page");
    check(!last_req.is_store && leaf_accessed(64'h6100_0000), "permitted load sets A");
    expect_hit(0, MOP_LOAD, 64'h6100_0018, 48'h6_1000_018, "load hit after A");

    // S mode on a user page, without and with SUM
    walk_in(0, MOP_LOAD, 64'h6100_1000, "S mode on a user page");
    check(!leaf_accessed(64'h6100_1000), "S mode without SUM leaves A clear");
    expect_fault(1, MOP_LOAD, 64'h6100_1008, EXC_LOAD_PAGE, "S mode without SUM faults");
    xlate_cfg.sum = 1'b1;
    walk_in(1, MOP_LOAD, 64'h6100_1008, "S mode with SUM");
    check(last_req.sum && leaf_accessed(64'h6100_1000), "S mode with SUM sets A");
    xlate_cfg.sum = 1'b0;

    // Execute-only page: a load and a CBO.CLEAN without MXR, then CBO.CLEAN with MXR
    walk_in(0, MOP_LOAD, 64'h6100_2000, "load from execute-only");
    check(!leaf_accessed(64'h6100_2000), "load without MXR leaves A clear");
    expect_cbo(CBO_CLEAN, 64'h6100_2040, 1'b1, EXC_STORE_PAGE, "execute-only without MXR");
    xlate_cfg.mxr = 1'b1;
    begin
      cbo_access(CBO_CLEAN, 64'h6100_2040, r);
      check(r.tlb_miss, "CBO.CLEAN with MXR walks for A");
      if (r.tlb_miss) wait_done(r.walk_id, cycle - 1);
    end
    check(last_req.is_manage && last_req.is_store && last_req.mxr && leaf_accessed(64'h6100_2000),
          "CBO.CLEAN with MXR sets A");
    xlate_cfg.mxr = 1'b0;

    // U mode on a supervisor page
    xlate_cfg.priv = PRIV_U;
    walk_in(0, MOP_LOAD, 64'h6100_3000, "U mode on a supervisor page");
    check(last_req.priv == PRIV_U && !leaf_accessed(64'h6100_3000), "U mode leaves A clear");
    xlate_cfg.priv = PRIV_S;

    // A load joins a store's refused walk and walks again
    start_requests = requests;
    access(StorePipe, MOP_STORE, 64'h6100_4000, 1, results[StorePipe]);
    access(0, MOP_LOAD, 64'h6100_4008, 2, r);
    check(results[StorePipe].tlb_miss && r.tlb_miss && r.walk_id == results[StorePipe].walk_id,
          "load joins the store's walk");
    wait_done(r.walk_id, cycle - 1);
    check(requests == start_requests + 1 && !leaf_accessed(64'h6100_4000), "joined walk refused");
    walk_in(0, MOP_LOAD, 64'h6100_4008, "joined load walks again");
    check(requests == start_requests + 2 && leaf_accessed(64'h6100_4000), "second walk sets A");
    expect_fault(StorePipe, MOP_STORE, 64'h6100_4000, EXC_STORE_PAGE, "store after the second walk");

    // A load and a store in one cycle: the load takes the walk
    start_requests = requests;
    foreach (parts[p]) parts[p] = '0;
    parts[0] = part(MOP_LOAD, 64'h6100_5000, 1);
    parts[StorePipe] = part(MOP_STORE, 64'h6100_5008, 2);
    present(parts, results);
    check(results[0].tlb_miss && results[StorePipe].tlb_miss, "both miss");
    wait_done(results[0].walk_id, cycle - 1);
    check(requests == start_requests + 1 && !last_req.is_store && leaf_accessed(64'h6100_5000),
          "load request sets A");
    expect_fault(StorePipe, MOP_STORE, 64'h6100_5008, EXC_STORE_PAGE, "store faults on the filled leaf");
  endtask

  // Random parts on all pipes against the walker's leaves, with kills, fences,
  // walker stalls and changing privilege, SUM, MXR and ASID
  typedef struct {
    walk_id_t id;
    longint   at;
  } waiter_t;

  task automatic test_random(int unsigned cycles);
    waiter_t waiters[$];
    xlate_cfg_t cfg_at[Pipes];
    pipe_e2_t sent[Pipes];
    int unsigned hits;
    int unsigned misses;
    int unsigned faults;
    $display("dtlb: random parts for %0d cycles", cycles);
    unmap_all();
    do_fence(1'b0, '0, 1'b0, '0);
    for (int i = 0; i < 8; i++) begin
      bit u = $urandom_range(1);
      bit r = $urandom_range(3) != 0;
      bit w = r && $urandom_range(1);
      bit x = !r || $urandom_range(1);
      map(64'h9000_0000 + 64'(i) * 64'h1000, LEVEL_4K, 44'h1_2000 + 44'(i) * 44'h3, u, r, w, x, 0,
          $urandom_range(1), $urandom_range(1));
    end
    map(64'h9020_0000, LEVEL_2M, 44'h2_0400, 0, 1, 1, 0, 1, 0, 0);
    xlate_cfg = '{mode: SATP_SV39, asid: 16'h5, priv: PRIV_S, sum: 1'b0, mxr: 1'b0};

    for (int unsigned n = 0; n < cycles; n++) begin
      @(negedge clk);
      for (int p = 0; p < Pipes; p++) cfg_at[p] = xlate_cfg;
      walker_hold = $urandom_range(9) == 0;
      rob_head = rob(int'(cycle % 16));
      kill_valid = $urandom_range(49) == 0;
      kill = '{rob: rob($urandom_range(15)), inclusive: 1'($urandom_range(1))};
      sfence_valid = $urandom_range(99) == 0;
      sfence = '{by_addr: 1'($urandom_range(1)), vaddr: 64'h9000_0000 + 64'($urandom_range(40)) * 64'h1000,
                 by_asid: 1'($urandom_range(1)), asid: 16'h5};
      if ($urandom_range(29) == 0) begin
        xlate_cfg.priv = $urandom_range(1) ? PRIV_U : PRIV_S;
        xlate_cfg.sum = 1'($urandom_range(1));
        xlate_cfg.mxr = 1'($urandom_range(1));
        xlate_cfg.asid = $urandom_range(3) == 0 ? 16'h6 : 16'h5;
      end
      for (int p = 0; p < Pipes; p++) begin
        logic [63:0] va;
        mop_type_e mtype;
        int pick = $urandom_range(12);
        if (pick < 8) va = 64'h9000_0000 + 64'(pick) * 64'h1000;
        else if (pick < 11) va = 64'h9020_0000 + 64'($urandom_range(511)) * 64'h1000;
        else va = 64'h9100_0000 + 64'($urandom_range(3)) * 64'h1000;
        va[11:3] = 9'($urandom());
        if (p == StorePipe) mtype = $urandom_range(4) == 0 ? MOP_CBO : MOP_STORE;
        else begin
          int kind = $urandom_range(9);
          mtype = kind < 5 ? MOP_LOAD : kind == 5 ? MOP_AMO : kind == 6 ? MOP_LR : kind == 7 ? MOP_SC
                                                                          : MOP_PREFETCH;
        end
        e2[p] = $urandom_range(9) < 6 ? part(mtype, va, $urandom_range(15)) : '0;
        if (mtype == MOP_CBO) e2[p].cbo_op = cbo_op_e'($urandom_range(3));
        sent[p] = e2[p];
      end
      @(posedge clk);
      #1;

      // Check each result against the leaves
      for (int p = 0; p < Pipes; p++) begin
        pipe_e3_t r = e3[p];
        bit mapped = 0;
        bit allowed = 0;
        logic [47:0] pa = '0;
        logic [35:0] vpn = sent[p].va[47:12];
        if (!r.req.valid) continue;
        foreach (leaves[i]) begin
          if (covers(leaves[i], vpn)) begin
            bit user_ok = cfg_at[p].priv == PRIV_U ? leaves[i].flags.u : (!leaves[i].flags.u || cfg_at[p].sum);
            bit manage = sent[p].mtype == MOP_CBO && sent[p].cbo_op != CBO_ZERO;
            mapped = 1;
            allowed = user_ok && (manage ? (leaves[i].flags.r || leaves[i].flags.w || (cfg_at[p].mxr && leaves[i].flags.x)) :
                                  access_writes(sent[p].mtype) ? leaves[i].flags.w :
                                  (leaves[i].flags.r || (cfg_at[p].mxr && leaves[i].flags.x)));
            pa = {leaves[i].ppn[35:0], 12'h0} + 48'((sent[p].va[47:0] & ((48'(1) << (12 + 9 * int'(leaves[i].level))) - 1)));
          end
        end
        if (r.tlb_miss) begin
          misses++;
          if (sent[p].mtype != MOP_PREFETCH) waiters.push_back('{id: r.walk_id, at: cycle - 1});
        end else if (sent[p].mtype == MOP_PREFETCH) begin
          check(!r.fault.valid && (r.cacheable == (mapped && allowed)) && (!r.cacheable || r.pa == pa),
                $sformatf("random prefetch va %h cacheable %0d pa %h", sent[p].va, r.cacheable, r.pa));
        end else if (r.fault.valid) begin
          faults++;
          check(!(mapped && allowed) && r.fault.cause == (access_writes(sent[p].mtype) ? EXC_STORE_PAGE : EXC_LOAD_PAGE),
                $sformatf("random %s va %h fault %0d, mapped %0d allowed %0d", sent[p].mtype.name(), sent[p].va,
                          r.fault.cause, mapped, allowed));
        end else begin
          hits++;
          check(mapped && allowed && r.pa == pa, $sformatf("random %s va %h pa %h, expected %h (mapped %0d allowed %0d)",
                                                           sent[p].mtype.name(), sent[p].va, r.pa, pa, mapped, allowed));
        end
      end

      // Retire waiters whose walk ended at least two cycles after they joined
      if (walk_done.valid) begin
        for (int i = waiters.size() - 1; i >= 0; i--) begin
          if (waiters[i].id == walk_done.walk_id && waiters[i].at + 2 <= cycle) waiters.delete(i);
        end
      end
      foreach (waiters[i]) begin
        if (cycle - waiters[i].at > 3000) begin
          check(0, $sformatf("part waiting on walk %0d since cycle %0d was never woken", waiters[i].id, waiters[i].at));
          waiters.delete(i);
          break;
        end
      end
    end
    @(negedge clk);
    e2 = '0;
    kill_valid = 1'b0;
    sfence_valid = 1'b0;
    walker_hold = 1'b0;
    $display("dtlb: random hits %0d, misses %0d, faults %0d", hits, misses, faults);
    check(hits > 1000 && misses > 100 && faults > 100, "random run exercised hits, misses and faults");
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    seed = take_seed();
    scoreboard = new();
    scoreboard.seed = seed;
    $display("tb_dtlb: seed %0d", seed);
    xlate_cfg = '{mode: SATP_BARE, asid: '0, priv: PRIV_M, sum: 1'b0, mxr: 1'b0};
    pmp_cfg = '0;
    pmp_addr = '0;
    pmp_cfg[0] = '{lock: 1'b0, reserved: '0, match_mode: PMP_NAPOT, x: 1'b0, w: 1'b1, r: 1'b1};
    pmp_addr[0] = '1;
    pma = '0;
    pma[0] = '{valid: 1'b1, base: '0, mask: '0, readable: 1'b1, writable: 1'b1, cacheable: 1'b1,
               atomic: 1'b1};
    sfence_valid = 1'b0;
    sfence = '0;
    sq_commit_empty = 1'b1;
    sb_empty = 1'b1;
    rob_head = rob(0);
    kill_valid = 1'b0;
    kill = '0;
    e2 = '0;
    walker_hold = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    tick(3);

    test_bare();
    scoreboard.close_group("bare mode");
    test_walk_and_hit();
    scoreboard.close_group("walk and hit");
    test_superpage();
    scoreboard.close_group("superpages");
    test_permissions();
    scoreboard.close_group("permissions");
    test_page_fault();
    scoreboard.close_group("page faults");
    test_dirty();
    scoreboard.close_group("dirty updates");
    test_split_superpage();
    scoreboard.close_group("split across superpages");
    test_fences();
    scoreboard.close_group("fences");
    test_stale_and_full();
    scoreboard.close_group("stale fills and full table");
    test_join_at_fill();
    scoreboard.close_group("join at fill");
    test_cbo_permissions();
    scoreboard.close_group("cache-block operation permissions");
    test_head_release();
    scoreboard.close_group("D update of the oldest store issued last");
    test_pair_after_fill();
    scoreboard.close_group("older and younger D updates after a fill");
    test_accessed_on_fault();
    scoreboard.close_group("A only for permitted accesses");
    test_apply_point();
    scoreboard.close_group("apply point of the settings");
    test_random(20000);
    scoreboard.close_group("random parts");

    $display("[%0d] dtlb: %0d walk requests, %0d refused by the leaf check", cycle, requests,
             refused_requests);
    scoreboard.cycle = cycle;
    scoreboard.summary();
    $finish;
  end

endmodule
