// SECDED decoder for one 256-bit element, one cycle from code to data.
module cpn_ecc_dec (
    input  wire         clk,
    input  wire [287:0] code,
    input  wire         half,   // expected tag
    input  wire [ 13:0] pos,
    input  wire [  4:0] step,
    output wire [255:0] data,
    output wire         corr,
    output wire         uncorr
);

  wire [27:0] tag = {pos[1:0], step, 1'b0, half, step, pos[13:7], pos[6:0]};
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

  assign corr   = |code_corr;
  assign uncorr = |code_uncorr;

endmodule
