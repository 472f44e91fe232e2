// Read-side word rotation and span move, from XOR order to lane order.
module cpn_cbuf_lane_perm #(
    parameter integer LOG_BANKS = 5,
    parameter integer ELEM_W    = 288
) (
    input  wire [                        2:0] rot,   // shift mod LOG_BANKS
    input  wire [                        2:0] span,
    input  wire [(ELEM_W<<(LOG_BANKS+1))-1:0] din,   // element {j, e}, j an XOR-network slot
    output wire [(ELEM_W<<(LOG_BANKS+1))-1:0] dout   // element i = {role, butterfly}
);

  `include "cpn_cbuf_map.vh"

  localparam integer LOCAL_W = LOG_BANKS + 1;
  localparam integer ELEMS = 1 << LOCAL_W;

  // WORD ROTATION
  wire [ELEMS*ELEM_W-1:0] word_order;

  genvar elem;
  genvar option;
  generate
    for (elem = 0; elem < ELEMS; elem = elem + 1) begin : g_rot
      wire [8*ELEM_W-1:0] choice;
      for (option = 0; option < 8; option = option + 1) begin : g_option
        if (option < LOG_BANKS) begin : g_valid
          localparam integer SOURCE = 2 * cpn_cb_rotl(elem >> 1, option, LOG_BANKS) + (elem & 1);
          assign choice[option*ELEM_W+:ELEM_W] = din[SOURCE*ELEM_W+:ELEM_W];
        end else begin : g_unused
          assign choice[option*ELEM_W+:ELEM_W] = {ELEM_W{1'b0}};
        end
      end
      assign word_order[elem*ELEM_W+:ELEM_W] = choice[rot*ELEM_W+:ELEM_W];
    end
  endgenerate

  // SPAN MOVE
  generate
    for (elem = 0; elem < ELEMS; elem = elem + 1) begin : g_move
      wire [8*ELEM_W-1:0] choice;
      for (option = 0; option < 8; option = option + 1) begin : g_option
        if (option < LOCAL_W) begin : g_valid
          localparam integer SOURCE = cpn_cb_unmove(elem, option, LOCAL_W);
          assign choice[option*ELEM_W+:ELEM_W] = word_order[SOURCE*ELEM_W+:ELEM_W];
        end else begin : g_unused
          assign choice[option*ELEM_W+:ELEM_W] = {ELEM_W{1'b0}};
        end
      end
      assign dout[elem*ELEM_W+:ELEM_W] = choice[span*ELEM_W+:ELEM_W];
    end
  endgenerate

endmodule
