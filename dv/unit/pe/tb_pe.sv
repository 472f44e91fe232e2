module tb_pe;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int ERROR_LIMIT = 10;

  logic clk = 1'b0;
  logic start = 1'b0;
  logic done_256;
  logic done_64;
  int   errors_256;
  int   errors_64;
  int   checked_256;
  int   checked_64;
  int   cycles = 0;

  always #5 clk = ~clk;

  pe_bench #(
      .W(256),
      .LANES(16),
      .FAULT_LANE(3)
  ) bench_256 (
      .clk(clk),
      .start(start),
      .done(done_256),
      .errors(errors_256),
      .checked(checked_256)
  );

  pe_bench #(
      .W(64),
      .LANES(16),
      .FAULT_LANE(12)
  ) bench_64 (
      .clk(clk),
      .start(start),
      .done(done_64),
      .errors(errors_64),
      .checked(checked_64)
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycles);
    if (errors_256 + errors_64 >= ERROR_LIMIT)
      $fatal(1, "stopped at %0d errors", errors_256 + errors_64);
  end

  initial begin
    repeat (2) @(posedge clk);
    start = 1'b1;
    wait (done_256 && done_64);
    $display("256-bit: %0d lane results checked, %0d errors", checked_256, errors_256);
    $display("64-bit: %0d lane results checked, %0d errors", checked_64, errors_64);
    if (errors_256 != 0 || errors_64 != 0 || checked_256 < 10000 || checked_64 < 10000)
      $fatal(1, "FAIL");
    $display("PASS");
    $finish;
  end

endmodule
