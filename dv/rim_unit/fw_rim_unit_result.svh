// ============================================================================
// fw_rim_unit_result.svh : run control of the unit testbenches
// ============================================================================

  string test_name;
  int    seed;
  int    errors;
  string first_error;

  function automatic void fail(input string reason);
    if (errors == 0) first_error = reason;
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %0t: %s", $time, reason);
  endfunction

  task automatic finish_test();
    if (errors == 0) begin
      $display("RESULT PASS %s seed=%0d", test_name, seed);
      $finish;
    end
    $display("RESULT FAIL %s seed=%0d %s", test_name, seed, first_error);
    $fatal(1, "%s failed with %0d errors", test_name, errors);
  endtask

  // Seeds the calling process, so call it first in the stimulus process
  task automatic start_test(input string name);
    if (!$value$plusargs("TEST=%s", test_name)) test_name = name;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    process::self().srandom(seed);
    if (test_name != name) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
  endtask
