// Corner case reached check

  // Count a corner case that the run never reached as a failure
  task automatic check_seen(input string name, input int unsigned count);
    if (count == 0) begin
      failures++;
      $display("[%0d] %s: never seen, so the assertions were not exercised", cycle, name);
    end else begin
      $display("[%0d] %s: %0d", cycle, name, count);
    end
  endtask
