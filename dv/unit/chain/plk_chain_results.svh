// Pass and fail counts

int passed = 0;
int failed = 0;
int mismatches = 0;

task automatic check(input bit ok, input string name);
  if (ok) begin
    passed++;
    $display("  pass  %s", name);
  end else begin
    failed++;
    $display("  FAIL  %s", name);
  end
endtask

// Print the totals and stop
task automatic finish_test(input string bench);
  $display("%0d passed, %0d failed", passed, failed);
  if (failed != 0) $fatal(1, "%s failed", bench);
  $finish;
endtask
