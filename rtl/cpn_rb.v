// Tile window, commit gating, replay and retry counting.
module cpn_rb (
    input wire clk,
    input wire rst_n,

    input wire [3:0] retry_limit,

    // job and tile issue, from cpn_seq
    input wire        job_start,
    input wire [15:0] job_tag,
    input wire [31:0] job_index,
    input wire        tile_valid,
    input wire [ 1:0] tile_slot,
    input wire [31:0] tile_index,
    input wire [ 3:0] tile_pass,

    // tile result, from cpn_chk
    input wire        res_valid,
    input wire [ 1:0] res_slot,
    input wire        res_pass,
    input wire [15:0] res_flags,
    input wire        sw_err_valid,
    input wire [15:0] sw_err_flags,

    // decisions, to cpn_seq
    output wire        commit_valid,
    output wire [ 1:0] commit_slot,
    output wire        replay_valid,
    output wire [ 1:0] replay_slot,
    output wire        fail_valid,
    output wire [ 7:0] fail_status,
    output wire [15:0] fail_flags,
    output wire [31:0] fail_tile,
    output wire [31:0] retries,

    // error records, to cpn_reg
    output wire         er_valid,
    output wire [127:0] er_record,
    output wire         retry_inc
);

endmodule
