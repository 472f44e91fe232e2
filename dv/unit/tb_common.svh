  // CLOCK, RESET, FAILURES
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  int errors = 0;
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // An ERROR_LIMIT of 0 lets a failing run go on to its end.
  task automatic fail(input string what);
    errors++;
    $error("%s: %s (cycle %0d)", TB_NAME, what, cycle);
    if (ERROR_LIMIT != 0 && errors >= ERROR_LIMIT) $fatal(1, "stopped at %0d errors", errors);
  endtask
