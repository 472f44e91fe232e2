// Delayed-lockstep shadow of the sequencer and address generators.
module cpn_ls #(
    parameter integer IN_W  = 64,
    parameter integer OUT_W = 64
) (
    input wire clk,
    input wire rst_n,

    input wire [ IN_W-1:0] pri_in,   // primary inputs, this cycle
    input wire [OUT_W-1:0] pri_out,  // primary outputs, this cycle

    input  wire clear,
    output wire mismatch
);

endmodule
