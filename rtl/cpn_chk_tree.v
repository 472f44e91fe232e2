// Pipelined limb sums of one 32-element tap beat and pick of a marked element.
module cpn_chk_tree #(
    parameter integer WORD_W = 256
) (
    input wire clk,
    input wire rst_n,

    input wire                 in_valid,
    input wire [          1:0] in_slot,
    input wire [          3:0] kill,      // slots opened again: their beats in the tree are dropped
    input wire [         31:0] in_mask,   // elements taken into the sum
    input wire [         31:0] in_pick,   // at most one element, taken alone
    input wire [32*WORD_W-1:0] in_data,

    output wire                      out_valid,
    output wire [               1:0] out_slot,
    output wire [(WORD_W/16)*21-1:0] out_sum,    // 16-bit limbs, 21 bits each
    output wire [        WORD_W-1:0] out_pick
);

  localparam integer LIMBS = WORD_W / 16;

  // LEVEL 1, 32 TO 16
  // The beat comes straight from a port, so only one add level sits ahead of
  // the first register. Each pair is added unmasked and the mask then picks
  // the sum, one element or zero, which keeps the wide mask fan-out off the
  // adders.
  reg [LIMBS*17-1:0] level1[0:15];
  reg [16:0] both;
  reg [15:0] even;
  reg [15:0] odd;
  reg [WORD_W-1:0] pick;
  integer g;
  integer l;
  integer e;
  always @* begin
    for (g = 0; g < 16; g = g + 1) begin
      for (l = 0; l < LIMBS; l = l + 1) begin
        even = in_data[(2*g)*WORD_W+16*l+:16];
        odd  = in_data[(2*g+1)*WORD_W+16*l+:16];
        both = {1'b0, even} + {1'b0, odd};
        case (in_mask[2*g+:2])
          2'b11:   level1[g][17*l+:17] = both;
          2'b01:   level1[g][17*l+:17] = {1'b0, even};
          2'b10:   level1[g][17*l+:17] = {1'b0, odd};
          default: level1[g][17*l+:17] = 17'd0;
        endcase
      end
    end
    pick = {WORD_W{1'b0}};
    for (e = 0; e < 32; e = e + 1) pick = pick | ({WORD_W{in_pick[e]}} & in_data[e*WORD_W+:WORD_W]);
  end

  reg s1_valid_q;
  reg [1:0] s1_slot_q;
  reg [LIMBS*17-1:0] s1_sum_q[0:15];
  reg [WORD_W-1:0] s1_pick_q;

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_slot_q  <= 2'd0;
      s1_pick_q  <= {WORD_W{1'b0}};
      for (i = 0; i < 16; i = i + 1) s1_sum_q[i] <= {LIMBS * 17{1'b0}};
    end else begin
      s1_valid_q <= in_valid & ~kill[in_slot];
      if (in_valid) begin
        s1_slot_q <= in_slot;
        s1_pick_q <= pick;
        for (i = 0; i < 16; i = i + 1) s1_sum_q[i] <= level1[i];
      end
    end
  end

  // LEVELS 2 AND 3, 16 TO 4
  reg [LIMBS*19-1:0] level3[0:3];
  reg [17:0] pair;
  reg [17:0] pair_next;
  integer h;
  integer m;
  always @* begin
    for (h = 0; h < 4; h = h + 1) begin
      for (m = 0; m < LIMBS; m = m + 1) begin
        pair = {1'b0, s1_sum_q[4*h][17*m+:17]} + {1'b0, s1_sum_q[4*h+1][17*m+:17]};
        pair_next = {1'b0, s1_sum_q[4*h+2][17*m+:17]} + {1'b0, s1_sum_q[4*h+3][17*m+:17]};
        level3[h][19*m+:19] = {1'b0, pair} + {1'b0, pair_next};
      end
    end
  end

  reg s2_valid_q;
  reg [1:0] s2_slot_q;
  reg [LIMBS*19-1:0] s2_sum_q[0:3];
  reg [WORD_W-1:0] s2_pick_q;

  integer j;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_slot_q  <= 2'd0;
      s2_pick_q  <= {WORD_W{1'b0}};
      for (j = 0; j < 4; j = j + 1) s2_sum_q[j] <= {LIMBS * 19{1'b0}};
    end else begin
      s2_valid_q <= s1_valid_q & ~kill[s1_slot_q];
      if (s1_valid_q) begin
        s2_slot_q <= s1_slot_q;
        s2_pick_q <= s1_pick_q;
        for (j = 0; j < 4; j = j + 1) s2_sum_q[j] <= level3[j];
      end
    end
  end

  // LEVELS 4 AND 5, 4 TO 1
  reg [LIMBS*21-1:0] level5;
  reg [19:0] quad;
  reg [19:0] quad_next;
  integer n;
  always @* begin
    for (n = 0; n < LIMBS; n = n + 1) begin
      quad = {1'b0, s2_sum_q[0][19*n+:19]} + {1'b0, s2_sum_q[1][19*n+:19]};
      quad_next = {1'b0, s2_sum_q[2][19*n+:19]} + {1'b0, s2_sum_q[3][19*n+:19]};
      level5[21*n+:21] = {1'b0, quad} + {1'b0, quad_next};
    end
  end

  reg s3_valid_q;
  reg [1:0] s3_slot_q;
  reg [LIMBS*21-1:0] s3_sum_q;
  reg [WORD_W-1:0] s3_pick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_slot_q  <= 2'd0;
      s3_sum_q   <= {LIMBS * 21{1'b0}};
      s3_pick_q  <= {WORD_W{1'b0}};
    end else begin
      s3_valid_q <= s2_valid_q & ~kill[s2_slot_q];
      if (s2_valid_q) begin
        s3_slot_q <= s2_slot_q;
        s3_sum_q  <= level5;
        s3_pick_q <= s2_pick_q;
      end
    end
  end

  assign out_valid = s3_valid_q;
  assign out_slot  = s3_slot_q;
  assign out_sum   = s3_sum_q;
  assign out_pick  = s3_pick_q;

endmodule
