// SECDED encoder for one 256-bit element with its position and step tag.
module cpn_ecc_enc (
    input  wire [255:0] data,
    input  wire         half,
    input  wire [ 13:0] pos,
    input  wire [  4:0] step,
    output wire [287:0] code
);

  // TAG SPREAD
  // The step sits in codes 2 and 3 and position bits 1:0 in codes 0 and 3,
  // because a stale word or a swapped neighbour then still shows in one code
  // when a single-bit error in the other one is miscorrected.
  wire [27:0] tag = {pos[1:0], step, 1'b0, half, step, pos[13:7], pos[6:0]};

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
