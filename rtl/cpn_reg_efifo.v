// Error record FIFO with a sticky overflow flag.
module cpn_reg_efifo #(
    parameter integer DEPTH = 16,
    parameter integer WIDTH = 128,
    parameter integer PTR_W = 4
) (
    input wire clk,
    input wire rst_n,

    input wire clear,

    input wire             push,
    input wire [WIDTH-1:0] push_data,
    input wire             pop,

    output wire [WIDTH-1:0] head,     // oldest record, zero when empty
    output wire [  PTR_W:0] level,
    output wire             overflow
);

  reg [WIDTH-1:0] slot_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W:0] level_q;
  reg overflow_q;

  wire empty = (level_q == {(PTR_W + 1) {1'b0}});
  wire full = (level_q == DEPTH[PTR_W:0]);
  wire do_pop = pop & ~empty;
  wire do_push = push & (~full | do_pop);

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      level_q <= {(PTR_W + 1) {1'b0}};
      overflow_q <= 1'b0;
    end else if (clear) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      level_q <= {(PTR_W + 1) {1'b0}};
      overflow_q <= 1'b0;
    end else begin
      if (do_push) wr_ptr_q <= wr_ptr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
      if (do_pop) rd_ptr_q <= rd_ptr_q + {{(PTR_W - 1) {1'b0}}, 1'b1};
      if (do_push && !do_pop) level_q <= level_q + {{PTR_W{1'b0}}, 1'b1};
      else if (do_pop && !do_push) level_q <= level_q - {{PTR_W{1'b0}}, 1'b1};
      if (push && !do_push) overflow_q <= 1'b1;
    end
  end

  // STORAGE
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < DEPTH; i = i + 1) slot_q[i] <= {WIDTH{1'b0}};
    end else if (do_push) begin
      slot_q[wr_ptr_q] <= push_data;
    end
  end

  assign head = empty ? {WIDTH{1'b0}} : slot_q[rd_ptr_q];
  assign level = level_q;
  assign overflow = overflow_q;

endmodule
