// One remainder candidate x - q p - j p of the Barrett reduction, three cycles after its inputs.
module cpn_barrett_rem #(
    parameter integer WIDTH = 258
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] rem_x,
    input  wire [WIDTH-1:0] rem_sum,    // q p in carry-save form
    input  wire [WIDTH-1:0] rem_carry,
    input  wire [WIDTH-1:0] rem_neg,    // ones' complement of j p
    input  wire [      1:0] rem_bias,   // one for each complemented row
    output wire [WIDTH-1:0] rem_out
);

  wire [WIDTH-1:0] rem_tree_sum;
  wire [WIDTH-1:0] rem_tree_carry;

  cpn_mul_csa #(
      .ROWS  (5),
      .WIDTH (WIDTH),
      .STAGES(1)
  ) u_tree (
      .clk(clk),
      .csa_rows({{(WIDTH - 2) {1'b0}}, rem_bias, rem_neg, ~rem_carry, ~rem_sum, rem_x}),
      .csa_sum(rem_tree_sum),
      .csa_carry(rem_tree_carry)
  );

  cpn_pe_cpa #(
      .WIDTH(WIDTH)
  ) u_add (
      .clk       (clk),
      .cpa_x     (rem_tree_sum),
      .cpa_y     (rem_tree_carry),
      .cpa_cin   (1'b0),
      .cpa_sum_s2(rem_out)
  );

endmodule
