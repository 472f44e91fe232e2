// End-around-carry adder that resolves a carry-save residue modulo 2^32 - 1.
module cpn_residue_add (
    input  wire [31:0] res_sum,
    input  wire [31:0] res_carry,
    output wire [31:0] res_value
);

  wire [32:0] res_plain = {1'b0, res_sum} + {1'b0, res_carry};
  wire [31:0] res_wrapped = res_sum + res_carry + 32'd1;

  assign res_value = res_plain[32] ? res_wrapped : res_plain[31:0];

endmodule
