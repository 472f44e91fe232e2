module tb;

  import cpn_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  cpn_ctl_if ctl (.clk(clk));
  cpn_axil_if lite_if (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  cpn_axi_if m0_if (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  cpn_axi_if m1_if (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  // DESIGN
  cpn_ntt dut (
      .clk           (clk),
      .rst_n         (ctl.rst_n),
      .s_axil_awvalid(lite_if.awvalid),
      .s_axil_awready(lite_if.awready),
      .s_axil_awaddr (lite_if.awaddr),
      .s_axil_awprot (lite_if.awprot),
      .s_axil_wvalid (lite_if.wvalid),
      .s_axil_wready (lite_if.wready),
      .s_axil_wdata  (lite_if.wdata),
      .s_axil_wstrb  (lite_if.wstrb),
      .s_axil_bvalid (lite_if.bvalid),
      .s_axil_bready (lite_if.bready),
      .s_axil_bresp  (lite_if.bresp),
      .s_axil_arvalid(lite_if.arvalid),
      .s_axil_arready(lite_if.arready),
      .s_axil_araddr (lite_if.araddr),
      .s_axil_arprot (lite_if.arprot),
      .s_axil_rvalid (lite_if.rvalid),
      .s_axil_rready (lite_if.rready),
      .s_axil_rdata  (lite_if.rdata),
      .s_axil_rresp  (lite_if.rresp),
      .m0_awvalid    (m0_if.awvalid),
      .m0_awready    (m0_if.awready),
      .m0_awid       (m0_if.awid),
      .m0_awaddr     (m0_if.awaddr),
      .m0_awlen      (m0_if.awlen),
      .m0_awsize     (m0_if.awsize),
      .m0_awburst    (m0_if.awburst),
      .m0_wvalid     (m0_if.wvalid),
      .m0_wready     (m0_if.wready),
      .m0_wdata      (m0_if.wdata),
      .m0_wstrb      (m0_if.wstrb),
      .m0_wlast      (m0_if.wlast),
      .m0_bvalid     (m0_if.bvalid),
      .m0_bready     (m0_if.bready),
      .m0_bid        (m0_if.bid),
      .m0_bresp      (m0_if.bresp),
      .m0_arvalid    (m0_if.arvalid),
      .m0_arready    (m0_if.arready),
      .m0_arid       (m0_if.arid),
      .m0_araddr     (m0_if.araddr),
      .m0_arlen      (m0_if.arlen),
      .m0_arsize     (m0_if.arsize),
      .m0_arburst    (m0_if.arburst),
      .m0_rvalid     (m0_if.rvalid),
      .m0_rready     (m0_if.rready),
      .m0_rid        (m0_if.rid),
      .m0_rdata      (m0_if.rdata),
      .m0_rresp      (m0_if.rresp),
      .m0_rlast      (m0_if.rlast),
      .m1_awvalid    (m1_if.awvalid),
      .m1_awready    (m1_if.awready),
      .m1_awid       (m1_if.awid),
      .m1_awaddr     (m1_if.awaddr),
      .m1_awlen      (m1_if.awlen),
      .m1_awsize     (m1_if.awsize),
      .m1_awburst    (m1_if.awburst),
      .m1_wvalid     (m1_if.wvalid),
      .m1_wready     (m1_if.wready),
      .m1_wdata      (m1_if.wdata),
      .m1_wstrb      (m1_if.wstrb),
      .m1_wlast      (m1_if.wlast),
      .m1_bvalid     (m1_if.bvalid),
      .m1_bready     (m1_if.bready),
      .m1_bid        (m1_if.bid),
      .m1_bresp      (m1_if.bresp),
      .m1_arvalid    (m1_if.arvalid),
      .m1_arready    (m1_if.arready),
      .m1_arid       (m1_if.arid),
      .m1_araddr     (m1_if.araddr),
      .m1_arlen      (m1_if.arlen),
      .m1_arsize     (m1_if.arsize),
      .m1_arburst    (m1_if.arburst),
      .m1_rvalid     (m1_if.rvalid),
      .m1_rready     (m1_if.rready),
      .m1_rid        (m1_if.rid),
      .m1_rdata      (m1_if.rdata),
      .m1_rresp      (m1_if.rresp),
      .m1_rlast      (m1_if.rlast),
      .irq_done      (ctl.irq_done),
      .irq_error     (ctl.irq_error)
  );

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles)
      $fatal(1, "watchdog: test %s seed %0d still running after %0d cycles", test_name, run_seed, watchdog_cycles);
  end

  // Protocol assertions count their own failures.
  always @(posedge clk) begin
    if (failures + lite_if.failures + m0_if.failures + m1_if.failures >= FAIL_LIMIT)
      abandon($sformatf("%0d protocol assertions failed", lite_if.failures + m0_if.failures + m1_if.failures));
  end

  // Assertions on the reset state start after the first edge in reset, because
  // a random start state only clears on that edge.
  always @(posedge clk) begin
    if (!ctl.rst_n) begin
      lite_if.check_reset <= 1'b1;
      m0_if.check_reset <= 1'b1;
      m1_if.check_reset <= 1'b1;
    end
  end

  // TEST
  initial begin
    cpn_env env;
    cpn_tests tests;
    string vector_dir;
    longint unsigned limit;

    cycle = 0;
    failures = 0;
    ctl.rst_n = 1'b1;
    #1 ctl.rst_n = 1'b0;

`ifdef VERILATOR
    if (!$value$plusargs("SEED=%d", run_seed)) run_seed = 0;
`else
    run_seed = $get_initial_random_seed();
`endif
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("VECTORS=%s", vector_dir)) vector_dir = "build/vectors";
    if ($value$plusargs("WATCHDOG=%d", limit)) watchdog_cycles = limit;
    $display("test %s seed %0d vectors %s", test_name, run_seed, vector_dir);

    env = new(ctl, lite_if, m0_if, m1_if, vector_dir);
    tests = new(env);
    repeat (2) @(posedge clk);
    tests.run(test_name);

    repeat (10) @(posedge clk);
    failures += lite_if.failures + m0_if.failures + m1_if.failures;
    if (failures == 0) $display("PASS %s seed %0d, %0d jobs checked, %0d cycles", test_name, run_seed, env.jobs_checked, cycle);
    else $display("FAILED %s seed %0d: %0d failed checks", test_name, run_seed, failures);
    $finish;
  end

endmodule
