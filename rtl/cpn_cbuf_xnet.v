// XOR permutation of the bank slots, one 2:1 mux level per select bit.
module cpn_cbuf_xnet #(
    parameter integer LOG_SLOTS = 5,
    parameter integer SLOT_W    = 576
) (
    input  wire [          LOG_SLOTS-1:0] sel,
    input  wire [(SLOT_W<<LOG_SLOTS)-1:0] din,
    output wire [(SLOT_W<<LOG_SLOTS)-1:0] dout  // slot j takes input slot j ^ sel
);

  localparam integer SLOTS = 1 << LOG_SLOTS;

  wire [SLOTS*SLOT_W-1:0] level[0:LOG_SLOTS];

  assign level[0] = din;

  genvar stage;
  genvar slot;
  generate
    for (stage = 0; stage < LOG_SLOTS; stage = stage + 1) begin : g_stage
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        localparam integer PARTNER = slot ^ (1 << stage);
        assign level[stage+1][slot*SLOT_W+:SLOT_W] = sel[stage] ?
            level[stage][PARTNER*SLOT_W+:SLOT_W] : level[stage][slot*SLOT_W+:SLOT_W];
      end
    end
  endgenerate

  assign dout = level[LOG_SLOTS];

endmodule
