// Unit test bookkeeping

package au_tb_pkg;

  int unsigned passed = 0;
  int unsigned failed = 0;

  // Count one comparison and print the first failures
  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $display("FAIL %0t: %s", $time, what);
      end
    end
  endfunction

  function automatic void progress(string what);
    $display("[%0t] %s", $time, what);
  endfunction

  // Stop a run that has not ended by the given time
  task automatic watchdog(longint unsigned limit);
    #(limit);
    $display("FAIL watchdog: no end after %0d time units", limit);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  endtask

  // Print the closing line and stop
  function automatic void finish();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "unit test failed");
    end
    $finish;
  endfunction

endpackage
