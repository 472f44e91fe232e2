`ifdef CPN_FAULT_HOOKS
module cpn_ls_hook #(
    parameter int IN_W  = 64,
    parameter int OUT_W = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic [ IN_W-1:0] pri_in,
    input logic [OUT_W-1:0] pri_out,
    input logic             mismatch
);

  logic [ IN_W-1:0] forced_in;
  logic [OUT_W-1:0] forced_out;
  bit on_out;
  bit holding;
  bit mismatch_before;

  initial begin
    holding = 0;
    mismatch_before = 0;
  end

  always @(posedge clk) begin
    if (rst_n && mismatch && !mismatch_before) begin
      cpn_tb_pkg::ls_mismatches++;
      cpn_tb_pkg::ls_mismatch_cycle = cpn_tb_pkg::cycle;
    end
    mismatch_before = rst_n && mismatch;
  end

  // One bit of the shadow's view is wrong for exactly one rising edge. The
  // forced nets belong to the shadow instance, so the primary runs on.
  always @(negedge clk) begin
    if (holding) begin
      if (on_out) release cpn_ls.pri_out;
      else release cpn_ls.pri_in;
      holding = 0;
    end else if (cpn_tb_pkg::ls_armed && cpn_tb_pkg::cycle >= cpn_tb_pkg::ls_after) begin
      on_out = cpn_tb_pkg::ls_on_out;
      if (on_out) begin
        cpn_tb_pkg::ls_bit = $urandom_range(OUT_W - 1);
        forced_out = pri_out ^ (OUT_W'(1) << cpn_tb_pkg::ls_bit);
        force cpn_ls.pri_out = forced_out;
      end else begin
        cpn_tb_pkg::ls_bit = $urandom_range(IN_W - 1);
        forced_in = pri_in ^ (IN_W'(1) << cpn_tb_pkg::ls_bit);
        force cpn_ls.pri_in = forced_in;
      end
      holding = 1;
      cpn_tb_pkg::ls_armed = 0;
      cpn_tb_pkg::ls_forced++;
      cpn_tb_pkg::ls_forced_cycle = cpn_tb_pkg::cycle;
      $display("[%0d] fault: %m flips %s bit %0d of %0d for one cycle", cpn_tb_pkg::cycle,
               on_out ? "pri_out" : "pri_in", cpn_tb_pkg::ls_bit, on_out ? OUT_W : IN_W);
    end
  end

endmodule

bind cpn_ls cpn_ls_hook #(
    .IN_W (IN_W),
    .OUT_W(OUT_W)
) u_fault_hook (
    .clk     (clk),
    .rst_n   (rst_n),
    .pri_in  (pri_in),
    .pri_out (pri_out),
    .mismatch(mismatch)
);
`endif
