// Carry-save tree modulo 2^RES_W - 1, reducing words to a sum and a carry word.
module cpn_residue_csa #(
    parameter integer WORDS = 3,
    parameter integer RES_W = 32
) (
    input  wire [RES_W*WORDS-1:0] res_words,
    output wire [      RES_W-1:0] res_sum,
    output wire [      RES_W-1:0] res_carry
);

  // TREE SHAPE
  function integer res_next;
    input integer rows;
    begin
      res_next = 2 * (rows / 3) + rows % 3;
    end
  endfunction

  function integer res_depth;
    input integer rows;
    integer left;
    begin
      res_depth = 0;
      left = rows;
      while (left > 2) begin
        left = res_next(left);
        res_depth = res_depth + 1;
      end
    end
  endfunction

  function integer res_rows_at;
    input integer rows;
    input integer level;
    integer step;
    begin
      res_rows_at = rows;
      for (step = 0; step < level; step = step + 1) res_rows_at = res_next(res_rows_at);
    end
  endfunction

  localparam integer DEPTH = res_depth(WORDS);

  generate
    if (WORDS == 1) begin : g_one
      assign res_sum   = res_words;
      assign res_carry = {RES_W{1'b0}};
    end else if (WORDS == 2) begin : g_two
      assign res_sum   = res_words[RES_W-1:0];
      assign res_carry = res_words[2*RES_W-1:RES_W];
    end else begin : g_tree
      genvar level;
      genvar group;
      for (level = 0; level < DEPTH; level = level + 1) begin : g_level
        localparam integer IN_ROWS = res_rows_at(WORDS, level);
        localparam integer OUT_ROWS = res_rows_at(WORDS, level + 1);
        localparam integer GROUPS = IN_ROWS / 3;
        localparam integer LEFT = IN_ROWS % 3;
        wire [ IN_ROWS*RES_W-1:0] res_in;
        wire [OUT_ROWS*RES_W-1:0] res_out;
        if (level == 0) begin : g_first
          assign res_in = res_words;
        end else begin : g_next
          assign res_in = g_level[level-1].res_out;
        end
        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          wire [RES_W-1:0] x = res_in[(3*group)*RES_W+:RES_W];
          wire [RES_W-1:0] y = res_in[(3*group+1)*RES_W+:RES_W];
          wire [RES_W-1:0] z = res_in[(3*group+2)*RES_W+:RES_W];
          wire [RES_W-1:0] majority = (x & y) | (x & z) | (y & z);
          assign res_out[(2*group)*RES_W+:RES_W]   = x ^ y ^ z;
          // end-around carry, since 2^RES_W is 1 modulo 2^RES_W - 1
          assign res_out[(2*group+1)*RES_W+:RES_W] = {majority[RES_W-2:0], majority[RES_W-1]};
        end
        if (LEFT != 0) begin : g_left
          assign res_out[2*GROUPS*RES_W+:LEFT*RES_W] = res_in[3*GROUPS*RES_W+:LEFT*RES_W];
        end
      end
      assign res_sum   = g_level[DEPTH-1].res_out[RES_W-1:0];
      assign res_carry = g_level[DEPTH-1].res_out[2*RES_W-1:RES_W];
    end
  endgenerate

endmodule
