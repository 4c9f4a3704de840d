// LQ replay selection proof
module formal_lq_replay
  import sfl_pkg::*;
  import sfl_lq_pkg::*;
#(
  parameter int unsigned N = 8
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic     [$clog2(N+1)-1:0] alloc_count_i,
  input logic     [$clog2(N+1)-1:0] retire_count_i,
  input logic     [          N-1:0] req_i,
  input lq_view_t [          N-1:0] entry_i,
  input sq_idx_t  [          N-1:0] sq_idx_i
);

  localparam int unsigned CountW = $clog2(N + 1);
  localparam int unsigned IndexW = $clog2(N);

  // Allocate at the tail and retire at the head, as the LQ does
  logic [IndexW-1:0] head_q;
  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q <= (32'(head_q) + 32'(retire_count_i) >= N) ?
          IndexW'(32'(head_q) + 32'(retire_count_i) - N) :
          IndexW'(32'(head_q) + 32'(retire_count_i));
      count_q <= count_q + alloc_count_i - retire_count_i;
    end
  end

  // Age matrix and replay selection under test
  logic         [         N-1:0][N-1:0] older;
  logic         [         N-1:0]        select;
  logic         [LOAD_PIPES-1:0]        replay_valid;
  pipe_replay_t [LOAD_PIPES-1:0]        replay;
  vaddr_t       [         N-1:0]        va;

  for (genvar e = 0; e < N; e++) begin : g_va
    assign va[e] = vaddr_t'(e);
  end

  sfl_lq_age #(
    .N(N)
  ) u_age (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .head_idx_i(lq_idx_t'(head_q)),
    .older_o   (older)
  );

  sfl_lq_replay #(
    .N(N)
  ) u_replay (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .req_i         (req_i),
    .older_i       (older),
    .entry_i       (entry_i),
    .sq_idx_i      (sq_idx_i),
    .va_i          (va),
    .select_o      (select),
    .replay_valid_o(replay_valid),
    .replay_o      (replay)
  );

  // Position of each entry counted from the head
  logic [N-1:0][IndexW-1:0] position;
  logic [N-1:0]             live;

  for (genvar e = 0; e < N; e++) begin : g_entry
    assign position[e] = (IndexW'(e) >= head_q) ? IndexW'(IndexW'(e) - head_q) :
        IndexW'(32'(e) + N - 32'(head_q));
    assign live[e] = (CountW'(position[e]) < count_q);
  end

  // Selection checks: at most one per pipe, the oldest requesters first
  int unsigned requested;
  int unsigned selected;
  logic        select_oldest;

  always_comb begin
    requested     = 0;
    selected      = 0;
    select_oldest = 1'b1;
    for (int unsigned a = 0; a < N; a++) begin
      requested += 32'(req_i[a]);
      selected += 32'(select[a]);
      for (int unsigned b = 0; b < N; b++) begin
        if (select[a] && req_i[b] && !select[b] && position[b] < position[a]) begin
          select_oldest = 1'b0;
        end
      end
    end
  end

  // Replay outputs one cycle after the selection
  logic    [N-1:0] selected_q;
  sq_idx_t [N-1:0] sq_idx_q;
  logic    [N-1:0] replayed;
  logic            replay_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      selected_q <= '0;
      sq_idx_q   <= '0;
    end else begin
      selected_q <= select;
      sq_idx_q   <= sq_idx_i;
    end
  end

  always_comb begin
    replayed  = '0;
    replay_ok = 1'b1;
    for (int unsigned p = 0; p < LOAD_PIPES; p++) begin
      if (replay_valid[p]) begin
        if (32'(replay[p].lq_idx) >= N || replayed[replay[p].lq_idx[IndexW-1:0]] ||
            replay[p].sq_idx != sq_idx_q[replay[p].lq_idx[IndexW-1:0]]) begin
          replay_ok = 1'b0;
        end
        replayed[replay[p].lq_idx[IndexW-1:0]] = 1'b1;
      end
    end
    if (replayed != selected_q) replay_ok = 1'b0;
  end

  logic select_ok;

  assign select_ok = ((select & ~req_i) == '0) &&
                     (selected == ((requested < LOAD_PIPES) ? requested : LOAD_PIPES));

`ifdef FORMAL
  // Start in reset, keep the queue within its depth and request only live entries
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume property (@(posedge clk_i) retire_count_i <= count_q);
  assume property (@(posedge clk_i) 32'(alloc_count_i) + 32'(count_q) <= N);
  assume property (@(posedge clk_i) (req_i & ~live) == '0);

  // Check the selection and the registered replays
  assert property (@(posedge clk_i) !rst_ni || select_ok);
  assert property (@(posedge clk_i) !rst_ni || select_oldest);
  assert property (@(posedge clk_i) !rst_ni || replay_ok);

  // Reach two replays in one cycle across the wrap
  cover property (@(posedge clk_i) rst_ni && replay_valid == '1 && selected_q[N-1] &&
                                   selected_q[0]);
`else
  // Keep the queue within its depth and request only live entries
  m_retire_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni) retire_count_i <= count_q);
  m_alloc_free :
  assume property (@(posedge clk_i) disable iff (!rst_ni) 32'(alloc_count_i) + 32'(count_q) <= N);
  m_request_live :
  assume property (@(posedge clk_i) disable iff (!rst_ni) (req_i & ~live) == '0);

  // Check the selection and the registered replays
  a_select_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_ok);
  a_select_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) select_oldest);
  a_replay_selected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_ok);
`endif

endmodule
