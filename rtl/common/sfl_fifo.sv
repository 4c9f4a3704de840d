// Synchronous FIFO
module sfl_fifo #(
  parameter type T = logic [7:0],
  parameter int unsigned DEPTH = 4,
  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1,
  localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              flush_i,
  input  logic              push_valid_i,
  output logic              push_ready_o,
  input  T                  push_data_i,
  output logic              pop_valid_o,
  input  logic              pop_ready_i,
  output T                  pop_data_o,
  output logic [CountW-1:0] count_o
);

  `include "sfl_assert.svh"

  localparam logic [PtrW-1:0] LastIdx = PtrW'(DEPTH - 1);
  localparam logic [CountW-1:0] FullCount = CountW'(DEPTH);

  T                  storage_q   [DEPTH];
  logic [  PtrW-1:0] read_ptr_q;
  logic [  PtrW-1:0] read_ptr_d;
  logic [  PtrW-1:0] write_ptr_q;
  logic [  PtrW-1:0] write_ptr_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic              push;
  logic              pop;

  // Handshakes
  assign push_ready_o = (count_q != FullCount);
  assign pop_valid_o  = (count_q != '0);
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;
  assign pop_data_o   = storage_q[read_ptr_q];
  assign count_o      = count_q;

  // Advance pointers, wrapping at DEPTH
  always_comb begin
    read_ptr_d  = read_ptr_q;
    write_ptr_d = write_ptr_q;
    count_d     = count_q;
    if (push) begin
      write_ptr_d = (write_ptr_q == LastIdx) ? '0 : write_ptr_q + PtrW'(1);
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == LastIdx) ? '0 : read_ptr_q + PtrW'(1);
    end
    if (push && !pop) begin
      count_d = count_q + CountW'(1);
    end else if (pop && !push) begin
      count_d = count_q - CountW'(1);
    end
    if (flush_i) begin
      read_ptr_d  = '0;
      write_ptr_d = '0;
      count_d     = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      read_ptr_q  <= read_ptr_d;
      write_ptr_q <= write_ptr_d;
      count_q     <= count_d;
    end
  end

  // Store pushed entry
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  // Checks
`ifndef SYNTHESIS
  logic [  PtrW-1:0] pointer_span;
  logic [CountW-1:0] count_expected;
  assign count_expected = count_q + CountW'(push) - CountW'(pop);
  assign pointer_span = (write_ptr_q >= read_ptr_q) ? write_ptr_q - read_ptr_q
                                                    : PtrW'(DEPTH) - (read_ptr_q - write_ptr_q);
`endif

  `SFL_ASSERT_INIT(a_depth_nonzero, DEPTH > 0)
  `SFL_ASSERT(a_no_push_when_full, (count_q == FullCount) |-> !push)
  `SFL_ASSERT(a_no_pop_when_empty, (count_q == '0) |-> !pop)

  // Range checks only where the widths leave room for a bad value
  if (CountW'(DEPTH + 1) != '0) begin : g_count_range
    `SFL_ASSERT(a_count_in_range, count_q <= FullCount)
  end
  if (DEPTH != (1 << PtrW)) begin : g_pointer_range
    `SFL_ASSERT(a_pointers_in_range, (read_ptr_q <= LastIdx) && (write_ptr_q <= LastIdx))
  end

  `SFL_ASSERT(a_pointers_match_count,
              (count_q == FullCount) ? (pointer_span == '0) : (CountW'(pointer_span) == count_q))
  `SFL_ASSERT(a_count_step, !flush_i |=> (count_q == $past(count_expected)))
  `SFL_ASSERT(a_flush_empties, flush_i |=> (count_q == '0))
  `SFL_ASSERT_KNOWN(a_count_known, count_q)
  `SFL_ASSERT_KNOWN(a_handshake_known, {push_valid_i, pop_ready_i, flush_i})

endmodule
