// Coefficient buffer: two halves of 32 SECDED banks with XOR bank mapping.
module cpn_cbuf #(
    parameter integer LANES    = 16,
    parameter integer WORD_W   = 256,
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,

    // compute read, from cpn_agen
    input wire                cr_valid,
    input wire                cr_half,
    input wire [LOG_TILE-2:0] cr_word,   // base word, varying bits zero
    input wire [         3:0] cr_shift,  // lowest of the five varying word bits
    input wire [         2:0] cr_span,   // span bit in the 6-bit local index
    input wire [         4:0] cr_step,   // expected writer step
    input wire [        31:0] cr_mask,   // words that hold live positions

    // compute operands to cpn_pe, two cycles per double-cycle
    output wire                    cr_rvalid,
    output wire                    cr_rsecond,
    output wire [LANES*WORD_W-1:0] cr_u,
    output wire [LANES*WORD_W-1:0] cr_v,

    // results from cpn_pe (CPN_DEST_CBUF and CPN_DEST_FILL)
    input wire                    pe_valid,
    input wire [            47:0] pe_tag,
    input wire [       LANES-1:0] pe_lane_en,
    input wire [LANES*WORD_W-1:0] pe_x,
    input wire [LANES*WORD_W-1:0] pe_y,

    // stream write of one 1 KB burst, from cpn_rd
    input  wire                     sw_valid,
    output wire                     sw_ready,
    input  wire                     sw_half,
    input  wire [   LOG_TILE-2:0]   sw_word,   // aligned to 16 words
    input  wire [            4:0]   sw_step,
    input  wire [           15:0]   sw_wmask,
    input  wire [32*WORD_W-1:0]     sw_data,

    // stream read of a 32-word gather, to cpn_wr
    input  wire                  sr_valid,
    output wire                  sr_ready,
    input  wire                  sr_half,
    input  wire [LOG_TILE-2:0]   sr_word,
    input  wire [         3:0]   sr_shift,
    input  wire [         4:0]   sr_step,
    input  wire [        15:0]   sr_tag,
    output wire                  sr_rvalid,
    output wire [        15:0]   sr_rtag,
    output wire [64*WORD_W-1:0]  sr_data,

    // fill tap to cpn_chk: elements as written, one burst at a time
    output wire                tap_fill_valid,
    output wire                tap_fill_half,
    output wire [LOG_TILE-2:0] tap_fill_word,
    output wire [        15:0] tap_fill_wmask,
    output wire [32*WORD_W-1:0] tap_fill_data,

    // SECDED results
    output wire ecc_corr,
    output wire ecc_corr_half,
    output wire ecc_uncorr,
    output wire ecc_uncorr_half
);

endmodule
