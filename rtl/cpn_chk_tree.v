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

  localparam integer HALF_W = 8;  // limbs are added in two halves up to the last level

  // LEVEL 1, 32 TO 16
  // The beat comes straight from a port, so only one add level sits ahead of
  // the first register, and it adds the two bytes of each limb apart. Each pair
  // is added unmasked and the mask then picks the sum, one element or zero,
  // which keeps the wide mask fan-out off the adders.
  reg [LIMBS*9-1:0] level1_low[0:15];
  reg [LIMBS*9-1:0] level1_high[0:15];
  reg [8:0] both_low;
  reg [8:0] both_high;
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
        odd = in_data[(2*g+1)*WORD_W+16*l+:16];
        both_low = {1'b0, even[HALF_W-1:0]} + {1'b0, odd[HALF_W-1:0]};
        both_high = {1'b0, even[15:HALF_W]} + {1'b0, odd[15:HALF_W]};
        case (in_mask[2*g+:2])
          2'b11: begin
            level1_low[g][9*l+:9]  = both_low;
            level1_high[g][9*l+:9] = both_high;
          end
          2'b01: begin
            level1_low[g][9*l+:9]  = {1'b0, even[HALF_W-1:0]};
            level1_high[g][9*l+:9] = {1'b0, even[15:HALF_W]};
          end
          2'b10: begin
            level1_low[g][9*l+:9]  = {1'b0, odd[HALF_W-1:0]};
            level1_high[g][9*l+:9] = {1'b0, odd[15:HALF_W]};
          end
          default: begin
            level1_low[g][9*l+:9]  = 9'd0;
            level1_high[g][9*l+:9] = 9'd0;
          end
        endcase
      end
    end
    pick = {WORD_W{1'b0}};
    for (e = 0; e < 32; e = e + 1) pick = pick | ({WORD_W{in_pick[e]}} & in_data[e*WORD_W+:WORD_W]);
  end

  // Only the valid bits are held. The sums and the pick are taken every cycle and read
  // only beside a valid bit, which keeps the tap valid off the enables of the wide
  // registers.
  reg s1_valid_q;
  reg [1:0] s1_slot_q;
  reg [LIMBS*9-1:0] s1_low_q[0:15];
  reg [LIMBS*9-1:0] s1_high_q[0:15];
  reg [WORD_W-1:0] s1_pick_q;

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_slot_q  <= 2'd0;
      s1_pick_q  <= {WORD_W{1'b0}};
      for (i = 0; i < 16; i = i + 1) begin
        s1_low_q[i]  <= {LIMBS * 9{1'b0}};
        s1_high_q[i] <= {LIMBS * 9{1'b0}};
      end
    end else begin
      s1_valid_q <= in_valid & ~kill[in_slot];
      s1_slot_q  <= in_slot;
      s1_pick_q  <= pick;
      for (i = 0; i < 16; i = i + 1) begin
        s1_low_q[i]  <= level1_low[i];
        s1_high_q[i] <= level1_high[i];
      end
    end
  end

  // LEVELS 2 AND 3, 16 TO 4
  reg [LIMBS*22-1:0] level3[0:3];
  reg [9:0] pair_low;
  reg [9:0] pair_low_next;
  reg [9:0] pair_high;
  reg [9:0] pair_high_next;
  integer h;
  integer m;
  always @* begin
    for (h = 0; h < 4; h = h + 1) begin
      for (m = 0; m < LIMBS; m = m + 1) begin
        pair_low = {1'b0, s1_low_q[4*h][9*m+:9]} + {1'b0, s1_low_q[4*h+1][9*m+:9]};
        pair_low_next = {1'b0, s1_low_q[4*h+2][9*m+:9]} + {1'b0, s1_low_q[4*h+3][9*m+:9]};
        pair_high = {1'b0, s1_high_q[4*h][9*m+:9]} + {1'b0, s1_high_q[4*h+1][9*m+:9]};
        pair_high_next = {1'b0, s1_high_q[4*h+2][9*m+:9]} + {1'b0, s1_high_q[4*h+3][9*m+:9]};
        level3[h][22*m+:22] = {
          {1'b0, pair_high} + {1'b0, pair_high_next}, {1'b0, pair_low} + {1'b0, pair_low_next}
        };
      end
    end
  end

  reg s2_valid_q;
  reg [1:0] s2_slot_q;
  reg [LIMBS*22-1:0] s2_sum_q[0:3];
  reg [WORD_W-1:0] s2_pick_q;

  integer j;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_slot_q  <= 2'd0;
      s2_pick_q  <= {WORD_W{1'b0}};
      for (j = 0; j < 4; j = j + 1) s2_sum_q[j] <= {LIMBS * 22{1'b0}};
    end else begin
      s2_valid_q <= s1_valid_q & ~kill[s1_slot_q];
      s2_slot_q  <= s1_slot_q;
      s2_pick_q  <= s1_pick_q;
      for (j = 0; j < 4; j = j + 1) s2_sum_q[j] <= level3[j];
    end
  end

  // LEVELS 4 AND 5, 4 TO 1, AND THE HALVES JOINED
  reg [LIMBS*21-1:0] level5;
  reg [11:0] quad_low;
  reg [11:0] quad_low_next;
  reg [11:0] quad_high;
  reg [11:0] quad_high_next;
  reg [12:0] all_low;
  reg [12:0] all_high;
  integer n;
  always @* begin
    for (n = 0; n < LIMBS; n = n + 1) begin
      quad_low = {1'b0, s2_sum_q[0][22*n+:11]} + {1'b0, s2_sum_q[1][22*n+:11]};
      quad_low_next = {1'b0, s2_sum_q[2][22*n+:11]} + {1'b0, s2_sum_q[3][22*n+:11]};
      quad_high = {1'b0, s2_sum_q[0][22*n+11+:11]} + {1'b0, s2_sum_q[1][22*n+11+:11]};
      quad_high_next = {1'b0, s2_sum_q[2][22*n+11+:11]} + {1'b0, s2_sum_q[3][22*n+11+:11]};
      all_low = {1'b0, quad_low} + {1'b0, quad_low_next};
      all_high = {1'b0, quad_high} + {1'b0, quad_high_next};
      level5[21*n+:21] = {all_high, {HALF_W{1'b0}}} + {8'd0, all_low};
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
      s3_slot_q  <= s2_slot_q;
      s3_sum_q   <= level5;
      s3_pick_q  <= s2_pick_q;
    end
  end

  assign out_valid = s3_valid_q;
  assign out_slot  = s3_slot_q;
  assign out_sum   = s3_sum_q;
  assign out_pick  = s3_pick_q;

endmodule
