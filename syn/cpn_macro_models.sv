// Simulation models of the RAM macros for gate-level runs.
module cpn_macro_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  // The platform's models OR each write into the old word, which starts
  // unknown, so these start at random like the RAM model of the RTL runs.
  initial begin
    for (int word = 0; word < DEPTH; word++) begin
      for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
        logic [31:0] value;
        value = $urandom;
        for (int bit_index = 0; bit_index < 32 && chunk + bit_index < WIDTH; bit_index++)
        mem[word][chunk+bit_index] = value[bit_index];
      end
    end
  end

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);
  cpn_macro_model #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_model (
      .*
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
  cpn_macro_model #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_model (
      .*
  );
endmodule
