// Decomposition sequencer: jobs, tiles, chunk scoreboard and PE issue.
module cpn_seq #(
    parameter integer LANES    = 16,
    parameter integer WORD_W   = 256,
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,

    // control, from cpn_reg
    input wire ctrl_abort,
    input wire eng_halt,
    input wire eng_clear,
    output wire busy,

    // job, from cpn_reg
    input  wire          job_valid,
    output wire          job_ready,
    input  wire [1023:0] job_desc,
    input  wire [  31:0] job_index,
    input  wire [ 255:0] job_p,
    input  wire [ 256:0] job_mu,
    input  wire [   8:0] job_k,

    // job end, to cpn_reg
    output wire        end_valid,
    input  wire        end_ready,
    output wire [ 7:0] end_status,
    output wire [15:0] end_flags,
    output wire [31:0] end_retries,
    output wire [31:0] end_corrected,
    output wire [31:0] end_fail_tile,

    // job geometry and field, to every unit
    output wire              cfg_valid,
    output wire              cfg_dir,
    output wire              cfg_coset,
    output wire              cfg_order,
    output wire [       4:0] cfg_log_n,
    output wire [      31:0] cfg_batch,
    output wire [      47:0] cfg_src,
    output wire [      47:0] cfg_scr,
    output wire [      47:0] cfg_dst,
    output wire [      47:0] cfg_twd,
    output wire [      47:0] cfg_cst,
    output wire [WORD_W-1:0] cfg_ninv,
    output wire [WORD_W-1:0] cfg_p,
    output wire [  WORD_W:0] cfg_mu,
    output wire [       8:0] cfg_k,
    output wire [      15:0] cfg_tag,
    output wire [      31:0] cfg_index,

    // read commands, to cpn_rd
    output wire        rd_cmd_valid,
    input  wire        rd_cmd_ready,
    output wire [ 1:0] rd_cmd_kind,
    output wire [15:0] rd_cmd_tile,
    output wire [ 3:0] rd_cmd_chunk,
    output wire        rd_cmd_half,
    output wire [ 1:0] rd_cmd_slot,
    input  wire        rd_done_valid,
    input  wire [ 1:0] rd_done_kind,
    input  wire [15:0] rd_done_tile,
    input  wire [ 3:0] rd_done_chunk,
    input  wire [ 1:0] rd_done_slot,
    input  wire        rd_done_err,
    input  wire        rd_idle,

    // drain commands, to cpn_wr
    output wire        wr_cmd_valid,
    input  wire        wr_cmd_ready,
    output wire [15:0] wr_cmd_tile,
    output wire [ 3:0] wr_cmd_chunk,
    output wire        wr_cmd_half,
    output wire [ 1:0] wr_cmd_slot,
    output wire        wr_cmd_multiply,
    input  wire        wr_done_valid,
    input  wire [15:0] wr_done_tile,
    input  wire [ 3:0] wr_done_chunk,
    input  wire [ 1:0] wr_done_slot,
    input  wire        wr_done_err,
    input  wire        wr_idle,

    // stages, to cpn_agen
    output wire              ag_cmd_valid,
    input  wire              ag_cmd_ready,
    output wire              ag_cmd_half,
    output wire [       3:0] ag_cmd_stage,
    output wire [       4:0] ag_cmd_log_n,
    output wire [LOG_TILE:0] ag_cmd_count,
    output wire [       1:0] ag_cmd_slot,
    output wire              ag_hold,
    input  wire              ag_done,

    // PE issue arbitration
    input  wire             ag_pe_valid,
    input  wire [LANES-1:0] ag_pe_lane_en,
    input  wire [     47:0] ag_pe_tag,
    input  wire             fm_req,
    output wire             fm_grant,
    input  wire [     47:0] fm_tag,
    input  wire [LANES-1:0] fm_lane_en,
    input  wire             dm_req,
    output wire             dm_grant,
    input  wire [     47:0] dm_tag,
    input  wire [LANES-1:0] dm_lane_en,
    output wire             pe_issue_valid,
    output wire [      1:0] pe_issue_src,
    output wire             pe_issue_op,
    output wire [LANES-1:0] pe_issue_lane_en,
    output wire [     47:0] pe_issue_tag,
    input  wire             pe_out_valid,  // write-backs leaving the pipeline
    input  wire [     47:0] pe_out_tag,

    // tile window, to cpn_chk and cpn_rb
    output wire       chk_open_valid,
    output wire [1:0] chk_open_slot,
    output wire       chk_open_half,
    output wire       chk_close_valid,
    output wire [1:0] chk_close_slot,
    output wire        rb_job_start,
    output wire        rb_tile_valid,
    output wire [ 1:0] rb_tile_slot,
    output wire [31:0] rb_tile_index,
    output wire [ 3:0] rb_tile_pass,
    input  wire        rb_commit_valid,
    input  wire [ 1:0] rb_commit_slot,
    input  wire        rb_replay_valid,
    input  wire [ 1:0] rb_replay_slot,
    input  wire        rb_fail_valid,
    input  wire [ 7:0] rb_fail_status,
    input  wire [15:0] rb_fail_flags,
    input  wire [31:0] rb_fail_tile,
    input  wire [31:0] rb_retries,
    input  wire        chk_corr_inc,
    input  wire        ls_mismatch
);

endmodule
