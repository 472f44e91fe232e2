// Drain gather select: the 32 outputs of a burst out of a 64-element gather.
module cpn_wr_sel #(
    parameter integer WORD_W = 256
) (
    input  wire [          1:0] mode,
    input  wire                 select,
    input  wire [64*WORD_W-1:0] gather,
    output reg  [32*WORD_W-1:0] burst
);

  localparam [1:0] SEL_LINEAR = 2'd0;
  localparam [1:0] SEL_REVERSED = 2'd1;

  function automatic integer bitrev5;
    input integer value;
    integer k;
    begin
      bitrev5 = 0;
      for (k = 0; k < 5; k = k + 1) if (((value >> k) & 1) != 0) bitrev5 = bitrev5 | (1 << (4 - k));
    end
  endfunction

  // Three fixed candidates per output, so each output is a 6-input mux.
  integer t;
  always @(*) begin
    for (t = 0; t < 32; t = t + 1) begin
      case (mode)
        SEL_LINEAR: burst[t*WORD_W+:WORD_W] = gather[(32*select+t)*WORD_W+:WORD_W];
        SEL_REVERSED: burst[t*WORD_W+:WORD_W] = gather[(32*select+bitrev5(t))*WORD_W+:WORD_W];
        default: burst[t*WORD_W+:WORD_W] = gather[(2*bitrev5(t)+select)*WORD_W+:WORD_W];
      endcase
    end
  end

endmodule
