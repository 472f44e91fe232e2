// Number of set bits of a word, as a balanced tree of adds.
module cpn_ones #(
    parameter integer LOG_W = 6  // input width 2^LOG_W
) (
    input  wire [(1<<LOG_W)-1:0] bits,
    output wire [       LOG_W:0] count
);

  localparam integer WIDTH = 1 << LOG_W;
  localparam integer COUNT_W = LOG_W + 1;

  // Node k adds nodes 2k + 1 and 2k + 2, and leaf WIDTH - 1 + i is bit i.
  reg [COUNT_W-1:0] node[0:2*WIDTH-2];
  integer i;
  always @* begin
    for (i = 0; i < WIDTH; i = i + 1) node[WIDTH-1+i] = {{(COUNT_W - 1) {1'b0}}, bits[i]};
    for (i = WIDTH - 2; i >= 0; i = i - 1) node[i] = node[2*i+1] + node[2*i+2];
  end

  assign count = node[0];

endmodule
