// Drain chunk shape: the first of the 32 consecutive tile outputs that block b of chunk c holds.
module cpn_drain_chunk (
    input  wire [ 3:0] log_n,
    input  wire        reversed,     // outputs in bit-reversed order
    input  wire [ 3:0] chunk,
    input  wire [ 5:0] block,
    output reg  [13:0] first_output
);

  always @(*) begin
    case (log_n)
      4'd14:
      first_output = reversed ? {block[5:1], chunk[2:0], block[0], 5'd0} :
          {block, chunk[0], chunk[1], chunk[2], 5'd0};
      4'd13:
      first_output = reversed ? {chunk[2], block[5:1], chunk[1:0], block[0], 5'd0} :
          {chunk[2], block, chunk[0], chunk[1], 5'd0};
      4'd12:
      first_output = reversed ? {chunk[2:1], block[5:1], chunk[0], block[0], 5'd0} :
          {chunk[2:1], block, chunk[0], 5'd0};
      4'd11: first_output = {chunk[2:0], block, 5'd0};
      default: first_output = {chunk, block[4:0], 5'd0};
    endcase
  end

endmodule
