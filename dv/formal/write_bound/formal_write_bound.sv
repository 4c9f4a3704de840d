// Write under way and forced lookup bound of the data cache
module formal_write_bound
  import sfl_pkg::*;
#(
  parameter int unsigned NUM_WAYS = 4,
  parameter int unsigned SECOND_WAY = 1
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input mem_model_e                  model_i,
  // Store buffer
  input logic                        entry_new_i,
  input logic                        entry_line_i,
  input logic       [LINE_WORDS-1:0] entry_word_i,
  input logic       [LINE_WORDS-1:0] entry_full_i,
  input logic                        entry_offer_i,
  input logic                        drain_urgent_i,
  // Loads
  input logic       [LOAD_PIPES-1:0] tag_read_i,
  input pipe_e3_t   [LOAD_PIPES-1:0] e3_i,
  input logic       [LOAD_PIPES-1:0] load_line_i,
  // Fill beats and installs
  input logic                        fill_start_i,
  input logic       [           1:0] fill_way_i,
  input logic                        holdoff_start_i,
  input logic                        holdoff_end_i,
  input logic                        victim_new_i,
  input logic                        victim_line_i,
  input logic                        install_valid_i,
  input logic                        install_line_i,
  input mesi_e                       install_state_i,
  // Coherence requests
  input logic                        snoop_new_i,
  input logic                        snoop_invalid_i,
  input logic                        snoop_line_i,
  input logic                        snoop_spend_i,
  input logic                        snoop_again_i,
  input logic                        check_new_i,
  input logic                        check_line_i,
  input logic                        atomic_new_i,
  input coh_op_e                     atomic_op_i,
  input logic                        atomic_line_i,
  input logic                        lock_end_i
);

  localparam int unsigned Lines = 2;
  localparam int unsigned WordIdxW = $clog2(LINE_WORDS);
  localparam int unsigned GroupW = $clog2(NUM_WAYS);
  localparam int unsigned CountW = 3;
  localparam logic [CountW-1:0] CountMax = '1;

  // Cycle in which a write under way is over, counted from its first word
  // without the cycles of fill beats, and from the start of a response
  // hold-off. Its words take at most the 4 cycles after the first.
  localparam int unsigned WriteCycles = 5;
  localparam int unsigned HoldoffWriteEnd = 6;

  // Two lines of set 0. Line 0 is installed only in way 0 and line 1 only in
  // SECOND_WAY, so a line never sits in two ways. With SECOND_WAY at
  // NUM_WAYS/2 the two lines share the macro group of words 0 to 3 of line 0,
  // and at an even way count the other group as well.
  function automatic line_addr_t line_of(logic pick);
    return {tag_t'(pick), set_idx_t'(0)};
  endfunction

  function automatic way_t way_of(logic pick);
    return pick ? way_t'(SECOND_WAY) : way_t'(0);
  endfunction

  function automatic logic way_used(int way);
    return (way == 0) || (way == int'(SECOND_WAY));
  endfunction

  function automatic logic pick_of(line_addr_t line);
    return line[SET_W];
  endfunction

  // Name the macro group of a half line. Words 4 to 7 of way v sit in group
  // v + NUM_WAYS - NUM_WAYS/2, wrapped below NUM_WAYS.
  function automatic logic [GroupW-1:0] group_of(way_t way, logic half);
    logic [WAY_W:0] turned;
    turned = {1'b0, way} + (half ? (WAY_W + 1)'(NUM_WAYS - NUM_WAYS / 2) : '0);
    if (turned >= (WAY_W + 1)'(NUM_WAYS)) turned = turned - (WAY_W + 1)'(NUM_WAYS);
    return turned[GroupW-1:0];
  endfunction

  lsu_cfg_t                      active_cfg;
  logic        [            3:0] way_live_q;
  logic                          victim_req_q;
  logic                          victim_wait_q;
  logic                          victim_line_q;
  logic        [            1:0] alloc_q;
  logic                          install_ok;
  logic                          snoop_empties;
  logic                          rsp_valid;
  coh_rsp_t                      rsp;
  line_event_t [WRITE_KINDS-1:0] writing;
  line_event_t [ LOAD_PIPES-1:0] line_lost;

  always_comb begin
    active_cfg            = '0;
    active_cfg.model      = model_i;
    active_cfg.lq_limit   = LQ_LIMIT_W'(LQ_DEPTH_MAX);
    active_cfg.sq_limit   = SQ_LIMIT_W'(SQ_DEPTH_MAX);
    active_cfg.mshr_limit = MSHR_LIMIT_W'(MSHR_COUNT_MAX);
    active_cfg.way_enable = way_mask_t'((1 << NUM_WAYS) - 1);
  end

  // ---------------------------------------------------------------------------
  // Store buffer: two entries, the older offered as rank 0 and the younger as
  // rank 1 behind it
  // ---------------------------------------------------------------------------
  logic                          entry_valid_q;
  logic                          entry_line_q;
  way_t                          entry_way_q;
  logic         [LINE_WORDS-1:0] entry_left_q;
  logic         [LINE_WORDS-1:0] entry_full_q;
  logic                          entry_started_q;
  logic                          next_valid_q;
  logic                          next_line_q;
  way_t                          next_way_q;
  logic         [LINE_WORDS-1:0] next_left_q;
  logic         [LINE_WORDS-1:0] next_full_q;
  logic                          lock_q;
  logic                          lock_line_q;
  logic                          atomic_req_q;
  logic                          atomic_wait_q;
  logic                          atomic_busy;
  logic                          atomic_start;

  drain_write_t                  drain;
  logic         [     BANKS-1:0] drain_accept;
  logic                          offer;
  logic         [     BANKS-1:0] offer_row;
  logic         [     BANKS-1:0] offer_bank;
  logic                          offer_last;
  logic                          next_offer;
  logic         [     BANKS-1:0] next_row;
  logic         [     BANKS-1:0] next_bank;
  logic                          next_last;

  // Start an entry only on a line that the last ownership check found in E
  // or M and that was not lost since
  logic         [     Lines-1:0] owned_q;

  // Offer every word left, the lowest row of each bank first, while the
  // line is owned. An entry that has written a word is offered in every
  // cycle. The younger entry follows only an older one that fits whole, on
  // the banks that the older one leaves free, and under RVWMO only when it
  // fits whole itself.
  assign offer = entry_valid_q && owned_q[entry_line_q] && (entry_started_q || entry_offer_i);

  always_comb begin
    offer_last = 1'b1;
    next_last  = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      offer_bank[bank] = entry_left_q[bank] || entry_left_q[bank+BANKS];
      offer_row[bank]  = !entry_left_q[bank];
      next_bank[bank]  = (next_left_q[bank] || next_left_q[bank+BANKS]) && !offer_bank[bank];
      next_row[bank]   = !next_left_q[bank];
      if (entry_left_q[bank] && entry_left_q[bank+BANKS]) offer_last = 1'b0;
      if (next_left_q[bank] && next_left_q[bank+BANKS]) next_last = 1'b0;
      if ((next_left_q[bank] || next_left_q[bank+BANKS]) && offer_bank[bank]) next_last = 1'b0;
    end
  end

  assign next_offer = offer && offer_last && next_valid_q && owned_q[next_line_q]
                      && ((model_i == MODEL_TSO) || next_last);

  always_comb begin
    drain          = '0;
    drain.urgent   = drain_urgent_i;
    drain.in_order = (model_i == MODEL_TSO);
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [WordIdxW-1:0] word;
      if (offer_bank[bank]) begin
        word = {offer_row[bank], bank_idx_t'(bank)};
        drain.word[bank].valid = offer;
        drain.word[bank].line = line_of(entry_line_q);
        drain.word[bank].way = entry_way_q;
        drain.word[bank].rank = '0;
        drain.word[bank].last = offer_last;
        drain.word[bank].mask = entry_full_q[word] ? '1 : byte_mask_t'(1);
      end else begin
        word = {next_row[bank], bank_idx_t'(bank)};
        drain.word[bank].valid = next_offer && next_bank[bank];
        drain.word[bank].line = line_of(next_line_q);
        drain.word[bank].way = next_way_q;
        drain.word[bank].rank = 2'd1;
        drain.word[bank].last = next_last;
        drain.word[bank].mask = next_full_q[word] ? '1 : byte_mask_t'(1);
      end
      drain.word[bank].word = word;
      drain.word[bank].data = '0;
    end
  end

  logic [LINE_WORDS-1:0] words_taken;
  logic [LINE_WORDS-1:0] next_taken;
  logic                  entry_done;
  logic                  next_done;
  logic                  next_starts;
  logic                  next_first;
  logic [     Lines-1:0] check_owned;
  logic [     Lines-1:0] lost;

  always_comb begin
    check_owned = '0;
    lost        = '0;
    for (int l = 0; l < Lines; l++) begin
      check_owned[l] = rsp_valid && (rsp.client == COH_CLIENT_SB) && !rsp.retry && rsp.hit
                       && (rsp.state inside {MESI_E, MESI_M}) && (rsp.line == line_of(l[0]));
      lost[l] = line_lost[0].valid && (line_lost[0].line == line_of(l[0]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) owned_q <= '0;
    else owned_q <= (owned_q | check_owned) & ~lost;
  end

  always_comb begin
    words_taken = '0;
    next_taken  = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (drain.word[bank].valid && drain_accept[bank]) begin
        if (drain.word[bank].rank == '0) words_taken[drain.word[bank].word] = 1'b1;
        else next_taken[drain.word[bank].word] = 1'b1;
      end
    end
  end

  assign entry_done  = entry_valid_q && ((entry_left_q & ~words_taken) == '0);
  assign next_done   = next_valid_q && ((next_left_q & ~next_taken) == '0);
  assign next_starts = (next_taken != '0) && !next_done;
  assign next_first  = (next_taken != '0) && entry_done;

  // Move the younger entry up when the older one is done. A new entry takes
  // the first free slot in any other cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q   <= 1'b0;
      entry_line_q    <= 1'b0;
      entry_way_q     <= '0;
      entry_left_q    <= '0;
      entry_full_q    <= '0;
      entry_started_q <= 1'b0;
      next_valid_q    <= 1'b0;
      next_line_q     <= 1'b0;
      next_way_q      <= '0;
      next_left_q     <= '0;
      next_full_q     <= '0;
    end else if (entry_done) begin
      entry_valid_q   <= next_valid_q && !next_done;
      entry_line_q    <= next_line_q;
      entry_way_q     <= next_way_q;
      entry_left_q    <= next_left_q & ~next_taken;
      entry_full_q    <= next_full_q;
      entry_started_q <= next_starts;
      next_valid_q    <= 1'b0;
    end else if (entry_valid_q) begin
      entry_left_q <= entry_left_q & ~words_taken;
      if (words_taken != '0) entry_started_q <= 1'b1;
      next_left_q <= next_left_q & ~next_taken;
      if (next_done) begin
        next_valid_q <= 1'b0;
      end else if (!next_valid_q && entry_new_i && (entry_word_i != '0) && !atomic_busy
                   && owned_q[entry_line_i]) begin
        next_valid_q <= 1'b1;
        next_line_q  <= entry_line_i;
        next_way_q   <= way_of(entry_line_i);
        next_left_q  <= entry_word_i;
        next_full_q  <= entry_full_i;
      end
    end else if (entry_new_i && (entry_word_i != '0) && !atomic_busy && !atomic_start
                 && owned_q[entry_line_i]) begin
      entry_valid_q <= 1'b1;
      entry_line_q  <= entry_line_i;
      entry_way_q   <= way_of(entry_line_i);
      entry_left_q  <= entry_word_i;
      entry_full_q  <= entry_full_i;
    end
  end

  // ---------------------------------------------------------------------------
  // Fill beats: two in a row, none accepted while the channel is held off
  // ---------------------------------------------------------------------------
  logic        holdoff_q;
  logic        accept_first;
  logic        accept_second_q;
  logic        write_first_q;
  logic        write_second_q;
  way_t        fill_way_q;
  logic        fill_valid;
  fill_write_t fill_wr;
  logic        holdoff_next;

  // Accept a first beat only while the channel is open and only for a way
  // that holds no line, and the second beat in the next cycle. Each beat is written in the cycle after it is
  // accepted.
  assign accept_first = fill_start_i && !holdoff_q && !accept_second_q
                        && (32'(fill_way_i) < NUM_WAYS) && !way_live_q[fill_way_i]
                        && !(install_ok && (way_t'(fill_way_i) == way_of(install_line_i)));
  assign fill_valid = write_first_q || write_second_q;

  always_comb begin
    fill_wr      = '0;
    fill_wr.set  = '0;
    fill_wr.way  = fill_way_q;
    fill_wr.beat = write_second_q;
  end

  // The channel is never held off in the cycle after a first beat
  assign holdoff_next = holdoff_q ? !holdoff_end_i : (holdoff_start_i && !accept_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holdoff_q       <= 1'b0;
      accept_second_q <= 1'b0;
      write_first_q   <= 1'b0;
      write_second_q  <= 1'b0;
      fill_way_q      <= '0;
    end else begin
      holdoff_q       <= holdoff_next;
      accept_second_q <= accept_first;
      write_first_q   <= accept_first;
      write_second_q  <= accept_second_q;
      if (accept_first) fill_way_q <= way_t'(fill_way_i);
    end
  end

  // ---------------------------------------------------------------------------
  // Coherence clients
  // ---------------------------------------------------------------------------
  logic        [COH_CLIENTS-1:0] req_valid;
  logic        [COH_CLIENTS-1:0] req_ready;
  coh_req_t    [COH_CLIENTS-1:0] req;
  line_event_t [  SNOOP_MAX-1:0] snoop_wait;
  line_event_t [  SNOOP_MAX-1:0] snoop_stop;
  logic                          snoop_urgent;

  // One snoop at a time. Its lookup is forced once the budget is spent, and
  // a forced lookup sent back is presented again only once no write under
  // way of its line is reported.
  logic                          snoop_valid_q;
  logic                          snoop_line_q;
  logic                          snoop_invalid_q;
  logic                          snoop_spent_q;
  logic                          snoop_req_q;
  logic                          snoop_flight_q;
  logic                          snoop_forced_q;
  logic                          snoop_back_q;
  logic                          snoop_line_writing;

  always_comb begin
    snoop_line_writing = 1'b0;
    for (int k = 0; k < WRITE_KINDS; k++) begin
      if (writing[k].valid && (writing[k].line == line_of(snoop_line_q))) snoop_line_writing = 1'b1;
    end
  end

  // Ownership checks and atomics lookups, held until taken. An atomics
  // lookup is made only with the store buffer empty, and no store buffer
  // entry starts from its request until its line lock ends.
  logic check_req_q;
  logic check_line_q;
  logic atomic_line_q;
  coh_op_e atomic_op_q;

  always_comb begin
    req_valid                            = '0;
    req                                  = '0;
    req_valid[COH_CLIENT_SNOOP]          = snoop_req_q;
    req[COH_CLIENT_SNOOP].op             = snoop_invalid_q ? COH_SNOOP_INVALID : COH_SNOOP_SHARED;
    req[COH_CLIENT_SNOOP].forced         = snoop_spent_q;
    req[COH_CLIENT_SNOOP].line           = line_of(snoop_line_q);
    req[COH_CLIENT_SNOOP].set            = '0;
    req_valid[COH_CLIENT_SB]             = check_req_q;
    req[COH_CLIENT_SB].op                = COH_OWN_CHECK;
    req[COH_CLIENT_SB].line              = line_of(check_line_q);
    req_valid[COH_CLIENT_VICTIM]         = victim_req_q;
    req[COH_CLIENT_VICTIM].op            = COH_EVICT;
    req[COH_CLIENT_VICTIM].line          = line_of(victim_line_q);
    req[COH_CLIENT_VICTIM].by_way        = 1'b1;
    req[COH_CLIENT_VICTIM].way           = way_of(victim_line_q);
    req[COH_CLIENT_VICTIM].new_tag_valid = 1'b1;
    req[COH_CLIENT_VICTIM].new_tag       = tag_t'(victim_line_q);
    req_valid[COH_CLIENT_AMO]            = atomic_req_q;
    req[COH_CLIENT_AMO].op               = atomic_op_q;
    req[COH_CLIENT_AMO].line             = line_of(atomic_line_q);
  end

  // The sequencer stops new entries and keeps the port for snoops from the
  // cycle before the budget is spent
  always_comb begin
    snoop_wait          = '0;
    snoop_stop          = '0;
    snoop_wait[0].valid = snoop_valid_q;
    snoop_wait[0].line  = line_of(snoop_line_q);
    snoop_stop[0].valid = snoop_valid_q && (snoop_spent_q || snoop_spend_i);
    snoop_stop[0].line  = line_of(snoop_line_q);
  end

  assign snoop_urgent = snoop_valid_q && (snoop_spent_q || snoop_spend_i);

  // Answers come back in request order, so the next snoop answer belongs to
  // the snoop in flight
  logic snoop_answer;
  logic snoop_answer_retry;
  logic forced_back;
  logic lock_start;

  assign snoop_answer = rsp_valid && (rsp.client == COH_CLIENT_SNOOP);
  assign snoop_answer_retry = snoop_answer && rsp.retry;
  assign forced_back = snoop_answer_retry && snoop_forced_q;
  assign atomic_busy = atomic_req_q || atomic_wait_q || lock_q;
  assign atomic_start       = atomic_new_i && !entry_valid_q && !atomic_busy
                              && (atomic_op_i inside {COH_ATOMIC, COH_LOOKUP});
  assign lock_start         = rsp_valid && (rsp.client == COH_CLIENT_AMO) && !rsp.retry
                              && (rsp.state inside {MESI_E, MESI_M}) && !lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_valid_q   <= 1'b0;
      snoop_line_q    <= 1'b0;
      snoop_invalid_q <= 1'b0;
      snoop_spent_q   <= 1'b0;
      snoop_req_q     <= 1'b0;
      snoop_flight_q  <= 1'b0;
      snoop_forced_q  <= 1'b0;
      snoop_back_q    <= 1'b0;
      check_req_q     <= 1'b0;
      check_line_q    <= 1'b0;
      atomic_req_q    <= 1'b0;
      atomic_wait_q   <= 1'b0;
      atomic_line_q   <= 1'b0;
      atomic_op_q     <= COH_ATOMIC;
      lock_q          <= 1'b0;
      lock_line_q     <= 1'b0;
    end else begin
      // Snoop
      if (snoop_valid_q && snoop_spend_i) snoop_spent_q <= 1'b1;
      if (req_valid[COH_CLIENT_SNOOP] && req_ready[COH_CLIENT_SNOOP]) begin
        snoop_req_q    <= 1'b0;
        snoop_flight_q <= 1'b1;
        snoop_forced_q <= snoop_spent_q;
      end
      if (snoop_answer) begin
        snoop_flight_q <= 1'b0;
        if (!rsp.retry) begin
          snoop_valid_q <= 1'b0;
          snoop_spent_q <= 1'b0;
        end else if (snoop_forced_q) begin
          snoop_back_q <= 1'b1;
        end else if (snoop_again_i) begin
          snoop_req_q <= 1'b1;
        end
      end
      if (snoop_valid_q && !snoop_req_q && !snoop_flight_q && !snoop_answer) begin
        if (snoop_back_q ? !snoop_line_writing : snoop_again_i) begin
          snoop_req_q  <= 1'b1;
          snoop_back_q <= 1'b0;
        end
      end
      if (!snoop_valid_q && snoop_new_i) begin
        snoop_valid_q   <= 1'b1;
        snoop_line_q    <= snoop_line_i;
        snoop_invalid_q <= snoop_invalid_i;
        snoop_spent_q   <= 1'b0;
        snoop_req_q     <= 1'b1;
        snoop_back_q    <= 1'b0;
      end

      // Ownership checks
      if (check_req_q && req_ready[COH_CLIENT_SB]) check_req_q <= 1'b0;
      else if (!check_req_q && check_new_i) begin
        check_req_q  <= 1'b1;
        check_line_q <= check_line_i;
      end

      // Atomics lookups, only with the store buffer empty and no lock held
      if (rsp_valid && (rsp.client == COH_CLIENT_AMO)) atomic_wait_q <= 1'b0;
      if (atomic_req_q && req_ready[COH_CLIENT_AMO]) begin
        atomic_req_q  <= 1'b0;
        atomic_wait_q <= 1'b1;
      end else if (atomic_start) begin
        atomic_req_q  <= 1'b1;
        atomic_line_q <= atomic_line_i;
        atomic_op_q   <= atomic_op_i;
      end

      // Line lock from an owned atomics answer until the word is written
      if (lock_start && (atomic_op_q == COH_ATOMIC)) begin
        lock_q      <= 1'b1;
        lock_line_q <= pick_of(rsp.line);
      end else if (lock_q && lock_end_i) begin
        lock_q <= 1'b0;
      end
    end
  end

  line_event_t amo_busy_line;

  assign amo_busy_line = '{valid: lock_q, line: line_of(lock_line_q)};

  // Allocate a way for a line as the MSHRs do: an eviction by way writes
  // the line's tag into the empty way of that line, and the install
  // follows. Fill beats go only into a way that holds no line. Install a
  // line only while the store buffer neither owns it nor offers its words
  // and no lookup is under way.

  assign install_ok = install_valid_i && alloc_q[install_line_i] && !owned_q[install_line_i]
                      && !(offer && (entry_line_q == install_line_i))
                      && !(next_offer && (next_line_q == install_line_i))
                      && !u_dcache.coh_lookup_active
                      && !((accept_second_q || write_first_q || write_second_q)
                           && (fill_way_q == way_of(install_line_i)));
  assign snoop_empties = snoop_answer && !rsp.retry && rsp.hit && snoop_invalid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      way_live_q    <= '0;
      victim_req_q  <= 1'b0;
      victim_wait_q <= 1'b0;
      victim_line_q <= 1'b0;
      alloc_q       <= '0;
    end else begin
      if (victim_req_q && req_ready[COH_CLIENT_VICTIM]) begin
        victim_req_q  <= 1'b0;
        victim_wait_q <= 1'b1;
      end else if (!victim_req_q && !victim_wait_q && victim_new_i && !way_live_q[way_of(victim_line_i)]
                   && !alloc_q[victim_line_i]) begin
        victim_req_q  <= 1'b1;
        victim_line_q <= victim_line_i;
      end
      if (rsp_valid && (rsp.client == COH_CLIENT_VICTIM)) begin
        victim_wait_q <= 1'b0;
        if (!rsp.retry) alloc_q[victim_line_q] <= 1'b1;
        else victim_req_q <= 1'b1;
      end
      if (snoop_empties) way_live_q[way_of(pick_of(rsp.line))] <= 1'b0;
      if (install_ok) begin
        way_live_q[way_of(install_line_i)] <= 1'b1;
        alloc_q[install_line_i]    <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  pipe_e3_t      [  LOAD_PIPES:0]                e3;
  line_install_t                                 install;
  line_event_t   [     BANKS-1:0]                line_write;
  set_idx_t                                      mshr_busy_set;
  logic                                          amo_wr_ready;
  line_event_t                                   sb_busy_line;
  logic          [LOAD_PIPES-1:0][TAG_ROW_W-1:0] tag_read_row;

  // Loads read lines of set 0 only, each with its tags read two cycles
  // before it reaches E3
  logic          [LOAD_PIPES-1:0]                tag_read_q;
  logic          [LOAD_PIPES-1:0]                tags_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_read_q   <= '0;
      tags_ready_q <= '0;
    end else begin
      tag_read_q   <= tag_read_i;
      tags_ready_q <= tag_read_q;
    end
  end

  always_comb begin
    e3 = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      e3[pipe]                      = e3_i[pipe];
      e3[pipe].req.valid            = e3_i[pipe].req.valid && tags_ready_q[pipe];
      e3[pipe].pa                   = '0;
      e3[pipe].pa[LINE_OFF_W-1:0]   = e3_i[pipe].pa[LINE_OFF_W-1:0];
      e3[pipe].pa[LINE_OFF_W+SET_W] = load_line_i[pipe];
      e3[pipe].req.va               = vaddr_t'(e3[pipe].pa);
      tag_read_row[pipe]            = '0;
    end
    install       = '0;
    install.set   = '0;
    install.way   = way_of(install_line_i);
    install.tag   = tag_t'(install_line_i);
    install.state = install_state_i;
    install.dirty = (install_state_i == MESI_M);
  end

  assign sb_busy_line = '{valid: entry_valid_q, line: line_of(entry_line_q)};

  sfl_dcache #(
    .NUM_WAYS(NUM_WAYS)
  ) u_dcache (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .active_cfg_i    (active_cfg),
    .kill_valid_i    (1'b0),
    .kill_i          ('0),
    .tag_rd_valid_i  (tag_read_i),
    .tag_rd_index_i  (tag_read_row),
    .e3_i            (e3),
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
    .drain_i         (drain),
    .drain_accept_o  (drain_accept),
    .amo_wr_i        ('0),
    .amo_wr_ready_o  (amo_wr_ready),
    .fill_wr_valid_i (fill_valid),
    .fill_wr_i       (fill_wr),
    .install_valid_i (install_ok),
    .install_i       (install),
    .victim_set_i    ('0),
    .victim_exclude_i('0),
    .victim_way_o    (),
    .victim_found_o  (),
    .sb_busy_line_i  (sb_busy_line),
    .amo_busy_line_i (amo_busy_line),
    .amo_lock_i      (lock_q),
    .coh_req_valid_i (req_valid),
    .coh_req_ready_o (req_ready),
    .coh_req_i       (req),
    .snoop_urgent_i  (snoop_urgent),
    .snoop_wait_i    (snoop_wait),
    .snoop_stop_i    (snoop_stop),
    .writing_o       (writing),
    .coh_rsp_valid_o (rsp_valid),
    .coh_rsp_o       (rsp),
    .line_lost_o     (line_lost),
    .line_write_o    (line_write),
    .mshr_busy_set_o (mshr_busy_set),
    .mshr_busy_ways_i('0)
  );

  // ---------------------------------------------------------------------------
  // Write under way
  // ---------------------------------------------------------------------------
  // An entry is under way from its first word until its last word, or the
  // merge write of its last partial words, is written. The younger entry's
  // first word starts a new count when the older entry is done in the same
  // cycle.
  logic              merge_pending;
  logic              first_word;
  logic              under_way;
  logic              track_q;
  way_t              track_way_q;
  logic              fill_beat_q;
  logic [GroupW-1:0] fill_group_q;
  logic [CountW-1:0] free_cycles_q;
  logic [CountW-1:0] holdoff_cycles_q;
  logic              before_holdoff_q;

  assign merge_pending = writing[WRITE_MERGE].valid;
  assign first_word    = (entry_valid_q && !entry_started_q && (words_taken != '0)) || next_first;
  assign under_way     = track_q && ((entry_valid_q && entry_started_q) || merge_pending);

  // Count the cycles from the first word without a fill beat, and the
  // cycles of the current hold-off
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q          <= 1'b0;
      track_way_q      <= '0;
      fill_beat_q      <= 1'b0;
      fill_group_q     <= '0;
      free_cycles_q    <= '0;
      holdoff_cycles_q <= '0;
      before_holdoff_q <= 1'b0;
    end else begin
      track_q     <= first_word || under_way;
      fill_beat_q <= fill_valid;
      fill_group_q <= group_of(fill_wr.way, fill_wr.beat);
      if (first_word) begin
        track_way_q      <= next_first ? next_way_q : entry_way_q;
        free_cycles_q    <= CountW'(1);
        before_holdoff_q <= !holdoff_q;
      end else if (under_way && !fill_valid && (free_cycles_q != CountMax)) begin
        free_cycles_q <= free_cycles_q + CountW'(1);
      end
      if (!holdoff_q) holdoff_cycles_q <= '0;
      else if (holdoff_cycles_q != CountMax) holdoff_cycles_q <= holdoff_cycles_q + CountW'(1);
    end
  end

  // ---------------------------------------------------------------------------
  // Forced lookups
  // ---------------------------------------------------------------------------
  logic back_once_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) back_once_q <= 1'b0;
    else if (snoop_answer && !rsp.retry) back_once_q <= 1'b0;
    else if (forced_back) back_once_q <= 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic write_too_long;
  logic holdoff_too_long;
  logic back_twice;
  logic writing_unreported;
  logic order_broken;

  assign write_too_long = under_way && !first_word && (32'(free_cycles_q) >= WriteCycles);
  assign holdoff_too_long   = under_way && !first_word && before_holdoff_q && holdoff_q
                              && (32'(holdoff_cycles_q) >= HoldoffWriteEnd);
  assign back_twice = forced_back && back_once_q;
  // The younger entry writes only once the older one is done, or under
  // RVWMO whole
  assign order_broken = (next_taken != '0) && !((model_i == MODEL_TSO) ? entry_done : next_done);
  assign writing_unreported = entry_valid_q && entry_started_q
                              && !(writing[WRITE_SB_ENTRY].valid
                                   && (writing[WRITE_SB_ENTRY].line == line_of(
      entry_line_q
  )));

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // These hold in every reachable state. They are proved with the properties
  // and let the induction step start only from such states.
  typedef struct packed {
    coh_client_e client;
    logic        hit;
    logic        retry;
    way_t        way;
    mesi_e       state;
    line_addr_t  line;
  } stage_answer_t;

  logic                                 lookup_valid;
  logic                                 answer_valid;
  logic                                 read_valid;
  logic                                 capture_valid;
  logic                                 line_answer_valid;
  coh_client_e                          lookup_client;
  coh_req_t                             lookup_req;
  stage_answer_t                        answer;
  stage_answer_t                        read_answer;
  stage_answer_t                        line_answer;
  mesi_e         [            3:0]      set_state;
  tag_t          [            3:0]      coh_tags;
  logic          [          191:0]      coh_tag_row;

  logic          [COH_CLIENTS-1:0]      in_lookup;
  logic          [COH_CLIENTS-1:0]      in_answer;
  logic          [COH_CLIENTS-1:0]      in_read;
  logic          [COH_CLIENTS-1:0]      in_capture;
  logic          [COH_CLIENTS-1:0]      in_line_answer;
  logic          [COH_CLIENTS-1:0]      in_line_stages;
  logic          [COH_CLIENTS-1:0][2:0] stages;
  coh_req_t                             snoop_req_sent;
  logic                                 lookup_req_kept;
  logic                                 snoop_emptied;

  logic                                 pipe_kept;
  logic                                 snoop_kept;
  logic                                 back_kept;
  logic                                 entry_kept;
  logic                                 state_kept;
  logic                                 live_kept;
  logic                                 snoop_answer_kept;
  logic                                 tags_kept;
  logic                                 waits_kept;
  logic                                 fill_kept;
  logic                                 merge_kept;
  logic                                 track_kept;
  logic                                 finish_kept;

  function automatic logic line_named(line_addr_t line);
    return line == line_of(pick_of(line));
  endfunction

  // Copy the port stages and the states of set 0
  assign lookup_valid      = u_dcache.u_coh.lookup_q;
  assign answer_valid      = u_dcache.u_coh.rsp_valid_q;
  assign read_valid        = u_dcache.u_coh.read_valid_q;
  assign capture_valid     = u_dcache.u_coh.capture_q && u_dcache.u_coh.capture_half_q;
  assign line_answer_valid = u_dcache.u_coh.read_rsp_valid_q;
  assign lookup_client     = u_dcache.u_coh.client_q;
  assign lookup_req        = u_dcache.u_coh.req_q;

  always_comb begin
    answer.client      = u_dcache.u_coh.rsp_q.client;
    answer.hit         = u_dcache.u_coh.rsp_q.hit;
    answer.retry       = u_dcache.u_coh.rsp_q.retry;
    answer.way         = u_dcache.u_coh.rsp_q.way;
    answer.state       = u_dcache.u_coh.rsp_q.state;
    answer.line        = u_dcache.u_coh.rsp_q.line;
    read_answer.client = u_dcache.u_coh.read_rsp_q.client;
    read_answer.hit    = u_dcache.u_coh.read_rsp_q.hit;
    read_answer.retry  = u_dcache.u_coh.read_rsp_q.retry;
    read_answer.way    = u_dcache.u_coh.read_rsp_q.way;
    read_answer.state  = u_dcache.u_coh.read_rsp_q.state;
    read_answer.line   = u_dcache.u_coh.read_rsp_q.line;
    line_answer.client = u_dcache.u_coh.capture_rsp_q.client;
    line_answer.hit    = u_dcache.u_coh.capture_rsp_q.hit;
    line_answer.retry  = u_dcache.u_coh.capture_rsp_q.retry;
    line_answer.way    = u_dcache.u_coh.capture_rsp_q.way;
    line_answer.state  = u_dcache.u_coh.capture_rsp_q.state;
    line_answer.line   = u_dcache.u_coh.capture_rsp_q.line;
    for (int way = 0; way < 4; way++) begin
      set_state[way] = u_dcache.u_state.state_q[0][way];
    end
  end

  // Find each client's request in the stages of the coherence port
  always_comb begin
    for (int client = 0; client < COH_CLIENTS; client++) begin
      in_lookup[client] = lookup_valid && (lookup_client == coh_client_e'(client));
      in_answer[client] = answer_valid && (answer.client == coh_client_e'(client));
      in_read[client] = read_valid && (read_answer.client == coh_client_e'(client));
      in_capture[client] = capture_valid && (line_answer.client == coh_client_e'(client));
      in_line_answer[client] = line_answer_valid && (line_answer.client == coh_client_e'(client));
      in_line_stages[client] = in_read[client] || in_capture[client] || in_line_answer[client];
      stages[client] = 3'(in_lookup[client]) + 3'(in_answer[client]) + 3'(in_read[client])
                       + 3'(in_capture[client]) + 3'(in_line_answer[client]);
    end
  end

  // Check the request in the lookup stage against the client that sent it
  always_comb begin
    snoop_req_sent        = req[COH_CLIENT_SNOOP];
    snoop_req_sent.forced = snoop_forced_q;
    unique case (lookup_client)
      COH_CLIENT_SNOOP:  lookup_req_kept = lookup_req == snoop_req_sent;
      COH_CLIENT_VICTIM: lookup_req_kept = lookup_req == req[COH_CLIENT_VICTIM];
      COH_CLIENT_AMO:    lookup_req_kept = lookup_req == req[COH_CLIENT_AMO];
      COH_CLIENT_SB: begin
        lookup_req_kept = (lookup_req.op == COH_OWN_CHECK) && line_named(lookup_req.line);
        lookup_req_kept = lookup_req_kept && !lookup_req.forced && !lookup_req.by_way;
        lookup_req_kept = lookup_req_kept && (lookup_req.set == '0) && (lookup_req.way == '0);
        lookup_req_kept = lookup_req_kept && !lookup_req.new_tag_valid && (lookup_req.new_tag == '0);
      end
      default: lookup_req_kept = 1'b0;
    endcase
  end

  // Check the port stages. Each client has at most one request in them, a
  // lookup that reads a line keeps the next request out until its last row is
  // read, and only snoops and atomics lookups read a line.
  always_comb begin
    pipe_kept = !lookup_valid || (lookup_req_kept && (u_dcache.u_coh.set_q == '0));
    pipe_kept = pipe_kept && (stages[COH_CLIENT_SNOOP] == 3'(snoop_flight_q));
    pipe_kept = pipe_kept && (stages[COH_CLIENT_VICTIM] == 3'(victim_wait_q));
    pipe_kept = pipe_kept && (stages[COH_CLIENT_AMO] == 3'(atomic_wait_q));
    pipe_kept = pipe_kept && (atomic_op_q inside {COH_ATOMIC, COH_LOOKUP});

    // Stages that never meet
    if (read_valid && (lookup_valid || answer_valid || capture_valid || line_answer_valid)) begin
      pipe_kept = 1'b0;
    end
    if (answer_valid && line_answer_valid) pipe_kept = 1'b0;
    if (u_dcache.u_coh.capture_q && (lookup_valid || answer_valid)) pipe_kept = 1'b0;

    // A request is taken behind a lookup only when that lookup reads no state
    if (answer_valid && lookup_valid && !in_answer[COH_CLIENT_SB]
        && !(in_answer[COH_CLIENT_AMO] && (atomic_op_q == COH_LOOKUP))) begin
      pipe_kept = 1'b0;
    end

    // Lines and clients of the answers
    if (answer_valid && !line_named(answer.line)) pipe_kept = 1'b0;
    if (read_valid && !(line_named(read_answer.line) && (u_dcache.u_coh.read_set_q == '0))) begin
      pipe_kept = 1'b0;
    end
    if ((capture_valid || line_answer_valid) && !line_named(line_answer.line)) pipe_kept = 1'b0;
    if (read_valid && !(in_read[COH_CLIENT_SNOOP] || in_read[COH_CLIENT_AMO])) pipe_kept = 1'b0;
    if (capture_valid && !(in_capture[COH_CLIENT_SNOOP] || in_capture[COH_CLIENT_AMO])) begin
      pipe_kept = 1'b0;
    end
    if (line_answer_valid && !(in_line_answer[COH_CLIENT_SNOOP] || in_line_answer[COH_CLIENT_AMO])) begin
      pipe_kept = 1'b0;
    end

    // An ownership check that found its line owned still finds it so
    if (in_answer[COH_CLIENT_SB] && answer.hit && !answer.retry && (answer.state inside {MESI_E, MESI_M})
        && !((answer.way == way_of(pick_of(answer.line)))
             && (set_state[way_of(pick_of(answer.line))] inside {MESI_E, MESI_M}))) begin
      pipe_kept = 1'b0;
    end
  end

  // Check the snoop, its forced lookups and the refusal it has met. Once a
  // forced lookup has been sent back, no atomics lookup is in the port and the
  // lookup is presented again only with no write of its line under way.
  always_comb begin
    snoop_kept = snoop_valid_q || !(snoop_spent_q || snoop_req_q || snoop_flight_q || snoop_back_q);
    snoop_kept = snoop_kept && ((2'(snoop_req_q) + 2'(snoop_flight_q) + 2'(snoop_back_q)) <= 2'd1);
    snoop_kept = snoop_kept && (!snoop_back_q || snoop_spent_q);
    snoop_kept = snoop_kept && (!(snoop_flight_q && snoop_forced_q) || snoop_spent_q);

    back_kept = 1'b1;
    if (back_once_q) begin
      back_kept = snoop_spent_q && !atomic_wait_q;
      back_kept = back_kept && (snoop_back_q || snoop_req_q || (snoop_flight_q && snoop_forced_q));
      if (!snoop_back_q && (snoop_line_writing
                            || (entry_valid_q && entry_started_q && (entry_line_q == snoop_line_q)))) begin
        back_kept = 1'b0;
      end
    end
  end

  // Check the store buffer entry against the open entry of the cache, its
  // line and the atomics unit
  always_comb begin
    entry_kept = u_dcache.sb_open_q.valid == (entry_valid_q && entry_started_q);
    if (u_dcache.sb_open_q.valid && (u_dcache.sb_open_q.line != line_of(entry_line_q)))
      entry_kept = 1'b0;
    if (entry_started_q && !entry_valid_q) entry_kept = 1'b0;
    if (entry_valid_q && ((entry_left_q == '0) || (entry_way_q != way_of(entry_line_q))))
      entry_kept = 1'b0;
    if (entry_valid_q && entry_started_q && !(owned_q[entry_line_q] && !lost[entry_line_q])) begin
      entry_kept = 1'b0;
    end
    if (entry_valid_q && atomic_busy) entry_kept = 1'b0;
    if (next_valid_q && !(entry_valid_q && (next_left_q != '0) && (next_way_q == way_of(next_line_q))))
      entry_kept = 1'b0;
    if ((2'(atomic_req_q) + 2'(atomic_wait_q) + 2'(lock_q)) > 2'd1) entry_kept = 1'b0;

    // The ready outputs open one cycle after reset, before any request
    if (!u_dcache.active_q && (entry_valid_q || track_q || snoop_valid_q || atomic_busy || lookup_valid
                               || read_valid || (u_dcache.u_data.merge_valid_q != '0))) begin
      entry_kept = 1'b0;
    end
  end

  // Check the line states of set 0. Each line sits only in its own way, the
  // other ways stay empty, and an owned line is in E or M until its loss is
  // reported.
  always_comb begin
    state_kept = 1'b1;
    for (int way = 0; way < 4; way++) begin
      if (!way_used(way) && (set_state[way] != MESI_I)) state_kept = 1'b0;
    end
    for (int l = 0; l < Lines; l++) begin
      if (owned_q[l] && !lost[l] && !(set_state[way_of(l[0])] inside {MESI_E, MESI_M})) state_kept = 1'b0;
    end
  end

  // Check the ways that hold lines against the harness. A way is prepared by
  // an eviction only while it holds no line.
  always_comb begin
    live_kept = 1'b1;
    for (int way = 0; way < 4; way++) begin
      if (!way_used(way) && way_live_q[way]) live_kept = 1'b0;
    end
    for (int l = 0; l < Lines; l++) begin
      if ((set_state[way_of(l[0])] != MESI_I) && !way_live_q[way_of(l[0])]) live_kept = 1'b0;
      if (alloc_q[l] && (way_live_q[way_of(l[0])] || (set_state[way_of(l[0])] != MESI_I))) live_kept = 1'b0;
    end
    if ((victim_req_q || victim_wait_q)
        && (way_live_q[way_of(victim_line_q)] || alloc_q[victim_line_q]
            || (set_state[way_of(victim_line_q)] != MESI_I))) begin
      live_kept = 1'b0;
    end
    if (victim_req_q && victim_wait_q) live_kept = 1'b0;
  end

  // Check the answer of the snoop in flight. A snoop to I that took its line
  // has emptied the way, and the harness learns of it from the answer.
  assign snoop_emptied = snoop_invalid_q && ((in_answer[COH_CLIENT_SNOOP] && answer.hit && !answer.retry)
                                             || in_line_stages[COH_CLIENT_SNOOP]);

  always_comb begin
    snoop_answer_kept = !in_answer[COH_CLIENT_SNOOP] || (answer.line == line_of(snoop_line_q));
    if (in_read[COH_CLIENT_SNOOP] && !((read_answer.line == line_of(
            snoop_line_q
        )) && read_answer.hit && !read_answer.retry)) begin
      snoop_answer_kept = 1'b0;
    end
    if ((in_capture[COH_CLIENT_SNOOP] || in_line_answer[COH_CLIENT_SNOOP])
        && !((line_answer.line == line_of(
            snoop_line_q
        )) && line_answer.hit && !line_answer.retry)) begin
      snoop_answer_kept = 1'b0;
    end
    if (snoop_emptied
        && !((set_state[way_of(snoop_line_q)] == MESI_I) && way_live_q[way_of(snoop_line_q)]
             && !alloc_q[snoop_line_q])) begin
      snoop_answer_kept = 1'b0;
    end
  end

  // Check the tags of set 0 in the coherence port copy. They are read straight
  // from row 0 of its register file macros, whose first three columns hold
  // the slots of ways 0 to 3, because the macros have no reset and the
  // induction step would otherwise start from any tag.
  assign coh_tag_row = {
    u_dcache.u_coh.u_tags.u_rf.g_macros.g_row[0].g_column[2].g_shallow.u_macro.memory_q[0],
    u_dcache.u_coh.u_tags.u_rf.g_macros.g_row[0].g_column[1].g_shallow.u_macro.memory_q[0],
    u_dcache.u_coh.u_tags.u_rf.g_macros.g_row[0].g_column[0].g_shallow.u_macro.memory_q[0]
  };

  always_comb begin
    for (int way = 0; way < 4; way++) begin
      coh_tags[way] = coh_tag_row[way*TAG_W+:TAG_W];
    end

    // The tag write of an eviction lands with its answer
    tags_kept = !u_dcache.u_coh.tag_write_valid_q || in_answer[COH_CLIENT_VICTIM];
    if (u_dcache.u_coh.tag_write_valid_q
        && !((u_dcache.u_coh.tag_write_set_q == '0) && (u_dcache.u_coh.tag_write_way_q == way_of(victim_line_q))
             && (u_dcache.u_coh.tag_write_tag_q == tag_t'(victim_line_q)))) begin
      tags_kept = 1'b0;
    end
    if (in_answer[COH_CLIENT_VICTIM] && (u_dcache.u_coh.tag_write_valid_q == answer.retry))
      tags_kept = 1'b0;

    // A way that holds or will hold a line has its tag, in the macro and in
    // the lookup stage
    for (int l = 0; l < Lines; l++) begin
      if (((set_state[way_of(l[0])] != MESI_I) || alloc_q[l]) && (coh_tags[way_of(l[0])] != tag_t'(l))) begin
        tags_kept = 1'b0;
      end
      if (lookup_valid && (set_state[way_of(l[0])] != MESI_I)
          && (u_dcache.u_coh.set_tags[way_of(l[0])] != tag_t'(l))) begin
        tags_kept = 1'b0;
      end
    end
  end

  // Check the snoop wait registers. Only one snoop is held, so only the first
  // register is used, and it is freed by the lookup that is not sent back.
  always_comb begin
    waits_kept = u_dcache.u_coh.wait_valid_q[SB_SNOOP_WAITS-1:1] == '0;
    if (u_dcache.u_coh.wait_valid_q[0]) begin
      waits_kept = waits_kept && snoop_valid_q &&
          (u_dcache.u_coh.wait_line_q[0] == line_of(snoop_line_q));
      waits_kept = waits_kept && (u_dcache.u_coh.wait_set_q[0] == '0);
      waits_kept = waits_kept && (u_dcache.u_coh.wait_way_q[0] == way_of(snoop_line_q));
      waits_kept = waits_kept && !in_line_stages[COH_CLIENT_SNOOP];
      waits_kept = waits_kept && !(in_answer[COH_CLIENT_SNOOP] && !answer.retry);
      if (u_dcache.u_coh.wait_block_q[0] && u_dcache.sb_open_q.valid
          && (u_dcache.sb_open_q.line == u_dcache.u_coh.wait_line_q[0])) begin
        waits_kept = 1'b0;
      end
    end
  end

  // Check the fill beats. A fill goes only into a way that holds no line, and
  // no beat is pending once the hold-off has lasted a cycle.
  always_comb begin
    fill_kept = accept_second_q == write_first_q;
    if ((accept_second_q || write_first_q || write_second_q)
        && !((32'(fill_way_q) < NUM_WAYS) && (set_state[fill_way_q[1:0]] == MESI_I)
             && !way_live_q[fill_way_q[1:0]])) begin
      fill_kept = 1'b0;
    end
    if (holdoff_q && (accept_second_q || write_first_q)) fill_kept = 1'b0;
    if (holdoff_q && (holdoff_cycles_q != '0) && write_second_q) fill_kept = 1'b0;
  end

  // Check the merge stage. It holds words of a line in M in the way of that
  // line, and keeps a word past the first cycle only after a
  // fill beat on its macro group, which goes into the other way of the group.
  always_comb begin
    merge_kept = 1'b1;
    if (u_dcache.u_data.merge_valid_q != '0) begin
      merge_kept = line_named(u_dcache.u_data.merge_line_q);
      for (int bank = 0; bank < BANKS; bank++) begin
        if (u_dcache.u_data.merge_valid_q[bank] && !u_dcache.u_data.merge_first_q
            && !(fill_beat_q && (u_dcache.u_data.merge_group[bank] == fill_group_q))) begin
          merge_kept = 1'b0;
        end
      end
      merge_kept = merge_kept &&
          (u_dcache.u_data.merge_way_q == way_of(pick_of(u_dcache.u_data.merge_line_q)));
      merge_kept = merge_kept && (set_state[way_of(pick_of(u_dcache.u_data.merge_line_q))] == MESI_M);
    end
  end

  // Check the count of a write under way against the words it has left.
  // Each bank takes one word a cycle, the lowest row first, and a partial word
  // is written one cycle after it is taken. The two rows of a bank are in
  // different macro groups, so the merge write of one row and the take of
  // the other share a cycle.
  always_comb begin
    track_kept = 1'b1;
    if (entry_valid_q && entry_started_q
        && !(track_q && (track_way_q == entry_way_q) && (free_cycles_q != '0))) begin
      track_kept = 1'b0;
    end
    if (under_way && !first_word && (free_cycles_q == '0)) track_kept = 1'b0;
  end

  always_comb begin
    finish_kept = 1'b1;
    for (int bank = 0; bank < BANKS; bank++) begin
      int slot;
      int last;
      slot = 0;
      last = 0;
      // Wait for a held merge only in the row of the first word left
      if (u_dcache.u_data.merge_valid_q[bank] && entry_valid_q
          && (u_dcache.u_data.merge_way_q == entry_way_q)
          && (u_dcache.u_data.merge_row_q[bank][0] == !entry_left_q[bank])) begin
        slot = 1;
      end
      for (int row = 0; row < 2; row++) begin
        if (entry_valid_q && entry_started_q && entry_left_q[row*BANKS+bank]) begin
          last = entry_full_q[row*BANKS+bank] ? slot : slot + 1;
          slot = slot + 1;
        end
      end
      if (under_way && !first_word && ((32'(free_cycles_q) + last) >= WriteCycles))
        finish_kept = 1'b0;
    end

    // A hold-off that began after the first word is no longer than the
    // count, which misses only the fill beat of its first cycle
    if (under_way && !first_word && before_holdoff_q && holdoff_q && (holdoff_cycles_q > free_cycles_q)) begin
      finish_kept = 1'b0;
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{line_lost, line_write, mshr_busy_set, amo_wr_ready, snoop_answer_retry};

`ifdef FORMAL
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Start in reset, and reset again in any cycle
  assume property (@(posedge clk_i) started_q || !rst_ni);

  assert property (@(posedge clk_i) !rst_ni || !write_too_long);
  assert property (@(posedge clk_i) !rst_ni || !holdoff_too_long);
  assert property (@(posedge clk_i) !rst_ni || !back_twice);
  assert property (@(posedge clk_i) !rst_ni || !writing_unreported);
  assert property (@(posedge clk_i) !rst_ni || !order_broken);

  assert property (@(posedge clk_i) !rst_ni || pipe_kept);
  assert property (@(posedge clk_i) !rst_ni || snoop_kept);
  assert property (@(posedge clk_i) !rst_ni || back_kept);
  assert property (@(posedge clk_i) !rst_ni || entry_kept);
  assert property (@(posedge clk_i) !rst_ni || state_kept);
  assert property (@(posedge clk_i) !rst_ni || tags_kept);
  assert property (@(posedge clk_i) !rst_ni || waits_kept);
  assert property (@(posedge clk_i) !rst_ni || fill_kept);
  assert property (@(posedge clk_i) !rst_ni || merge_kept);
  assert property (@(posedge clk_i) !rst_ni || track_kept);
  assert property (@(posedge clk_i) !rst_ni || finish_kept);
  assert property (@(posedge clk_i) !rst_ni || live_kept);
  assert property (@(posedge clk_i) !rst_ni || snoop_answer_kept);

  cover property (@(posedge clk_i) rst_ni && under_way && (free_cycles_q == CountW'(3)));
  cover property (@(posedge clk_i) rst_ni && next_starts);
  cover property (@(posedge clk_i) rst_ni && forced_back);
  cover property (@(posedge clk_i) rst_ni && snoop_answer && !rsp.retry && snoop_forced_q && back_once_q);

  // Reach a load and a younger entry of the other line beside a write under way
  cover property (@(posedge clk_i) rst_ni && under_way && !first_word && e3[0].req.valid
                                   && (way_of(load_line_i[0]) != track_way_q));
  cover property (@(posedge clk_i) rst_ni && next_starts && (next_line_q != entry_line_q));
`else
  a_write_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_too_long);

  a_write_bound_holdoff :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !holdoff_too_long);

  a_forced_back_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !back_twice);

  a_writing_reported :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !writing_unreported);

  a_drain_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !order_broken);

  a_pipe_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_kept);

  a_snoop_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_kept);

  a_back_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) back_kept);

  a_entry_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_kept);

  a_state_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_kept);

  a_tags_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tags_kept);

  a_waits_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waits_kept);

  a_fill_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_kept);

  a_merge_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_kept);

  a_track_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) track_kept);

  a_finish_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finish_kept);

  a_live_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_kept);

  a_snoop_answer_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_answer_kept);
`endif

endmodule
