// Tile position and word index of every lane element of a double-cycle.
module cpn_cbuf_lane_pos #(
    parameter integer LOG_BANKS = 5,
    parameter integer WORD_BITS = 13
) (
    input  wire [                     WORD_BITS-1:0] base,
    input  wire [                               3:0] shift,
    input  wire [                               2:0] span,
    output wire [((WORD_BITS+1)<<(LOG_BANKS+1))-1:0] pos,    // per lane element
    output wire [    (LOG_BANKS<<(LOG_BANKS+1))-1:0] index   // word index k per lane element
);

  `include "cpn_cbuf_map.vh"

  localparam integer LOCAL_W = LOG_BANKS + 1;
  localparam integer ELEMS = 1 << LOCAL_W;
  localparam integer POS_W = WORD_BITS + 1;

  genvar elem;
  genvar option;
  generate
    for (elem = 0; elem < ELEMS; elem = elem + 1) begin : g_elem
      wire [8*LOCAL_W-1:0] choice;
      for (option = 0; option < 8; option = option + 1) begin : g_option
        if (option < LOCAL_W) begin : g_valid
          localparam integer LOCAL = cpn_cb_unmove(elem, option, LOCAL_W);
          assign choice[option*LOCAL_W+:LOCAL_W] = LOCAL[LOCAL_W-1:0];
        end else begin : g_unused
          assign choice[option*LOCAL_W+:LOCAL_W] = {LOCAL_W{1'b0}};
        end
      end
      wire [  LOCAL_W-1:0] local_index = choice[span*LOCAL_W+:LOCAL_W];
      wire [LOG_BANKS-1:0] word_index = local_index[LOCAL_W-1:1];
      wire [WORD_BITS-1:0] word = base | ({{(WORD_BITS - LOG_BANKS) {1'b0}}, word_index} << shift);
      assign pos[elem*POS_W+:POS_W] = {word, local_index[0]};
      assign index[elem*LOG_BANKS+:LOG_BANKS] = word_index;
    end
  endgenerate

endmodule
