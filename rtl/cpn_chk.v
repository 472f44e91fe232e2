// Per-tile algebraic checks, input range checks and error flag collection.
module cpn_chk #(
    parameter integer WORD_W   = 256,
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,

    input wire              cfg_valid,
    input wire [4:0]        cfg_log_n,
    input wire [WORD_W-1:0] cfg_p,

    // tile window events, from cpn_seq
    input wire       open_valid,
    input wire [1:0] open_slot,
    input wire       open_half,
    input wire       close_valid,  // every drain burst of the slot answered
    input wire [1:0] close_slot,

    // fill tap, from cpn_cbuf
    input wire                 tap_fill_valid,
    input wire                 tap_fill_half,
    input wire [ LOG_TILE-2:0] tap_fill_word,
    input wire [         15:0] tap_fill_wmask,
    input wire [32*WORD_W-1:0] tap_fill_data,

    // drain tap, from cpn_wr
    input wire                 tap_drain_valid,
    input wire [          1:0] tap_drain_slot,
    input wire [         31:0] tap_drain_emask,
    input wire [         31:0] tap_drain_first,
    input wire [32*WORD_W-1:0] tap_drain_data,

    // beat tap, from cpn_rd
    input wire [   1:0] tap_beat_valid,
    input wire [   3:0] tap_beat_kind,
    input wire [   3:0] tap_beat_slot,
    input wire [1023:0] tap_beat_data,

    // flags
    input wire        pe_valid,
    input wire [47:0] pe_tag,
    input wire [15:0] pe_err_residue,
    input wire [15:0] pe_err_range,
    input wire        cb_ecc_corr,
    input wire        cb_ecc_corr_half,
    input wire        cb_ecc_uncorr,
    input wire        cb_ecc_uncorr_half,
    input wire        tb_ecc_corr,
    input wire        tb_ecc_uncorr,
    input wire        ls_mismatch,
    input wire        rd_done_valid,
    input wire [ 1:0] rd_done_slot,
    input wire        rd_done_err,
    input wire        wr_done_valid,
    input wire [ 1:0] wr_done_slot,
    input wire        wr_done_err,

    // tile result, to cpn_rb
    output wire        res_valid,
    output wire [ 1:0] res_slot,
    output wire        res_pass,
    output wire [15:0] res_flags,

    // software errors that fail the job without retry
    output wire        sw_err_valid,
    output wire [15:0] sw_err_flags,

    // one corrected SECDED error
    output wire corr_inc
);

endmodule
