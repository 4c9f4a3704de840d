// Unit bench seeding and checks
package tb_unit_pkg;

  // Take the seed plusarg, default 1, and seed the generator
  function automatic int unsigned take_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    return seed;
  endfunction

  // Expected-versus-seen checks with counts, groups and the verdict
  class UnitChecker;
    int unsigned seed = 1;
    longint      cycle;
    int unsigned errors;
    int unsigned checks;
    int unsigned error_limit = 300;
    string       first_error;
    int unsigned groups_passed;
    int unsigned groups_failed;
    int unsigned group_errors_from;
    int unsigned group_checks_from;

    // Seed the generator for one run and name the seed in failing cases
    function void reseed(int unsigned value);
      seed = value;
      void'($urandom(value));
    endfunction

    // Count a mismatch and print it as a failing case
    virtual function void error(string operation, string expected, string seen);
      errors++;
      if (errors == 1) first_error = $sformatf("seed %0d cycle %0d %s", seed, cycle, operation);
      if (errors <= error_limit)
        $display("ERROR seed=%0d cycle=%0d op=%s expected=%s seen=%s", seed, cycle, operation,
                 expected, seen);
    endfunction

    function void expect_true(bit condition, string operation, string expected, string seen);
      checks++;
      if (!condition) error(operation, expected, seen);
    endfunction

    // Check a condition whose message already names the values
    function void expect_that(bit condition, string what);
      expect_true(condition, what, "true", "false");
    endfunction

    // Report a group from the counts taken at its start. A group without a
    // check fails, because it shows that the stimulus never reached it.
    function void report(string name, int unsigned errors_before, int unsigned checks_before);
      int unsigned group_errors = errors - errors_before;
      int unsigned group_checks = checks - checks_before;
      if (group_errors == 0 && group_checks > 0) begin
        groups_passed++;
        $display("[%0d] %s: passed, %0d checks", cycle, name, group_checks);
      end else begin
        groups_failed++;
        $display("[%0d] %s: FAILED, %0d errors in %0d checks", cycle, name, group_errors,
                 group_checks);
      end
      group_errors_from = errors;
      group_checks_from = checks;
    endfunction

    // Report the checks since the previous group
    function void close_group(string name);
      report(name, group_errors_from, group_checks_from);
    endfunction

    // Print the totals and the verdict line the test runner reads
    function void summary();
      $display("[%0d] summary: %0d groups passed, %0d failed, %0d checks, %0d errors", cycle,
               groups_passed, groups_failed, checks, errors);
      if (errors == 0 && groups_failed == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors, first at %s", errors, first_error);
    endfunction
  endclass

endpackage
