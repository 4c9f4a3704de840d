// Simulation model of the fakeram_256x64 macro
module fakeram_256x64 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [ 7:0] addr_in,
  input  logic [63:0] wd_in,
  output logic [63:0] rd_out
);

  localparam int unsigned Depth = 256;
  localparam int unsigned Width = 64;

  logic [Width-1:0] memory_q    [Depth];
  logic [Width-1:0] read_data_q;
  logic             read_q;
  logic [      7:0] read_addr_q;

  // Write, or read the old row
  always_ff @(posedge clk) begin
    read_q      <= ce_in && !we_in;
    read_addr_q <= addr_in;
    if (ce_in && we_in) begin
      memory_q[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      read_data_q <= memory_q[addr_in];
    end
  end

  // The macro promises rd_out only in the cycle after a read. Every other
  // cycle drives all ones xor the sampled address, so a design that relies
  // on held read data sees a wrong value instead of a plausible one.
  assign rd_out = read_q ? read_data_q : ~Width'(read_addr_q);

endmodule
