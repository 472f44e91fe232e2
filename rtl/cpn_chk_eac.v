// Sum of two words modulo 2^32 - 1, from 8-bit groups with their carries selected.
module cpn_chk_eac (
    input  wire [31:0] eac_a,
    input  wire [31:0] eac_b,
    output reg  [31:0] eac_sum  // 0 and 2^32 - 1 both stand for zero
);

  localparam integer GROUP_W = 8;
  localparam integer GROUPS = 32 / GROUP_W;

  // GROUP SUMS
  // A carry-in of 1 rides in on bit 0 of both operands, which is dropped after the add.
  reg [GROUP_W:0] plain[0:GROUPS-1];
  /* verilator lint_off UNUSEDSIGNAL */
  reg [GROUP_W+1:0] plus[0:GROUPS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  integer g;
  always @* begin
    for (g = 0; g < GROUPS; g = g + 1) begin
      plain[g] = {1'b0, eac_a[GROUP_W*g+:GROUP_W]} + {1'b0, eac_b[GROUP_W*g+:GROUP_W]};
      plus[g]  = {1'b0, eac_a[GROUP_W*g+:GROUP_W], 1'b1} + {1'b0, eac_b[GROUP_W*g+:GROUP_W], 1'b1};
    end
  end

  // CARRY SELECT
  // The end-around carry is the carry out of a + b. Adding it back cannot carry out again.
  reg [GROUPS:0] carry_plain;
  reg [GROUPS:0] carry_wrap;
  integer c;
  always @* begin
    carry_plain[0] = 1'b0;
    for (c = 0; c < GROUPS; c = c + 1) begin
      carry_plain[c+1] = carry_plain[c] ? plus[c][GROUP_W+1] : plain[c][GROUP_W];
    end
    carry_wrap[0] = carry_plain[GROUPS];
    for (c = 0; c < GROUPS; c = c + 1) begin
      carry_wrap[c+1] = carry_wrap[c] ? plus[c][GROUP_W+1] : plain[c][GROUP_W];
      eac_sum[GROUP_W*c+:GROUP_W] = carry_wrap[c] ? plus[c][GROUP_W:1] : plain[c][GROUP_W-1:0];
    end
  end

endmodule
