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

  // Queue pointers and age matrix
  logic [IndexW-1:0]             head_q;
  logic [CountW-1:0]             count_q;
  logic [     N-1:0][     N-1:0] older;
  logic [     N-1:0][IndexW-1:0] position;
  logic [     N-1:0]             live;

  formal_lq_queue #(
    .N(N)
  ) u_queue (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_count_i (alloc_count_i),
    .retire_count_i(retire_count_i),
    .head_o        (head_q),
    .count_o       (count_q),
    .older_o       (older),
    .position_o    (position),
    .live_o        (live)
  );

  // Replay selection under test
  logic         [         N-1:0] select;
  logic         [LOAD_PIPES-1:0] replay_valid;
  pipe_replay_t [LOAD_PIPES-1:0] replay;
  vaddr_t       [         N-1:0] va;

  for (genvar e = 0; e < N; e++) begin : g_va
    assign va[e] = vaddr_t'(e);
  end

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
  // Request only live entries
  assume property (@(posedge clk_i) (req_i & ~live) == '0);

  // Check the selection and the registered replays
  assert property (@(posedge clk_i) !rst_ni || select_ok);
  assert property (@(posedge clk_i) !rst_ni || select_oldest);
  assert property (@(posedge clk_i) !rst_ni || replay_ok);

  // Reach two replays in one cycle across the wrap
  cover property (@(posedge clk_i) rst_ni && replay_valid == '1 && selected_q[N-1] &&
                                   selected_q[0]);
`else
  // Request only live entries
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
