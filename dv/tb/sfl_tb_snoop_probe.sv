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
  // c + 6 and by cycle 28, and a fill wait by c + 4. An atomic write is
  // checked against cycle 31 only, because lookups and line reads of other
  // held snoops may refuse its word beyond c + 9.
  localparam int unsigned StoreLastAfter = 5;
  localparam int unsigned StoreLastCycle = 27;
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
                     |-> (cycle[s] <= AtomicLastCycle))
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
