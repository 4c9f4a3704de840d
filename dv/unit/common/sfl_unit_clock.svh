// Unit bench clock, reset and watchdog

  // Count against the bench's own WatchdogCycles
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  longint clock_count = 0;
  int unsigned seed = 1;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    clock_count <= clock_count + 1;
    if (clock_count >= WatchdogCycles) begin
      $display("WATCHDOG: no end after %0d cycles (test cycle %0d)", clock_count, cycle);
      $fatal(1, "watchdog expired");
    end
  end
