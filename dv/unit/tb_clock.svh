  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: no end after %0d cycles", CYCLE_LIMIT);
      $finish;
    end
  end
