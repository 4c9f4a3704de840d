// Store buffer unit testbench
`include "sfl_assert.svh"

module tb_sb
  import sfl_pkg::*;
  import tb_sb_pkg::*;
  import tb_unit_pkg::*;
;

  localparam longint WatchdogCycles = 300000;
  localparam int unsigned RandomRuns = 3;
  localparam int unsigned RandomCycles = 10000;
  localparam int unsigned DrainLimit = 4000;
  localparam paddr_t Base = 48'h0000_8000_0000;
  localparam int unsigned PoolLines = 32;
  localparam int unsigned NoiseMshrFirst = 8;

  // ---------------------------------------------------------------------------
  // Clock, reset and watchdog
  // ---------------------------------------------------------------------------
  `include "sfl_unit_clock.svh"

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  lsu_cfg_t                         active_cfg;
  logic                             write_valid;
  logic                             write_ready;
  sb_write_t                        write_data;
  pipe_e2_t    [LOAD_PIPES:0]       e2;
  pipe_e3_t    [LOAD_PIPES:0]       e3;
  fwd_result_t [LOAD_PIPES-1:0]     fwd;
  logic                             own_req_valid;
  logic                             own_req_ready;
  coh_req_t                         own_req;
  logic                             coh_rsp_valid;
  coh_rsp_t                         coh_rsp;
  logic                             own_miss_valid;
  miss_req_t                        own_miss_req;
  miss_rsp_t                        own_miss_rsp;
  mshr_event_t                      fill_done;
  logic                             fill_error;
  line_event_t [LOAD_PIPES-1:0]     line_lost;
  logic                             drain_wait;
  drain_write_t                     drain;
  logic        [BANKS-1:0]          drain_accept;
  logic        [BANKS-1:0]          drain_offered;
  logic                             cbo_valid;
  cbo_req_t                         cbo;
  logic                             cbo_done;
  sb_event_t                        release_evt;
  line_event_t                      busy_line;
  logic                             empty;

  sfl_sb u_sb (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .active_cfg_i    (active_cfg),
    .write_valid_i   (write_valid),
    .write_ready_o   (write_ready),
    .write_i         (write_data),
    .e2_i            (e2),
    .e3_i            (e3),
    .fwd_o           (fwd),
    .own_req_valid_o (own_req_valid),
    .own_req_ready_i (own_req_ready),
    .own_req_o       (own_req),
    .coh_rsp_valid_i (coh_rsp_valid),
    .coh_rsp_i       (coh_rsp),
    .own_miss_valid_o(own_miss_valid),
    .own_miss_req_o  (own_miss_req),
    .own_miss_rsp_i  (own_miss_rsp),
    .fill_done_i     (fill_done),
    .fill_error_i    (fill_error),
    .line_lost_i     (line_lost),
    .drain_wait_i    (drain_wait),
    .drain_o         (drain),
    .drain_accept_i  (drain_accept),
    .cbo_valid_o     (cbo_valid),
    .cbo_o           (cbo),
    .cbo_done_i      (cbo_done),
    .release_evt_o   (release_evt),
    .busy_line_o     (busy_line),
    .empty_o         (empty)
  );

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_offered
    assign drain_offered[bank] = drain.word[bank].valid;
  end

  // Handshake rules of the unit's own ports
  `SFL_ASSERT(CboHeld, cbo_valid && !cbo_done |=> cbo_valid && $stable(cbo), clk, rst_n)
  `SFL_ASSERT(OwnReqHeld, own_req_valid && !own_req_ready |=> own_req_valid && $stable(own_req), clk,
              rst_n)
  `SFL_ASSERT(DrainKnown, !$isunknown(drain_offered) && !$isunknown(write_ready), clk, rst_n)

  // ---------------------------------------------------------------------------
  // Environment state
  // ---------------------------------------------------------------------------
  StoreBufferModel model;

  // Cache lines as the coherence port sees them
  mesi_e       cache_state[line_addr_t];
  way_t        cache_way[line_addr_t];

  // Coherence port: one SB request at a time
  bit          coh_busy;
  longint      coh_rsp_at;
  line_addr_t  coh_line;

  // MSHRs serving MISS_OWN
  bit          mshr_live[MSHR_COUNT_MAX];
  line_addr_t  mshr_line[MSHR_COUNT_MAX];
  longint      mshr_fill_at[MSHR_COUNT_MAX];
  bit          mshr_have_shared[MSHR_COUNT_MAX];

  // Pending write from the SQ side
  bit          write_pending;
  sb_write_t   write_next;
  bit          staged_valid;
  sb_write_t   staged_write;
  int unsigned ready_room_prev;
  sb_write_t   write_queue[$];

  // Loads in E2 and E3
  bit          load_e2_valid[LOAD_PIPES];
  paddr_t      load_e2_pa[LOAD_PIPES];
  byte_mask_t  load_e2_mask[LOAD_PIPES];
  bit          load_e3_valid[LOAD_PIPES];
  paddr_t      load_e3_pa[LOAD_PIPES];
  byte_mask_t  load_e3_mask[LOAD_PIPES];
  search_t     searches[$];
  paddr_t      load_queue_pa[LOAD_PIPES][$];
  byte_mask_t  load_queue_mask[LOAD_PIPES][$];

  // Knobs
  bit          random_mode;
  int unsigned write_percent;
  int unsigned load_percent;
  int unsigned drain_ready_percent;
  int unsigned own_ready_percent;
  int unsigned miss_accept_percent;
  int unsigned coh_delay_max;
  int unsigned fill_delay_min;
  int unsigned fill_delay_max;
  int unsigned fill_error_percent;
  int unsigned lost_percent;
  int unsigned noise_percent;
  line_addr_t  error_line;
  bit          error_line_valid;
  line_addr_t  lost_schedule_line[longint];
  int unsigned released_prev;
  longint      reset_end_cycle;
  bit          release_pending;
  longint      miss_hold_until;
  bit          miss_prev_valid;
  bit          miss_prev_accepted;
  line_addr_t  miss_prev_line;
  int unsigned fence_percent;
  int unsigned cbo_delay;
  longint      cbo_seen_at;

  // Logs for directed checks
  typedef struct {
    longint     at;
    line_addr_t line;
    int unsigned word;
  } drain_seen_t;
  typedef struct {
    longint     at;
    line_addr_t line;
  } line_seen_t;
  drain_seen_t drain_log[$];
  longint      release_log[$];
  line_seen_t  own_req_log[$];
  line_seen_t  miss_log[$];

  longint      trace_from = -1;
  longint      trace_to = -1;

  function automatic line_addr_t pool_line(int unsigned i);
    return line_addr_t'((Base >> LINE_OFF_W) + i);
  endfunction

  function automatic mesi_e state_of(line_addr_t line);
    return cache_state.exists(line) ? cache_state[line] : MESI_I;
  endfunction

  function automatic void set_line(line_addr_t line, mesi_e state, way_t way);
    cache_state[line] = state;
    cache_way[line] = way;
  endfunction

  function automatic sb_write_t make_write(line_addr_t line, int unsigned word, byte_mask_t mask,
                                          xdata_t data);
    sb_write_t w = '0;
    w.mtype = MOP_STORE;
    w.pa = {line, 3'(word), 3'b000};
    w.mask = mask;
    w.data = data;
    return w;
  endfunction

  function automatic void queue_write(line_addr_t line, int unsigned word, byte_mask_t mask,
                                      xdata_t data);
    write_queue.push_back(make_write(line, word, mask, data));
  endfunction

  function automatic void queue_fence();
    sb_write_t w = '0;
    w.mtype = MOP_FENCE;
    w.epoch_close = 1;
    write_queue.push_back(w);
  endfunction

  function automatic void queue_cbo(line_addr_t line, cbo_op_e op);
    sb_write_t w = '0;
    w.mtype = MOP_CBO;
    w.cbo_op = op;
    w.epoch_close = 1;
    w.pa = {line, 6'b0};
    write_queue.push_back(w);
  endfunction

  function automatic void queue_load(int unsigned pipe, line_addr_t line, int unsigned word,
                                     byte_mask_t mask);
    load_queue_pa[pipe].push_back({line, 3'(word), 3'b000});
    load_queue_mask[pipe].push_back(mask);
  endfunction

  function automatic byte_mask_t random_mask();
    int unsigned size = $urandom_range(4);
    int unsigned bytes;
    if (size == 4) begin
      byte_mask_t m = byte_mask_t'($urandom_range(255));
      return (m == '0) ? 8'h01 : m;
    end
    bytes = 1 << size;
    return byte_mask_t'(((1 << bytes) - 1) << ($urandom_range((8 / bytes) - 1) * bytes));
  endfunction

  function automatic xdata_t random_data();
    return {$urandom, $urandom};
  endfunction

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------
  function automatic void random_write();
    line_addr_t line;
    int y = model.youngest_pos();
    if (write_queue.size() != 0 || $urandom_range(99) >= write_percent) return;
    if ($urandom_range(99) < fence_percent) begin
      queue_fence();
      return;
    end
    if (y >= 0 && $urandom_range(99) < 40) line = model.entries[y].line;
    else line = pool_line($urandom_range(5));
    write_queue.push_back(make_write(line, $urandom_range(LINE_WORDS - 1), random_mask(),
                                     random_data()));
  endfunction

  function automatic void random_loads();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      line_addr_t line;
      if ($urandom_range(99) >= load_percent || load_queue_pa[p].size() != 0) continue;
      if (model.entries.size() != 0 && $urandom_range(99) < 75)
        line = model.entries[$urandom_range(model.entries.size() - 1)].line;
      else line = pool_line($urandom_range(5));
      queue_load(p, line, $urandom_range(LINE_WORDS - 1), random_mask());
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One clock cycle
  // ---------------------------------------------------------------------------
  `include "sfl_unit_engine.svh"

  task automatic engine_cycle();
    bit          rsp_this_cycle;
    bit          fill_this_cycle;
    line_event_t lost_now[LOAD_PIPES];
    bit          accepted_write;
    sb_write_t   accepted_data;
    bit          own_req_fire;
    coh_req_t    own_req_seen;

    @(posedge clk);
    cycle++;
    model.cycle = cycle;
    #1;
    if (release_pending) begin
      rst_n = 1;
      reset_end_cycle = cycle;
      release_pending = 0;
    end

    if (random_mode) begin
      random_write();
      random_loads();
    end

    // Write from the SQ side, held until accepted
    if (!write_pending && write_queue.size() != 0) begin
      write_next = write_queue.pop_front();
      write_pending = 1;
    end
    write_valid = write_pending;
    write_data = write_pending ? write_next : '0;

    // Snoops and evictions, never on the line being drained
    for (int i = 0; i < LOAD_PIPES; i++) begin
      lost_now[i] = '0;
      if (i == 0 && lost_schedule_line.exists(cycle)) begin
        lost_now[i].valid = 1;
        lost_now[i].line = lost_schedule_line[cycle];
        lost_schedule_line.delete(cycle);
      end else if (random_mode && $urandom_range(99) < lost_percent) begin
        lost_now[i].valid = 1;
        lost_now[i].line = pool_line($urandom_range(5));
      end
      if (lost_now[i].valid && busy_line.valid && busy_line.line == lost_now[i].line) lost_now[i].valid = 0;
      for (int b = 0; b < BANKS; b++)
        if (lost_now[i].valid && drain.word[b].valid && drain.word[b].line == lost_now[i].line)
          lost_now[i].valid = 0;
      if (lost_now[i].valid) begin
        cache_state[lost_now[i].line] = MESI_I;
        model.lost(lost_now[i].line);
      end
      line_lost[i] = lost_now[i];
    end

    // Fills of MISS_OWN; an error is given only to a line one entry waits on
    fill_this_cycle = 0;
    fill_done = '0;
    fill_error = 0;
    for (int m = 0; m < MSHR_COUNT_MAX; m++) begin
      if (!mshr_live[m] || mshr_fill_at[m] > cycle) continue;
      if (fill_this_cycle) begin
        mshr_fill_at[m] = cycle + 1;
        continue;
      end
      fill_this_cycle = 1;
      fill_done.valid = 1;
      fill_done.mshr_id = mshr_id_t'(m);
      begin
        int waiting = 0;
        foreach (model.entries[i]) if (!model.entries[i].dropped && model.entries[i].line == mshr_line[m]) waiting++;
        fill_error = (waiting == 1) && ((error_line_valid && error_line == mshr_line[m]) ||
                                        $urandom_range(99) < fill_error_percent);
      end
      if (fill_error) error_line_valid = 0;
      else begin
        // A fill keeps the way of a line still present and picks a victim way otherwise
        if (state_of(mshr_line[m]) == MESI_I || !cache_way.exists(mshr_line[m]))
          cache_way[mshr_line[m]] = way_t'($urandom_range(7));
        cache_state[mshr_line[m]] = MESI_M;
      end
      mshr_live[m] = 0;
      model.fill_done(m, fill_error);
    end
    if (!fill_this_cycle && $urandom_range(99) < noise_percent) begin
      int m = $urandom_range(NoiseMshrFirst, MSHR_COUNT_MAX - 1);
      if (!mshr_live[m]) begin
        fill_done.valid = 1;
        fill_done.mshr_id = mshr_id_t'(m);
        fill_error = $urandom_range(1);
      end
    end

    // Coherence port response
    rsp_this_cycle = coh_busy && coh_rsp_at == cycle;
    coh_rsp_valid = 0;
    coh_rsp = '0;
    if (rsp_this_cycle) begin
      coh_rsp_valid = 1;
      coh_rsp.client = COH_CLIENT_SB;
      coh_rsp.state = state_of(coh_line);
      coh_rsp.hit = coh_rsp.state != MESI_I;
      coh_rsp.way = cache_way.exists(coh_line) ? cache_way[coh_line] : way_t'($urandom_range(7));
      coh_rsp.dirty = coh_rsp.state == MESI_M;
      coh_rsp.line = coh_line;
    end else if ($urandom_range(99) < noise_percent) begin
      coh_rsp_valid = 1;
      coh_rsp.client = coh_client_e'($urandom_range(1) ? COH_CLIENT_SNOOP : COH_CLIENT_AMO);
      coh_rsp.state = MESI_M;
      coh_rsp.hit = 1;
      coh_rsp.way = way_t'($urandom_range(7));
      coh_rsp.line = pool_line($urandom_range(5));
    end
    own_req_ready = !coh_busy && ($urandom_range(99) < own_ready_percent);

    // Accept offered words as the data arrays would: a rank only behind
    // ranks accepted whole that complete their entries
    begin
      bit rank_whole[4];
      for (int r = 0; r < 4; r++) rank_whole[r] = 1;
      drain_accept = '0;
      for (int b = 0; b < BANKS; b++)
        if (drain.word[b].valid && $urandom_range(99) < drain_ready_percent) drain_accept[b] = 1;
      for (int b = 0; b < BANKS; b++)
        if (drain.word[b].valid && (!drain_accept[b] || !drain.word[b].last))
          rank_whole[drain.word[b].rank] = 0;
      for (int b = 0; b < BANKS; b++)
        if (drain.in_order) begin
          for (int r = 0; r < 4; r++)
            if (r < drain.word[b].rank && !rank_whole[r]) drain_accept[b] = 0;
        end else if (drain.word[b].rank != 0 && !rank_whole[drain.word[b].rank]) begin
          drain_accept[b] = 0;
        end
    end

    // Finish a line operation after a delay
    cbo_done = 0;
    if (cbo_valid) begin
      if (cbo_seen_at < 0) cbo_seen_at = cycle;
      if (cycle >= cbo_seen_at + cbo_delay) begin
        cbo_done = 1;
        model.cbo_finished(cbo.line, cbo.op);
        cbo_seen_at = -1;
      end
    end

    // Loads: E3 takes the previous E2, E2 takes a new load
    for (int p = 0; p < LOAD_PIPES; p++) begin
      load_e3_valid[p] = load_e2_valid[p];
      load_e3_pa[p] = load_e2_pa[p];
      load_e3_mask[p] = load_e2_mask[p];
      load_e2_valid[p] = 0;
      if (load_queue_pa[p].size() != 0) begin
        load_e2_valid[p] = 1;
        load_e2_pa[p] = load_queue_pa[p].pop_front();
        load_e2_mask[p] = load_queue_mask[p].pop_front();
      end
      e2[p] = '0;
      if (load_e2_valid[p]) begin
        e2[p].valid = 1;
        e2[p].mtype = MOP_LOAD;
        e2[p].size = SIZE_D;
        e2[p].va = vaddr_t'(load_e2_pa[p]);
        e2[p].mask = load_e2_mask[p];
      end
      e3[p] = '0;
      if (load_e3_valid[p]) begin
        e3[p].req.valid = 1;
        e3[p].req.mtype = MOP_LOAD;
        e3[p].req.size = SIZE_D;
        e3[p].req.va = vaddr_t'(load_e3_pa[p]);
        e3[p].req.mask = load_e3_mask[p];
        e3[p].pa = load_e3_pa[p];
        e3[p].cacheable = 1;
      end
    end
    e2[LOAD_PIPES] = '0;
    e3[LOAD_PIPES] = '0;

    // Miss requests are answered in the same cycle
    #1;
    own_miss_rsp = '0;
    if (own_miss_valid) begin
      int merge = -1;
      int free_id = -1;
      miss_seen_log();
      // Check a request when it starts; a request held across a later answer keeps its reason
      if (!(miss_prev_valid && !miss_prev_accepted && miss_prev_line == own_miss_req.line))
        model.check_miss_request(own_miss_req);
      // An MSHR presenting fill_done this cycle takes no new request
      for (int m = 0; m < NoiseMshrFirst; m++) begin
        if (fill_done.valid && fill_done.mshr_id == m) continue;
        if (mshr_live[m] && mshr_line[m] == own_miss_req.line) merge = m;
        if (!mshr_live[m] && free_id < 0) free_id = m;
      end
      if (fill_done.valid && mshr_line[fill_done.mshr_id] == own_miss_req.line &&
          fill_done.mshr_id < NoiseMshrFirst) begin
        merge = -1;
        free_id = -1;
      end
      if (merge >= 0) begin
        own_miss_rsp.accepted = 1;
        own_miss_rsp.mshr_id = mshr_id_t'(merge);
      end else if (free_id >= 0 && cycle >= miss_hold_until && $urandom_range(99) < miss_accept_percent) begin
        own_miss_rsp.accepted = 1;
        own_miss_rsp.mshr_id = mshr_id_t'(free_id);
        mshr_live[free_id] = 1;
        mshr_line[free_id] = own_miss_req.line;
        mshr_have_shared[free_id] = own_miss_req.have_shared;
        mshr_fill_at[free_id] = cycle + $urandom_range(fill_delay_min, fill_delay_max);
      end
      if (own_miss_rsp.accepted) model.miss_accepted(own_miss_req.line, own_miss_rsp.mshr_id);
    end

    miss_prev_valid = own_miss_valid;
    miss_prev_accepted = own_miss_rsp.accepted;
    miss_prev_line = own_miss_req.line;

    // The ownership answer counts from the next cycle for miss requests, at once for drains
    if (rsp_this_cycle) model.own_response(coh_line, coh_rsp.state, coh_rsp.way);

    // Sample the cycle
    #1;
    if (cycle == reset_end_cycle)
      model.expect_true(!write_ready, "write_ready_o in the first cycle after reset", "low", "high");
    // Ready comes from the last cycle's slots, its staged write and its accepted write
    if (write_valid && !write_ready && cycle > reset_end_cycle && ready_room_prev < SB_DEPTH)
      model.error("write_ready_o", $sformatf("high with %0d of %0d slots needed a cycle earlier",
                                             ready_room_prev, SB_DEPTH), "low");
    if (write_valid && !write_ready && model.live_count() >= SB_DEPTH) model.stat_full_cycles++;
    accepted_write = write_valid && write_ready;
    accepted_data = write_data;
    ready_room_prev = model.slot_span() + 1 + 32'(staged_valid) + 32'(accepted_write);
    if (accepted_write)
      model.expect_true(cycle > reset_end_cycle, "write in the first cycle after reset",
                        "not accepted", "accepted");
    own_req_fire = own_req_valid && own_req_ready;
    own_req_seen = own_req;
    if (own_req_valid) model.check_own_request(own_req);

    // Forwarding results of the searches of the previous cycle
    for (int i = searches.size() - 1; i >= 0; i--)
      if (searches[i].cycle == cycle - 1) begin
        model.check_forward(searches[i], fwd[searches[i].pipe]);
        searches.delete(i);
      end

    // Entries finished earlier leave, release events are owed for them, and
    // this cycle's words are checked in rank order
    model.retire_finished();
    released_prev = 0;
    if (release_evt.valid) begin
      release_log.push_back(cycle);
      released_prev = 1;
    end
    model.check_release(release_evt);
    model.check_busy(busy_line);
    for (int r = 0; r < 4; r++)
      for (int b = 0; b < BANKS; b++)
        if (drain.word[b].valid && drain.word[b].rank == r) begin
          drain_seen_t d;
          d.at = cycle;
          d.line = drain.word[b].line;
          d.word = drain.word[b].word;
          if (drain_accept[b]) drain_log.push_back(d);
          model.check_drain(drain.word[b], b, drain_accept[b]);
        end
    if (cbo_valid) model.check_cbo(cbo);

    // Empty flag against the live entries
    if (model.live_count() != 0 && model.entries[0].alloc_cycle < cycle)
      model.expect_true(!empty, "empty_o", "low while an entry is live", "high");
    if (model.live_count() == 0 && !accepted_write && !staged_valid &&
        model.last_done_cycle < cycle - 1 &&
        model.last_alloc_cycle < cycle - 1)
      model.expect_true(empty, "empty_o", "high with no live entry", "low");

    // Searches of this cycle are checked in the next
    for (int p = 0; p < LOAD_PIPES; p++)
      if (load_e3_valid[p]) begin
        search_t s;
        s.cycle = cycle;
        s.pipe = p;
        s.pa = load_e3_pa[p];
        s.mask = load_e3_mask[p];
        searches.push_back(s);
      end

    // Update: the staged write enters the entries, the accepted one is staged
    if (staged_valid) begin
      model.expect_true(staged_write.mtype != MOP_STORE ||
                        !model.needs_new_entry(staged_write.pa[PA_W-1:LINE_OFF_W]) ||
                        model.occupied_count() < SB_DEPTH, "staged write into a full buffer",
                        "a free slot", $sformatf("%0d entries holding data",
                                                 model.occupied_count()));
      model.write(staged_write);
    end
    staged_valid = accepted_write;
    staged_write = accepted_data;
    if (accepted_write) write_pending = 0;
    if (rsp_this_cycle) coh_busy = 0;
    if (own_req_fire) begin
      line_seen_t l;
      l.at = cycle;
      l.line = own_req_seen.line;
      own_req_log.push_back(l);
      coh_busy = 1;
      coh_line = own_req_seen.line;
      coh_rsp_at = cycle + $urandom_range(1, coh_delay_max);
    end

    model.verbose = trace_from >= 0 && cycle >= trace_from && cycle <= trace_to;
    if (trace_from >= 0 && cycle >= trace_from && cycle <= trace_to)
      $display("[%0d] trace: write %0d/%0d %h w%0d m%b | own %0d/%0d %h | rsp %0d c%0d %h %s w%0d | miss %0d %h acc %0d id %0d sh %0d | fill %0d id %0d err %0d | lost %0d %h %0d %h | drain %b/%b %h w%0d way %0d | rel %0d %0d | busy %0d %h | live %0d",
               cycle, write_valid, write_ready, write_data.pa[PA_W-1:LINE_OFF_W], write_data.pa[5:3],
               write_data.mask, own_req_valid, own_req_ready, own_req.line, coh_rsp_valid,
               coh_rsp.client, coh_rsp.line, coh_rsp.state.name(), coh_rsp.way, own_miss_valid,
               own_miss_req.line, own_miss_rsp.accepted, own_miss_rsp.mshr_id, own_miss_req.have_shared,
               fill_done.valid, fill_done.mshr_id, fill_error, line_lost[0].valid, line_lost[0].line,
               line_lost[1].valid, line_lost[1].line, drain_offered, drain_accept, drain.word[0].line,
               drain.word[0].word, drain.word[0].way, release_evt.valid, release_evt.sb_idx, busy_line.valid, busy_line.line,
               model.live_count());
    if (trace_from >= 0 && cycle >= trace_from && cycle <= trace_to)
      $display("[%0d] trace: combine %0d match %b superseded %b tail %0d head %0d valid %b", cycle,
               u_sb.u_stage.combine, u_sb.u_stage.combine_match, u_sb.u_stage.superseded,
               u_sb.tail_q, u_sb.head_q, u_sb.valid);
    if (trace_from >= 0 && cycle >= trace_from && cycle <= trace_to)
      for (int b = 0; b < BANKS; b++)
        if (drain.word[b].valid)
          $display("[%0d] trace: bank %0d line %h word %0d rank %0d last %0d mask %b accept %0d", cycle,
                   b, drain.word[b].line, drain.word[b].word, drain.word[b].rank, drain.word[b].last,
                   drain.word[b].mask, drain_accept[b]);
    while (drain_log.size() > 256) void'(drain_log.pop_front());
    while (own_req_log.size() > 256) void'(own_req_log.pop_front());
    while (miss_log.size() > 256) void'(miss_log.pop_front());
    while (release_log.size() > 256) void'(release_log.pop_front());
    if (cycle % 5000 == 0)
      $display("[%0d] progress: %0d writes, %0d entries live, %0d words drained, %0d errors", cycle,
               model.stat_writes, model.live_count(), model.stat_drain_words, model.errors);
  endtask

  function automatic void miss_seen_log();
    line_seen_t l;
    l.at = cycle;
    l.line = own_miss_req.line;
    miss_log.push_back(l);
  endfunction

  // Step until every entry has left the buffer
  task automatic drain_all(string what, int unsigned limit = DrainLimit);
    int unsigned guard = 0;
    while ((model.live_count() != 0 || write_pending || staged_valid || write_queue.size() != 0) &&
           guard++ < limit)
      step();
    model.expect_true(model.live_count() == 0 && !write_pending, what, "every entry drained",
                      $sformatf("%0d entries live", model.live_count()));
    steps(3);
  endtask

  task automatic report(string name, int unsigned errors_before, int unsigned checks_before);
    model.report(name, errors_before, checks_before);
  endtask

  function automatic void directed_knobs();
    random_mode = 0;
    write_percent = 0;
    load_percent = 0;
    drain_ready_percent = 100;
    own_ready_percent = 100;
    miss_accept_percent = 100;
    coh_delay_max = 2;
    fill_delay_min = 8;
    fill_delay_max = 8;
    fill_error_percent = 0;
    lost_percent = 0;
    noise_percent = 0;
    fence_percent = 0;
    cbo_delay = 3;
    active_cfg.model = MODEL_TSO;
    model.tso = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset, also under traffic
  // ---------------------------------------------------------------------------
  task automatic do_reset(int unsigned cycles_low, bit write_after);
    @(posedge clk);
    #1;
    rst_n = 0;
    write_valid = 0;
    own_req_ready = 0;
    coh_rsp_valid = 0;
    own_miss_rsp = '0;
    fill_done = '0;
    fill_error = 0;
    line_lost = '0;
    drain_accept = '0;
    cbo_done = 0;
    e2 = '0;
    e3 = '0;
    repeat (cycles_low) begin
      @(posedge clk);
      cycle++;
      model.cycle = cycle;
      #2;
      model.expect_true(!write_ready && drain_offered == '0 && !own_req_valid && !own_miss_valid &&
                        !release_evt.valid, "outputs in reset",
                        "write_ready_o, drain, ownership and release low",
                        $sformatf("ready %0d drain %0d own %0d miss %0d release %0d", write_ready,
                                  drain_offered != '0, own_req_valid, own_miss_valid, release_evt.valid));
    end

    // The whole LSU resets: the SQ side forgets its write, the cache holds no line
    model.reset();
    cache_state.delete();
    cache_way.delete();
    coh_busy = 0;
    foreach (mshr_live[m]) mshr_live[m] = 0;
    write_pending = 0;
    staged_valid = 0;
    ready_room_prev = 0;
    write_queue.delete();
    searches.delete();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      load_e2_valid[p] = 0;
      load_e3_valid[p] = 0;
      load_queue_pa[p].delete();
      load_queue_mask[p].delete();
    end
    lost_schedule_line.delete();
    cbo_seen_at = -1;
    released_prev = 0;
    if (write_after) queue_write(pool_line(7), 3, 8'hff, 64'h0123_4567_89ab_cdef);
    release_pending = 1;
  endtask

  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  task automatic test_reset_state();
    int unsigned e0 = model.errors, c0 = model.checks;
    steps(3);
    model.expect_true(write_ready && empty, "after reset", "write_ready_o and empty_o high",
                      $sformatf("ready %0d empty %0d", write_ready, empty));
    report("reset state", e0, c0);
  endtask

  task automatic test_combine();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t x = pool_line(0), y = pool_line(1);
    int unsigned first;
    directed_knobs();
    set_line(x, MESI_I, 3);
    set_line(y, MESI_E, 5);
    fill_delay_min = 30;
    fill_delay_max = 30;
    first = drain_log.size();
    queue_write(x, 0, 8'h0f, 64'h1111_1111_1111_1111);
    queue_write(x, 1, 8'hff, 64'h2222_2222_2222_2222);
    queue_write(x, 0, 8'h3c, 64'h3333_3333_3333_3333);
    queue_write(y, 2, 8'hff, 64'h4444_4444_4444_4444);
    queue_write(x, 3, 8'hf0, 64'h5555_5555_5555_5555);
    steps(10);
    model.expect_true(model.live_count() == 3, "combining", "3 entries (x, y, x)",
                      $sformatf("%0d", model.live_count()));
    drain_all("combine drain", 200);
    model.expect_true(drain_log.size() - first == 4, "drain words", "4", $sformatf("%0d",
                                                                                   drain_log.size() - first));
    if (drain_log.size() - first == 4)
      model.expect_true(drain_log[first].line == x && drain_log[first+1].line == x &&
                        drain_log[first+2].line == y && drain_log[first+3].line == x,
                        "drain order", "x, x, y, x", "other order");

    // A write to the line of the entry being drained opens a new entry
    set_line(x, MESI_M, 3);
    drain_ready_percent = 0;
    queue_write(x, 4, 8'hff, 64'h6666_6666_6666_6666);
    queue_write(x, 5, 8'hff, 64'h7777_7777_7777_7777);
    steps(6);
    drain_ready_percent = 100;
    steps(1);
    drain_ready_percent = 0;
    queue_write(x, 4, 8'h01, 64'h8888_8888_8888_8888);
    steps(4);
    drain_ready_percent = 100;
    drain_all("write after drain start", 200);
    model.check_memory();
    report("combining and in-order drain", e0, c0);
  endtask

  task automatic test_ownership();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t x = pool_line(2), y = pool_line(3);
    int unsigned first_drain, first_miss;
    directed_knobs();
    set_line(x, MESI_I, 0);
    set_line(y, MESI_S, 6);
    fill_delay_min = 20;
    fill_delay_max = 20;
    first_drain = drain_log.size();
    first_miss = miss_log.size();
    queue_write(x, 1, 8'hff, 64'hdead_beef_0000_0001);
    queue_write(y, 2, 8'h0f, 64'hdead_beef_0000_0002);
    steps(15);
    model.expect_true(drain_log.size() == first_drain, "no drain while not owned", "no drain words",
                      $sformatf("%0d", drain_log.size() - first_drain));
    model.expect_true(miss_log.size() - first_miss >= 2, "MISS_OWN for I and S lines", "2 requests",
                      $sformatf("%0d", miss_log.size() - first_miss));
    drain_all("ownership drain", 200);
    model.check_memory();
    report("ownership before drain", e0, c0);
  endtask

  task automatic test_line_lost();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t x = pool_line(4), y = pool_line(5);
    longint lost_at;
    bit rerequest = 0;
    directed_knobs();
    set_line(x, MESI_I, 0);
    set_line(y, MESI_M, 2);
    fill_delay_min = 30;
    fill_delay_max = 30;
    queue_write(x, 0, 8'hff, 64'h0a0a_0a0a_0a0a_0a0a);
    queue_write(y, 7, 8'hff, 64'h0b0b_0b0b_0b0b_0b0b);
    steps(10);
    model.expect_true(model.owned(y), "ownership of the second entry", "owned", "not owned");
    lost_at = cycle + 1;
    lost_schedule_line[lost_at] = y;
    steps(2);
    drain_all("line_lost drain", 300);
    foreach (own_req_log[i]) if (own_req_log[i].line == y && own_req_log[i].at > lost_at) rerequest = 1;
    model.expect_true(rerequest, "ownership after line_lost", "COH_OWN_CHECK for the line again",
                      "none");
    model.check_memory();
    report("line_lost and re-request", e0, c0);
  endtask

  task automatic test_forwarding();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t z = pool_line(6), w = pool_line(8);
    directed_knobs();
    set_line(z, MESI_I, 0);
    set_line(w, MESI_I, 0);
    fill_delay_min = 40;
    fill_delay_max = 40;

    // The search in the cycle after the write sees it
    queue_write(z, 2, 8'h0f, 64'h0000_0000_cafe_f00d);
    step();
    queue_load(0, z, 2, 8'h0f);
    queue_load(1, z, 2, 8'h03);
    steps(2);
    queue_load(0, z, 2, 8'h3c);
    queue_load(1, z, 3, 8'hff);
    steps(3);

    // Two entries of one line: an older one covers all, a younger one part
    queue_write(w, 0, 8'hff, 64'h1111_2222_3333_4444);
    queue_write(z, 5, 8'hff, 64'h5555_6666_7777_8888);
    queue_write(w, 0, 8'h01, 64'h0000_0000_0000_0099);
    steps(4);
    queue_load(0, w, 0, 8'hff);
    queue_load(1, w, 0, 8'h01);
    steps(3);
    queue_load(0, w, 0, 8'h02);
    steps(3);

    // Searches around the release of each entry
    for (int i = 0; i < 120 && model.live_count() != 0; i++) begin
      queue_load(0, z, 2, 8'h01);
      queue_load(1, w, 0, 8'h01);
      step();
    end
    drain_all("forwarding drain", 200);
    model.check_memory();
    report("forwarding and release visibility", e0, c0);
  endtask

  task automatic test_full();
    int unsigned e0 = model.errors, c0 = model.checks;
    bit saw_low = 0;
    directed_knobs();
    fill_delay_min = 60;
    fill_delay_max = 60;
    for (int i = 0; i < SB_DEPTH + 2; i++) begin
      set_line(pool_line(10 + i), MESI_I, 0);
      queue_write(pool_line(10 + i), i % LINE_WORDS, 8'hff, {32'(i), 32'hf00d_0000});
    end
    for (int i = 0; i < 40; i++) begin
      step();
      if (write_valid && !write_ready) saw_low = 1;
    end
    model.expect_true(saw_low, "write_ready_o with 16 entries", "low", "never low");
    model.expect_true(model.live_count() == SB_DEPTH, "entries when full", $sformatf("%0d", SB_DEPTH),
                      $sformatf("%0d", model.live_count()));
    drain_all("full drain", 600);
    model.check_memory();
    report("backpressure when full", e0, c0);
  endtask

  task automatic test_fill_error();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t bad = pool_line(2), good = pool_line(3);
    int unsigned first = drain_log.size();
    bit drained_bad = 0;
    directed_knobs();
    set_line(bad, MESI_I, 0);
    set_line(good, MESI_M, 1);
    error_line = bad;
    error_line_valid = 1;
    queue_write(bad, 4, 8'hff, 64'hbad0_bad0_bad0_bad0);
    queue_write(good, 4, 8'hff, 64'h600d_600d_600d_600d);
    drain_all("fill error drain", 200);
    for (int i = first; i < drain_log.size(); i++) if (drain_log[i].line == bad) drained_bad = 1;
    model.expect_true(!drained_bad, "fill_error", "the entry dropped", "its bytes drained");
    model.expect_true(model.stat_drops != 0, "fill_error", "one dropped entry", "none");
    model.check_memory();
    report("fill_error drops the entry", e0, c0);
  endtask

  // A fill error on one line's MSHR in the cycle another line's MISS_OWN is accepted
  task automatic test_fill_error_same_cycle();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t bad = pool_line(20), other = pool_line(21);
    int unsigned first = drain_log.size();
    bit drained_other = 0;
    int unsigned guard = 0;
    directed_knobs();
    set_line(bad, MESI_I, 0);
    set_line(other, MESI_I, 0);
    fill_delay_min = 20;
    fill_delay_max = 20;
    error_line = bad;
    error_line_valid = 1;
    queue_write(bad, 1, 8'hff, 64'h0bad_0bad_0bad_0bad);
    while (!(mshr_live[0] && mshr_line[0] == bad) && guard++ < 20) step();
    miss_hold_until = mshr_fill_at[0];
    queue_write(other, 2, 8'hff, 64'h0600_d600_d600_d600);
    drain_all("fill error beside another miss", 300);
    miss_hold_until = 0;
    for (int i = first; i < drain_log.size(); i++) if (drain_log[i].line == other) drained_other = 1;
    model.expect_true(drained_other, "entry of the other line", "drained", "never drained");
    model.check_memory();
    report("fill_error in the cycle of another MISS_OWN", e0, c0);
  endtask

  task automatic test_reset_traffic();
    int unsigned e0 = model.errors, c0 = model.checks;
    directed_knobs();
    for (int i = 0; i < 6; i++) begin
      set_line(pool_line(i), (i % 2) ? MESI_M : MESI_I, way_t'(i));
      queue_write(pool_line(i), i, 8'hff, random_data());
    end
    drain_ready_percent = 50;
    steps(12);
    model.expect_true(model.live_count() != 0, "reset under traffic", "entries live before reset", "none");
    do_reset(3, 1);
    model.check_memory();
    step();
    model.expect_true(cycle == reset_end_cycle && write_valid && !write_ready,
                      "write in the first cycle after reset",
                      "presented and not accepted", $sformatf("valid %0d ready %0d", write_valid,
                                                              write_ready));
    step();
    model.expect_true(staged_valid, "write in the second cycle after reset", "accepted",
                      "not accepted");
    drain_all("drain after reset", 200);
    report("reset under traffic", e0, c0);
  endtask

  // Switch a directed case to RVWMO
  function automatic void rvwmo_knobs();
    directed_knobs();
    active_cfg.model = MODEL_RVWMO;
    model.tso = 0;
  endfunction

  function automatic int first_drain_of(line_addr_t line, int unsigned from);
    for (int i = from; i < drain_log.size(); i++) if (drain_log[i].line == line) return i;
    return -1;
  endfunction

  // RVWMO combines into any entry of the epoch, TSO only into the youngest
  task automatic test_rvwmo_combine();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t x = pool_line(30), y = pool_line(31);
    rvwmo_knobs();
    set_line(x, MESI_I, 1);
    set_line(y, MESI_I, 2);
    fill_delay_min = 30;
    fill_delay_max = 30;
    queue_write(x, 0, 8'hff, 64'h1010_1010_1010_1010);
    queue_write(y, 1, 8'hff, 64'h2020_2020_2020_2020);
    queue_write(x, 2, 8'h0f, 64'h3030_3030_3030_3030);
    queue_write(y, 1, 8'hf0, 64'h4040_4040_4040_4040);
    queue_write(x, 0, 8'h01, 64'h5050_5050_5050_5050);
    steps(8);
    model.expect_true(model.live_count() == 2, "RVWMO combining", "2 entries (x, y)",
                      $sformatf("%0d", model.live_count()));
    drain_all("RVWMO combine drain", 300);
    model.check_memory();
    report("RVWMO combining into older entries", e0, c0);
  endtask

  // An owned younger entry drains while an older one waits for its line
  task automatic test_rvwmo_out_of_order();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t x = pool_line(32), y = pool_line(33);
    int unsigned first = drain_log.size();
    int at_x, at_y;
    rvwmo_knobs();
    set_line(x, MESI_I, 1);
    set_line(y, MESI_M, 2);
    fill_delay_min = 40;
    fill_delay_max = 40;
    queue_write(x, 3, 8'hff, 64'h0101_0101_0101_0101);
    queue_write(y, 4, 8'hff, 64'h0202_0202_0202_0202);
    drain_all("RVWMO out-of-order drain", 300);
    at_x = first_drain_of(x, first);
    at_y = first_drain_of(y, first);
    model.expect_true(at_x >= 0 && at_y >= 0 && at_y < at_x, "RVWMO drain order",
                      "y (owned) before x (missing)", $sformatf("x at %0d, y at %0d", at_x, at_y));

    // The same under TSO keeps program order
    directed_knobs();
    set_line(x, MESI_I, 1);
    set_line(y, MESI_M, 2);
    fill_delay_min = 40;
    fill_delay_max = 40;
    first = drain_log.size();
    queue_write(x, 3, 8'hff, 64'h0303_0303_0303_0303);
    queue_write(y, 4, 8'hff, 64'h0404_0404_0404_0404);
    drain_all("TSO in-order drain", 300);
    at_x = first_drain_of(x, first);
    at_y = first_drain_of(y, first);
    model.expect_true(at_x >= 0 && at_y >= 0 && at_x < at_y, "TSO drain order", "x before y",
                      $sformatf("x at %0d, y at %0d", at_x, at_y));
    model.check_memory();
    report("RVWMO out-of-order drain, TSO in order", e0, c0);
  endtask

  // A fence keeps a younger owned entry behind an older missing one
  task automatic test_rvwmo_epoch();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t x = pool_line(34), y = pool_line(35);
    int unsigned first = drain_log.size();
    int at_x, at_y;
    rvwmo_knobs();
    set_line(x, MESI_I, 1);
    set_line(y, MESI_M, 2);
    fill_delay_min = 30;
    fill_delay_max = 30;
    queue_write(x, 5, 8'hff, 64'h0505_0505_0505_0505);
    queue_fence();
    queue_write(y, 6, 8'hff, 64'h0606_0606_0606_0606);
    queue_write(x, 5, 8'h0f, 64'h0707_0707_0707_0707);
    steps(6);
    model.expect_true(model.live_count() == 3, "epoch closed by a fence", "3 entries (x, y, x)",
                      $sformatf("%0d", model.live_count()));
    drain_all("RVWMO epoch drain", 300);
    at_x = first_drain_of(x, first);
    at_y = first_drain_of(y, first);
    model.expect_true(at_x >= 0 && at_y >= 0 && at_x < at_y, "drain across a fence",
                      "x before y", $sformatf("x at %0d, y at %0d", at_x, at_y));
    model.check_memory();
    report("RVWMO epochs at a fence", e0, c0);
  endtask

  // Four words in four banks go in one cycle, from one entry or several
  task automatic test_words_per_cycle();
    int unsigned e0 = model.errors, c0 = model.checks;
    int unsigned first = drain_log.size();
    int unsigned best = 0;
    directed_knobs();
    drain_ready_percent = 0;
    for (int i = 0; i < 4; i++) begin
      set_line(pool_line(36 + i), MESI_M, way_t'(i));
      queue_write(pool_line(36 + i), i, 8'hff, {32'(i), 32'h5eed_0000});
    end
    for (int w = 0; w < LINE_WORDS; w++) queue_write(pool_line(40), w, 8'hff, {32'(w), 32'h0a11_0000});
    set_line(pool_line(40), MESI_M, 6);
    steps(16);
    drain_ready_percent = 100;
    drain_all("words per cycle drain", 200);
    for (int i = first; i < drain_log.size(); i++) begin
      int unsigned same = 0;
      for (int j = first; j < drain_log.size(); j++) if (drain_log[j].at == drain_log[i].at) same++;
      if (same > best) best = same;
    end
    model.expect_true(best == BANKS, "words written in one cycle", $sformatf("%0d", BANKS),
                      $sformatf("%0d", best));
    model.check_memory();
    report("four words a cycle", e0, c0);
  endtask

  // A line operation waits for older stores and holds younger ones
  task automatic test_cbo();
    int unsigned e0 = model.errors, c0 = model.checks;
    line_addr_t x = pool_line(41), y = pool_line(42);
    int unsigned first = drain_log.size();
    longint cbo_at = -1;
    int at_y;
    for (int mode = 0; mode < 2; mode++) begin
      if (mode == 0) directed_knobs();
      else rvwmo_knobs();
      set_line(x, MESI_I, 1);
      set_line(y, MESI_M, 2);
      fill_delay_min = 25;
      fill_delay_max = 25;
      cbo_delay = 6;
      first = drain_log.size();
      cbo_at = -1;
      queue_write(x, 0, 8'hff, 64'h0808_0808_0808_0808);
      queue_cbo(x, mode ? CBO_FLUSH : CBO_CLEAN);
      queue_write(y, 1, 8'hff, 64'h0909_0909_0909_0909);
      for (int i = 0; i < 200 && (model.live_count() != 0 || write_queue.size() != 0 || write_pending ||
                                  staged_valid); i++) begin
        step();
        if (cbo_valid && cbo_at < 0) cbo_at = cycle;
      end
      at_y = first_drain_of(y, first);
      model.expect_true(cbo_at >= 0, "cbo_valid_o", "presented", "never");
      model.expect_true(at_y >= 0 && cbo_at >= 0 && drain_log[at_y].at > cbo_at + cbo_delay,
                        "store after a line operation", "written after cbo_done_i",
                        (at_y >= 0) ? $sformatf("written in %0d, operation from %0d", drain_log[at_y].at, cbo_at)
                                    : "never written");
    end
    model.check_memory();
    report("CBO hand-off", e0, c0);
  endtask

  // ---------------------------------------------------------------------------
  // Random runs
  // ---------------------------------------------------------------------------
  task automatic test_random(int unsigned run, int unsigned run_seed, bit reset_at_end);
    int unsigned e0 = model.errors, c0 = model.checks;
    model.reseed(run_seed);
    random_mode = 1;
    write_percent = 35 + 15 * run;
    load_percent = 60;
    drain_ready_percent = (run == 1) ? 30 : 80;
    own_ready_percent = 70;
    miss_accept_percent = 70;
    coh_delay_max = 4;
    fill_delay_min = 4;
    fill_delay_max = (run == 2) ? 60 : 24;
    fill_error_percent = 5;
    lost_percent = 3;
    noise_percent = 8;
    fence_percent = model.tso ? 0 : 4;
    for (int i = 0; i < 6; i++)
      set_line(pool_line(i), mesi_e'($urandom_range(3)), way_t'($urandom_range(7)));
    repeat (RandomCycles) step();
    if (reset_at_end) begin
      // The reset first records how far each entry drained, then memory is compared
      do_reset(2, 1);
      model.check_memory();
    end else begin
      random_mode = 0;
      drain_ready_percent = 100;
      lost_percent = 0;
      drain_all($sformatf("random run %0d drain", run));
      model.check_memory();
    end
    random_mode = 0;
    $display("[%0d] random run %0d (seed %0d): %0d writes, %0d combined, %0d entries, %0d words, %0d releases, %0d drops, fwd hit/wait/none %0d/%0d/%0d, %0d full cycles",
             cycle, run, run_seed, model.stat_writes, model.stat_combined, model.stat_entries,
             model.stat_drain_words, model.stat_releases, model.stat_drops, model.stat_fwd_hit,
             model.stat_fwd_wait, model.stat_fwd_none, model.stat_full_cycles);
    report($sformatf("random run %0d seed %0d", run, run_seed), e0, c0);
  endtask

  // ---------------------------------------------------------------------------
  // Main sequence
  // ---------------------------------------------------------------------------
  initial begin
    seed = take_seed();
    if ($value$plusargs("trace_from=%d", trace_from)) trace_to = trace_from + 400;
    model = new();
    model.seed = seed;
    active_cfg = '0;
    active_cfg.lq_limit = LQ_LIMIT_W'(LQ_DEPTH_MAX);
    active_cfg.sq_limit = SQ_LIMIT_W'(SQ_DEPTH_MAX);
    active_cfg.mshr_limit = MSHR_LIMIT_W'(MSHR_COUNT_MAX);
    active_cfg.way_enable = '1;
    directed_knobs();
    write_valid = 0;
    write_data = '0;
    drain_accept = '0;
    drain_wait = 0;
    cbo_done = 0;
    cbo_seen_at = -1;
    own_req_ready = 0;
    coh_rsp_valid = 0;
    coh_rsp = '0;
    own_miss_rsp = '0;
    fill_done = '0;
    fill_error = 0;
    line_lost = '0;
    e2 = '0;
    e3 = '0;
    $display("tb_sb: seed %0d", seed);
    do_reset(4, 0);

    test_reset_state();
    test_combine();
    test_ownership();
    test_line_lost();
    test_forwarding();
    test_full();
    test_fill_error();
    test_fill_error_same_cycle();
    test_reset_traffic();
    test_rvwmo_combine();
    test_rvwmo_out_of_order();
    test_rvwmo_epoch();
    test_words_per_cycle();
    test_cbo();
    for (int run = 0; run < RandomRuns + 1; run++) begin
      active_cfg.model = (run % 2 == 0) ? MODEL_TSO : MODEL_RVWMO;
      model.tso = active_cfg.model == MODEL_TSO;
      test_random(run, seed * 1000 + run, run == 0);
    end

    model.summary();
    $finish;
  end

endmodule
