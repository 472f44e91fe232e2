// Residue modulo 2^32 - 1 of a wide value, left in carry-save form.
module cpn_residue #(
    parameter integer WIDTH = 256
) (
    input  wire [WIDTH-1:0] res_value,
    output wire [     31:0] res_sum,
    output wire [     31:0] res_carry
);

  localparam integer WORDS = (WIDTH + 31) / 32;

  wire [32*WORDS-1:0] res_words;

  generate
    if (32 * WORDS == WIDTH) begin : g_exact
      assign res_words = res_value;
    end else begin : g_pad
      assign res_words = {{(32 * WORDS - WIDTH) {1'b0}}, res_value};
    end
  endgenerate

  cpn_residue_csa #(
      .WORDS(WORDS)
  ) u_tree (
      .res_words(res_words),
      .res_sum  (res_sum),
      .res_carry(res_carry)
  );

endmodule
