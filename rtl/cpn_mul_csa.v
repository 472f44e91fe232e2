// Pipelined carry-save tree that reduces a set of rows to a sum and a carry row.
module cpn_mul_csa #(
    parameter integer ROWS   = 3,
    parameter integer WIDTH  = 32,
    parameter integer STAGES = 1
) (
    input  wire                  clk,
    input  wire [ROWS*WIDTH-1:0] csa_rows,
    output wire [     WIDTH-1:0] csa_sum,
    output wire [     WIDTH-1:0] csa_carry
);

  // TREE SHAPE
  function integer csa_next;
    input integer rows;
    begin
      csa_next = 2 * (rows / 3) + rows % 3;
    end
  endfunction

  function integer csa_depth;
    input integer rows;
    integer left;
    begin
      csa_depth = 0;
      left = rows;
      while (left > 2) begin
        left = csa_next(left);
        csa_depth = csa_depth + 1;
      end
    end
  endfunction

  function integer csa_rows_at;
    input integer rows;
    input integer level;
    integer step;
    begin
      csa_rows_at = rows;
      for (step = 0; step < level; step = step + 1) csa_rows_at = csa_next(csa_rows_at);
    end
  endfunction

  localparam integer DEPTH = csa_depth(ROWS);

  generate
    if (DEPTH == 0) begin : g_short
      wire [2*WIDTH-1:0] csa_pair;
      if (ROWS == 1) begin : g_one
        assign csa_pair = {{WIDTH{1'b0}}, csa_rows};
      end else begin : g_two
        assign csa_pair = csa_rows;
      end
      wire [2*WIDTH-1:0] csa_pair_out;
      cpn_pe_delay #(
          .WIDTH(2 * WIDTH),
          .DEPTH(STAGES)
      ) u_delay (
          .clk(clk),
          .dly_in(csa_pair),
          .dly_out(csa_pair_out)
      );
      assign csa_sum   = csa_pair_out[WIDTH-1:0];
      assign csa_carry = csa_pair_out[2*WIDTH-1:WIDTH];
    end else begin : g_tree
      genvar level;
      genvar group;
      genvar row;
      for (level = 0; level < DEPTH; level = level + 1) begin : g_level
        localparam integer IN_ROWS = csa_rows_at(ROWS, level);
        localparam integer OUT_ROWS = csa_rows_at(ROWS, level + 1);
        localparam integer GROUPS = IN_ROWS / 3;
        localparam integer LEFT = IN_ROWS % 3;
        // Registers are spread evenly over the levels, several after one level when the tree is shallow.
        localparam integer REGS = ((level + 1) * STAGES) / DEPTH - (level * STAGES) / DEPTH;
        wire [WIDTH-1:0] csa_in  [ 0:IN_ROWS-1];
        wire [WIDTH-1:0] csa_comb[0:OUT_ROWS-1];
        wire [WIDTH-1:0] csa_out [0:OUT_ROWS-1];
        for (row = 0; row < IN_ROWS; row = row + 1) begin : g_in
          if (level == 0) begin : g_first
            assign csa_in[row] = csa_rows[row*WIDTH+:WIDTH];
          end else begin : g_next
            assign csa_in[row] = g_level[level-1].csa_out[row];
          end
        end
        for (group = 0; group < GROUPS; group = group + 1) begin : g_group
          wire [WIDTH-1:0] x = csa_in[3*group];
          wire [WIDTH-1:0] y = csa_in[3*group+1];
          wire [WIDTH-1:0] z = csa_in[3*group+2];
          assign csa_comb[2*group]   = x ^ y ^ z;
          assign csa_comb[2*group+1] = ((x & y) | (x & z) | (y & z)) << 1;
        end
        for (row = 0; row < LEFT; row = row + 1) begin : g_left
          assign csa_comb[2*GROUPS+row] = csa_in[3*GROUPS+row];
        end
        for (row = 0; row < OUT_ROWS; row = row + 1) begin : g_reg
          cpn_pe_delay #(
              .WIDTH(WIDTH),
              .DEPTH(REGS)
          ) u_delay (
              .clk(clk),
              .dly_in(csa_comb[row]),
              .dly_out(csa_out[row])
          );
        end
      end
      assign csa_sum   = g_level[DEPTH-1].csa_out[0];
      assign csa_carry = g_level[DEPTH-1].csa_out[1];
    end
  endgenerate

endmodule
