// Snoop wait limits
module sfl_tb_snoop_probe
  import sfl_pkg::*;
  import sfl_mshr_pkg::*;
(
  input logic                                          clk_i,
  input logic                                          rst_ni,
  input snoop_phase_e [SNOOP_MAX-1:0]                  phase_i,
  input logic         [SNOOP_MAX-1:0][SNOOP_AGE_W-1:0] age_i,
  input logic         [SNOOP_MAX-1:0]                  spent_i,
  input logic         [SNOOP_MAX-1:0]                  waiting_i,
  input logic         [SNOOP_MAX-1:0]                  fill_match_i,
  input line_addr_t   [SNOOP_MAX-1:0]                  line_i,
  input line_event_t  [WRITE_KINDS-1:0]                writing_i
);

  // Last cycles of the answer time in which each wait may still hold a
  // snoop whose budget was spent in cycle c. A store buffer write is over by
  // c + 6 and by cycle 28, an atomic write by c + 11 and by cycle 31, and a
  // fill wait by c + 4.
  localparam int unsigned StoreLastAfter = 5;
  localparam int unsigned StoreLastCycle = 27;
  localparam int unsigned AtomicLastAfter = 10;
  localparam int unsigned AtomicLastCycle = 30;
  localparam int unsigned FillLastAfter = 3;

  logic        [SNOOP_MAX-1:0] counted_q;
  int unsigned                 spend_cycle_q[SNOOP_MAX];
  int unsigned                 spend_cycle  [SNOOP_MAX];
  int unsigned                 cycle        [SNOOP_MAX];
  logic        [SNOOP_MAX-1:0] store_writing;
  logic        [SNOOP_MAX-1:0] atomic_writing;

  // Number each slot's cycle of the answer time and note the spend
  always_comb begin
    for (int s = 0; s < SNOOP_MAX; s++) begin
      cycle[s]       = 32'(age_i[s]) + 1;
      spend_cycle[s] = counted_q[s] ? spend_cycle_q[s] : cycle[s];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
      for (int s = 0; s < SNOOP_MAX; s++) spend_cycle_q[s] <= 0;
    end else begin
      for (int s = 0; s < SNOOP_MAX; s++) begin
        if (phase_i[s] == SNP_FREE) begin
          counted_q[s] <= 1'b0;
        end else if (spent_i[s] && !counted_q[s]) begin
          counted_q[s]     <= 1'b1;
          spend_cycle_q[s] <= cycle[s];
        end
      end
    end
  end

  // Find writes under way on each snoop's line
  always_comb begin
    for (int s = 0; s < SNOOP_MAX; s++) begin
      store_writing[s] = (writing_i[WRITE_SB_ENTRY].valid && (writing_i[WRITE_SB_ENTRY].line == line_i[s]))
                         || (writing_i[WRITE_MERGE].valid && (writing_i[WRITE_MERGE].line == line_i[s]));
      atomic_writing[s] = writing_i[WRITE_ATOMIC].valid && (writing_i[WRITE_ATOMIC].line == line_i[s]);
    end
  end

  // Check each wait of a spent snoop against its last cycle
  for (genvar s = 0; s < SNOOP_MAX; s++) begin : g_slot
    a_store_write_by_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     waiting_i[s] && spent_i[s] && store_writing[s]
                     |-> (cycle[s] <= spend_cycle[s] + StoreLastAfter) && (cycle[s] <= StoreLastCycle))
    else $error("assertion %m failed: slot %0d store write in cycle %0d, budget spent in %0d", s,
                cycle[s], spend_cycle[s]);

    a_atomic_write_by_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     waiting_i[s] && spent_i[s] && atomic_writing[s]
                     |-> (cycle[s] <= spend_cycle[s] + AtomicLastAfter)
                         && (cycle[s] <= AtomicLastCycle))
    else $error("assertion %m failed: slot %0d atomic write in cycle %0d, budget spent in %0d", s,
                cycle[s], spend_cycle[s]);

    a_fill_wait_by_limit :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (phase_i[s] == SNP_CHECK) && spent_i[s] && fill_match_i[s]
                     |-> (cycle[s] <= spend_cycle[s] + FillLastAfter))
    else $error("assertion %m failed: slot %0d fill wait in cycle %0d, budget spent in %0d", s,
                cycle[s], spend_cycle[s]);
  end

endmodule

// Read the sequencer's own slots, because the limits are counted per snoop
bind sfl_mshr_snoop sfl_tb_snoop_probe u_snoop_probe (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .phase_i     (phase_q),
  .age_i       (age_q),
  .spent_i     (spent),
  .waiting_i   (waiting),
  .fill_match_i(fill_match),
  .line_i      (line_q),
  .writing_i   (writing_i)
);

// Line lock limits
module sfl_tb_lock_probe
  import sfl_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input logic        lock_i,
  input line_event_t busy_line_i,
  input drain_word_t word_i,
  input logic        word_ready_i,
  input logic        fill_valid_i,
  input logic        rsp_valid_i,
  input coh_rsp_t    rsp_i
);

  // A snoop of the locked line answered with retry, and the cycles since
  logic       sent_back;
  logic       back_q;
  logic [1:0] back_age_q;
  logic [1:0] refused_q;

  assign sent_back = lock_i && busy_line_i.valid && rsp_valid_i && (rsp_i.client == COH_CLIENT_SNOOP)
                     && rsp_i.retry && (rsp_i.line == busy_line_i.line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q     <= 1'b0;
      back_age_q <= '0;
    end else if (sent_back) begin
      back_q     <= 1'b1;
      back_age_q <= 2'd1;
    end else if (!lock_i) begin
      back_q <= 1'b0;
    end else if (back_q && (back_age_q != '1)) begin
      back_age_q <= back_age_q + 2'd1;
    end
  end

  // Count the refusals of the atomic word in a row
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= '0;
    end else if (word_i.valid && !word_ready_i) begin
      refused_q <= (refused_q == '1) ? refused_q : refused_q + 2'd1;
    end else begin
      refused_q <= '0;
    end
  end

  // Check that no fill beat meets the atomic word, that the two rows of one
  // line read refuse it at most, and that a lock ends by the second cycle
  // after the answer of a snoop lookup that it sent back
  a_atomic_word_after_fills :
  assert property (@(posedge clk_i) disable iff (!rst_ni) word_i.valid |-> !fill_valid_i)
  else $error("assertion %m failed: fill beat beside the atomic word");

  a_atomic_word_refused_twice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   word_i.valid && !word_ready_i |-> (refused_q < 2'd2))
  else $error("assertion %m failed: atomic word refused three times in a row");

  a_lock_ends_after_refusal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) back_q && lock_i |-> (back_age_q < 2'd2))
  else $error("assertion %m failed: line lock held %0d cycles after a snoop answer with retry",
              back_age_q);

endmodule

// Read the atomics unit's lock and word at the LSU top
bind sfl_lsu sfl_tb_lock_probe u_lock_probe (
  .clk_i       (clk_i),
  .rst_ni      (rst_ni),
  .lock_i      (amo_lock),
  .busy_line_i (amo_busy_line),
  .word_i      (amo_wr),
  .word_ready_i(amo_wr_ready),
  .fill_valid_i(fill_wr_valid),
  .rsp_valid_i (coh_rsp_valid),
  .rsp_i       (coh_rsp)
);
