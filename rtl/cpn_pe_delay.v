// Datapath register chain without reset.
module cpn_pe_delay #(
    parameter integer WIDTH = 1,
    parameter integer DEPTH = 1
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // The clock has no load when a zero-depth chain is built.
    input wire clk,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [WIDTH-1:0] dly_in,
    output wire [WIDTH-1:0] dly_out
);

  generate
    if (DEPTH == 0) begin : g_wire
      assign dly_out = dly_in;
    end else if (DEPTH == 1) begin : g_one
      reg [WIDTH-1:0] dly_pipe;
      always @(posedge clk) dly_pipe <= dly_in;
      assign dly_out = dly_pipe;
    end else begin : g_chain
      reg [WIDTH*DEPTH-1:0] dly_pipe;  // newest entry in the low slice
      always @(posedge clk) dly_pipe <= {dly_pipe[WIDTH*(DEPTH-1)-1:0], dly_in};
      assign dly_out = dly_pipe[WIDTH*DEPTH-1-:WIDTH];
    end
  endgenerate

endmodule
