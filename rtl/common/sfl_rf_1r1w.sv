// One-read one-write register file wrapper
module sfl_rf_1r1w #(
  parameter  int unsigned DEPTH = 64,
  parameter  int unsigned WIDTH = 64,
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             re_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [WIDTH-1:0] rdata_o,
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [WIDTH-1:0] wdata_i,
  input  logic [WIDTH-1:0] wmask_i
);

  `include "sfl_assert.svh"

  // A read of the row written on the same edge returns the old data, in
  // both the flop array and the macros.

  // Arrays up to the synthesis memory limit stay in flops
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseFlops = (DEPTH * WIDTH) <= FlopMaxBits;

  // Macro tile shape (fakeregfile_128x64, or fakeregfile_64x64)
  localparam int unsigned MacroDepth = ((DEPTH % 128) == 0) ? 128 : 64;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

  `SFL_ASSERT_INIT(a_shape_nonzero, (DEPTH > 1) && (WIDTH > 0))
  `SFL_ASSERT_INIT(a_shape_tiles, UseFlops || ((DEPTH % MacroDepth) == 0))

  // Stop elaboration too, because the check above is left out of synthesis
  if (!UseFlops && ((DEPTH % MacroDepth) != 0)) begin : g_bad_shape
    $error("%0d rows cannot be tiled from %0d-row macros", DEPTH, MacroDepth);
  end

  if (UseFlops) begin : g_flops
    logic [WIDTH-1:0] memory_q   [DEPTH];
    logic [WIDTH-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_data_q <= memory_q[raddr_i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory_q[waddr_i] <= (memory_q[waddr_i] & ~wmask_i) | (wdata_i & wmask_i);
      end
    end

`ifndef SYNTHESIS
    // Poison the output in simulation outside the cycle after a read, the
    // same way the macro model does, so a flop-sized array cannot hide a
    // use of stale read data.
    logic             read_q;
    logic [AddrW-1:0] read_addr_q;

    always_ff @(posedge clk_i) begin
      read_q      <= re_i;
      read_addr_q <= raddr_i;
    end

    assign rdata_o = read_q ? read_data_q : ~WIDTH'(read_addr_q);
`else
    assign rdata_o = read_data_q;
`endif
  end else begin : g_macros
    logic [PaddedWidth-1:0]                  write_data;
    logic [PaddedWidth-1:0]                  write_mask;
    logic [       Rows-1:0][PaddedWidth-1:0] row_read_data;
    logic [       RowW-1:0]                  read_row;
    logic [       RowW-1:0]                  write_row;
    logic [       RowW-1:0]                  read_row_q;
    logic [PaddedWidth-1:0]                  selected_read_data;

    assign write_data = PaddedWidth'(wdata_i);
    assign write_mask = PaddedWidth'(wmask_i);

    // Pick the macro rows from the upper address bits
    if (Rows > 1) begin : g_row_select
      assign read_row  = raddr_i[AddrW-1:MacroAddrW];
      assign write_row = waddr_i[AddrW-1:MacroAddrW];
    end else begin : g_single_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        if (MacroDepth == 128) begin : g_deep
          fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (re_i && (read_row == RowW'(r))),
            .raddr_in (raddr_i[MacroAddrW-1:0]),
            .rdata_out(row_read_data[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk_i),
            .wen_in   (we_i && (write_row == RowW'(r))),
            .waddr_in (waddr_i[MacroAddrW-1:0]),
            .wdata_in (write_data[c*MacroWidth+:MacroWidth]),
            .wmask_in (write_mask[c*MacroWidth+:MacroWidth])
          );
        end else begin : g_shallow
          fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (re_i && (read_row == RowW'(r))),
            .raddr_in (raddr_i[MacroAddrW-1:0]),
            .rdata_out(row_read_data[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk_i),
            .wen_in   (we_i && (write_row == RowW'(r))),
            .waddr_in (waddr_i[MacroAddrW-1:0]),
            .wdata_in (write_data[c*MacroWidth+:MacroWidth]),
            .wmask_in (write_mask[c*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Remember which row was read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign selected_read_data = row_read_data[read_row_q];
    assign rdata_o            = selected_read_data[WIDTH-1:0];

    if (PaddedWidth > WIDTH) begin : g_pad
      logic [PaddedWidth-WIDTH-1:0] unused_pad_bits;
      assign unused_pad_bits = selected_read_data[PaddedWidth-1:WIDTH];
    end
  end

  // Checks
  `SFL_ASSERT_KNOWN(a_enables_known, {re_i, we_i})
  `SFL_ASSERT(a_read_known, re_i |-> !$isunknown(raddr_i))
  `SFL_ASSERT(a_write_known, we_i |-> !$isunknown({waddr_i, wmask_i}))
  `SFL_ASSERT(a_read_in_range, re_i |-> (32'(raddr_i) < DEPTH))
  `SFL_ASSERT(a_write_in_range, we_i |-> (32'(waddr_i) < DEPTH))

endmodule
