// Two-stage unsigned comparison a < b over 32-bit segments.
module cpn_pe_less #(
    parameter integer W = 256
) (
    input  wire         clk,
    input  wire [W-1:0] cmp_a,
    input  wire [W-1:0] cmp_b,
    output reg          cmp_less_s2
);

  localparam integer SEGS = W / 32;

  // STAGE 1, SEGMENTS
  reg [SEGS-1:0] cmp_lt_s1;
  reg [SEGS-1:0] cmp_eq_s1;

  integer seg;

  always @(posedge clk) begin
    for (seg = 0; seg < SEGS; seg = seg + 1) begin
      cmp_lt_s1[seg] <= cmp_a[32*seg+:32] < cmp_b[32*seg+:32];
      cmp_eq_s1[seg] <= cmp_a[32*seg+:32] == cmp_b[32*seg+:32];
    end
  end

  // STAGE 2, MOST SIGNIFICANT DIFFERENCE DECIDES
  reg cmp_less_c;

  integer order;

  always @* begin
    cmp_less_c = 1'b0;
    for (order = 0; order < SEGS; order = order + 1) begin
      cmp_less_c = cmp_lt_s1[order] | (cmp_eq_s1[order] & cmp_less_c);
    end
  end

  always @(posedge clk) cmp_less_s2 <= cmp_less_c;

endmodule
