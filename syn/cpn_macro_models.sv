// Simulation models of the RAM macros for gate-level runs.

// The platform's models OR each write into the old word, which starts
// unknown, so the macros use the random-start RAM model of the RTL runs.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  cpn_ram_sp_model #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .clk  (clk),
      .en   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule

module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);
  cpn_ram_sp_model #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .clk  (clk),
      .en   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );
endmodule
