// Check counters of a unit bench

int unsigned passed = 0;
int unsigned failed = 0;

// The mutant runs pass +stop_on_fail, because a first failure decides them
function automatic void check(bit ok, string what);
  if (ok) begin
    passed++;
  end else begin
    failed++;
    if (failed < 20) $display("FAIL %0t: %s", $time, what);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
  end
endfunction
