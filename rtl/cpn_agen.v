// Coefficient and twiddle address generators and the transpose scheduler.
module cpn_agen #(
    parameter integer LANES    = 16,
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,

    // one stage over one tile, from cpn_seq
    input  wire              cmd_valid,
    output wire              cmd_ready,
    input  wire              cmd_half,
    input  wire [       3:0] cmd_stage,  // tile stage, span 2^(LOG_TILE-1-stage)
    input  wire [       4:0] cmd_log_n,  // row length
    input  wire [LOG_TILE:0] cmd_count,  // live positions
    input  wire [       1:0] cmd_slot,
    input  wire              hold,       // issue no read this cycle
    output wire              done,       // last double-cycle of the stage issued

    // compute read, to cpn_cbuf
    output wire                cr_valid,
    output wire                cr_half,
    output wire [LOG_TILE-2:0] cr_word,
    output wire [         3:0] cr_shift,
    output wire [         2:0] cr_span,
    output wire [         4:0] cr_step,
    output wire [        31:0] cr_mask,

    // twiddle read, to cpn_tbuf
    output wire                tr_valid,
    output wire [LANES*14-1:0] tr_entry,

    // compute issue, to the PE issue arbiter in cpn_seq
    output wire             pe_valid,
    output wire [LANES-1:0] pe_lane_en,
    output wire [     47:0] pe_tag
);

endmodule
