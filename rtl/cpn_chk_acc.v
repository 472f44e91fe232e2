// One tile sum of a slot, whose limbs take their low-half carries a cycle later.
module cpn_chk_acc #(
    parameter integer LIMBS   = 16,
    parameter integer VALUE_W = 21,  // bits of a limb value, 16 or more
    parameter integer ACC_W   = 31   // bits of a limb sum, above VALUE_W
) (
    input wire clk,
    input wire rst_n,

    input wire                     clear,
    input wire                     add,
    input wire [LIMBS*VALUE_W-1:0] value,

    output wire [LIMBS*ACC_W-1:0] sum,     // exact once settled
    output wire                   settled  // no low-half carry is still owed
);

  localparam integer LOW_W = 16;
  localparam integer HIGH_W = ACC_W - LOW_W;

  // Each limb is split at 16 bits so that no add runs over more than 16 bits. The carry
  // out of the low half is held and added to the high half in the next cycle, so a sum is
  // exact one cycle after its last add.
  reg [LOW_W-1:0] low_q[0:LIMBS-1];
  reg [HIGH_W-1:0] high_q[0:LIMBS-1];
  reg [LIMBS-1:0] carry_q;

  reg [ACC_W-1:0] addend;
  reg [LOW_W:0] low_next[0:LIMBS-1];
  reg [HIGH_W-1:0] high_next[0:LIMBS-1];
  integer k;
  always @* begin
    for (k = 0; k < LIMBS; k = k + 1) begin
      addend = add ? {{(ACC_W - VALUE_W) {1'b0}}, value[VALUE_W*k+:VALUE_W]} : {ACC_W{1'b0}};
      low_next[k] = {1'b0, low_q[k]} + {1'b0, addend[LOW_W-1:0]};
      high_next[k] = high_q[k] + addend[ACC_W-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, carry_q[k]};
    end
  end

  integer t;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= {LIMBS{1'b0}};
      for (t = 0; t < LIMBS; t = t + 1) begin
        low_q[t]  <= {LOW_W{1'b0}};
        high_q[t] <= {HIGH_W{1'b0}};
      end
    end else begin
      for (t = 0; t < LIMBS; t = t + 1) begin
        if (clear) begin
          low_q[t]   <= {LOW_W{1'b0}};
          high_q[t]  <= {HIGH_W{1'b0}};
          carry_q[t] <= 1'b0;
        end else begin
          low_q[t]   <= low_next[t][LOW_W-1:0];
          high_q[t]  <= high_next[t];
          carry_q[t] <= low_next[t][LOW_W];
        end
      end
    end
  end

  genvar limb;
  generate
    for (limb = 0; limb < LIMBS; limb = limb + 1) begin : g_limb
      assign sum[ACC_W*limb+:ACC_W] = {high_q[limb], low_q[limb]};
    end
  endgenerate

  assign settled = ~|carry_q;

endmodule
