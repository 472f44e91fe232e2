// SECDED encoder for one 256-bit element with its position and step tag.
module cpn_ecc_enc (
    input  wire [255:0] data,
    input  wire         tile,  // tile parity of the writer
    input  wire         half,
    input  wire [ 13:0] pos,
    input  wire [  4:0] step,
    output wire [287:0] code
);

  // TAG SPREAD
  // Codes 0 to 2 take the position, then the tile parity, half and step, and
  // code 3 takes their XOR. Any tag difference then shows in two codes, so a
  // single-bit error in one of them cannot hide a stale or misplaced word.
  wire [20:0] tag_field = {tile, half, step, pos};
  wire [27:0] tag = {tag_field[20:14] ^ tag_field[13:7] ^ tag_field[6:0], tag_field};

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
