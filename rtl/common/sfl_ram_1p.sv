// One-port RAM wrapper
module sfl_ram_1p #(
  parameter  int unsigned DEPTH = 256,
  parameter  int unsigned WIDTH = 64,
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             ce_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [WIDTH-1:0] wdata_i,
  output logic [WIDTH-1:0] rdata_o
);

  `include "sfl_assert.svh"

  // Arrays up to the synthesis memory limit stay in flops
  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseFlops = (DEPTH * WIDTH) <= FlopMaxBits;

  // Macro tile shape (fakeram_256x64)
  localparam int unsigned MacroDepth = 256;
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
      if (ce_i && we_i) begin
        memory_q[addr_i] <= wdata_i;
      end
      if (ce_i && !we_i) begin
        read_data_q <= memory_q[addr_i];
      end
    end

`ifndef SYNTHESIS
    // Poison the output in simulation outside the cycle after a read, the
    // same way the macro model does, so a flop-sized array cannot hide a
    // use of stale read data.
    logic             read_q;
    logic [AddrW-1:0] read_addr_q;

    always_ff @(posedge clk_i) begin
      read_q      <= ce_i && !we_i;
      read_addr_q <= addr_i;
    end

    assign rdata_o = read_q ? read_data_q : ~WIDTH'(read_addr_q);
`else
    assign rdata_o = read_data_q;
`endif
  end else begin : g_macros
    logic [PaddedWidth-1:0]                  write_data;
    logic [       Rows-1:0][PaddedWidth-1:0] row_read_data;
    logic [       RowW-1:0]                  row;
    logic [       RowW-1:0]                  read_row_q;
    logic [PaddedWidth-1:0]                  selected_read_data;

    assign write_data = PaddedWidth'(wdata_i);

    // Pick the macro row from the upper address bits
    if (Rows > 1) begin : g_row_select
      assign row = addr_i[AddrW-1:MacroAddrW];
    end else begin : g_single_row
      assign row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Columns; c++) begin : g_column
        fakeram_256x64 u_macro (
          .clk    (clk_i),
          .ce_in  (ce_i && (row == RowW'(r))),
          .we_in  (we_i),
          .addr_in(addr_i[MacroAddrW-1:0]),
          .wd_in  (write_data[c*MacroWidth+:MacroWidth]),
          .rd_out (row_read_data[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Remember which row was read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (ce_i && !we_i) begin
        read_row_q <= row;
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
  `SFL_ASSERT_KNOWN(a_enable_known, ce_i)
  `SFL_ASSERT(a_access_known, ce_i |-> !$isunknown({we_i, addr_i}))
  `SFL_ASSERT(a_address_in_range, ce_i |-> (32'(addr_i) < DEPTH))

endmodule
