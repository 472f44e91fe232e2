module tb_model;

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

  initial begin
    cpn_env env;
    cpn_tests tests;
    string vector_dir;

    ctl.rst_n = 1'b0;
    failures = 0;
    test_name = "model_vs_galois";
    if (!$value$plusargs("VECTORS=%s", vector_dir)) vector_dir = "build/vectors";
    env = new(ctl, lite_if, m0_if, m1_if, vector_dir);
    tests = new(env);
    tests.run(test_name);
    if (failures == 0) $display("PASS %s", test_name);
    else $display("FAILED %s: %0d failed checks", test_name, failures);
    $finish;
  end

endmodule
