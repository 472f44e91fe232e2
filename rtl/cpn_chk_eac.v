// Sum of two words modulo 2^32 - 1, from 4-bit groups with their carries selected.
module cpn_chk_eac (
    input  wire [31:0] eac_a,
    input  wire [31:0] eac_b,
    output reg  [31:0] eac_sum  // 0 and 2^32 - 1 both stand for zero
);

  localparam integer GROUP_W = 4;
  localparam integer GROUPS = 32 / GROUP_W;

  // GROUP SUMS
  // The sum with carry-in 1 is the plain sum plus one, taken from the low ones of the
  // plain sum, so that no second adder follows the first.
  reg [GROUP_W:0] plain[0:GROUPS-1];
  reg [GROUP_W-1:0] plus[0:GROUPS-1];
  reg [GROUPS-1:0] carry_gen;  // carry out with carry-in 0
  reg [GROUPS-1:0] carry_prop;  // carry out with carry-in 1
  reg low_ones;
  integer g;
  integer k;
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      plain[g] = {1'b0, eac_a[GROUP_W*g+:GROUP_W]} + {1'b0, eac_b[GROUP_W*g+:GROUP_W]};
      low_ones = 1'b1;
      for (k = 0; k < GROUP_W; k = k + 1) begin
        plus[g][k] = plain[g][k] ^ low_ones;
        low_ones   = low_ones & plain[g][k];
      end
      carry_gen[g]  = plain[g][GROUP_W];
      carry_prop[g] = plain[g][GROUP_W] | low_ones;
    end
  end

  // CARRY SELECT
  // The end-around carry is the carry out of a + b, found by a prefix of the group
  // carries. Adding it back cannot carry out again.
  reg [GROUPS-1:0] span_gen;
  reg [GROUPS-1:0] span_prop;
  reg wrap;
  reg [GROUPS-1:0] carry_in;
  integer span;
  integer c;
  always @* begin
    span_gen  = carry_gen;
    span_prop = carry_prop;
    for (span = 1; span < GROUPS; span = span * 2) begin
      for (c = GROUPS - 1; c >= span; c = c - 1) begin
        span_gen[c]  = span_gen[c] | (span_prop[c] & span_gen[c-span]);
        span_prop[c] = span_prop[c] & span_prop[c-span];
      end
    end
    wrap = span_gen[GROUPS-1];
    carry_in[0] = wrap;
    for (c = 1; c < GROUPS; c = c + 1) carry_in[c] = span_gen[c-1] | (span_prop[c-1] & wrap);
    for (c = 0; c < GROUPS; c = c + 1) begin
      eac_sum[GROUP_W*c+:GROUP_W] = carry_in[c] ? plus[c] : plain[c][GROUP_W-1:0];
    end
  end

endmodule
