// Write engine: drain bursts with placement, B tracking and completion records.
module cpn_wr #(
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
    input wire        cfg_order,
    input wire [47:0] cfg_dst,

    // chunk commands, from cpn_seq
    input  wire        cmd_valid,
    output wire        cmd_ready,
    input  wire [15:0] cmd_tile,
    input  wire [ 3:0] cmd_chunk,
    input  wire        cmd_half,
    input  wire [ 1:0] cmd_slot,
    input  wire        cmd_multiply,  // inverse coset factors on this drain

    // chunk answered, to cpn_seq and cpn_rb
    output wire        done_valid,
    output wire [15:0] done_tile,
    output wire [ 3:0] done_chunk,
    output wire [ 1:0] done_slot,
    output wire        done_err,      // a B response stayed not OKAY

    // gathers from cpn_cbuf
    output wire                 sr_valid,
    input  wire                 sr_ready,
    output wire                 sr_half,
    output wire [LOG_TILE-2:0]  sr_word,
    output wire [          3:0] sr_shift,
    output wire [          4:0] sr_step,
    output wire [         15:0] sr_tag,
    input  wire                 sr_rvalid,
    input  wire [         15:0] sr_rtag,
    input  wire [64*WORD_W-1:0] sr_data,

    // drain-path multiply, granted a PE issue slot by cpn_seq
    output wire                 dm_req,
    input  wire                 dm_grant,
    output wire [         47:0] dm_tag,
    output wire [         15:0] dm_lane_en,
    output wire [16*WORD_W-1:0] drain_a,
    output wire [16*WORD_W-1:0] drain_b,
    input  wire                 pe_valid,
    input  wire [         47:0] pe_tag,
    input  wire [16*WORD_W-1:0] pe_x,

    // drain-path factors, from cpn_rd
    input  wire                fct_valid,
    output wire                fct_ready,
    input  wire [2*WORD_W-1:0] fct_data,

    // completion record, from cpn_reg
    input  wire         cw_req_valid,
    output wire         cw_req_ready,
    input  wire [ 47:0] cw_req_addr,
    input  wire [511:0] cw_req_data,
    output wire         cw_rsp_valid,
    output wire         cw_rsp_err,

    // outputs as drained, before any drain multiply, to cpn_chk
    output wire                tap_valid,
    output wire [         1:0] tap_slot,
    output wire [        31:0] tap_emask,  // live elements
    output wire [        31:0] tap_first,  // elements that are output 0 of a row
    output wire [32*WORD_W-1:0] tap_data,

    // no write burst outstanding
    output wire idle,

    // AXI4 write channels, port 0
    output wire         m0_awvalid,
    input  wire         m0_awready,
    output wire [  3:0] m0_awid,
    output wire [ 47:0] m0_awaddr,
    output wire [  7:0] m0_awlen,
    output wire [  2:0] m0_awsize,
    output wire [  1:0] m0_awburst,
    output wire         m0_wvalid,
    input  wire         m0_wready,
    output wire [511:0] m0_wdata,
    output wire [ 63:0] m0_wstrb,
    output wire         m0_wlast,
    input  wire         m0_bvalid,
    output wire         m0_bready,
    input  wire [  3:0] m0_bid,
    input  wire [  1:0] m0_bresp,

    // AXI4 write channels, port 1
    output wire         m1_awvalid,
    input  wire         m1_awready,
    output wire [  3:0] m1_awid,
    output wire [ 47:0] m1_awaddr,
    output wire [  7:0] m1_awlen,
    output wire [  2:0] m1_awsize,
    output wire [  1:0] m1_awburst,
    output wire         m1_wvalid,
    input  wire         m1_wready,
    output wire [511:0] m1_wdata,
    output wire [ 63:0] m1_wstrb,
    output wire         m1_wlast,
    input  wire         m1_bvalid,
    output wire         m1_bready,
    input  wire [  3:0] m1_bid,
    input  wire [  1:0] m1_bresp
);

endmodule
