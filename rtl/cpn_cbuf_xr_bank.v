// Bank commands of one transpose read phase over two scheduler moves.
module cpn_cbuf_xr_bank #(
    parameter integer LANES    = 16,
    parameter integer LOG_TILE = 14
) (
    input  wire                                            phase,
    input  wire [                    2*LANES*LOG_TILE-1:0] pos,       // move A in the low lanes
    output reg  [                             2*LANES-1:0] live,      // request read in this phase
    output reg  [             2*LANES*$clog2(2*LANES)-1:0] req_bank,
    output reg  [                             2*LANES-1:0] bank_en,
    output reg  [2*LANES*(LOG_TILE-1-$clog2(2*LANES))-1:0] bank_addr
);

  localparam integer LOG_LANES = $clog2(LANES);
  localparam integer BANKS = 2 * LANES;
  localparam integer LOG_BANKS = $clog2(BANKS);
  localparam integer WORD_BITS = LOG_TILE - 1;
  localparam integer ADDR_W = WORD_BITS - LOG_BANKS;
  localparam integer REQUESTS = 2 * LANES;

  integer                 request;
  integer                 bank;
  integer                 word_bit;
  reg     [WORD_BITS-1:0] word;
  reg     [LOG_BANKS-1:0] fold;

  // The lower half of the lanes of both moves is read in phase 0 and the
  // upper half in phase 1. Requests of one phase that meet in a bank then
  // ask for the same word, which holds two neighbouring positions of a row.
  always @* begin
    live      = {REQUESTS{1'b0}};
    req_bank  = {(REQUESTS * LOG_BANKS) {1'b0}};
    bank_en   = {BANKS{1'b0}};
    bank_addr = {(BANKS * ADDR_W) {1'b0}};
    for (request = 0; request < REQUESTS; request = request + 1) begin
      word = pos[request*LOG_TILE+1+:WORD_BITS];
      fold = {LOG_BANKS{1'b0}};
      for (word_bit = 0; word_bit < WORD_BITS; word_bit = word_bit + 1) begin
        fold[word_bit%LOG_BANKS] = fold[word_bit%LOG_BANKS] ^ word[word_bit];
      end
      live[request] = pos[request*LOG_TILE+LOG_LANES-1] == phase;
      req_bank[request*LOG_BANKS+:LOG_BANKS] = fold;
      for (bank = 0; bank < BANKS; bank = bank + 1) begin
        if (live[request] && fold == bank[LOG_BANKS-1:0]) begin
          bank_en[bank] = 1'b1;
          bank_addr[bank*ADDR_W+:ADDR_W] = bank_addr[bank*ADDR_W+:ADDR_W] |
              word[WORD_BITS-1:LOG_BANKS];
        end
      end
    end
  end

endmodule
