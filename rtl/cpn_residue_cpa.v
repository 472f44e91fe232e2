// Two-stage end-around-carry adder that resolves a 64-bit carry-save residue modulo 2^64 - 1.
module cpn_residue_cpa (
    input  wire        clk,
    input  wire [63:0] res_sum,
    input  wire [63:0] res_carry,
    output reg  [63:0] res_value_s2
);

  // STAGE 1, HALF SUMS
  reg [32:0] res_low_s1;
  reg [32:0] res_high_s1;

  always @(posedge clk) begin
    res_low_s1  <= {1'b0, res_sum[31:0]} + {1'b0, res_carry[31:0]};
    res_high_s1 <= {1'b0, res_sum[63:32]} + {1'b0, res_carry[63:32]};
  end

  // STAGE 2, CARRIES
  // The carry out of bit 63 wraps to bit 0. When the low half carries into the high half, the low
  // half cannot be all ones, so the wrapped carry never reaches the high half a second time.
  wire res_wrap = res_high_s1[32] | ((&res_high_s1[31:0]) & res_low_s1[32]);
  wire res_low_full = (&res_low_s1[31:0]) & res_wrap;
  wire [31:0] res_low_c = res_low_s1[31:0] + {31'd0, res_wrap};
  wire [31:0] res_high_c = res_high_s1[31:0] + {31'd0, res_low_s1[32] | res_low_full};

  always @(posedge clk) res_value_s2 <= {res_high_c, res_low_c};

endmodule
