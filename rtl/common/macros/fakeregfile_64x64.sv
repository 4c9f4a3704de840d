// Simulation model of the fakeregfile_64x64 macro
module fakeregfile_64x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [ 5:0] raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [ 5:0] waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  localparam int unsigned Depth = 64;
  localparam int unsigned Width = 64;

  logic [Width-1:0] memory_q    [Depth];
  logic [Width-1:0] read_data_q;
  logic             read_q;
  logic [      5:0] read_addr_q;

  // Read samples the row before a write on the same edge, so a read of the
  // row being written returns the old data.
  always_ff @(posedge rclk) begin
    read_q      <= ren_in;
    read_addr_q <= raddr_in;
    if (ren_in) begin
      read_data_q <= memory_q[raddr_in];
    end
  end

  // Write masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Without a read in the previous cycle, drive all ones xor the address
  assign rdata_out = read_q ? read_data_q : ~Width'(read_addr_q);

endmodule
