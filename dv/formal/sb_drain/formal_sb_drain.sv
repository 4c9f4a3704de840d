// Store buffer drain proof
module formal_sb_drain
  import sfl_pkg::*;
#(
  parameter int unsigned SEQ_W = 4
) (
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input mem_model_e                            model_i,
  input logic                                  write_valid_i,
  input mop_type_e                             write_type_i,
  input logic                                  write_close_i,
  input logic                                  write_line_i,
  input logic        [WORD_OFF_W+2:WORD_OFF_W] write_word_i,
  input byte_mask_t                            write_mask_i,
  input logic                                  own_req_ready_i,
  input logic                                  coh_rsp_valid_i,
  input coh_rsp_t                              coh_rsp_i,
  input miss_rsp_t                             own_miss_rsp_i,
  input mshr_event_t                           fill_done_i,
  input logic                                  fill_error_i,
  input line_event_t [         LOAD_PIPES-1:0] line_lost_i,
  input logic                                  drain_wait_i,
  input logic        [              BANKS-1:0] drain_accept_i,
  input logic                                  watch_line_i,
  input logic        [                    2:0] watch_word_i,
  input logic        [                    2:0] watch_byte_i,
  input logic        [                    2:0] other_word_i,
  input logic        [                    2:0] other_byte_i
);

  localparam int unsigned SeqW = SEQ_W;
  localparam int unsigned Seqs = 1 << SeqW;
  localparam int unsigned Checks = 3;

  typedef logic [SeqW-1:0] seq_t;

  // Place the two watched bytes in two lines that differ in set bit 0
  function automatic line_addr_t line_of(logic select);
    return line_addr_t'(select);
  endfunction

  // Build the committed store. Only the watched bytes carry data, which is
  // the commit's sequence number.
  seq_t       seq_q;
  sb_write_t  write;
  lsu_cfg_t   active_cfg;
  line_addr_t watch_line;
  line_addr_t other_line;
  logic       covers_watch;
  logic       covers_other;

  assign watch_line = line_of(watch_line_i);
  assign other_line = line_of(!watch_line_i);

  always_comb begin
    write = '0;
    write.mtype = write_type_i;
    write.epoch_close = write_close_i;
    write.pa = {line_of(write_line_i), write_word_i, 3'b000};
    write.mask = (write_type_i == MOP_STORE) ? write_mask_i : '0;
    covers_watch      = (write_type_i == MOP_STORE) && (write_line_i == watch_line_i) &&
                        (write_word_i == watch_word_i) && write_mask_i[watch_byte_i];
    covers_other      = (write_type_i == MOP_STORE) && (write_line_i != watch_line_i) &&
                        (write_word_i == other_word_i) && write_mask_i[other_byte_i];
    if (covers_watch) begin
      write.data[watch_byte_i*8+:8] = 8'(seq_q);
    end
    if (covers_other) begin
      write.data[other_byte_i*8+:8] = 8'(seq_q);
    end
  end

  always_comb begin
    active_cfg            = '0;
    active_cfg.model      = model_i;
    active_cfg.lq_limit   = LQ_LIMIT_W'(LQ_DEPTH_MAX);
    active_cfg.sq_limit   = SQ_LIMIT_W'(SQ_DEPTH_MAX);
    active_cfg.mshr_limit = MSHR_LIMIT_W'(MSHR_COUNT_MAX);
    active_cfg.way_enable = '1;
  end

  logic                          write_ready;
  fwd_result_t  [LOAD_PIPES-1:0] fwd;
  logic                          own_req_valid;
  coh_req_t                      own_req;
  logic                          own_miss_valid;
  miss_req_t                     own_miss_req;
  drain_write_t                  drain;
  logic                          cbo_valid;
  cbo_req_t                      cbo;
  sb_event_t                     release_evt;
  line_event_t                   busy_line;
  logic                          empty;

  sfl_sb u_sb (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .active_cfg_i    (active_cfg),
    .write_valid_i   (write_valid_i),
    .write_ready_o   (write_ready),
    .write_i         (write),
    .e2_i            ('0),
    .e3_i            ('0),
    .fwd_o           (fwd),
    .own_req_valid_o (own_req_valid),
    .own_req_ready_i (own_req_ready_i),
    .own_req_o       (own_req),
    .coh_rsp_valid_i (coh_rsp_valid_i),
    .coh_rsp_i       (coh_rsp_i),
    .own_miss_valid_o(own_miss_valid),
    .own_miss_req_o  (own_miss_req),
    .own_miss_rsp_i  (own_miss_rsp_i),
    .fill_done_i     (fill_done_i),
    .fill_error_i    (fill_error_i),
    .line_lost_i     (line_lost_i),
    .drain_wait_i    (drain_wait_i),
    .drain_o         (drain),
    .drain_accept_i  (drain_accept_i),
    .cbo_valid_o     (cbo_valid),
    .cbo_o           (cbo),
    .cbo_done_i      (1'b0),
    .release_evt_o   (release_evt),
    .busy_line_o     (busy_line),
    .empty_o         (empty)
  );

  // Number the commits and record which ones wrote each watched byte
  logic            commit;
  logic [Seqs-1:0] watch_commits_q;
  logic [Seqs-1:0] other_commits_q;
  seq_t            watch_last_q;
  seq_t            other_last_q;

  assign commit = write_valid_i && write_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q           <= seq_t'(1);
      watch_commits_q <= '0;
      other_commits_q <= '0;
      watch_last_q    <= '0;
      other_last_q    <= '0;
    end else if (commit) begin
      seq_q <= seq_q + seq_t'(1);
      if (covers_watch) begin
        watch_commits_q[seq_q] <= 1'b1;
        watch_last_q           <= seq_q;
      end
      if (covers_other) begin
        other_commits_q[seq_q] <= 1'b1;
        other_last_q           <= seq_q;
      end
    end
  end

  // Read the watched bytes out of the accepted array writes
  logic [BANKS-1:0] accepted;
  logic             watch_written;
  logic             other_written;
  seq_t             watch_value;
  seq_t             other_value;
  logic             watch_line_written;

  always_comb begin
    watch_written      = 1'b0;
    other_written      = 1'b0;
    watch_value        = '0;
    other_value        = '0;
    watch_line_written = 1'b0;
    for (int b = 0; b < BANKS; b++) begin
      accepted[b] = drain.word[b].valid && drain_accept_i[b];
      if (accepted[b] && (drain.word[b].line == watch_line)) begin
        watch_line_written = 1'b1;
      end
      if (accepted[b] && (drain.word[b].line == watch_line) && (drain.word[b].word == watch_word_i) &&
          drain.word[b].mask[watch_byte_i]) begin
        watch_written = 1'b1;
        watch_value   = seq_t'(drain.word[b].data[watch_byte_i*8+:8]);
      end
      if (accepted[b] && (drain.word[b].line == other_line) && (drain.word[b].word == other_word_i) &&
          drain.word[b].mask[other_byte_i]) begin
        other_written = 1'b1;
        other_value   = seq_t'(drain.word[b].data[other_byte_i*8+:8]);
      end
    end
  end

  seq_t watch_written_q;
  seq_t other_written_q;
  seq_t watch_seen;
  seq_t other_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_written_q <= '0;
      other_written_q <= '0;
    end else begin
      if (watch_written) watch_written_q <= watch_value;
      if (other_written) other_written_q <= other_value;
    end
  end

  assign watch_seen = watch_written ? watch_value : watch_written_q;
  assign other_seen = other_written ? other_value : other_written_q;

  // Find a commit to one byte, older than a value written to the other
  // byte, that has not been written. Under TSO no later entry writes before it.
  logic watch_passed;
  logic other_passed;

  always_comb begin
    watch_passed = 1'b0;
    other_passed = 1'b0;
    for (int g = 1; g < Seqs; g++) begin
      if (other_written && watch_commits_q[g] && (seq_t'(g) < other_value) &&
          (seq_t'(g) > watch_seen)) begin
        watch_passed = 1'b1;
      end
      if (watch_written && other_commits_q[g] && (seq_t'(g) < watch_value) &&
          (seq_t'(g) > other_seen)) begin
        other_passed = 1'b1;
      end
    end
  end

  // Follow the L1 state of the watched line through the ownership answers,
  // the SB's own fills and the losses
  logic                  check_fire;
  logic                  rsp_fire;
  logic                  miss_fire;
  logic                  lost_watch;
  logic     [Checks-1:0] check_watch_q;
  logic     [Checks-1:0] check_lost_q;
  logic     [       1:0] check_count_q;
  logic                  held_q;
  logic                  miss_pending_q;
  mshr_id_t              miss_id_q;
  logic                  rsp_watch;
  logic                  rsp_owned;
  logic                  fill_watch;

  assign check_fire = own_req_valid && own_req_ready_i;
  assign rsp_fire   = coh_rsp_valid_i && (coh_rsp_i.client == COH_CLIENT_SB);
  assign miss_fire  = own_miss_valid && own_miss_rsp_i.accepted;
  assign rsp_watch  = rsp_fire && check_watch_q[0];
  assign rsp_owned  = !coh_rsp_i.retry && (coh_rsp_i.state inside {MESI_M, MESI_E});

  always_comb begin
    lost_watch = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      lost_watch |= line_lost_i[p].valid && (line_lost_i[p].line == watch_line);
    end
  end

  assign fill_watch = fill_done_i.valid && !fill_error_i &&
                      ((miss_pending_q && (fill_done_i.mshr_id == miss_id_q)) ||
                       (miss_fire && (own_miss_req.line == watch_line) &&
                        (fill_done_i.mshr_id == own_miss_rsp_i.mshr_id)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_watch_q  <= '0;
      check_lost_q   <= '0;
      check_count_q  <= '0;
      held_q         <= 1'b0;
      miss_pending_q <= 1'b0;
      miss_id_q      <= '0;
    end else begin
      logic [Checks-1:0] watch_next;
      logic [Checks-1:0] lost_next;
      logic [       1:0] count_next;
      watch_next = check_watch_q;
      lost_next  = check_lost_q | {Checks{lost_watch}};
      count_next = check_count_q;
      if (rsp_fire) begin
        watch_next = watch_next >> 1;
        lost_next  = lost_next >> 1;
        count_next = count_next - 2'd1;
      end
      if (check_fire) begin
        watch_next[count_next] = (own_req.line == watch_line);
        lost_next[count_next]  = 1'b0;
        count_next             = count_next + 2'd1;
      end
      check_watch_q <= watch_next;
      check_lost_q  <= lost_next;
      check_count_q <= count_next;

      if (rsp_watch && rsp_owned && !check_lost_q[0] && !lost_watch) begin
        held_q <= 1'b1;
      end
      if (fill_watch) begin
        held_q <= 1'b1;
      end
      if (lost_watch) begin
        held_q <= 1'b0;
      end

      if (fill_done_i.valid && miss_pending_q && (fill_done_i.mshr_id == miss_id_q)) begin
        miss_pending_q <= 1'b0;
      end
      if (miss_fire && (own_miss_req.line == watch_line) && !fill_watch) begin
        miss_pending_q <= 1'b1;
        miss_id_q      <= own_miss_rsp_i.mshr_id;
      end
    end
  end

  // Accept whole ranks of words that are offered. Under TSO a rank is taken
  // only after every earlier rank, whole and finished, and under RVWMO a
  // later rank only when it finishes its entry.
  logic accept_whole;
  logic accept_in_order;

  always_comb begin
    accept_whole    = 1'b1;
    accept_in_order = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if (drain_accept_i[b] && !drain.word[b].valid) begin
        accept_whole = 1'b0;
      end
      for (int c = 0; c < BANKS; c++) begin
        if (drain.word[b].valid && drain.word[c].valid &&
            (drain.word[b].rank == drain.word[c].rank) && (drain_accept_i[b] != drain_accept_i[c])) begin
          accept_whole = 1'b0;
        end
        if (!drain.in_order && accepted[b] && (drain.word[b].rank != '0) && !drain.word[b].last) begin
          accept_in_order = 1'b0;
        end
        if (drain.in_order && accepted[b] && drain.word[c].valid &&
            (drain.word[c].rank < drain.word[b].rank) && !(accepted[c] && drain.word[c].last)) begin
          accept_in_order = 1'b0;
        end
      end
    end
  end

  // Find a line loss in the cycle a word of that line is accepted or in the
  // cycle after. The L1 accepts no word of a line in the cycle its lookup
  // takes the line, which is the cycle before the loss is reported.
  logic                   lost_at_accept;
  logic       [BANKS-1:0] accepted_q;
  line_addr_t [BANKS-1:0] accepted_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
    end else begin
      accepted_q <= accepted;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int b = 0; b < BANKS; b++) begin
      accepted_line_q[b] <= drain.word[b].line;
    end
  end

  always_comb begin
    lost_at_accept = 1'b0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (line_lost_i[p].valid && accepted[b] && (drain.word[b].line == line_lost_i[p].line)) begin
          lost_at_accept = 1'b1;
        end
        if (line_lost_i[p].valid && accepted_q[b] && (accepted_line_q[b] == line_lost_i[p].line)) begin
          lost_at_accept = 1'b1;
        end
      end
    end
  end

  // Keep the environment of the SB as the L1, the MSHRs and the SQ drive it
  logic environment_ok;

  assign environment_ok =
      (!rsp_fire || (check_count_q != '0)) &&
      (!(rsp_watch && !coh_rsp_i.retry && !rsp_owned) || !held_q || lost_watch) &&
      (!(miss_fire && (own_miss_req.line != watch_line)) || !miss_pending_q ||
       (own_miss_rsp_i.mshr_id != miss_id_q)) &&
      (!(miss_fire && (own_miss_req.line == watch_line)) || !miss_pending_q ||
       (own_miss_rsp_i.mshr_id == miss_id_q)) &&
      (!lost_watch || !(busy_line.valid && (busy_line.line == watch_line))) &&
      !fill_error_i && accept_whole && accept_in_order && !lost_at_accept &&
      (write_type_i inside {MOP_STORE, MOP_FENCE}) &&
      ((write_type_i != MOP_STORE) || (write_mask_i != '0));

  // The SB asserts that a refused write stays put
  logic             write_held_q;
  mop_type_e        write_type_q;
  logic             write_close_q;
  logic             write_line_q;
  logic       [2:0] write_word_q;
  byte_mask_t       write_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_held_q  <= 1'b0;
      write_type_q  <= MOP_STORE;
      write_close_q <= 1'b0;
      write_line_q  <= 1'b0;
      write_word_q  <= '0;
      write_mask_q  <= '0;
    end else begin
      write_held_q  <= write_valid_i && !write_ready;
      write_type_q  <= write_type_i;
      write_close_q <= write_close_i;
      write_line_q  <= write_line_i;
      write_word_q  <= write_word_i;
      write_mask_q  <= write_mask_i;
    end
  end

  logic write_stable;

  assign write_stable = !write_held_q ||
                        (write_valid_i && (write_type_i == write_type_q) && (write_close_i == write_close_q) &&
                         (write_line_i == write_line_q) && (write_word_i == write_word_q) &&
                         (write_mask_i == write_mask_q));

  // Never run out of sequence numbers within a proof
  logic seq_room;

  assign seq_room = (seq_q != '1);

`ifdef FORMAL
  // Start in reset, keep the mode and the watched bytes, and keep the
  // environment within the specification
  logic       started_q = 1'b0;
  logic       model_q;
  logic [9:0] watch_q;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    model_q   <= model_i;
    watch_q   <= {watch_line_i, watch_word_i, watch_byte_i, other_word_i};
  end
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) !started_q ||
                   (model_i == mem_model_e'(model_q) &&
                    {watch_line_i, watch_word_i, watch_byte_i, other_word_i} == watch_q));
  assume property (@(posedge clk_i) !rst_ni || (environment_ok && write_stable && seq_room));
  logic [2:0] other_byte_q;
  always_ff @(posedge clk_i) other_byte_q <= other_byte_i;
  assume property (@(posedge clk_i) !started_q || other_byte_i == other_byte_q);

  // Check ownership, single and ordered writes, and the drain when empty
  assert property (@(posedge clk_i) !rst_ni || !watch_line_written || held_q);
  assert property (@(posedge clk_i) !rst_ni || !watch_written || watch_commits_q[watch_value]);
  assert property (@(posedge clk_i) !rst_ni || !other_written || other_commits_q[other_value]);
  assert property (@(posedge clk_i) !rst_ni || !watch_written || (watch_value > watch_written_q));
  assert property (@(posedge clk_i) !rst_ni || !other_written || (other_value > other_written_q));
  assert property (@(posedge clk_i) !rst_ni || !empty || (watch_written_q == watch_last_q));
  assert property (@(posedge clk_i) !rst_ni || !empty || (other_written_q == other_last_q));
  assert property (@(posedge clk_i) !rst_ni || model_i != MODEL_TSO || !(watch_passed || other_passed));

  // Reach a watched byte written under each mode
  cover property (@(posedge clk_i) rst_ni && model_i == MODEL_TSO && watch_written);
  cover property (@(posedge clk_i) rst_ni && model_i == MODEL_RVWMO && watch_written);

  // Reach a finished entry, a rewrite of one byte, both lines written, and
  // the buffer drained after one and after both lines were written
  cover property (@(posedge clk_i) rst_ni && release_evt.valid);
  cover property (@(posedge clk_i) rst_ni && watch_written && (watch_written_q != '0));
  cover property (@(posedge clk_i) rst_ni && model_i == MODEL_TSO && watch_written && (other_written_q != '0));
  cover property (@(posedge clk_i) rst_ni && empty && (watch_written_q != '0));
  cover property (@(posedge clk_i) rst_ni && empty && (watch_written_q != '0) && (other_written_q != '0));
`else
  m_environment :
  assume property (@(posedge clk_i) disable iff (!rst_ni) environment_ok && write_stable && seq_room);

  a_write_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_line_written |-> held_q);
  a_watch_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_written |-> watch_commits_q[watch_value]);
  a_other_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) other_written |-> other_commits_q[other_value]);
  a_watch_once_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_written |-> watch_value > watch_written_q);
  a_other_once_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) other_written |-> other_value > other_written_q);
  a_watch_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty |-> watch_written_q == watch_last_q);
  a_other_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) empty |-> other_written_q == other_last_q);
  a_tso_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    model_i == MODEL_TSO |-> !(watch_passed || other_passed));
`endif

endmodule
