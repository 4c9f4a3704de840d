// Load queue retire and release bookkeeping
module sfl_lq_retire
  import sfl_pkg::*;
  import sfl_lq_pkg::*;
#(
  parameter int unsigned N = 64
) (
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  lq_view_t    [         N-1:0]        entry_i,
  input  logic                                kill_valid_i,
  input  kill_t                               kill_i,
  input  lq_ptr_t                             retire_ptr_i,
  input  lq_ptr_t                             alloc_tail_i,
  output logic        [         N-1:0][N-1:0] older_o,
  output logic        [         N-1:0]        entry_valid_o,
  output logic        [         N-1:0]        killed_o,
  output logic        [         N-1:0]        freed_o,
  output logic        [         N-1:0]        live_o,
  output lq_ptr_t                             tail_o,
  output logic        [LQ_LIMIT_W-1:0]        count_o
);

  `include "sfl_assert.svh"

  function automatic logic [LQ_LIMIT_W-1:0] lq_occupancy(lq_ptr_t head, lq_ptr_t tail);
    logic [LQ_LIMIT_W-1:0] count;
    if (head.wrap == tail.wrap) begin
      count = LQ_LIMIT_W'(tail.idx) - LQ_LIMIT_W'(head.idx);
    end else begin
      count = LQ_LIMIT_W'(N) - LQ_LIMIT_W'(head.idx) + LQ_LIMIT_W'(tail.idx);
    end
    return count;
  endfunction

  lq_ptr_t                  head_q;
  lq_ptr_t                  head_d;
  lq_ptr_t                  tail_q;
  lq_ptr_t                  tail_d;
  logic    [LQ_LIMIT_W-1:0] count_q;
  logic    [LQ_LIMIT_W-1:0] count_d;
  logic    [         N-1:0] entry_valid;
  logic    [         N-1:0] killed;
  logic    [         N-1:0] freed;
  logic    [         N-1:0] live;
  logic    [         N-1:0] kill_boundary;
  lq_ptr_t                  kill_tail;

  sfl_lq_age #(
    .N(N)
  ) u_age (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .head_idx_i(head_d.idx),
    .older_o   (older_o)
  );

  // Mark killed and retired entries
  always_comb begin
    for (int i = 0; i < N; i++) begin
      entry_valid[i] = entry_i[i].valid;
      killed[i]      = entry_i[i].valid && kill_covers(kill_valid_i, kill_i, entry_i[i].rob);
      freed[i]       = entry_i[i].valid && lq_ptr_older(entry_i[i].ptr, retire_ptr_i);
    end
  end

  assign live = entry_valid & ~killed & ~freed;

  // The oldest killed entry becomes the tail
  always_comb begin
    kill_tail = tail_q;
    for (int i = 0; i < N; i++) begin
      kill_boundary[i] = killed[i] &&
          ((lq_idx_t'(i) == head_q.idx) || !killed[(i == 0) ? (N - 1) : (i - 1)]);
      if (kill_boundary[i]) begin
        kill_tail = entry_i[i].ptr;
      end
    end
  end

  assign head_d  = retire_ptr_i;
  assign tail_d  = (killed != '0) ? kill_tail : alloc_tail_i;
  assign count_d = lq_occupancy(head_d, tail_d);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  assign entry_valid_o = entry_valid;
  assign killed_o      = killed;
  assign freed_o       = freed;
  assign live_o        = live;
  assign tail_o        = tail_q;
  assign count_o       = count_q;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  logic [N-1:0] in_range;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      if (head_q.wrap == tail_q.wrap) begin
        in_range[i] = (lq_idx_t'(i) >= head_q.idx) && (lq_idx_t'(i) < tail_q.idx);
      end else begin
        in_range[i] = (lq_idx_t'(i) >= head_q.idx) || (lq_idx_t'(i) < tail_q.idx);
      end
    end
  end

  `SFL_ASSERT(a_valid_matches_pointers, entry_valid == in_range)
  `SFL_ASSERT(a_count_matches_entries, 32'(count_q) == $countones(entry_valid))
  `SFL_ASSERT(a_retire_not_past_tail, !lq_ptr_older(tail_q, retire_ptr_i))
  `SFL_ASSERT(a_retire_forward, !lq_ptr_older(retire_ptr_i, head_q))
  `SFL_ASSERT(a_retire_not_killed, (killed & freed) == '0)
  `SFL_ASSERT_ONEHOT0(a_kill_boundary_onehot0, kill_boundary)
`endif

endmodule
