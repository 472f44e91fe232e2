// Read engine: bursts for every layout on both ports, beats to their buffers.
module cpn_rd #(
    parameter integer WORD_W   = 256,
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,

    // job geometry, from cpn_seq
    input wire        cfg_valid,
    input wire [ 4:0] cfg_log_n,
    input wire [31:0] cfg_batch,
    input wire        cfg_dir,
    input wire        cfg_coset,
    input wire [47:0] cfg_src,
    input wire [47:0] cfg_twd,
    input wire [47:0] cfg_cst,
    input wire [WORD_W-1:0] cfg_ninv,

    // chunk commands, from cpn_seq
    input  wire        cmd_valid,
    output wire        cmd_ready,
    input  wire [ 1:0] cmd_kind,   // 0 fill, 1 table, 2 drain factors
    input  wire [15:0] cmd_tile,
    input  wire [ 3:0] cmd_chunk,
    input  wire        cmd_half,
    input  wire [ 1:0] cmd_slot,

    // chunk present, to cpn_seq
    output wire        done_valid,
    output wire [ 1:0] done_kind,
    output wire [15:0] done_tile,
    output wire [ 3:0] done_chunk,
    output wire [ 1:0] done_slot,
    output wire        done_err,   // an R beat of the chunk was not OKAY

    // descriptor fetch, from cpn_reg
    input  wire         df_req_valid,
    output wire         df_req_ready,
    input  wire [ 47:0] df_req_addr,
    output wire         df_rsp_valid,
    output wire         df_rsp_last,
    output wire         df_rsp_err,
    output wire [511:0] df_rsp_data,

    // fill bursts into cpn_cbuf
    output wire                  sw_valid,
    input  wire                  sw_ready,
    output wire                  sw_half,
    output wire [LOG_TILE-2:0]   sw_word,
    output wire [           4:0] sw_step,
    output wire [          15:0] sw_wmask,
    output wire [32*WORD_W-1:0]  sw_data,

    // fill-path multiply, granted a PE issue slot by cpn_seq
    output wire                 fm_req,
    input  wire                 fm_grant,
    output wire [         47:0] fm_tag,
    output wire [         15:0] fm_lane_en,
    output wire [16*WORD_W-1:0] fill_a,
    output wire [16*WORD_W-1:0] fill_b,

    // table beats into cpn_tbuf
    output wire                tw_valid,
    input  wire                tw_ready,
    output wire [        13:0] tw_entry,
    output wire                tw_poison,
    output wire [2*WORD_W-1:0] tw_data,

    // drain-path factors, to cpn_wr
    output wire                fct_valid,
    input  wire                fct_ready,
    output wire [2*WORD_W-1:0] fct_data,

    // beats as received, to cpn_chk range checks
    output wire [   1:0] tap_valid,     // a port each
    output wire [   3:0] tap_kind,
    output wire [   3:0] tap_slot,
    output wire [1023:0] tap_data,

    // no read burst outstanding
    output wire idle,

    // AXI4 read channels, port 0
    output wire         m0_arvalid,
    input  wire         m0_arready,
    output wire [  3:0] m0_arid,
    output wire [ 47:0] m0_araddr,
    output wire [  7:0] m0_arlen,
    output wire [  2:0] m0_arsize,
    output wire [  1:0] m0_arburst,
    input  wire         m0_rvalid,
    output wire         m0_rready,
    input  wire [  3:0] m0_rid,
    input  wire [511:0] m0_rdata,
    input  wire [  1:0] m0_rresp,
    input  wire         m0_rlast,

    // AXI4 read channels, port 1
    output wire         m1_arvalid,
    input  wire         m1_arready,
    output wire [  3:0] m1_arid,
    output wire [ 47:0] m1_araddr,
    output wire [  7:0] m1_arlen,
    output wire [  2:0] m1_arsize,
    output wire [  1:0] m1_arburst,
    input  wire         m1_rvalid,
    output wire         m1_rready,
    input  wire [  3:0] m1_rid,
    input  wire [511:0] m1_rdata,
    input  wire [  1:0] m1_rresp,
    input  wire         m1_rlast
);

endmodule
