// FIFO order and occupancy proof
module formal_fifo #(
  parameter int unsigned DEPTH = 3,
  parameter int unsigned WIDTH = 4
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             flush_i,
  input logic             push_valid_i,
  input logic [WIDTH-1:0] push_data_i,
  input logic             pop_ready_i
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned IndexW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              push_ready;
  logic              pop_valid;
  logic [ WIDTH-1:0] pop_data;
  logic [CountW-1:0] count;

  sfl_fifo #(
    .T    (logic [WIDTH-1:0]),
    .DEPTH(DEPTH)
  ) u_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data),
    .count_o     (count)
  );

  // Reference queue
  logic [ DEPTH-1:0][WIDTH-1:0] model_q;
  logic [CountW-1:0]            model_count_q;
  logic [ WIDTH-1:0]            model_head_data;
  logic [IndexW-1:0]            model_head_q;
  logic [IndexW-1:0]            model_tail;
  logic                         model_full;
  logic                         model_empty;
  logic                         push_fire;
  logic                         pop_fire;

  assign model_full = (model_count_q == CountW'(DEPTH));
  assign model_empty = (model_count_q == '0);
  assign push_fire = push_valid_i && push_ready;
  assign pop_fire = pop_valid && pop_ready_i;
  assign model_head_data = model_q[model_head_q];
  assign model_tail = (32'(model_head_q) + 32'(model_count_q) >= DEPTH) ?
      IndexW'(32'(model_head_q) + 32'(model_count_q) - DEPTH) :
      IndexW'(32'(model_head_q) + 32'(model_count_q));

  // Track the pushed values in order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_count_q <= '0;
      model_head_q  <= '0;
    end else if (flush_i) begin
      model_count_q <= '0;
      model_head_q  <= '0;
    end else begin
      model_count_q <= model_count_q + CountW'(push_fire) - CountW'(pop_fire);
      if (pop_fire) begin
        model_head_q <= (32'(model_head_q) == DEPTH - 1) ? '0 : model_head_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !flush_i && push_fire) begin
      model_q[model_tail] <= push_data_i;
    end
  end

`ifdef FORMAL
  // Start in reset
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) started_q <= 1'b1;
  assume property (@(posedge clk_i) started_q || !rst_ni);

  // Check occupancy, flags and the head value
  assert property (@(posedge clk_i) !rst_ni || count == model_count_q);
  assert property (@(posedge clk_i) !rst_ni || push_ready == !model_full);
  assert property (@(posedge clk_i) !rst_ni || pop_valid == !model_empty);
  assert property (@(posedge clk_i) !rst_ni || !pop_valid || pop_data == model_head_data);
  assert property (@(posedge clk_i) rst_ni || (!pop_valid && count == '0));

  // Reach a pop from a full queue at the last slot
  cover property (@(posedge clk_i) rst_ni && model_full && pop_fire &&
                                   32'(model_head_q) == DEPTH - 1);
`else
  // Check occupancy, flags and the head value
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count == model_count_q);
  a_full_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_ready != model_full);
  a_empty_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid != model_empty);
  a_pop_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid |-> pop_data == model_head_data);
  a_idle_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !pop_valid && count == '0);
`endif

endmodule
