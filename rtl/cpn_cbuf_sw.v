// Coefficient buffer stream write: encode one burst and route it to its banks.
module cpn_cbuf_sw #(
    parameter integer LANES    = 16,
    parameter integer WORD_W   = 256,
    parameter integer LOG_TILE = 14
) (
    input  wire                                            sw_half,
    input  wire                                            sw_tile,
    input  wire [                            LOG_TILE-2:0] sw_word,
    input  wire [                                     4:0] sw_step,
    input  wire [                               LANES-1:0] sw_wmask,
    input  wire [                      2*LANES*WORD_W-1:0] sw_data,
    output wire [                             2*LANES-1:0] bank_en,
    output wire [2*LANES*(LOG_TILE-1-$clog2(2*LANES))-1:0] bank_addr,
    output wire [         2*LANES*(2*WORD_W+WORD_W/4)-1:0] bank_data
);

  localparam integer BANKS = 2 * LANES;
  localparam integer LOG_BANKS = $clog2(BANKS);
  localparam integer WORD_BITS = LOG_TILE - 1;
  localparam integer ELEM_W = WORD_W + WORD_W / 8;
  localparam integer SLOT_W = 2 * ELEM_W;

  // ENCODE
  wire [BANKS*SLOT_W-1:0] slot_code;

  genvar elem;
  generate
    for (elem = 0; elem < 2 * LANES; elem = elem + 1) begin : g_enc
      localparam [WORD_BITS-1:0] OFFSET = elem / 2;
      localparam [0:0] ODD = elem[0];
      wire [LOG_TILE-1:0] pos = {sw_word | OFFSET, ODD};
      cpn_ecc_enc u_enc (
          .data(sw_data[elem*WORD_W+:WORD_W]),
          .tile(sw_tile),
          .half(sw_half),
          .pos (pos),
          .step(sw_step),
          .code(slot_code[elem*ELEM_W+:ELEM_W])
      );
    end
  endgenerate

  generate
    for (elem = 2 * LANES; elem < 4 * LANES; elem = elem + 1) begin : g_empty
      assign slot_code[elem*ELEM_W+:ELEM_W] = {ELEM_W{1'b0}};
    end
  endgenerate

  // ROUTE
  // The burst is 16 aligned words, so its bank is the base bank XOR the word
  // offset and the upper 16 XOR-network slots stay empty.
  wire [             LOG_BANKS-1:0] fold;
  wire [(LOG_BANKS<<LOG_BANKS)-1:0] index;

  cpn_cbuf_bank_addr #(
      .LOG_BANKS(LOG_BANKS),
      .WORD_BITS(WORD_BITS)
  ) u_bank_addr (
      .base (sw_word),
      .shift(4'd0),
      .fold (fold),
      /* verilator lint_off PINCONNECTEMPTY */
      // A burst has shift 0 and never rotates.
      .rot  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .index(index),
      .addr (bank_addr)
  );

  cpn_cbuf_xnet #(
      .LOG_SLOTS(LOG_BANKS),
      .SLOT_W   (SLOT_W)
  ) u_xnet (
      .sel (fold),
      .din (slot_code),
      .dout(bank_data)
  );

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [LOG_BANKS-1:0] offset = index[bank*LOG_BANKS+:LOG_BANKS];
      assign bank_en[bank] = !offset[LOG_BANKS-1] && sw_wmask[offset[LOG_BANKS-2:0]];
    end
  endgenerate

endmodule
