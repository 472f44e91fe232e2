// Zero test of a carry-save residue modulo 2^RES_W - 1.
module cpn_residue_zero #(
    parameter integer RES_W = 32
) (
    input  wire [RES_W-1:0] res_sum,
    input  wire [RES_W-1:0] res_carry,
    output wire             res_zero
);

  // The pair adds up to 0, 2^RES_W - 1 or 2^(RES_W + 1) - 2 exactly when the residue is zero, so no
  // adder is needed.
  assign res_zero = (res_sum == ~res_carry) |
                    ((res_sum == {RES_W{1'b0}}) & (res_carry == {RES_W{1'b0}})) |
                    ((&res_sum) & (&res_carry));

endmodule
