// SECDED encoder for one 256-bit element with its position and step tag.
module cpn_ecc_enc (
    input  wire [255:0] data,
    input  wire         tile,  // tile parity of the writer
    input  wire         half,
    input  wire [ 13:0] pos,
    input  wire [  4:0] step,
    output wire [287:0] code
);

  `include "cpn_ecc_tag.vh"

  wire [27:0] tag = cpn_ecc_tag(tile, half, step, pos);

  genvar index;
  generate
    for (index = 0; index < 4; index = index + 1) begin : g_code
      cpn_secded_enc u_enc (
          .data(data[64*index+:64]),
          .tag (tag[7*index+:7]),
          .code(code[72*index+:72])
      );
    end
  endgenerate

endmodule
