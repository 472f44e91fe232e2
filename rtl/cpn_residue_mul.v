// Product of two residues modulo 2^RES_W - 1 from 16 x 16 tiles, left in carry-save form.
module cpn_residue_mul #(
    parameter integer RES_W = 32
) (
    input  wire             clk,
    input  wire [RES_W-1:0] res_a,
    input  wire [RES_W-1:0] res_b,
    output reg  [RES_W-1:0] res_sum_s3,
    output reg  [RES_W-1:0] res_carry_s3
);

  localparam integer CHUNKS = RES_W / 16;
  localparam integer TILES = CHUNKS * CHUNKS;

  // OPERAND COPIES
  // Every tile gets its own copy of its two operand chunks, so that no register drives more than
  // one tile. Synthesis must keep the copies apart.
  (* keep *) reg [16*TILES-1:0] res_a_s1;
  (* keep *) reg [16*TILES-1:0] res_b_s1;

  integer i;
  integer j;

  always @(posedge clk) begin
    for (i = 0; i < CHUNKS; i = i + 1) begin
      for (j = 0; j < CHUNKS; j = j + 1) begin
        res_a_s1[16*(CHUNKS*i+j)+:16] <= res_a[16*i+:16];
        res_b_s1[16*(CHUNKS*i+j)+:16] <= res_b[16*j+:16];
      end
    end
  end

  // TILES
  reg [32*TILES-1:0] res_tile_s2;

  integer tile;

  always @(posedge clk) begin
    for (tile = 0; tile < TILES; tile = tile + 1) begin
      res_tile_s2[32*tile+:32] <= {16'd0, res_a_s1[16*tile+:16]} * {16'd0, res_b_s1[16*tile+:16]};
    end
  end

  // SUM OF TILES
  // A tile of weight 2^(16 (i + j)) is rotated by 16 (i + j) bits, since 2^RES_W is 1.
  wire [RES_W*TILES-1:0] res_rows;

  genvar gi;
  genvar gj;
  generate
    for (gi = 0; gi < CHUNKS; gi = gi + 1) begin : g_row
      for (gj = 0; gj < CHUNKS; gj = gj + 1) begin : g_col
        localparam integer TILE = CHUNKS * gi + gj;
        localparam integer SHIFT = (16 * (gi + gj)) % RES_W;
        wire [2*RES_W-1:0] shifted = {{(2 * RES_W - 32) {1'b0}}, res_tile_s2[32*TILE+:32]} << SHIFT;
        assign res_rows[RES_W*TILE+:RES_W] = shifted[RES_W-1:0] | shifted[2*RES_W-1:RES_W];
      end
    end
  endgenerate

  wire [RES_W-1:0] res_sum_c;
  wire [RES_W-1:0] res_carry_c;

  cpn_residue_csa #(
      .WORDS(TILES),
      .RES_W(RES_W)
  ) u_tree (
      .res_words(res_rows),
      .res_sum  (res_sum_c),
      .res_carry(res_carry_c)
  );

  always @(posedge clk) begin
    res_sum_s3   <= res_sum_c;
    res_carry_s3 <= res_carry_c;
  end

endmodule
