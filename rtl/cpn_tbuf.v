// Twiddle buffer: 16 SECDED banks, entry e in bank e mod 16.
module cpn_tbuf #(
    parameter integer LANES  = 16,
    parameter integer WORD_W = 256
) (
    input wire clk,
    input wire rst_n,

    // table load, one beat of two entries, from cpn_rd
    input  wire                  tw_valid,
    output wire                  tw_ready,
    input  wire [          13:0] tw_entry,   // even entry index
    input  wire                  tw_poison,  // beat had an error response
    input  wire [2*WORD_W-1:0]   tw_data,

    // twiddle read, one entry index a lane, from cpn_agen
    input  wire                    tr_valid,
    input  wire [      LANES*14-1:0] tr_entry,
    output wire                    tr_rvalid,
    output wire [LANES*WORD_W-1:0] tr_w,

    // SECDED results
    output wire ecc_corr,
    output wire ecc_uncorr
);

endmodule
