// Product of two residues modulo 2^32 - 1 from four 16 x 16 tiles, left in carry-save form.
module cpn_residue_mul (
    input  wire        clk,
    input  wire [31:0] res_a,
    input  wire [31:0] res_b,
    output reg  [31:0] res_sum_s2,
    output reg  [31:0] res_carry_s2
);

  // TILES
  reg [31:0] res_low_s1;
  reg [31:0] res_high_s1;
  reg [31:0] res_cross0_s1;
  reg [31:0] res_cross1_s1;

  always @(posedge clk) begin
    res_low_s1    <= {16'd0, res_a[15:0]} * {16'd0, res_b[15:0]};
    res_high_s1   <= {16'd0, res_a[31:16]} * {16'd0, res_b[31:16]};
    res_cross0_s1 <= {16'd0, res_a[15:0]} * {16'd0, res_b[31:16]};
    res_cross1_s1 <= {16'd0, res_a[31:16]} * {16'd0, res_b[15:0]};
  end

  // SUM OF TILES
  // The high tile carries weight 2^32, which is 1, and a cross tile times 2^16 is a rotation by 16.
  wire [31:0] res_sum_c;
  wire [31:0] res_carry_c;

  cpn_residue_csa #(
      .WORDS(4)
  ) u_tree (
      .res_words({
        res_cross1_s1[15:0],
        res_cross1_s1[31:16],
        res_cross0_s1[15:0],
        res_cross0_s1[31:16],
        res_high_s1,
        res_low_s1
      }),
      .res_sum(res_sum_c),
      .res_carry(res_carry_c)
  );

  always @(posedge clk) begin
    res_sum_s2   <= res_sum_c;
    res_carry_s2 <= res_carry_c;
  end

endmodule
