// Two-stage right shift by a field-constant amount, in steps of 16 bits and then of 1 bit.
module cpn_barrett_shift #(
    parameter integer IN_W  = 512,
    parameter integer OUT_W = 256,
    parameter integer AMT_W = 9
) (
    input  wire             clk,
    input  wire [ IN_W-1:0] shf_in,
    input  wire [AMT_W-1:0] shf_amount,  // static during a job
    output reg  [OUT_W-1:0] shf_out_s2
);

  localparam integer MID_W = OUT_W + 15;

  // STAGE 1, COARSE
  wire [ IN_W-1:0] shf_coarse = shf_in >> {shf_amount[AMT_W-1:4], 4'd0};

  reg  [MID_W-1:0] shf_coarse_s1;

  generate
    if (IN_W >= MID_W) begin : g_wide
      always @(posedge clk) shf_coarse_s1 <= shf_coarse[MID_W-1:0];
      if (IN_W > MID_W) begin : g_drop
        /* verilator lint_off UNUSEDSIGNAL */
        // Bits above the window can only reach the output through a shift amount beyond the field width.
        wire shf_unused = |shf_coarse[IN_W-1:MID_W];
        /* verilator lint_on UNUSEDSIGNAL */
      end
    end else begin : g_narrow
      always @(posedge clk) shf_coarse_s1 <= {{(MID_W - IN_W) {1'b0}}, shf_coarse};
    end
  endgenerate

  // STAGE 2, FINE
  reg [3:0] shf_fine_s1;
  always @(posedge clk) shf_fine_s1 <= shf_amount[3:0];

  wire [MID_W-1:0] shf_fine = shf_coarse_s1 >> shf_fine_s1;

  always @(posedge clk) shf_out_s2 <= shf_fine[OUT_W-1:0];

  /* verilator lint_off UNUSEDSIGNAL */
  // The top 15 bits of the fine shift are zero whenever the output is in range.
  wire shf_fine_unused = |shf_fine[MID_W-1:OUT_W];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
