// One (72,64) SECDED decoder, syndrome registered ahead of the correction.
module cpn_secded_dec (
    input  wire        clk,
    input  wire [71:0] code,
    input  wire [ 6:0] tag,    // tag the reader expects
    output wire [63:0] data,   // one cycle after code
    output wire        corr,
    output wire        uncorr
);

  `include "cpn_secded.vh"

  // SYNDROME
  wire [7:0] syndrome_s0;

  genvar row;
  generate
    for (row = 0; row < 8; row = row + 1) begin : g_row
      localparam [63:0] DATA_MASK = cpn_secded_row(row);
      localparam [6:0] TAG_MASK = cpn_secded_tag_row(row);
      assign syndrome_s0[row] = ^(code[63:0] & DATA_MASK) ^ ^(tag & TAG_MASK) ^ code[64+row];
    end
  endgenerate

  reg [ 7:0] syndrome_s1;
  reg [63:0] data_s1;

  always @(posedge clk) begin
    syndrome_s1 <= syndrome_s0;
    data_s1     <= code[63:0];
  end

  // CORRECTION
  wire [63:0] flip_s1;
  wire [ 7:0] check_hit_s1;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin : g_data
      localparam [7:0] COLUMN = cpn_secded_col(bit_index);
      assign flip_s1[bit_index] = (syndrome_s1 == COLUMN);
    end
    for (bit_index = 0; bit_index < 8; bit_index = bit_index + 1) begin : g_check
      assign check_hit_s1[bit_index] = (syndrome_s1 == (8'h01 << bit_index));
    end
  endgenerate

  assign data   = data_s1 ^ flip_s1;
  assign corr   = |{flip_s1, check_hit_s1};
  assign uncorr = (syndrome_s1 != 8'h00) && !corr;

endmodule
