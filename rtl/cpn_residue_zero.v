// Zero test of a carry-save residue modulo 2^32 - 1.
module cpn_residue_zero (
    input  wire [31:0] res_sum,
    input  wire [31:0] res_carry,
    output wire        res_zero
);

  // The pair adds up to 0, 2^32 - 1 or 2^33 - 2 exactly when the residue is zero, so no adder is needed.
  assign res_zero = (res_sum == ~res_carry) |
                    ((res_sum == 32'd0) & (res_carry == 32'd0)) |
                    ((&res_sum) & (&res_carry));

endmodule
