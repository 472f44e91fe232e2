// SECDED decoder for one 256-bit element, one cycle from code to data.
module cpn_ecc_dec (
    input  wire         clk,
    input  wire [287:0] code,
    input  wire         tile,   // expected tag
    input  wire         half,
    input  wire [ 13:0] pos,
    input  wire [  4:0] step,
    output wire [255:0] data,
    output wire         corr,
    output wire         uncorr
);

  wire [20:0] tag_field = {tile, half, step, pos};
  wire [27:0] tag = {tag_field[20:14] ^ tag_field[13:7] ^ tag_field[6:0], tag_field};
  wire [ 3:0] code_corr;
  wire [ 3:0] code_uncorr;

  genvar index;
  generate
    for (index = 0; index < 4; index = index + 1) begin : g_code
      cpn_secded_dec u_dec (
          .clk   (clk),
          .code  (code[72*index+:72]),
          .tag   (tag[7*index+:7]),
          .data  (data[64*index+:64]),
          .corr  (code_corr[index]),
          .uncorr(code_uncorr[index])
      );
    end
  endgenerate

  // A tag difference leaves at least one code uncorrectable. The element is
  // then never reported corrected, even where another code took the
  // difference for a single-bit error.
  assign uncorr = |code_uncorr;
  assign corr   = |code_corr && !uncorr;

endmodule
