`ifdef CPN_RAM_BACKDOOR
module cpn_ram_hook #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 576
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  localparam int WordW = $clog2(DEPTH);
  localparam int BitW = $clog2(WIDTH);

  int index;
  int watched;  // word of the last flip, -1 for none

  initial begin
    index = cpn_tb_pkg::register_ram($sformatf("%m"), DEPTH, WIDTH);
    watched = -1;
  end

  always @(cpn_tb_pkg::flip_event) begin
    if (cpn_tb_pkg::flip_target == index) begin
      cpn_ram_sp_model.flip_bit(WordW'(cpn_tb_pkg::flip_word), BitW'(cpn_tb_pkg::flip_bit));
      cpn_tb_pkg::flip_outcome = 0;
      watched = cpn_tb_pkg::flip_word;
      cpn_tb_pkg::flips_done++;
    end else begin
      watched = -1;
    end
  end

  // First access to the flipped word: a read sees the error, a write erases it.
  always @(posedge clk) begin
    if (watched >= 0 && en && addr == WordW'(watched)) begin
      cpn_tb_pkg::flip_outcome = we ? 2 : 1;
      watched = -1;
    end
  end

endmodule

bind cpn_ram_sp_model cpn_ram_hook #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fault_hook (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
`endif
