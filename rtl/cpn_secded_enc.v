// Check bits of one (72,64) SECDED code over data and a seven-bit tag.
module cpn_secded_enc (
    input  wire [63:0] data,
    input  wire [ 6:0] tag,
    output wire [71:0] code
);

  `include "cpn_secded.vh"

  wire [7:0] check;

  genvar row;
  generate
    for (row = 0; row < 8; row = row + 1) begin : g_row
      localparam [63:0] DATA_MASK = cpn_secded_row(row);
      localparam [6:0] TAG_MASK = cpn_secded_tag_row(row);
      assign check[row] = ^(data & DATA_MASK) ^ ^(tag & TAG_MASK);
    end
  endgenerate

  assign code = {check, data};

endmodule
