// Residue modulo 2^RES_W - 1 of a wide value, left in carry-save form.
module cpn_residue #(
    parameter integer WIDTH = 256,
    parameter integer RES_W = 32
) (
    input  wire [WIDTH-1:0] res_value,
    output wire [RES_W-1:0] res_sum,
    output wire [RES_W-1:0] res_carry
);

  localparam integer WORDS = (WIDTH + RES_W - 1) / RES_W;

  wire [RES_W*WORDS-1:0] res_words;

  generate
    if (RES_W * WORDS == WIDTH) begin : g_exact
      assign res_words = res_value;
    end else begin : g_pad
      assign res_words = {{(RES_W * WORDS - WIDTH) {1'b0}}, res_value};
    end
  endgenerate

  generate
    if (WORDS == 1) begin : g_word
      assign res_sum   = res_words;
      assign res_carry = {RES_W{1'b0}};
    end else begin : g_tree
      cpn_residue_csa #(
          .WORDS(WORDS),
          .RES_W(RES_W)
      ) u_tree (
          .res_words(res_words),
          .res_sum  (res_sum),
          .res_carry(res_carry)
      );
    end
  endgenerate

endmodule
