  // Unit bench test selection

  // Size select
  bit full = 1'b0;
  logic clk_small;
  logic clk_full;

  assign clk_small = clk & ~full;
  assign clk_full = clk & full;

  // Test, seed and outcome
  string test_name;
  int seed = 1;
  int errors = 0;
  string first_error = "";
  longint watchdog_limit;

  // Read the test name, seed and watchdog limit, and seed the calling process
  task automatic read_test_args(input string default_test, input longint default_watchdog);
    watchdog_limit = default_watchdog;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = default_test;
    void'($value$plusargs("SEED=%d", seed));
    void'($value$plusargs("WATCHDOG=%d", watchdog_limit));
    void'($urandom(seed));
  endtask

  // Select the full-size instance with +FULL or a full_ prefix, which is removed
  function automatic void select_size();
    full = $test$plusargs("FULL");
    if (test_name.len() > 5 && test_name.substr(0, 4) == "full_") begin
      full = 1'b1;
      test_name = test_name.substr(5, test_name.len() - 1);
    end
  endfunction

  task automatic report_result();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d errors)", first_error, errors);
    $finish;
  endtask
