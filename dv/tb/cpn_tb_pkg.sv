package cpn_tb_pkg;

  // Testbench arithmetic mixes field widths, loop counters and register words on purpose.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */

  `include "cpn_defs.vh"

  typedef logic [255:0] elem_t;
  typedef logic [511:0] line_t;
  typedef logic [1023:0] desc_bits_t;

  localparam longint unsigned LINE_BYTES = 64;
  localparam longint unsigned ELEM_BYTES = 32;

  // RUN STATE
  longint unsigned cycle;
  longint unsigned watchdog_cycles = 1_500_000;
  int unsigned failures;
  int unsigned run_seed;
  string test_name = "";

  localparam int unsigned FAIL_LIMIT = 10;  // failed checks before a test stops

  // Ends a test that cannot go on; it has failed already.
  function automatic void abandon(string reason);
    $display("FAILED %s seed %0d: %0d failed checks, stopped early because %s", test_name, run_seed, failures,
             reason);
    $finish;
  endfunction

  function automatic void fail(string message);
    failures++;
    $error("test %s seed %0d: %s", test_name, run_seed, message);
    if (failures >= FAIL_LIMIT) abandon("later checks would only repeat the failures above");
  endfunction

  `include "cpn_tb_math.svh"
  `include "cpn_tb_model.svh"
  `include "cpn_tb_mem.svh"
  `include "cpn_tb_pass.svh"
  `include "cpn_tb_axi.svh"
  `include "cpn_tb_lite.svh"
  `include "cpn_tb_ring.svh"
  `include "cpn_tb_fault.svh"
  `include "cpn_tb_pri.svh"
  `include "cpn_tb_reg.svh"
  `include "cpn_tb_idle.svh"
  `include "cpn_tb_env.svh"
  `include "cpn_tb_tally.svh"
  `include "cpn_tb_tests.svh"

endpackage
