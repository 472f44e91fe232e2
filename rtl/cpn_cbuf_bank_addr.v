// Word index and bank address of every bank for one double-cycle or gather.
module cpn_cbuf_bank_addr #(
    parameter integer LOG_BANKS = 5,
    parameter integer WORD_BITS = 13
) (
    input  wire [                         WORD_BITS-1:0] base,   // varying bits zero
    input  wire [                                   3:0] shift,
    output reg  [                         LOG_BANKS-1:0] fold,   // bank of the base word
    output reg  [                                   2:0] rot,    // shift mod LOG_BANKS
    output wire [            (LOG_BANKS<<LOG_BANKS)-1:0] index,  // word index k per bank
    output wire [((WORD_BITS-LOG_BANKS)<<LOG_BANKS)-1:0] addr
);

  `include "cpn_cbuf_map.vh"

  localparam integer BANKS = 1 << LOG_BANKS;
  localparam integer ADDR_W = WORD_BITS - LOG_BANKS;

  integer i;

  function [47:0] rot_table;
    input integer unused;
    integer entry;
    integer amount;
    begin
      rot_table = 48'd0;
      for (entry = 0; entry < 16; entry = entry + 1) begin
        amount = entry % LOG_BANKS;
        rot_table = rot_table | ({16'd0, amount} << (3 * entry));
      end
    end
  endfunction

  localparam [47:0] ROT_TABLE = rot_table(0);

  // BASE BANK AND ROTATION
  always @* begin
    fold = {LOG_BANKS{1'b0}};
    for (i = 0; i < WORD_BITS; i = i + 1) fold[i%LOG_BANKS] = fold[i%LOG_BANKS] ^ base[i];
  end

  always @* begin
    rot = 3'd0;
    for (i = 0; i < 16; i = i + 1) begin
      if ({28'd0, shift} == i) rot = ROT_TABLE[3*i+:3];
    end
  end

  // PER BANK
  genvar bank;
  genvar option;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      localparam [LOG_BANKS-1:0] BANK_ID = bank;
      wire [  LOG_BANKS-1:0] slot = BANK_ID ^ fold;
      wire [8*LOG_BANKS-1:0] choice;
      for (option = 0; option < 8; option = option + 1) begin : g_option
        if (option < LOG_BANKS) begin : g_valid
          assign choice[option*LOG_BANKS+:LOG_BANKS] = cpn_cb_rotr_vec(slot, option);
        end else begin : g_unused
          assign choice[option*LOG_BANKS+:LOG_BANKS] = {LOG_BANKS{1'b0}};
        end
      end
      wire [LOG_BANKS-1:0] word_index = choice[rot*LOG_BANKS+:LOG_BANKS];
      /* verilator lint_off UNUSEDSIGNAL */
      // The low word bits pick the bank and are not part of the address.
      wire [WORD_BITS-1:0] word = base | ({{(WORD_BITS - LOG_BANKS) {1'b0}}, word_index} << shift);
      /* verilator lint_on UNUSEDSIGNAL */
      assign index[bank*LOG_BANKS+:LOG_BANKS] = word_index;
      assign addr[bank*ADDR_W+:ADDR_W] = word[WORD_BITS-1:LOG_BANKS];
    end
  endgenerate

  function [LOG_BANKS-1:0] cpn_cb_rotr_vec;
    input [LOG_BANKS-1:0] value;
    input integer amount;
    integer bit_index;
    begin
      cpn_cb_rotr_vec = {LOG_BANKS{1'b0}};
      for (bit_index = 0; bit_index < LOG_BANKS; bit_index = bit_index + 1)
      cpn_cb_rotr_vec[bit_index] = value[(bit_index+amount)%LOG_BANKS];
    end
  endfunction

endmodule
