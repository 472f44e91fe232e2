`ifdef CPN_RAM_BACKDOOR
module cpn_ram_hook #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 576
) ();

  localparam int WordW = $clog2(DEPTH);
  localparam int BitW = $clog2(WIDTH);

  int index;

  initial index = cpn_tb_pkg::register_ram($sformatf("%m"), DEPTH, WIDTH);

  always @(cpn_tb_pkg::flip_event) begin
    if (cpn_tb_pkg::flip_target == index) begin
      cpn_ram_sp_model.flip_bit(WordW'(cpn_tb_pkg::flip_word), BitW'(cpn_tb_pkg::flip_bit));
      cpn_tb_pkg::flips_done++;
    end
  end

endmodule

bind cpn_ram_sp_model cpn_ram_hook #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fault_hook ();
`endif
