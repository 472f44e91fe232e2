// Pipelined limb sums of one 32-element tap beat and pick of a marked element.
module cpn_chk_tree #(
    parameter integer WORD_W = 256
) (
    input wire clk,
    input wire rst_n,

    input wire                 in_valid,
    input wire [          1:0] in_slot,
    input wire [         31:0] in_mask,   // elements taken into the sum
    input wire [         31:0] in_pick,   // at most one element, taken alone
    input wire [32*WORD_W-1:0] in_data,

    output wire                      out_valid,
    output wire [               1:0] out_slot,
    output wire [(WORD_W/16)*21-1:0] out_sum,    // 16-bit limbs, 21 bits each
    output wire [        WORD_W-1:0] out_pick
);

  localparam integer LIMBS = WORD_W / 16;

  // LEVELS 1 AND 2, 32 TO 8
  reg [LIMBS*18-1:0] level2[0:7];
  reg [16:0] pair;
  reg [16:0] pair_next;
  reg [WORD_W-1:0] pick;
  integer g;
  integer l;
  integer e;
  always @* begin
    for (g = 0; g < 8; g = g + 1) begin
      for (l = 0; l < LIMBS; l = l + 1) begin
        pair = ({17{in_mask[4*g]}} & {1'b0, in_data[(4*g)*WORD_W+16*l+:16]}) +
            ({17{in_mask[4*g+1]}} & {1'b0, in_data[(4*g+1)*WORD_W+16*l+:16]});
        pair_next = ({17{in_mask[4*g+2]}} & {1'b0, in_data[(4*g+2)*WORD_W+16*l+:16]}) +
            ({17{in_mask[4*g+3]}} & {1'b0, in_data[(4*g+3)*WORD_W+16*l+:16]});
        level2[g][18*l+:18] = {1'b0, pair} + {1'b0, pair_next};
      end
    end
    pick = {WORD_W{1'b0}};
    for (e = 0; e < 32; e = e + 1) pick = pick | ({WORD_W{in_pick[e]}} & in_data[e*WORD_W+:WORD_W]);
  end

  reg s1_valid_q;
  reg [1:0] s1_slot_q;
  reg [LIMBS*18-1:0] s1_sum_q[0:7];
  reg [WORD_W-1:0] s1_pick_q;

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_slot_q  <= 2'd0;
      s1_pick_q  <= {WORD_W{1'b0}};
      for (i = 0; i < 8; i = i + 1) s1_sum_q[i] <= {LIMBS * 18{1'b0}};
    end else begin
      s1_valid_q <= in_valid;
      if (in_valid) begin
        s1_slot_q <= in_slot;
        s1_pick_q <= pick;
        for (i = 0; i < 8; i = i + 1) s1_sum_q[i] <= level2[i];
      end
    end
  end

  // LEVELS 3 AND 4, 8 TO 2
  reg [LIMBS*20-1:0] level4[0:1];
  reg [18:0] quad;
  reg [18:0] quad_next;
  integer h;
  integer m;
  always @* begin
    for (h = 0; h < 2; h = h + 1) begin
      for (m = 0; m < LIMBS; m = m + 1) begin
        quad = {1'b0, s1_sum_q[4*h][18*m+:18]} + {1'b0, s1_sum_q[4*h+1][18*m+:18]};
        quad_next = {1'b0, s1_sum_q[4*h+2][18*m+:18]} + {1'b0, s1_sum_q[4*h+3][18*m+:18]};
        level4[h][20*m+:20] = {1'b0, quad} + {1'b0, quad_next};
      end
    end
  end

  reg s2_valid_q;
  reg [1:0] s2_slot_q;
  reg [LIMBS*20-1:0] s2_sum_q[0:1];
  reg [WORD_W-1:0] s2_pick_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q  <= 1'b0;
      s2_slot_q   <= 2'd0;
      s2_pick_q   <= {WORD_W{1'b0}};
      s2_sum_q[0] <= {LIMBS * 20{1'b0}};
      s2_sum_q[1] <= {LIMBS * 20{1'b0}};
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_slot_q   <= s1_slot_q;
        s2_pick_q   <= s1_pick_q;
        s2_sum_q[0] <= level4[0];
        s2_sum_q[1] <= level4[1];
      end
    end
  end

  // LEVEL 5, 2 TO 1
  reg [LIMBS*21-1:0] level5;
  integer n;
  always @* begin
    for (n = 0; n < LIMBS; n = n + 1) begin
      level5[21*n+:21] = {1'b0, s2_sum_q[0][20*n+:20]} + {1'b0, s2_sum_q[1][20*n+:20]};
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
      s3_valid_q <= s2_valid_q;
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
