// SECDED check of one coded element against the tag that its reader expects.
module cpn_wr_check (
    input  wire [287:0] code,
    input  wire         tile,
    input  wire         half,
    input  wire [ 13:0] pos,
    input  wire [  4:0] step,
    output wire         bad    // any syndrome bit set, a single-bit error included
);

  `include "cpn_secded.vh"

  wire [20:0] tag_field = {tile, half, step, pos};
  wire [27:0] tag = {tag_field[20:14] ^ tag_field[13:7] ^ tag_field[6:0], tag_field};
  wire [31:0] syndrome;

  genvar index;
  genvar row;
  generate
    for (index = 0; index < 4; index = index + 1) begin : g_code
      for (row = 0; row < 8; row = row + 1) begin : g_row
        localparam [63:0] DATA_MASK = cpn_secded_row(row);
        localparam [6:0] TAG_MASK = cpn_secded_tag_row(row);
        assign syndrome[8*index+row] = ^(code[72*index+:64] & DATA_MASK) ^
            ^(tag[7*index+:7] & TAG_MASK) ^ code[72*index+64+row];
      end
    end
  endgenerate

  assign bad = |syndrome;

endmodule
