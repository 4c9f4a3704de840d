// Data cache line ownership proof
module formal_cache_own
  import sfl_pkg::*;
#(
  parameter int unsigned NUM_WAYS = 4,
  parameter int unsigned SET = 0
) (
  input logic                           clk_i,
  input logic                           rst_ni,
  input mem_model_e                     model_i,
  input tag_t                           tag0_i,
  input tag_t                           tag1_i,
  input logic         [COH_CLIENTS-1:0] req_valid_i,
  input coh_op_e      [COH_CLIENTS-1:0] req_op_i,
  input logic         [COH_CLIENTS-1:0] req_line_i,
  input logic         [COH_CLIENTS-1:0] req_forced_i,
  input logic         [            1:0] victim_way_i,
  input drain_write_t                   drain_i,
  input drain_word_t                    amo_wr_i,
  input logic                           amo_lock_drop_i,
  input line_event_t                    sb_busy_line_i,
  input line_event_t                    amo_reserve_line_i,
  input logic                           fill_wr_valid_i,
  input logic                           fill_wr_beat_i,
  input logic         [            1:0] fill_wr_way_i,
  input logic                           install_valid_i,
  input logic                           install_line_i,
  input logic         [            1:0] install_way_i,
  input mesi_e                          install_state_i,
  input logic                           alloc_drop_i,
  input set_idx_t                       victim_set_i,
  input way_mask_t                      victim_exclude_i
);

  localparam int unsigned Lines = 2;
  localparam int unsigned Slots = 8;
  localparam int unsigned SlotW = $clog2(Slots);

  typedef logic [SlotW-1:0] slot_t;

  // Two lines of one set
  line_addr_t line_addr[Lines];

  assign line_addr[0] = {tag0_i, set_idx_t'(SET)};
  assign line_addr[1] = {tag1_i, set_idx_t'(SET)};

  function automatic logic is_line(line_addr_t line, logic select);
    return line == (select ? line_addr[1] : line_addr[0]);
  endfunction

  function automatic logic updates_state(coh_op_e op);
    return op inside {COH_SNOOP_SHARED, COH_SNOOP_INVALID, COH_EVICT};
  endfunction

  function automatic logic owned_state(mesi_e state);
    return state inside {MESI_M, MESI_E};
  endfunction

  // Ways of the set as the MSHRs allocated and installed them
  logic          [   NUM_WAYS-1:0]      tag_valid_q;
  logic          [   NUM_WAYS-1:0]      tag_line_q;
  logic          [   NUM_WAYS-1:0]      live_q;
  logic          [      Lines-1:0]      alloc_q;
  logic          [      Lines-1:0]      alloc_done_q;
  logic          [      Lines-1:0][1:0] alloc_way_q;
  logic          [      Lines-1:0]      maybe_owned_q;

  // Ownership as the store buffer and the atomics unit last saw it
  logic          [      Lines-1:0]      sb_owned_q;
  logic          [      Lines-1:0][1:0] sb_way_q;
  logic          [      Lines-1:0]      amo_owned_q;
  logic          [      Lines-1:0][1:0] amo_way_q;
  logic                                 lock_q;
  logic                                 lock_line_q;

  // Coherence requests of every client but the flush engine
  lsu_cfg_t                             active_cfg;
  logic          [COH_CLIENTS-1:0]      req_valid;
  logic          [COH_CLIENTS-1:0]      req_ready;
  coh_req_t      [COH_CLIENTS-1:0]      req;
  logic                                 rsp_valid;
  coh_rsp_t                             rsp;
  line_event_t   [ LOAD_PIPES-1:0]      line_lost;
  line_event_t   [      BANKS-1:0]      line_write;
  set_idx_t                             mshr_busy_set;
  way_mask_t                            mshr_busy_ways;
  logic          [      BANKS-1:0]      drain_accept;
  logic                                 amo_wr_ready;
  line_event_t                          amo_busy_line;
  fill_write_t                          fill_wr;
  line_install_t                        install;

  always_comb begin
    active_cfg            = '0;
    active_cfg.model      = model_i;
    active_cfg.lq_limit   = LQ_LIMIT_W'(LQ_DEPTH_MAX);
    active_cfg.sq_limit   = SQ_LIMIT_W'(SQ_DEPTH_MAX);
    active_cfg.mshr_limit = MSHR_LIMIT_W'(MSHR_COUNT_MAX);
    active_cfg.way_enable = way_mask_t'((1 << NUM_WAYS) - 1);
  end

  always_comb begin
    req_valid = req_valid_i;
    req_valid[COH_CLIENT_FLUSH] = 1'b0;
    for (int c = 0; c < COH_CLIENTS; c++) begin
      req[c]        = '0;
      req[c].op     = req_op_i[c];
      req[c].forced = req_forced_i[c] && (c == COH_CLIENT_SNOOP);
      req[c].line   = req_line_i[c] ? line_addr[1] : line_addr[0];
      req[c].set    = set_idx_t'(SET);
    end
    req[COH_CLIENT_VICTIM].by_way        = 1'b1;
    req[COH_CLIENT_VICTIM].way           = way_t'(victim_way_i);
    req[COH_CLIENT_VICTIM].new_tag_valid = 1'b1;
    req[COH_CLIENT_VICTIM].new_tag       = req_line_i[COH_CLIENT_VICTIM] ? tag1_i : tag0_i;
  end

  always_comb begin
    fill_wr       = '0;
    fill_wr.set   = set_idx_t'(SET);
    fill_wr.way   = way_t'(fill_wr_way_i);
    fill_wr.beat  = fill_wr_beat_i;
    install       = '0;
    install.set   = set_idx_t'(SET);
    install.way   = way_t'(install_way_i);
    install.tag   = install_line_i ? tag1_i : tag0_i;
    install.state = install_state_i;
    install.dirty = (install_state_i == MESI_M);
  end

  assign amo_busy_line = lock_q ?
      '{valid: 1'b1, line: line_addr[lock_line_q]}
      : amo_reserve_line_i;

  always_comb begin
    mshr_busy_ways = '0;
    if (mshr_busy_set == set_idx_t'(SET)) begin
      for (int l = 0; l < Lines; l++) begin
        if (alloc_q[l]) mshr_busy_ways[alloc_way_q[l]] = 1'b1;
      end
    end
  end

  sfl_dcache #(
    .NUM_WAYS(NUM_WAYS)
  ) u_dcache (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .active_cfg_i    (active_cfg),
    .kill_valid_i    (1'b0),
    .kill_i          ('0),
    .tag_rd_valid_i  ('0),
    .tag_rd_index_i  ('0),
    .e3_i            ('0),
    .sq_fwd_i        ('0),
    .sb_fwd_i        ('0),
    .split_data_i    ('0),
    .prefetch_write_i('0),
    .miss_valid_o    (),
    .miss_req_o      (),
    .miss_rsp_i      ('0),
    .ld_result_o     (),
    .ld_wb_valid_o   (),
    .ld_wb_o         (),
    .drain_i         (drain_i),
    .drain_accept_o  (drain_accept),
    .amo_wr_i        (amo_wr_i),
    .amo_wr_ready_o  (amo_wr_ready),
    .fill_wr_valid_i (fill_wr_valid_i),
    .fill_wr_i       (fill_wr),
    .install_valid_i (install_valid_i),
    .install_i       (install),
    .victim_set_i    (victim_set_i),
    .victim_exclude_i(victim_exclude_i),
    .victim_way_o    (),
    .victim_found_o  (),
    .snoop_urgent_i  (1'b0),
    .snoop_wait_i    ('0),
    .snoop_stop_i    ('0),
    .writing_o       (),
    .sb_busy_line_i  (sb_busy_line_i),
    .amo_busy_line_i (amo_busy_line),
    .amo_lock_i      (lock_q),
    .coh_req_valid_i (req_valid),
    .coh_req_ready_o (req_ready),
    .coh_req_i       (req),
    .coh_rsp_valid_o (rsp_valid),
    .coh_rsp_o       (rsp),
    .line_lost_o     (line_lost),
    .line_write_o    (line_write),
    .mshr_busy_set_o (mshr_busy_set),
    .mshr_busy_ways_i(mshr_busy_ways)
  );

  // Decode the writes and losses of each line in this cycle
  logic [Lines-1:0] drain_taken;
  logic [Lines-1:0] amo_taken;
  logic [Lines-1:0] written;
  logic [Lines-1:0] lost;
  logic [Lines-1:0] installed;

  always_comb begin
    drain_taken = '0;
    amo_taken   = '0;
    lost        = '0;
    installed   = '0;
    for (int l = 0; l < Lines; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (drain_i.word[b].valid && drain_accept[b] && is_line(drain_i.word[b].line, l[0])) begin
          drain_taken[l] = 1'b1;
        end
      end
      if (amo_wr_i.valid && amo_wr_ready && is_line(amo_wr_i.line, l[0])) begin
        amo_taken[l] = 1'b1;
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (line_lost[p].valid && is_line(line_lost[p].line, l[0])) lost[l] = 1'b1;
      end
      installed[l] = install_valid_i && (install_line_i == l[0]);
    end
    written = drain_taken | amo_taken;
  end

  // Keep accepted requests in answer order. The flush client, the only one
  // answered out of order, stays idle.
  logic                          accept;
  coh_client_e                   accept_client;
  logic        [COH_CLIENTS-1:0] accepts;
  logic                          accept_has_line;
  logic                          accept_line;

  assign accepts = req_valid & req_ready;
  assign accept  = |accepts;

  always_comb begin
    accept_client = COH_CLIENT_SNOOP;
    for (int c = COH_CLIENTS - 1; c >= 0; c--) begin
      if (accepts[c]) accept_client = coh_client_e'(c);
    end
    accept_has_line = 1'b1;
    accept_line     = req_line_i[accept_client];
    if (accept_client == COH_CLIENT_VICTIM) begin
      accept_has_line = tag_valid_q[victim_way_i] && live_q[victim_way_i];
      accept_line     = tag_line_q[victim_way_i];
    end
  end

  logic        [Slots-1:0]      slot_valid_q;
  coh_client_e [Slots-1:0]      slot_client_q;
  coh_op_e     [Slots-1:0]      slot_op_q;
  logic        [Slots-1:0]      slot_has_line_q;
  logic        [Slots-1:0]      slot_line_q;
  logic        [Slots-1:0][1:0] slot_way_q;
  logic        [Slots-1:0][1:0] slot_age_q;
  logic        [Slots-1:0]      slot_taken_before_q;
  logic        [Slots-1:0]      slot_written_before_q;
  logic        [Slots-1:0]      slot_stale_q;
  logic        [Slots-1:0]      slot_write_met_q;
  slot_t                        head_q;
  slot_t                        tail_q;

  // Lines answered as taken from the L1, and lines written since their
  // last install
  logic        [Lines-1:0]      taken_q;
  logic        [Lines-1:0]      taken_d;
  logic        [Lines-1:0]      written_q;
  logic        [Lines-1:0]      written_d;

  // Decode the answer at the head
  logic                         answer;
  logic                         answer_line;
  logic                         answer_usable;
  logic                         answer_takes;
  logic                         answer_write_met;

  assign answer        = rsp_valid && slot_valid_q[head_q];
  assign answer_line   = slot_line_q[head_q];
  assign answer_usable = answer && !rsp.retry && slot_has_line_q[head_q] && !slot_stale_q[head_q];

  always_comb begin
    answer_takes = 1'b0;
    case (slot_op_q[head_q])
      COH_SNOOP_INVALID: answer_takes = 1'b1;
      COH_SNOOP_SHARED:  answer_takes = 1'b1;
      COH_EVICT:         answer_takes = rsp.released;
      default:           answer_takes = 1'b0;
    endcase
    answer_write_met = slot_write_met_q[head_q] ||
                       ((slot_age_q[head_q] == 2'd1) && written[answer_line]);
  end

  always_comb begin
    taken_d   = taken_q;
    written_d = (written_q | written) & ~lost;
    for (int l = 0; l < Lines; l++) begin
      if (answer_usable && answer_takes && (answer_line == l[0])) begin
        taken_d[l]   = 1'b1;
        written_d[l] = 1'b0;
      end
      if (installed[l]) begin
        taken_d[l]   = 1'b0;
        written_d[l] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q          <= '0;
      slot_client_q         <= '0;
      slot_op_q             <= '0;
      slot_has_line_q       <= '0;
      slot_line_q           <= '0;
      slot_way_q            <= '0;
      slot_age_q            <= '0;
      slot_taken_before_q   <= '0;
      slot_written_before_q <= '0;
      slot_stale_q          <= '0;
      slot_write_met_q      <= '0;
      head_q                <= '0;
      tail_q                <= '0;
      taken_q               <= '0;
      written_q             <= '0;
    end else begin
      taken_q   <= taken_d;
      written_q <= written_d;

      // Age the slots and note what meets their lookup
      for (int s = 0; s < Slots; s++) begin
        if (slot_valid_q[s]) begin
          if (slot_age_q[s] != 2'd3) slot_age_q[s] <= slot_age_q[s] + 2'd1;
          if (slot_age_q[s] == 2'd0 && (installed[slot_line_q[s]] || lost[slot_line_q[s]])) begin
            slot_stale_q[s] <= 1'b1;
          end
          if (slot_age_q[s] inside {2'd0, 2'd1} && written[slot_line_q[s]]) begin
            slot_write_met_q[s] <= 1'b1;
          end
        end
      end

      if (answer) begin
        slot_valid_q[head_q] <= 1'b0;
        head_q               <= head_q + slot_t'(1);
      end

      // Record an accepted request with what the lookup will find
      if (accept) begin
        slot_valid_q[tail_q]          <= 1'b1;
        slot_client_q[tail_q]         <= accept_client;
        slot_op_q[tail_q]             <= req[accept_client].op;
        slot_has_line_q[tail_q]       <= accept_has_line;
        slot_line_q[tail_q]           <= accept_line;
        slot_way_q[tail_q]            <= victim_way_i;
        slot_age_q[tail_q]            <= 2'd0;
        slot_taken_before_q[tail_q]   <= taken_d[accept_line];
        slot_written_before_q[tail_q] <= written_d[accept_line];
        slot_stale_q[tail_q]          <= 1'b0;
        slot_write_met_q[tail_q]      <= 1'b0;
        tail_q                        <= tail_q + slot_t'(1);
      end
    end
  end

  // Follow the set as the MSHRs and the two write clients see it
  logic victim_ok;
  logic install_ok;
  logic victim_answer;

  assign victim_answer = answer && !rsp.retry && (slot_client_q[head_q] == COH_CLIENT_VICTIM);

  always_comb begin
    logic new_line;
    new_line = req_line_i[COH_CLIENT_VICTIM];
    victim_ok = !req_valid_i[COH_CLIENT_VICTIM] ||
                ((req_op_i[COH_CLIENT_VICTIM] == COH_EVICT) && !alloc_q[new_line] &&
                 (32'(victim_way_i) < NUM_WAYS));
    for (int l = 0; l < Lines; l++) begin
      if (req_valid_i[COH_CLIENT_VICTIM] && alloc_q[l] && (alloc_way_q[l] == victim_way_i))
        victim_ok = 1'b0;
    end
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (req_valid_i[COH_CLIENT_VICTIM] && tag_valid_q[w] && (tag_line_q[w] == new_line) && live_q[w]) begin
        victim_ok = 1'b0;
      end
    end

    install_ok = !install_valid_i || (32'(install_way_i) < NUM_WAYS && install_state_i != MESI_I);
    if (install_valid_i) begin
      if (alloc_q[install_line_i]) begin
        install_ok &= alloc_done_q[install_line_i] && (alloc_way_q[install_line_i] == install_way_i);
      end else begin
        install_ok &= tag_valid_q[install_way_i] && (tag_line_q[install_way_i] == install_line_i) &&
                      owned_state(install_state_i) && !maybe_owned_q[install_line_i] && !(
            req_valid_i[COH_CLIENT_VICTIM] && (req_line_i[COH_CLIENT_VICTIM] == install_line_i)) &&
            !(alloc_q[!install_line_i] && (alloc_way_q[!install_line_i] == install_way_i));
      end
      for (int w = 0; w < NUM_WAYS; w++) begin
        if ((2'(w) != install_way_i) && tag_valid_q[w] && (tag_line_q[w] == install_line_i) && live_q[w]) begin
          install_ok = 1'b0;
        end
      end
      // Install no line in the cycle a lookup changes it. The snoop unit holds
      // a snoop of a line being filled, and the cache asserts the rule.
      for (int s = 0; s < Slots; s++) begin
        if (slot_valid_q[s] && (slot_age_q[s] == 2'd0) && updates_state(
                slot_op_q[s]
            ) && ((slot_has_line_q[s] && (slot_line_q[s] == install_line_i)) ||
                  ((slot_client_q[s] == COH_CLIENT_VICTIM) && (slot_way_q[s] == install_way_i)))
                ) begin
          install_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q   <= '0;
      tag_line_q    <= '0;
      live_q        <= '0;
      alloc_q       <= '0;
      alloc_done_q  <= '0;
      alloc_way_q   <= '0;
      maybe_owned_q <= '0;
      sb_owned_q    <= '0;
      sb_way_q      <= '0;
      amo_owned_q   <= '0;
      amo_way_q     <= '0;
      lock_q        <= 1'b0;
      lock_line_q   <= 1'b0;
    end else begin
      // Write the tag at the victim answer
      if (answer && rsp.retry && (slot_client_q[head_q] == COH_CLIENT_VICTIM)) begin
        for (int l = 0; l < Lines; l++) begin
          if (alloc_q[l] && !alloc_done_q[l] && (alloc_way_q[l] == slot_way_q[head_q]))
            alloc_q[l] <= 1'b0;
        end
      end
      if (victim_answer) begin
        for (int l = 0; l < Lines; l++) begin
          if (alloc_q[l] && !alloc_done_q[l] && (alloc_way_q[l] == slot_way_q[head_q])) begin
            alloc_done_q[l]                 <= 1'b1;
            tag_valid_q[slot_way_q[head_q]] <= 1'b1;
            tag_line_q[slot_way_q[head_q]]  <= l[0];
          end
        end
        live_q[slot_way_q[head_q]] <= 1'b0;
      end
      for (int l = 0; l < Lines; l++) begin
        if (alloc_drop_i && alloc_q[l] && alloc_done_q[l] && !installed[l]) alloc_q[l] <= 1'b0;
      end

      // Allocate at the victim request
      if (accepts[COH_CLIENT_VICTIM]) begin
        alloc_q[req_line_i[COH_CLIENT_VICTIM]]      <= 1'b1;
        alloc_done_q[req_line_i[COH_CLIENT_VICTIM]] <= 1'b0;
        alloc_way_q[req_line_i[COH_CLIENT_VICTIM]]  <= victim_way_i;
      end

      // Take a line out at an answer that took it, unless an install met it
      if (answer_usable && answer_takes) begin
        maybe_owned_q[answer_line] <= 1'b0;
        if (slot_op_q[head_q] != COH_SNOOP_SHARED) begin
          for (int w = 0; w < NUM_WAYS; w++) begin
            if (tag_valid_q[w] && (tag_line_q[w] == answer_line)) live_q[w] <= 1'b0;
          end
        end
      end

      // Install a filled or upgraded line
      if (install_valid_i) begin
        live_q[install_way_i]         <= 1'b1;
        alloc_q[install_line_i]       <= 1'b0;
        alloc_done_q[install_line_i]  <= 1'b0;
        maybe_owned_q[install_line_i] <= owned_state(install_state_i);
      end

      // See ownership answers, lose them on line_lost
      for (int l = 0; l < Lines; l++) begin
        if (answer && !rsp.retry && (slot_line_q[head_q] == l[0]) && owned_state(rsp.state)) begin
          if (slot_client_q[head_q] == COH_CLIENT_SB && slot_op_q[head_q] == COH_OWN_CHECK) begin
            sb_owned_q[l] <= 1'b1;
            sb_way_q[l]   <= 2'(rsp.way);
          end
          if (slot_client_q[head_q] == COH_CLIENT_AMO && slot_op_q[head_q] == COH_ATOMIC) begin
            amo_owned_q[l] <= 1'b1;
            amo_way_q[l]   <= 2'(rsp.way);
          end
        end
        if (lost[l]) begin
          sb_owned_q[l]  <= 1'b0;
          amo_owned_q[l] <= 1'b0;
        end
      end

      // Hold the line lock from the atomic request until its write
      if (accepts[COH_CLIENT_AMO] && (req_op_i[COH_CLIENT_AMO] == COH_ATOMIC)) begin
        lock_q      <= 1'b1;
        lock_line_q <= req_line_i[COH_CLIENT_AMO];
      end else if ((amo_wr_i.valid && amo_wr_ready) || amo_lock_drop_i) begin
        lock_q <= 1'b0;
      end
    end
  end

  // Present drain words and atomic writes only for lines their unit owns
  logic drain_ok;
  logic amo_ok;

  always_comb begin
    drain_ok = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if (drain_i.word[b].valid) begin
        logic owner_line;
        owner_line = is_line(drain_i.word[b].line, 1'b1);
        if (!(is_line(drain_i.word[b].line, 1'b0) || owner_line)) drain_ok = 1'b0;
        if (!sb_owned_q[owner_line] || (2'(drain_i.word[b].way) != sb_way_q[owner_line]))
          drain_ok = 1'b0;
        if (32'(drain_i.word[b].word[BANK_W-1:0]) != b) drain_ok = 1'b0;
        if (32'(drain_i.word[b].way) >= NUM_WAYS) drain_ok = 1'b0;
        if (drain_i.word[b].mask == '0) drain_ok = 1'b0;
      end
      for (int c = 0; c < BANKS; c++) begin
        if (drain_i.word[b].valid && drain_i.word[c].valid && (drain_i.word[b].rank == drain_i.word[c].rank) &&
            (drain_i.word[b].line != drain_i.word[c].line)) begin
          drain_ok = 1'b0;
        end
      end
    end
    amo_ok = !amo_wr_i.valid ||
        (lock_q && is_line(amo_wr_i.line, lock_line_q) && amo_owned_q[lock_line_q] &&
         (2'(amo_wr_i.way) == amo_way_q[lock_line_q]) && (amo_wr_i.mask == '1));
  end

  // Write fill beats only into a way allocated and not yet installed
  logic fill_ok;

  always_comb begin
    fill_ok = !fill_wr_valid_i;
    for (int l = 0; l < Lines; l++) begin
      if (alloc_q[l] && alloc_done_q[l] && (alloc_way_q[l] == fill_wr_way_i)) fill_ok = 1'b1;
    end
  end

  // Follow the store buffer entry that has begun to write and not finished,
  // and the words of it that were refused
  logic                         open_q;
  logic                         open_line_q;
  logic        [      1:0]      open_rank_q;
  drain_word_t [BANKS-1:0]      refused_q;
  logic                         open_d;
  logic                         open_line_d;
  logic        [      1:0]      open_rank_d;
  logic        [Lines-1:0]      line_offered;
  logic        [Lines-1:0]      line_any;
  logic        [Lines-1:0]      line_whole;
  logic        [Lines-1:0]      line_last;
  logic        [Lines-1:0][1:0] line_rank;

  always_comb begin
    line_offered = '0;
    line_any     = '0;
    line_whole   = '1;
    line_last    = '0;
    line_rank    = '0;
    for (int l = 0; l < Lines; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (drain_i.word[b].valid && is_line(drain_i.word[b].line, l[0])) begin
          line_offered[l] = 1'b1;
          line_rank[l]    = drain_i.word[b].rank;
          if (drain_accept[b]) line_any[l] = 1'b1;
          else line_whole[l] = 1'b0;
          if (drain_i.word[b].last) line_last[l] = 1'b1;
        end
      end
    end

    open_d      = open_q && !(line_any[open_line_q] && line_whole[open_line_q] && line_last[open_line_q]);
    open_line_d = open_line_q;
    open_rank_d = open_rank_q;
    for (int l = 0; l < Lines; l++) begin
      if (line_any[l] && !(line_whole[l] && line_last[l])) begin
        open_d      = 1'b1;
        open_line_d = l[0];
        open_rank_d = line_rank[l];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q      <= 1'b0;
      open_line_q <= 1'b0;
      open_rank_q <= '0;
      refused_q   <= '0;
    end else begin
      open_q      <= open_d;
      open_line_q <= open_line_d;
      open_rank_q <= open_rank_d;
      for (int b = 0; b < BANKS; b++) begin
        refused_q[b] <= (open_d && drain_i.word[b].valid && !drain_accept[b] &&
                         is_line(drain_i.word[b].line, open_line_d)) ? drain_i.word[b] : '0;
      end
    end
  end

  // Keep the store buffer to its drain rules. The entry that has begun to
  // write is the busy line, offers its words in every cycle at the lowest
  // rank, and presents a refused word again in the next cycle. Otherwise the
  // first entry offered is the busy line. The buffer offers nothing while an
  // AMO, LR or SC asks for its line or holds it.
  logic entry_ok;

  always_comb begin
    entry_ok = 1'b1;
    if ((lock_q || (req_valid_i[COH_CLIENT_AMO] && (req_op_i[COH_CLIENT_AMO] == COH_ATOMIC))) &&
        (open_q || (line_offered != '0))) begin
      entry_ok = 1'b0;
    end
    if (open_q) begin
      if (!(sb_busy_line_i.valid && is_line(sb_busy_line_i.line, open_line_q))) entry_ok = 1'b0;
      if (sb_owned_q[open_line_q] && !line_offered[open_line_q]) entry_ok = 1'b0;
    end
    for (int b = 0; b < BANKS; b++) begin
      logic       open_word;
      logic [1:0] rank;
      open_word = is_line(drain_i.word[b].line, open_line_q);
      rank      = drain_i.word[b].rank;
      if (drain_i.word[b].valid && open_q && (open_word ? (rank != open_rank_q) : (rank <= open_rank_q))) begin
        entry_ok = 1'b0;
      end
      if (drain_i.word[b].valid && !open_q && (rank == 2'd0) &&
          !(sb_busy_line_i.valid && (sb_busy_line_i.line == drain_i.word[b].line))) begin
        entry_ok = 1'b0;
      end
      if (refused_q[b].valid && sb_owned_q[open_line_q] &&
          !(drain_i.word[b].valid && (drain_i.word[b].line == refused_q[b].line) &&
            (drain_i.word[b].way == refused_q[b].way) && (drain_i.word[b].word == refused_q[b].word) &&
            (rank == refused_q[b].rank) && (drain_i.word[b].data == refused_q[b].data) &&
            (drain_i.word[b].mask == refused_q[b].mask))) begin
        entry_ok = 1'b0;
      end
    end
  end

  // Hold a refused request and a refused atomic write
  coh_req_t    [COH_CLIENTS-1:0] req_q;
  logic        [COH_CLIENTS-1:0] req_valid_q;
  logic        [COH_CLIENTS-1:0] req_ready_q;
  drain_word_t                   amo_wr_q;
  logic                          amo_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q       <= '0;
      req_valid_q <= '0;
      req_ready_q <= '0;
      amo_wr_q    <= '0;
      amo_ready_q <= 1'b0;
    end else begin
      req_q       <= req;
      req_valid_q <= req_valid;
      req_ready_q <= req_ready;
      amo_wr_q    <= amo_wr_i;
      amo_ready_q <= amo_wr_ready;
    end
  end

  logic requests_held;

  always_comb begin
    requests_held = 1'b1;
    for (int c = 0; c < COH_CLIENTS; c++) begin
      if (req_valid_q[c] && !req_ready_q[c] && !(req_valid[c] && (req[c] == req_q[c])))
        requests_held = 1'b0;
    end
    if (amo_wr_q.valid && !amo_ready_q && !(amo_wr_i == amo_wr_q)) requests_held = 1'b0;
  end

  logic clients_ok;

  assign clients_ok =
      (!req_valid_i[COH_CLIENT_SNOOP] || req_op_i[COH_CLIENT_SNOOP] inside {COH_SNOOP_SHARED, COH_SNOOP_INVALID}) &&
      (!req_valid_i[COH_CLIENT_SB] || (req_op_i[COH_CLIENT_SB] == COH_OWN_CHECK)) &&
      (!req_valid_i[COH_CLIENT_AMO] || req_op_i[COH_CLIENT_AMO] inside {COH_ATOMIC, COH_LOOKUP, COH_EVICT}) &&
      (!req_valid_i[COH_CLIENT_AMO] || !lock_q) &&
      fill_ok &&
      victim_ok && install_ok && drain_ok && entry_ok && amo_ok;

  // Check the state found after a take, the writes around a take, and the
  // state after a write
  logic found_owned_after_take;
  logic write_at_take;
  logic write_after_take;
  logic written_not_modified;
  logic write_not_owned;
  logic accepts_one;
  logic slots_room;
  logic answer_in_order;

  assign answer_in_order = !rsp_valid || (slot_valid_q[head_q] && (rsp.client == slot_client_q[head_q]));

  assign accepts_one = ((accepts & (accepts - 1'b1)) == '0);
  assign slots_room = !accept || (tail_q + slot_t'(1) != head_q);

  assign found_owned_after_take = answer_usable && slot_taken_before_q[head_q] && owned_state(
      rsp.state
  );
  assign write_at_take = answer_usable && answer_takes && owned_state(
      rsp.state
  ) && answer_write_met;
  assign written_not_modified   = answer_usable && slot_written_before_q[head_q] && (rsp.state != MESI_M);

  always_comb begin
    write_after_take = 1'b0;
    write_not_owned  = 1'b0;
    for (int l = 0; l < Lines; l++) begin
      if (written[l] && taken_q[l]) write_after_take = 1'b1;
      if (drain_taken[l] && !sb_owned_q[l]) write_not_owned = 1'b1;
      if (amo_taken[l] && !amo_owned_q[l]) write_not_owned = 1'b1;
    end
  end

`ifdef FORMAL
  // Start in reset, keep the lines and the mode, and keep the clients to
  // their contracts
  logic       started_q = 1'b0;
  mem_model_e model_q;
  tag_t       tag0_q;
  tag_t       tag1_q;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    model_q   <= model_i;
    tag0_q    <= tag0_i;
    tag1_q    <= tag1_i;
  end
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) tag0_i != tag1_i);
  assume property (@(posedge clk_i) !started_q || (model_i == model_q && tag0_i == tag0_q && tag1_i == tag1_q));
  assume property (@(posedge clk_i) !rst_ni || (clients_ok && requests_held));

  // Check the found state, the writes and the state they leave
  assert property (@(posedge clk_i) !rst_ni || !found_owned_after_take);
  assert property (@(posedge clk_i) !rst_ni || !write_at_take);
  assert property (@(posedge clk_i) !rst_ni || !write_after_take);
  assert property (@(posedge clk_i) !rst_ni || !written_not_modified);
  assert property (@(posedge clk_i) !rst_ni || !write_not_owned);
  assert property (@(posedge clk_i) !rst_ni || (accepts_one && slots_room));
  assert property (@(posedge clk_i) !rst_ni || answer_in_order);

  // Reach a drain write. The later cases lie past the proof's depth and are
  // counted in simulation.
  cover property (@(posedge clk_i) rst_ni && |drain_taken);
`else
  m_clients :
  assume property (@(posedge clk_i) disable iff (!rst_ni) clients_ok && requests_held);

  a_no_owned_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !found_owned_after_take);
  a_no_write_at_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_at_take);
  a_no_write_after_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_after_take);
  a_written_modified :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !written_not_modified);
  a_write_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_not_owned);
  a_one_accept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accepts_one && slots_room);
  a_answer_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_in_order);
`endif

endmodule
