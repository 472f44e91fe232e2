// Capuchin-NTT engine top level.
module cpn_ntt (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite register port
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // AXI4 manager, port 0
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

    // AXI4 manager, port 1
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
    input  wire [  1:0] m1_bresp,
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
    input  wire         m1_rlast,

    // interrupts
    output wire irq_done,
    output wire irq_error
);

  // The shared constants are included whole and only a few are used here.
  /* verilator lint_off UNUSEDPARAM */
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = CPN_LANES;
  localparam integer WORD_W = CPN_WORD_W;
  localparam integer LOG_TILE = CPN_LOG_TILE;
  localparam integer CW = LOG_TILE - 1;

  // CONTROL
  wire ctrl_abort;
  wire eng_halt;
  wire eng_clear;
  wire [3:0] retry_limit;
  wire ctx_written;
  wire seq_busy;
  wire rd_idle;
  wire wr_idle;
  wire rs_busy;
  wire eng_idle = ~seq_busy & rd_idle & wr_idle & ~rs_busy;

  // DESCRIPTOR FETCH AND COMPLETION
  wire df_req_valid;
  wire df_req_ready;
  wire [47:0] df_req_addr;
  wire df_rsp_valid;
  wire df_rsp_last;
  wire df_rsp_err;
  wire [511:0] df_rsp_data;
  wire cw_req_valid;
  wire cw_req_ready;
  wire [47:0] cw_req_addr;
  wire [511:0] cw_req_data;
  wire cw_rsp_valid;
  wire cw_rsp_err;

  // JOB HANDOFF
  wire job_valid;
  wire job_ready;
  wire [1023:0] job_desc;
  wire [31:0] job_index;
  wire [255:0] job_p;
  wire [256:0] job_mu;
  wire [8:0] job_k;
  wire end_valid;
  wire end_ready;
  wire [7:0] end_status;

  // LOCKSTEP RESYNC
  wire rs_abort;
  wire rs_halt;
  wire rs_clear;
  wire rs_ls_clear;
  wire rs_job_valid;
  wire seq_job_ready;
  wire [1023:0] rs_job_desc;
  wire [31:0] rs_job_index;
  wire [255:0] rs_job_p;
  wire [256:0] rs_job_mu;
  wire [8:0] rs_job_k;
  wire rs_job_resume;
  wire [3:0] rs_job_resume_pass;
  wire [31:0] rs_job_resume_tile;
  wire rs_job_resume_keep;
  wire rb_ckpt_keep;
  wire [3:0] chk_stage_clean;
  wire rb_ckpt_valid;
  wire [3:0] rb_ckpt_pass;
  wire [31:0] rb_ckpt_tile;
  wire rs_ckpt_keep;
  wire rs_ckpt_hold;
  wire seq_end_valid;
  wire [7:0] seq_end_status;
  wire [31:0] seq_end_retries;
  wire [31:0] seq_end_corrected;
  wire rs_end_ready;
  wire rb_er_valid;
  wire [127:0] rb_er_record;
  wire [15:0] rs_fail_flags;
  wire rs_absorb;
  wire ls_agree;
  wire seq_table_held;
  wire ls_table_split;

  // A resync clear after the copies' table validity differed drops the table
  // in both, so the restored job loads it again.
  wire seq_ctx_written = ctx_written | (rs_clear & ls_table_split);

  // A job over its limit of restores is failed without a resync while the gate
  // still drops its held writes, so the record writer and cpn_rb see that too.
  wire rs_spent = rs_absorb & ~rs_busy;
  wire rs_dropping = rs_busy | rs_absorb;

  // RELEASE GATE
  wire rd_m0_arvalid;
  wire rd_m0_arready;
  wire [3:0] rd_m0_arid;
  wire [47:0] rd_m0_araddr;
  wire [7:0] rd_m0_arlen;
  wire [2:0] rd_m0_arsize;
  wire [1:0] rd_m0_arburst;
  wire rd_m1_arvalid;
  wire rd_m1_arready;
  wire [3:0] rd_m1_arid;
  wire [47:0] rd_m1_araddr;
  wire [7:0] rd_m1_arlen;
  wire [2:0] rd_m1_arsize;
  wire [1:0] rd_m1_arburst;
  wire rd_m0_rvalid;
  wire rd_m0_rready;
  wire [3:0] rd_m0_rid;
  wire [511:0] rd_m0_rdata;
  wire [1:0] rd_m0_rresp;
  wire rd_m0_rlast;
  wire rd_m1_rvalid;
  wire rd_m1_rready;
  wire [3:0] rd_m1_rid;
  wire [511:0] rd_m1_rdata;
  wire [1:0] rd_m1_rresp;
  wire rd_m1_rlast;
  wire wr_m0_awvalid;
  wire wr_m0_awready;
  wire [3:0] wr_m0_awid;
  wire [47:0] wr_m0_awaddr;
  wire [7:0] wr_m0_awlen;
  wire [2:0] wr_m0_awsize;
  wire [1:0] wr_m0_awburst;
  wire wr_m0_wvalid;
  wire wr_m0_wready;
  wire wr_m0_bvalid;
  wire wr_m0_bready;
  wire [3:0] wr_m0_bid;
  wire [1:0] wr_m0_bresp;
  wire wr_m1_awvalid;
  wire wr_m1_awready;
  wire [3:0] wr_m1_awid;
  wire [47:0] wr_m1_awaddr;
  wire [7:0] wr_m1_awlen;
  wire [2:0] wr_m1_awsize;
  wire [1:0] wr_m1_awburst;
  wire wr_m1_wvalid;
  wire wr_m1_wready;
  wire wr_m1_bvalid;
  wire wr_m1_bready;
  wire [3:0] wr_m1_bid;
  wire [1:0] wr_m1_bresp;
  wire [15:0] end_flags;
  wire [31:0] end_retries;
  wire [31:0] end_corrected;
  wire [31:0] end_fail_tile;

  // JOB GEOMETRY
  wire cfg_valid;
  wire cfg_dir;
  wire cfg_coset;
  wire cfg_order;
  wire [4:0] cfg_log_n;
  wire [31:0] cfg_batch;
  wire [47:0] cfg_src;
  wire [47:0] cfg_scr;
  wire [47:0] cfg_dst;
  wire [47:0] cfg_twd;
  wire [47:0] cfg_cst;
  wire [WORD_W-1:0] cfg_ninv;
  wire [WORD_W-1:0] cfg_p;
  wire [WORD_W:0] cfg_mu;
  wire [8:0] cfg_k;
  wire [15:0] cfg_tag;
  wire [31:0] cfg_index;

  // TRANSPOSE MOVE
  wire xm_start;
  wire xm_half;
  wire xm_busy;
  wire xm_done;
  wire [84:0] seq_ls_state;

  // PASS CONFIGURATION
  wire pass_start;
  wire [3:0] pass_kind;
  wire [47:0] pass_src;
  wire [47:0] pass_dst;
  wire [4:0] pass_log_cols;
  wire [4:0] pass_log_rows;
  wire pass_src_tiled;
  wire [1:0] pass_dst_mode;
  wire [1:0] pass_fill_mult;
  wire pass_drain_mult;

  // READ ENGINE
  wire rd_cmd_valid;
  wire rd_cmd_ready;
  wire [2:0] rd_cmd_kind;
  wire [15:0] rd_cmd_tile;
  wire [3:0] rd_cmd_chunk;
  wire rd_cmd_half;
  wire [1:0] rd_cmd_slot;
  wire rd_done_valid;
  wire [2:0] rd_done_kind;
  wire [15:0] rd_done_tile;
  wire [3:0] rd_done_chunk;
  wire [1:0] rd_done_slot;
  wire rd_done_err;
  wire sw_valid;
  wire sw_ready;
  wire sw_half;
  wire sw_tile;
  wire [CW-1:0] sw_word;
  wire [4:0] sw_step;
  wire [15:0] sw_wmask;
  wire [32*WORD_W-1:0] sw_data;
  wire fm_req;
  wire fm_grant;
  wire [47:0] fm_tag;
  wire [LANES-1:0] fm_lane_en;
  wire [LANES*WORD_W-1:0] fill_a;
  wire [LANES*WORD_W-1:0] fill_b;
  wire tw_valid;
  wire tw_ready;
  wire [13:0] tw_entry;
  wire tw_poison;
  wire [2*WORD_W-1:0] tw_data;
  wire fct_valid;
  wire fct_ready;
  wire [2*WORD_W-1:0] fct_data;
  wire [1:0] rd_tap_valid;
  wire [3:0] rd_tap_kind;
  wire [3:0] rd_tap_slot;
  wire [1023:0] rd_tap_data;

  // TRANSPOSED DRAIN PORT
  wire xr_valid;
  wire xr_ready;
  wire [9:0] xr_addr;
  wire [15:0] xr_tag;
  wire xr_rvalid;
  wire [15:0] xr_rtag;
  wire [LANES*WORD_W-1:0] xr_data;
  wire tap_drain_xpose;

  // WRITE ENGINE
  wire wr_cmd_valid;
  wire wr_cmd_ready;
  wire [15:0] wr_cmd_tile;
  wire [3:0] wr_cmd_chunk;
  wire wr_cmd_half;
  wire [1:0] wr_cmd_slot;
  wire wr_cmd_multiply;
  wire wr_cmd_xpose;
  wire wr_done_valid;
  wire [15:0] wr_done_tile;
  wire [3:0] wr_done_chunk;
  wire [1:0] wr_done_slot;
  wire wr_done_err;
  wire sr_valid;
  wire sr_ready;
  wire sr_half;
  wire sr_tile;
  wire [CW-1:0] sr_word;
  wire [3:0] sr_shift;
  wire [2*LANES-1:0] sr_mask;
  wire [4:0] sr_step;
  wire [15:0] sr_tag;
  wire sr_rvalid;
  wire [15:0] sr_rtag;
  wire [64*WORD_W-1:0] sr_data;
  wire dm_req;
  wire dm_grant;
  wire [47:0] dm_tag;
  wire [LANES-1:0] dm_lane_en;
  wire [LANES*WORD_W-1:0] drain_a;
  wire [LANES*WORD_W-1:0] drain_b;
  wire wr_tap_valid;
  wire [1:0] wr_tap_slot;
  wire [31:0] wr_tap_emask;
  wire [31:0] wr_tap_first;
  wire [32*WORD_W-1:0] wr_tap_data;

  // ADDRESS GENERATOR
  wire ag_cmd_valid;
  wire ag_cmd_ready;
  wire ag_cmd_half;
  wire [3:0] ag_cmd_stage;
  wire [4:0] ag_cmd_log_n;
  wire [LOG_TILE:0] ag_cmd_count;
  wire [1:0] ag_cmd_slot;
  wire ag_hold;
  wire ag_flush;
  wire [CW-1:0] ag_cmd_fix_mask;
  wire [CW-1:0] ag_cmd_fix_word;
  wire [1:0] ag_wb_busy;
  wire ag_done;
  wire cr_valid;
  wire cr_half;
  wire cr_tile;
  wire [CW-1:0] cr_word;
  wire [3:0] cr_shift;
  wire [2:0] cr_span;
  wire [4:0] cr_step;
  wire [31:0] cr_mask;
  wire tr_valid;
  wire [LANES*14-1:0] tr_entry;
  wire ag_pe_valid;
  wire [LANES-1:0] ag_pe_lane_en;
  wire [47:0] ag_pe_tag;

  // BUFFERS AND LANES
  // Operand strobes are only read by the top-level checker, which ties them
  // to the compute issue.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cr_rvalid;
  wire cr_rsecond;
  wire tr_rvalid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANES*WORD_W-1:0] cr_u;
  wire [LANES*WORD_W-1:0] cr_v;
  wire [LANES*WORD_W-1:0] tr_w;
  wire cb_tap_valid;
  wire cb_tap_half;
  wire [CW-1:0] cb_tap_word;
  wire [15:0] cb_tap_wmask;
  wire [32*WORD_W-1:0] cb_tap_data;
  wire cb_ecc_corr;
  wire cb_ecc_corr_half;
  wire cb_ecc_uncorr;
  wire cb_ecc_uncorr_half;
  wire tb_ecc_corr;
  wire tb_ecc_uncorr;
  wire [6:0] cb_ecc_corr_count;
  wire [4:0] xc_ecc_corr_count;
  wire [4:0] tb_ecc_corr_count;
  wire pe_issue_valid;
  wire [1:0] pe_issue_src;
  wire pe_issue_op;
  wire [LANES-1:0] pe_issue_lane_en;
  wire [47:0] pe_issue_tag;
  wire pe_out_valid;
  wire [LANES-1:0] pe_out_lane_en;
  wire [47:0] pe_out_tag;
  wire [LANES*WORD_W-1:0] pe_out_x;
  wire [LANES*WORD_W-1:0] pe_out_y;
  wire [LANES-1:0] pe_err_residue;
  wire [LANES-1:0] pe_err_range;

  // HELD CONSTANT CHECKS
  wire [17:0] run_par;
  wire [7:0] run_ninv_par;
  wire pe_err_const;

  // CHECKS AND ROLLBACK
  wire chk_open_valid;
  wire [1:0] chk_open_slot;
  wire chk_open_half;
  wire chk_open_keep;
  wire chk_close_valid;
  wire [1:0] chk_close_slot;
  wire res_valid;
  wire [1:0] res_slot;
  wire res_restage;
  wire res_pass;
  wire [15:0] res_flags;
  wire sw_err_valid;
  wire [15:0] sw_err_flags;
  wire sw_err_tiled;
  wire [1:0] sw_err_slot;

  // SECDED EVENTS OF THE AXI ENGINE STORES
  // The landing rows name the tile slot of each row, and the write engine the tile slots
  // of its burst buffer and factor store words. The checker flags and counts them.
  wire rd_ecc_corr;
  wire [1:0] rd_ev_slot;
  wire rd_ev_fill;
  wire rd_ev_resp;
  wire rd_ev_corr;
  wire rd_ev_uncorr;
  wire [3:0] wr_ecc_corr_slot;
  wire [3:0] wr_ecc_uncorr_slot;
  wire [2:0] wr_ecc_corr_count;

  // HELD CONSTANT CHECK OF THE READ ENGINE
  wire rd_const_err;
  wire job_err_valid = sw_err_valid | rd_const_err;
  wire [15:0] job_err_flags = sw_err_flags | ({15'd0, rd_const_err} << CPN_EF_CONST);
  wire chk_corr_inc;
  wire rb_job_start;
  wire rb_tile_valid;
  wire [1:0] rb_tile_slot;
  wire [31:0] rb_tile_index;
  wire [3:0] rb_tile_pass;
  wire rb_commit_valid;
  wire [1:0] rb_commit_slot;
  wire rb_replay_valid;
  wire [1:0] rb_replay_slot;
  wire rb_fail_valid;
  wire [7:0] rb_fail_status;
  wire [15:0] rb_fail_flags;
  wire [31:0] rb_fail_tile;
  wire [31:0] rb_retries;
  wire er_valid;
  wire [127:0] er_record;
  wire rb_retry_inc;
  wire wr_retry_valid;
  wire [1:0] wr_retry_slot;
  wire rd_resp_err;
  wire wr_resp_err;
  wire [15:0] wr_retry_left;
  wire ls_mismatch;
  wire ls_clear;

  // REGISTERS
  cpn_reg u_reg (
      .clk(clk),
      .rst_n(rst_n),
      .s_awvalid(s_axil_awvalid),
      .s_awready(s_axil_awready),
      .s_awaddr(s_axil_awaddr),
      .s_awprot(s_axil_awprot),
      .s_wvalid(s_axil_wvalid),
      .s_wready(s_axil_wready),
      .s_wdata(s_axil_wdata),
      .s_wstrb(s_axil_wstrb),
      .s_bvalid(s_axil_bvalid),
      .s_bready(s_axil_bready),
      .s_bresp(s_axil_bresp),
      .s_arvalid(s_axil_arvalid),
      .s_arready(s_axil_arready),
      .s_araddr(s_axil_araddr),
      .s_arprot(s_axil_arprot),
      .s_rvalid(s_axil_rvalid),
      .s_rready(s_axil_rready),
      .s_rdata(s_axil_rdata),
      .s_rresp(s_axil_rresp),
      .irq_done(irq_done),
      .irq_error(irq_error),
      .ctrl_abort(ctrl_abort),
      .eng_halt(eng_halt),
      .eng_clear(eng_clear),
      .eng_idle(eng_idle),
      .ls_mismatch(ls_mismatch),
      .ls_resync(rs_dropping),
      .retry_limit(retry_limit),
      .ctx_written(ctx_written),
      .df_req_valid(df_req_valid),
      .df_req_ready(df_req_ready),
      .df_req_addr(df_req_addr),
      .df_rsp_valid(df_rsp_valid),
      .df_rsp_last(df_rsp_last),
      .df_rsp_err(df_rsp_err),
      .df_rsp_data(df_rsp_data),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .job_index(job_index),
      .job_p(job_p),
      .job_mu(job_mu),
      .job_k(job_k),
      .run_par(run_par),
      .run_ninv_par(run_ninv_par),
      .end_valid(end_valid),
      .end_ready(end_ready),
      .end_status(end_status),
      .end_flags(end_flags),
      .end_retries(end_retries),
      .end_corrected(end_corrected),
      .end_fail_tile(end_fail_tile),
      .cw_req_valid(cw_req_valid),
      .cw_req_ready(cw_req_ready),
      .cw_req_addr(cw_req_addr),
      .cw_req_data(cw_req_data),
      .cw_rsp_valid(cw_rsp_valid),
      .cw_rsp_err(cw_rsp_err),
      .er_valid(er_valid),
      .er_record(er_record),
      .cnt_corrected(chk_corr_inc),
      .cnt_retry(rb_retry_inc)
  );

  // SEQUENCER
  cpn_seq #(
      .LANES(LANES),
      .WORD_W(WORD_W),
      .LOG_TILE(LOG_TILE)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .ctrl_abort(rs_abort),
      .eng_halt(rs_halt),
      .eng_clear(rs_clear),
      .ctx_written(seq_ctx_written),
      .busy(seq_busy),
      .job_valid(rs_job_valid),
      .job_ready(seq_job_ready),
      .job_desc(rs_job_desc),
      .job_index(rs_job_index),
      .job_p(rs_job_p),
      .job_mu(rs_job_mu),
      .job_k(rs_job_k),
      .job_resume(rs_job_resume),
      .job_resume_pass(rs_job_resume_pass),
      .job_resume_tile(rs_job_resume_tile),
      .job_resume_keep(rs_job_resume_keep),
      .end_valid(seq_end_valid),
      .end_ready(rs_end_ready),
      .end_status(seq_end_status),
      .end_flags(end_flags),
      .end_retries(seq_end_retries),
      .end_corrected(seq_end_corrected),
      .end_fail_tile(end_fail_tile),
      .cfg_valid(cfg_valid),
      .cfg_dir(cfg_dir),
      .cfg_coset(cfg_coset),
      .cfg_order(cfg_order),
      .cfg_log_n(cfg_log_n),
      .cfg_batch(cfg_batch),
      .cfg_src(cfg_src),
      .cfg_scr(cfg_scr),
      .cfg_dst(cfg_dst),
      .cfg_twd(cfg_twd),
      .cfg_cst(cfg_cst),
      .cfg_ninv(cfg_ninv),
      .cfg_p(cfg_p),
      .cfg_mu(cfg_mu),
      .cfg_k(cfg_k),
      .cfg_tag(cfg_tag),
      .cfg_index(cfg_index),
      .pass_start(pass_start),
      .pass_kind(pass_kind),
      .pass_src(pass_src),
      .pass_dst(pass_dst),
      .pass_log_cols(pass_log_cols),
      .pass_log_rows(pass_log_rows),
      .pass_src_tiled(pass_src_tiled),
      .pass_dst_mode(pass_dst_mode),
      .pass_fill_mult(pass_fill_mult),
      .pass_drain_mult(pass_drain_mult),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_kind(rd_cmd_kind),
      .rd_cmd_tile(rd_cmd_tile),
      .rd_cmd_chunk(rd_cmd_chunk),
      .rd_cmd_half(rd_cmd_half),
      .rd_cmd_slot(rd_cmd_slot),
      .rd_done_valid(rd_done_valid),
      .rd_done_kind(rd_done_kind),
      .rd_done_tile(rd_done_tile),
      .rd_done_chunk(rd_done_chunk),
      .rd_done_slot(rd_done_slot),
      .rd_done_err(rd_done_err),
      .rd_idle(rd_idle),
      .wr_cmd_valid(wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_cmd_tile(wr_cmd_tile),
      .wr_cmd_chunk(wr_cmd_chunk),
      .wr_cmd_half(wr_cmd_half),
      .wr_cmd_slot(wr_cmd_slot),
      .wr_cmd_multiply(wr_cmd_multiply),
      .wr_cmd_xpose(wr_cmd_xpose),
      .wr_done_valid(wr_done_valid),
      .wr_done_tile(wr_done_tile),
      .wr_done_chunk(wr_done_chunk),
      .wr_done_slot(wr_done_slot),
      .wr_done_err(wr_done_err),
      .wr_idle(wr_idle),
      .ag_cmd_valid(ag_cmd_valid),
      .ag_cmd_ready(ag_cmd_ready),
      .ag_cmd_half(ag_cmd_half),
      .ag_cmd_stage(ag_cmd_stage),
      .ag_cmd_log_n(ag_cmd_log_n),
      .ag_cmd_count(ag_cmd_count),
      .ag_cmd_slot(ag_cmd_slot),
      .ag_cmd_fix_mask(ag_cmd_fix_mask),
      .ag_cmd_fix_word(ag_cmd_fix_word),
      .ag_hold(ag_hold),
      .ag_flush(ag_flush),
      .ag_done(ag_done),
      .ag_wb_busy(ag_wb_busy),
      .xm_start(xm_start),
      .xm_half(xm_half),
      .xm_busy(xm_busy),
      .xm_done(xm_done),
      .ag_pe_valid(ag_pe_valid),
      .ag_pe_lane_en(ag_pe_lane_en),
      .ag_pe_tag(ag_pe_tag),
      .fm_req(fm_req),
      .fm_grant(fm_grant),
      .fm_tag(fm_tag),
      .fm_lane_en(fm_lane_en),
      .dm_req(dm_req),
      .dm_grant(dm_grant),
      .dm_tag(dm_tag),
      .dm_lane_en(dm_lane_en),
      .pe_issue_valid(pe_issue_valid),
      .pe_issue_src(pe_issue_src),
      .pe_issue_op(pe_issue_op),
      .pe_issue_lane_en(pe_issue_lane_en),
      .pe_issue_tag(pe_issue_tag),
      .pe_out_valid(pe_out_valid),
      .pe_out_tag(pe_out_tag),
      .chk_open_valid(chk_open_valid),
      .chk_open_slot(chk_open_slot),
      .chk_open_half(chk_open_half),
      .chk_open_keep(chk_open_keep),
      .chk_close_valid(chk_close_valid),
      .chk_close_slot(chk_close_slot),
      .rb_job_start(rb_job_start),
      .rb_tile_valid(rb_tile_valid),
      .rb_tile_slot(rb_tile_slot),
      .rb_tile_index(rb_tile_index),
      .rb_tile_pass(rb_tile_pass),
      .rb_commit_valid(rb_commit_valid),
      .rb_commit_slot(rb_commit_slot),
      .rb_replay_valid(rb_replay_valid),
      .rb_replay_slot(rb_replay_slot),
      .rb_fail_valid(rb_fail_valid),
      .rb_fail_status(rb_fail_status),
      .rb_fail_flags(rs_fail_flags),
      .rb_fail_tile(rb_fail_tile),
      .rb_retries(rb_retries),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_restage(res_restage),
      .ls_state(seq_ls_state),
      .table_held(seq_table_held),
      .chk_corr_inc(chk_corr_inc),
      .tb_ecc_uncorr(tb_ecc_uncorr),
      .ls_mismatch(ls_mismatch)
  );

  // TRANSPOSE DATAPATH
  wire xc_ecc_corr;
  wire xc_ecc_uncorr;
  wire xc_ecc_half;
  wire [CPN_STEP_W-1:0] cb_tap_step;
  wire xc_valid;
  wire xc_ready;
  wire xc_half;
  wire xc_last;
  wire [LANES*LOG_TILE-1:0] xc_pos;
  wire [LANES*LOG_TILE-1:0] xc_entry;
  wire xw_valid;
  wire xw_last;
  wire [LANES*LOG_TILE-1:0] xw_entry;
  wire [LANES-1:0] xw_poison;
  wire [LANES*WORD_W-1:0] xw_data;

  // ADDRESS GENERATORS
  cpn_agen #(
      .LANES(LANES),
      .LOG_TILE(LOG_TILE)
  ) u_agen (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(ag_cmd_valid),
      .cmd_ready(ag_cmd_ready),
      .cmd_half(ag_cmd_half),
      .cmd_stage(ag_cmd_stage),
      .cmd_log_n(ag_cmd_log_n),
      .cmd_count(ag_cmd_count),
      .cmd_slot(ag_cmd_slot),
      .cmd_fix_mask(ag_cmd_fix_mask),
      .cmd_fix_word(ag_cmd_fix_word),
      .hold(ag_hold),
      .flush(ag_flush),
      .done(ag_done),
      .wb_busy(ag_wb_busy),
      .wb_valid(pe_out_valid),
      .wb_tag(pe_out_tag),
      .cr_valid(cr_valid),
      .cr_half(cr_half),
      .cr_tile(cr_tile),
      .cr_word(cr_word),
      .cr_shift(cr_shift),
      .cr_span(cr_span),
      .cr_step(cr_step),
      .cr_mask(cr_mask),
      .tr_valid(tr_valid),
      .tr_entry(tr_entry),
      .pe_valid(ag_pe_valid),
      .pe_lane_en(ag_pe_lane_en),
      .pe_tag(ag_pe_tag),
      .xm_start(xm_start),
      .xm_half(xm_half),
      .xm_busy(xm_busy),
      .xm_done(xm_done),
      .xc_valid(xc_valid),
      .xc_ready(xc_ready),
      .xc_half(xc_half),
      .xc_last(xc_last),
      .xc_pos(xc_pos),
      .xc_entry(xc_entry),
      .xw_valid(xw_valid),
      .xw_last(xw_last)
  );

  // LOCKSTEP TAPS OF THE BLOCK GENERATORS
  localparam integer LS_RD_REQ_W = 219 + LOG_TILE;
  localparam integer LS_WR_REQ_W = 120 + LOG_TILE;
  wire ls_rd_cmd_room;
  wire [1:0] ls_rd_cmd_id;
  wire ls_rd_df_free;
  wire ls_rd_cmd_valid = rd_cmd_valid & ls_rd_cmd_room;
  wire ls_rd_df_valid = df_req_valid & ls_rd_df_free;
  wire ls_rd_req_ready;
  wire ls_rd_cmd_ready;
  wire ls_rd_df_ready;
  wire [LS_RD_REQ_W-1:0] ls_rd_req;
  wire ls_rd_busy;
  wire ls_wr_cmd_valid;
  wire [15:0] ls_wr_cmd_tile;
  wire [3:0] ls_wr_cmd_chunk;
  wire ls_wr_cmd_half;
  wire [1:0] ls_wr_cmd_slot;
  wire ls_wr_cmd_multiply;
  wire ls_wr_cmd_xpose;
  wire [1:0] ls_wr_cmd_id;
  wire ls_wr_req_ready;
  wire ls_wr_cmd_ready;
  wire [LS_WR_REQ_W-1:0] ls_wr_req;
  wire ls_wr_busy;
  wire [31:0] ls_rd_release;
  wire ls_wr_take_new;
  wire ls_wr_take_reissue;
  wire ls_wr_send_valid;
  wire ls_wr_record_take;
  wire ls_wr_prefer;
  wire [1:0] ls_wr_b_allow;

  // READ ENGINE
  cpn_rd #(
      .WORD_W  (WORD_W),
      .LOG_TILE(LOG_TILE)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_valid(cfg_valid),
      .cfg_batch(cfg_batch),
      .cfg_order(cfg_order),
      .cfg_twd(cfg_twd),
      .cfg_cst(cfg_cst),
      .cfg_ninv(cfg_ninv),
      .cfg_p(cfg_p),
      .pass_kind(pass_kind),
      .pass_src(pass_src),
      .pass_log_cols(pass_log_cols),
      .pass_log_rows(pass_log_rows),
      .pass_src_tiled(pass_src_tiled),
      .pass_dst_mode(pass_dst_mode),
      .pass_fill_mult(pass_fill_mult),
      .cmd_valid(rd_cmd_valid),
      .cmd_ready(rd_cmd_ready),
      .cmd_kind(rd_cmd_kind),
      .cmd_tile(rd_cmd_tile),
      .cmd_chunk(rd_cmd_chunk),
      .cmd_half(rd_cmd_half),
      .cmd_slot(rd_cmd_slot),
      .done_valid(rd_done_valid),
      .done_kind(rd_done_kind),
      .done_tile(rd_done_tile),
      .done_chunk(rd_done_chunk),
      .done_slot(rd_done_slot),
      .done_err(rd_done_err),
      .df_req_valid(df_req_valid),
      .df_req_ready(df_req_ready),
      .df_req_addr(df_req_addr),
      .df_rsp_valid(df_rsp_valid),
      .df_rsp_last(df_rsp_last),
      .df_rsp_err(df_rsp_err),
      .df_rsp_data(df_rsp_data),
      .sw_valid(sw_valid),
      .sw_ready(sw_ready),
      .sw_half(sw_half),
      .sw_tile(sw_tile),
      .sw_word(sw_word),
      .sw_step(sw_step),
      .sw_wmask(sw_wmask),
      .sw_data(sw_data),
      .fm_req(fm_req),
      .fm_grant(fm_grant),
      .fm_tag(fm_tag),
      .fm_lane_en(fm_lane_en),
      .fill_a(fill_a),
      .fill_b(fill_b),
      .tw_valid(tw_valid),
      .tw_ready(tw_ready),
      .tw_entry(tw_entry),
      .tw_poison(tw_poison),
      .tw_data(tw_data),
      .fct_valid(fct_valid),
      .fct_ready(fct_ready),
      .fct_data(fct_data),
      .tap_valid(rd_tap_valid),
      .tap_kind(rd_tap_kind),
      .tap_slot(rd_tap_slot),
      .tap_data(rd_tap_data),
      .const_err(rd_const_err),
      .ecc_corr(rd_ecc_corr),
      .ev_slot(rd_ev_slot),
      .ev_fill(rd_ev_fill),
      .ev_resp(rd_ev_resp),
      .ev_corr(rd_ev_corr),
      .ev_uncorr(rd_ev_uncorr),
      .resp_err(rd_resp_err),
      .slot_clear(rs_clear),
      .idle(rd_idle),
      .ls_cmd_room(ls_rd_cmd_room),
      .ls_cmd_id(ls_rd_cmd_id),
      .ls_df_free(ls_rd_df_free),
      .ls_req_ready(ls_rd_req_ready),
      .ls_cmd_ready(ls_rd_cmd_ready),
      .ls_df_ready(ls_rd_df_ready),
      .ls_req(ls_rd_req),
      .ls_busy(ls_rd_busy),
      .ls_release(ls_rd_release),
      .m0_arvalid(rd_m0_arvalid),
      .m0_arready(rd_m0_arready),
      .m0_arid(rd_m0_arid),
      .m0_araddr(rd_m0_araddr),
      .m0_arlen(rd_m0_arlen),
      .m0_arsize(rd_m0_arsize),
      .m0_arburst(rd_m0_arburst),
      .m0_rvalid(rd_m0_rvalid),
      .m0_rready(rd_m0_rready),
      .m0_rid(rd_m0_rid),
      .m0_rdata(rd_m0_rdata),
      .m0_rresp(rd_m0_rresp),
      .m0_rlast(rd_m0_rlast),
      .m1_arvalid(rd_m1_arvalid),
      .m1_arready(rd_m1_arready),
      .m1_arid(rd_m1_arid),
      .m1_araddr(rd_m1_araddr),
      .m1_arlen(rd_m1_arlen),
      .m1_arsize(rd_m1_arsize),
      .m1_arburst(rd_m1_arburst),
      .m1_rvalid(rd_m1_rvalid),
      .m1_rready(rd_m1_rready),
      .m1_rid(rd_m1_rid),
      .m1_rdata(rd_m1_rdata),
      .m1_rresp(rd_m1_rresp),
      .m1_rlast(rd_m1_rlast)
  );

  // WRITE ENGINE
  cpn_wr #(
      .WORD_W  (WORD_W),
      .LOG_TILE(LOG_TILE)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .discard(rs_absorb),
      .slot_clear(ls_clear),
      .cfg_valid(cfg_valid),
      .cfg_batch(cfg_batch),
      .cfg_order(cfg_order),
      .pass_kind(pass_kind),
      .pass_dst(pass_dst),
      .pass_log_cols(pass_log_cols),
      .pass_log_rows(pass_log_rows),
      .pass_dst_mode(pass_dst_mode),
      .pass_drain_mult(pass_drain_mult),
      .cmd_valid(wr_cmd_valid),
      .cmd_ready(wr_cmd_ready),
      .cmd_tile(wr_cmd_tile),
      .cmd_chunk(wr_cmd_chunk),
      .cmd_half(wr_cmd_half),
      .cmd_slot(wr_cmd_slot),
      .cmd_multiply(wr_cmd_multiply),
      .cmd_xpose(wr_cmd_xpose),
      .xr_valid(xr_valid),
      .xr_ready(xr_ready),
      .xr_addr(xr_addr),
      .xr_tag(xr_tag),
      .xr_rvalid(xr_rvalid),
      .xr_rtag(xr_rtag),
      .xr_data(xr_data),
      .done_valid(wr_done_valid),
      .done_tile(wr_done_tile),
      .done_chunk(wr_done_chunk),
      .done_slot(wr_done_slot),
      .done_err(wr_done_err),
      .sr_valid(sr_valid),
      .sr_ready(sr_ready),
      .sr_half(sr_half),
      .sr_tile(sr_tile),
      .sr_word(sr_word),
      .sr_shift(sr_shift),
      .sr_mask(sr_mask),
      .sr_step(sr_step),
      .sr_tag(sr_tag),
      .sr_rvalid(sr_rvalid),
      .sr_rtag(sr_rtag),
      .sr_data(sr_data),
      .dm_req(dm_req),
      .dm_grant(dm_grant),
      .dm_tag(dm_tag),
      .dm_lane_en(dm_lane_en),
      .drain_a(drain_a),
      .drain_b(drain_b),
      .pe_valid(pe_out_valid),
      .pe_tag(pe_out_tag),
      .pe_x(pe_out_x),
      .fct_valid(fct_valid),
      .fct_ready(fct_ready),
      .fct_data(fct_data),
      .cw_req_valid(cw_req_valid),
      .cw_req_ready(cw_req_ready),
      .cw_req_addr(cw_req_addr),
      .cw_req_data(cw_req_data),
      .cw_rsp_valid(cw_rsp_valid),
      .cw_rsp_err(cw_rsp_err),
      .retry_valid(wr_retry_valid),
      .retry_slot(wr_retry_slot),
      .retry_left(wr_retry_left),
      .resp_err(wr_resp_err),
      .tap_valid(wr_tap_valid),
      .tap_slot(wr_tap_slot),
      .tap_emask(wr_tap_emask),
      .tap_first(wr_tap_first),
      .tap_xpose(tap_drain_xpose),
      .tap_data(wr_tap_data),
      .ecc_corr_slot(wr_ecc_corr_slot),
      .ecc_uncorr_slot(wr_ecc_uncorr_slot),
      .ecc_corr_count(wr_ecc_corr_count),
      .idle(wr_idle),
      .ls_cmd_valid(ls_wr_cmd_valid),
      .ls_cmd_tile(ls_wr_cmd_tile),
      .ls_cmd_chunk(ls_wr_cmd_chunk),
      .ls_cmd_half(ls_wr_cmd_half),
      .ls_cmd_slot(ls_wr_cmd_slot),
      .ls_cmd_multiply(ls_wr_cmd_multiply),
      .ls_cmd_xpose(ls_wr_cmd_xpose),
      .ls_cmd_id(ls_wr_cmd_id),
      .ls_req_ready(ls_wr_req_ready),
      .ls_cmd_ready(ls_wr_cmd_ready),
      .ls_req(ls_wr_req),
      .ls_busy(ls_wr_busy),
      .ls_take_new(ls_wr_take_new),
      .ls_take_reissue(ls_wr_take_reissue),
      .ls_send_valid(ls_wr_send_valid),
      .ls_record_take(ls_wr_record_take),
      .ls_prefer(ls_wr_prefer),
      .ls_b_allow(ls_wr_b_allow),
      .aw_posted({m1_awvalid, m0_awvalid}),
      .m0_awvalid(wr_m0_awvalid),
      .m0_awready(wr_m0_awready),
      .m0_awid(wr_m0_awid),
      .m0_awaddr(wr_m0_awaddr),
      .m0_awlen(wr_m0_awlen),
      .m0_awsize(wr_m0_awsize),
      .m0_awburst(wr_m0_awburst),
      .m0_wvalid(wr_m0_wvalid),
      .m0_wready(wr_m0_wready),
      .m0_wdata(m0_wdata),
      .m0_wstrb(m0_wstrb),
      .m0_wlast(m0_wlast),
      .m0_bvalid(wr_m0_bvalid),
      .m0_bready(wr_m0_bready),
      .m0_bid(wr_m0_bid),
      .m0_bresp(wr_m0_bresp),
      .m1_awvalid(wr_m1_awvalid),
      .m1_awready(wr_m1_awready),
      .m1_awid(wr_m1_awid),
      .m1_awaddr(wr_m1_awaddr),
      .m1_awlen(wr_m1_awlen),
      .m1_awsize(wr_m1_awsize),
      .m1_awburst(wr_m1_awburst),
      .m1_wvalid(wr_m1_wvalid),
      .m1_wready(wr_m1_wready),
      .m1_wdata(m1_wdata),
      .m1_wstrb(m1_wstrb),
      .m1_wlast(m1_wlast),
      .m1_bvalid(wr_m1_bvalid),
      .m1_bready(wr_m1_bready),
      .m1_bid(wr_m1_bid),
      .m1_bresp(wr_m1_bresp)
  );

  // COEFFICIENT BUFFER
  cpn_cbuf #(
      .LANES(LANES),
      .WORD_W(WORD_W),
      .LOG_TILE(LOG_TILE),
      .TILE_TAG(1)
  ) u_cbuf (
      .clk(clk),
      .rst_n(rst_n),
      .cr_valid(cr_valid),
      .cr_half(cr_half),
      .cr_tile(cr_tile),
      .cr_word(cr_word),
      .cr_shift(cr_shift),
      .cr_span(cr_span),
      .cr_step(cr_step),
      .cr_mask(cr_mask),
      .cr_rvalid(cr_rvalid),
      .cr_rsecond(cr_rsecond),
      .cr_u(cr_u),
      .cr_v(cr_v),
      .pe_valid(pe_out_valid),
      .pe_tag(pe_out_tag),
      .pe_lane_en(pe_out_lane_en),
      .pe_x(pe_out_x),
      .pe_y(pe_out_y),
      .sw_valid(sw_valid),
      .sw_ready(sw_ready),
      .sw_half(sw_half),
      .sw_tile(sw_tile),
      .sw_word(sw_word),
      .sw_step(sw_step),
      .sw_wmask(sw_wmask),
      .sw_data(sw_data),
      .sr_valid(sr_valid),
      .sr_ready(sr_ready),
      .sr_half(sr_half),
      .sr_tile(sr_tile),
      .sr_word(sr_word),
      .sr_shift(sr_shift),
      .sr_mask(sr_mask),
      .sr_step(sr_step),
      .sr_tag(sr_tag),
      .sr_rvalid(sr_rvalid),
      .sr_rtag(sr_rtag),
      .sr_data(sr_data),
      .tap_fill_valid(cb_tap_valid),
      .tap_fill_half(cb_tap_half),
      .tap_fill_word(cb_tap_word),
      .tap_fill_wmask(cb_tap_wmask),
      .tap_fill_data(cb_tap_data),
      .tap_fill_step(cb_tap_step),
      .xc_valid(xc_valid),
      .xc_ready(xc_ready),
      .xc_half(xc_half),
      .xc_last(xc_last),
      .xc_pos(xc_pos),
      .xc_entry(xc_entry),
      .xw_valid(xw_valid),
      .xw_last(xw_last),
      .xw_entry(xw_entry),
      .xw_poison(xw_poison),
      .xw_data(xw_data),
      .ecc_corr(cb_ecc_corr),
      .ecc_corr_half(cb_ecc_corr_half),
      .ecc_uncorr(cb_ecc_uncorr),
      .ecc_uncorr_half(cb_ecc_uncorr_half),
      .xc_ecc_corr(xc_ecc_corr),
      .xc_ecc_uncorr(xc_ecc_uncorr),
      .xc_ecc_half(xc_ecc_half),
      .ecc_corr_count(cb_ecc_corr_count),
      .xc_ecc_corr_count(xc_ecc_corr_count)
  );

  // TWIDDLE BUFFER
  // A table load begins with the command for its chunk 0 from the primary sequencer. A
  // chunk that is read again after an error response has tile 1 and keeps the generation.
  localparam [2:0] RDK_TABLE = 3'd1;
  wire tw_load = rd_cmd_valid & rd_cmd_ready & (rd_cmd_kind == RDK_TABLE) &
      (rd_cmd_chunk == 4'd0) & ~rd_cmd_tile[0];

  cpn_tbuf #(
      .LANES    (LANES),
      .WORD_W   (WORD_W),
      .TABLE_GEN(1)
  ) u_tbuf (
      .clk(clk),
      .rst_n(rst_n),
      .tw_load(tw_load),
      .tw_valid(tw_valid),
      .tw_ready(tw_ready),
      .tw_entry(tw_entry),
      .tw_poison(tw_poison),
      .tw_data(tw_data),
      .tr_valid(tr_valid),
      .tr_entry(tr_entry),
      .tr_rvalid(tr_rvalid),
      .tr_w(tr_w),
      .xw_valid(xw_valid),
      .xw_entry(xw_entry),
      .xw_poison(xw_poison),
      .xw_data(xw_data),
      .xr_valid(xr_valid),
      .xr_ready(xr_ready),
      .xr_addr(xr_addr),
      .xr_tag(xr_tag),
      .xr_rvalid(xr_rvalid),
      .xr_rtag(xr_rtag),
      .xr_data(xr_data),
      .ecc_corr(tb_ecc_corr),
      .ecc_uncorr(tb_ecc_uncorr),
      .ecc_corr_count(tb_ecc_corr_count)
  );

  // BUTTERFLY LANES
  cpn_pe #(
      .LANES (LANES),
      .WORD_W(WORD_W)
  ) u_pe (
      .clk(clk),
      .rst_n(rst_n),
      .ctx_p(cfg_p),
      .ctx_mu(cfg_mu),
      .ctx_k(cfg_k),
      .ctx_ninv(cfg_ninv),
      .ctx_par(run_par),
      .ctx_ninv_par(run_ninv_par),
      .issue_valid(pe_issue_valid),
      .issue_src(pe_issue_src),
      .issue_op(pe_issue_op),
      .issue_lane_en(pe_issue_lane_en),
      .issue_tag(pe_issue_tag),
      .cmp_u(cr_u),
      .cmp_v(cr_v),
      .cmp_w(tr_w),
      .fill_a(fill_a),
      .fill_b(fill_b),
      .drain_a(drain_a),
      .drain_b(drain_b),
      .out_valid(pe_out_valid),
      .out_lane_en(pe_out_lane_en),
      .out_tag(pe_out_tag),
      .out_x(pe_out_x),
      .out_y(pe_out_y),
      .out_err_residue(pe_err_residue),
      .out_err_range(pe_err_range),
      .out_err_const(pe_err_const)
  );

  // TILE CHECKS
  cpn_chk #(
      .WORD_W  (WORD_W),
      .LOG_TILE(LOG_TILE)
  ) u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_valid(cfg_valid),
      .clear(rs_clear | (seq_end_valid & rs_end_ready)),
      .cfg_log_n(pass_log_cols),
      .cfg_p(cfg_p),
      .pass_kind(pass_kind),
      .open_valid(chk_open_valid),
      .open_slot(chk_open_slot),
      .open_half(chk_open_half),
      .open_keep(chk_open_keep),
      .close_valid(chk_close_valid),
      .close_slot(chk_close_slot),
      .tap_fill_valid(cb_tap_valid),
      .tap_fill_half(cb_tap_half),
      .tap_fill_step(cb_tap_step),
      .tap_fill_word(cb_tap_word),
      .tap_fill_wmask(cb_tap_wmask),
      .tap_fill_data(cb_tap_data),
      .tap_drain_valid(wr_tap_valid),
      .tap_drain_slot(wr_tap_slot),
      .tap_drain_emask(wr_tap_emask),
      .tap_drain_first(wr_tap_first),
      .tap_drain_xpose(tap_drain_xpose),
      .tap_drain_data(wr_tap_data),
      .tap_beat_valid(rd_tap_valid),
      .tap_beat_kind(rd_tap_kind),
      .tap_beat_slot(rd_tap_slot),
      .tap_beat_data(rd_tap_data),
      .pe_valid(pe_out_valid),
      .pe_tag(pe_out_tag),
      .pe_err_residue(pe_err_residue),
      .pe_err_range(pe_err_range),
      .pe_err_const(pe_err_const),
      .cb_ecc_corr(cb_ecc_corr),
      .cb_ecc_corr_half(cb_ecc_corr_half),
      .cb_ecc_uncorr(cb_ecc_uncorr),
      .cb_ecc_uncorr_half(cb_ecc_uncorr_half),
      .xc_ecc_corr(xc_ecc_corr),
      .xc_ecc_uncorr(xc_ecc_uncorr),
      .xc_ecc_half(xc_ecc_half),
      .tb_ecc_corr(tb_ecc_corr),
      .tb_ecc_uncorr(tb_ecc_uncorr),
      .tb_ecc_drain(xr_rvalid),
      .tb_ecc_slot(xr_rtag[13:12]),
      .cb_ecc_corr_count(cb_ecc_corr_count),
      .xc_ecc_corr_count(xc_ecc_corr_count),
      .tb_ecc_corr_count(tb_ecc_corr_count),
      .ls_mismatch(ls_mismatch),
      .rd_ev_slot(rd_ev_slot),
      .rd_ev_resp(rd_ev_resp),
      .rd_ev_corr(rd_ev_corr),
      .rd_ev_uncorr(rd_ev_uncorr),
      .rd_ecc_corr(rd_ecc_corr),
      .wr_ecc_corr_slot(wr_ecc_corr_slot),
      .wr_ecc_uncorr_slot(wr_ecc_uncorr_slot),
      .wr_ecc_corr_count(wr_ecc_corr_count),
      .wr_done_valid(wr_done_valid),
      .wr_done_slot(wr_done_slot),
      .wr_done_err(wr_done_err),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_pass(res_pass),
      .res_flags(res_flags),
      .res_restage(res_restage),
      .stage_clean(chk_stage_clean),
      .sw_err_valid(sw_err_valid),
      .sw_err_flags(sw_err_flags),
      .sw_err_tiled(sw_err_tiled),
      .sw_err_slot(sw_err_slot),
      .corr_inc(chk_corr_inc)
  );

  // ROLLBACK
  cpn_rb u_rb (
      .clk(clk),
      .rst_n(rst_n),
      .retry_limit(retry_limit),
      .job_start(rb_job_start),
      .job_resume(rs_ckpt_keep),
      .hold(rs_ckpt_hold),
      .spent(rs_spent),
      .job_tag(cfg_tag),
      .job_index(cfg_index),
      .tile_valid(rb_tile_valid),
      .tile_slot(rb_tile_slot),
      .tile_index(rb_tile_index),
      .tile_pass(rb_tile_pass),
      .tile_half(chk_open_half),
      .fill_cmd_valid(rd_cmd_valid & rd_cmd_ready & (rd_cmd_kind == CPN_RDK_FILL)),
      .fill_cmd_slot(rd_cmd_slot),
      .drain_cmd_valid(wr_cmd_valid & wr_cmd_ready),
      .drain_cmd_slot(wr_cmd_slot),
      .rd_done_valid(rd_done_valid),
      .rd_done_kind(rd_done_kind),
      .rd_done_slot(rd_done_slot),
      .rd_done_err(rd_done_err),
      .rd_ecc_uncorr(rd_ev_uncorr & rd_ev_fill),
      .rd_ecc_slot(rd_ev_slot),
      .ecc_uncorr(cb_ecc_uncorr | xc_ecc_uncorr),
      .ecc_uncorr_half(xc_ecc_uncorr ? xc_ecc_half : cb_ecc_uncorr_half),
      .tb_ecc_uncorr(tb_ecc_uncorr),
      .tb_ecc_drain(xr_rvalid),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_pass(res_pass),
      .res_flags(res_flags),
      .sw_err_valid(job_err_valid),
      .sw_err_flags(job_err_flags),
      .sw_err_tiled(sw_err_tiled),
      .sw_err_slot(sw_err_slot),
      .rd_resp_err(rd_resp_err),
      .wr_resp_err(wr_resp_err),
      .wr_retry_valid(wr_retry_valid),
      .wr_retry_slot(wr_retry_slot),
      .wr_retry_left(wr_retry_left),
      .stage_clean(chk_stage_clean),
      .commit_valid(rb_commit_valid),
      .commit_slot(rb_commit_slot),
      .replay_valid(rb_replay_valid),
      .replay_slot(rb_replay_slot),
      .fail_valid(rb_fail_valid),
      .fail_status(rb_fail_status),
      .fail_flags(rb_fail_flags),
      .fail_tile(rb_fail_tile),
      .retries(rb_retries),
      .ckpt_valid(rb_ckpt_valid),
      .ckpt_pass(rb_ckpt_pass),
      .ckpt_tile(rb_ckpt_tile),
      .ckpt_keep(rb_ckpt_keep),
      .er_valid(rb_er_valid),
      .er_record(rb_er_record),
      .retry_inc(rb_retry_inc)
  );

  // LOCKSTEP SHADOW
  // The shadow replays the inputs of the sequencer, the address generators and
  // the read and write issue paths two cycles late. Both concatenations
  // follow the units' port order, so a port change there must be repeated here.
  // The AR and AW requests of both ports, as they stand at the ports, come
  // last in the outputs, for the release gates.
  localparam integer LS_IN_W = 2646;
  localparam integer LS_OUT_W = 3105;
  localparam integer LS_REQ_W = 66;
  wire [   LS_IN_W-1:0] ls_pri_in;
  wire [  LS_OUT_W-1:0] ls_pri_out;
  wire [           3:0] ls_req_match;
  wire [           3:0] ls_req_same;
  wire [4*LS_REQ_W-1:0] ls_shadow_req;
  wire                  gate0_escape;
  wire [          47:0] gate0_escape_addr;
  wire                  gate1_escape;
  wire [          47:0] gate1_escape_addr;

  // An AR or AW request as the engines offer it to the gates, fields zero when
  // not valid.
  function automatic [LS_REQ_W-1:0] port_request;
    input valid;
    input [3:0] id;
    input [47:0] addr;
    input [7:0] len;
    input [2:0] size;
    input [1:0] burst;
    begin
      port_request = {valid, {(LS_REQ_W - 1) {valid}} & {id, addr, len, size, burst}};
    end
  endfunction

  // No request is under way or about to start on either issue path, so the
  // shadow's copies can be reset with a clear.
  wire ls_issue_quiet = rd_idle & wr_idle & ~rd_cmd_valid & ~df_req_valid & ~wr_cmd_valid &
      ~cw_req_valid;

  wire [4*LS_REQ_W-1:0] ls_requests = {
    port_request(wr_m1_awvalid, wr_m1_awid, wr_m1_awaddr, wr_m1_awlen, wr_m1_awsize, wr_m1_awburst),
    port_request(wr_m0_awvalid, wr_m0_awid, wr_m0_awaddr, wr_m0_awlen, wr_m0_awsize, wr_m0_awburst),
    port_request(rd_m1_arvalid, rd_m1_arid, rd_m1_araddr, rd_m1_arlen, rd_m1_arsize, rd_m1_arburst),
    port_request(rd_m0_arvalid, rd_m0_arid, rd_m0_araddr, rd_m0_arlen, rd_m0_arsize, rd_m0_arburst)
  };

  assign ls_clear = rs_ls_clear;
  assign ls_pri_in = {
    rs_abort,
    rs_halt,
    rs_clear,
    seq_ctx_written,
    rs_job_valid,
    rs_job_desc,
    rs_job_index,
    rs_job_p,
    rs_job_mu,
    rs_job_k,
    rs_job_resume,
    rs_job_resume_pass,
    rs_job_resume_tile,
    rs_job_resume_keep,
    rs_end_ready,
    rd_cmd_ready,
    rd_done_valid,
    rd_done_kind,
    rd_done_tile,
    rd_done_chunk,
    rd_done_slot,
    rd_done_err,
    rd_idle,
    wr_cmd_ready,
    wr_done_valid,
    wr_done_tile,
    wr_done_chunk,
    wr_done_slot,
    wr_done_err,
    wr_idle,
    ag_cmd_ready,
    ag_done,
    ag_wb_busy,
    ag_pe_valid,
    ag_pe_lane_en,
    ag_pe_tag,
    fm_req,
    fm_tag,
    fm_lane_en,
    dm_req,
    dm_tag,
    dm_lane_en,
    pe_out_valid,
    pe_out_tag,
    rb_commit_valid,
    rb_commit_slot,
    rb_replay_valid,
    rb_replay_slot,
    rb_fail_valid,
    rb_fail_status,
    rs_fail_flags,
    rb_fail_tile,
    rb_retries,
    xm_busy,
    xm_done,
    res_valid,
    res_slot,
    res_restage,
    chk_corr_inc,
    tb_ecc_uncorr,
    ls_mismatch,
    ag_cmd_valid,
    ag_cmd_half,
    ag_cmd_stage,
    ag_cmd_log_n,
    ag_cmd_count,
    ag_cmd_slot,
    ag_cmd_fix_mask,
    ag_cmd_fix_word,
    ag_hold,
    ag_flush,
    pe_out_valid,
    pe_out_tag,
    xm_start,
    xm_half,
    xc_ready,
    xw_valid,
    xw_last,
    cfg_batch,
    cfg_order,
    cfg_twd,
    cfg_cst,
    pass_kind,
    pass_src,
    pass_log_cols,
    pass_log_rows,
    pass_src_tiled,
    pass_dst_mode,
    pass_fill_mult,
    ls_rd_cmd_valid,
    rd_cmd_kind,
    rd_cmd_tile,
    rd_cmd_chunk,
    rd_cmd_half,
    rd_cmd_slot,
    ls_rd_cmd_id,
    ls_rd_df_valid,
    df_req_addr,
    ls_rd_release[15:0],
    ls_rd_release[31:16],
    rd_m1_arready,
    rd_m0_arready,
    cfg_batch,
    cfg_order,
    pass_kind,
    pass_dst,
    pass_log_cols,
    pass_log_rows,
    pass_dst_mode,
    pass_drain_mult,
    ls_wr_cmd_valid,
    ls_wr_cmd_tile,
    ls_wr_cmd_chunk,
    ls_wr_cmd_half,
    ls_wr_cmd_slot,
    ls_wr_cmd_multiply,
    ls_wr_cmd_xpose,
    ls_wr_cmd_id,
    ls_wr_req_ready,
    ls_wr_take_new,
    ls_wr_take_reissue,
    ls_wr_send_valid,
    ls_wr_record_take,
    cw_req_addr,
    wr_m1_awready,
    wr_m0_awready,
    wr_m1_bvalid,
    wr_m0_bvalid,
    wr_m0_bid,
    wr_m0_bresp,
    wr_m1_bid,
    wr_m1_bresp,
    ls_wr_b_allow,
    ls_wr_prefer,
    ls_issue_quiet
  };
  assign ls_pri_out = {
    seq_busy,
    seq_job_ready,
    seq_end_valid,
    seq_end_status,
    end_flags,
    seq_end_retries,
    seq_end_corrected,
    end_fail_tile,
    cfg_valid,
    cfg_dir,
    cfg_coset,
    cfg_order,
    cfg_log_n,
    cfg_batch,
    cfg_src,
    cfg_scr,
    cfg_dst,
    cfg_twd,
    cfg_cst,
    cfg_ninv,
    cfg_p,
    cfg_mu,
    cfg_k,
    cfg_tag,
    cfg_index,
    pass_start,
    pass_kind,
    pass_src,
    pass_dst,
    pass_log_cols,
    pass_log_rows,
    pass_src_tiled,
    pass_dst_mode,
    pass_fill_mult,
    pass_drain_mult,
    rd_cmd_valid,
    rd_cmd_kind,
    rd_cmd_tile,
    rd_cmd_chunk,
    rd_cmd_half,
    rd_cmd_slot,
    wr_cmd_valid,
    wr_cmd_tile,
    wr_cmd_chunk,
    wr_cmd_half,
    wr_cmd_slot,
    wr_cmd_multiply,
    wr_cmd_xpose,
    ag_cmd_valid,
    ag_cmd_half,
    ag_cmd_stage,
    ag_cmd_log_n,
    ag_cmd_count,
    ag_cmd_slot,
    ag_cmd_fix_mask,
    ag_cmd_fix_word,
    ag_hold,
    ag_flush,
    xm_start,
    xm_half,
    fm_grant,
    dm_grant,
    pe_issue_valid,
    pe_issue_src,
    pe_issue_op,
    pe_issue_lane_en,
    pe_issue_tag,
    chk_open_valid,
    chk_open_slot,
    chk_open_half,
    chk_open_keep,
    chk_close_valid,
    chk_close_slot,
    rb_job_start,
    rb_tile_valid,
    rb_tile_slot,
    rb_tile_index,
    rb_tile_pass,
    seq_ls_state,
    ag_cmd_ready,
    ag_done,
    ag_wb_busy,
    cr_valid,
    cr_half,
    cr_tile,
    cr_word,
    cr_shift,
    cr_span,
    cr_step,
    cr_mask,
    tr_valid,
    tr_entry,
    ag_pe_valid,
    ag_pe_lane_en,
    ag_pe_tag,
    xm_busy,
    xm_done,
    xc_valid,
    xc_half,
    xc_last,
    xc_pos,
    xc_entry,
    ls_rd_cmd_ready,
    ls_rd_df_ready,
    ls_rd_req_ready,
    ls_rd_req,
    ls_rd_busy,
    ls_wr_cmd_ready,
    ls_wr_req,
    ls_wr_busy,
    ls_requests
  };

  cpn_ls #(
      .SHADOW(1),
      .REQ(1),
      .LANES(LANES),
      .WORD_W(WORD_W),
      .LOG_TILE(LOG_TILE),
      .IN_W(LS_IN_W),
      .OUT_W(LS_OUT_W)
  ) u_ls (
      .clk(clk),
      .rst_n(rst_n),
      .pri_in(ls_pri_in),
      .pri_out(ls_pri_out),
      .pri_table(seq_table_held),
      .clear(ls_clear),
      .mismatch(ls_mismatch),
      .table_split(ls_table_split),
      .agree(ls_agree),
      .req_match(ls_req_match),
      .req_same(ls_req_same),
      .shadow_req(ls_shadow_req)
  );

  cpn_ls_resync #(
      .WORD_W(WORD_W)
  ) u_ls_resync (
      .clk(clk),
      .rst_n(rst_n),
      .retry_limit(retry_limit),
      .mismatch(ls_mismatch),
      .escape(gate0_escape | gate1_escape),
      .escape_addr(gate0_escape ? gate0_escape_addr : gate1_escape_addr),
      .ctrl_abort(ctrl_abort),
      .eng_halt(eng_halt),
      .eng_clear(eng_clear),
      .seq_abort(rs_abort),
      .seq_halt(rs_halt),
      .seq_clear(rs_clear),
      .ls_clear(rs_ls_clear),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .job_index(job_index),
      .job_p(job_p),
      .job_mu(job_mu),
      .job_k(job_k),
      .seq_job_valid(rs_job_valid),
      .seq_job_ready(seq_job_ready),
      .seq_job_desc(rs_job_desc),
      .seq_job_index(rs_job_index),
      .seq_job_p(rs_job_p),
      .seq_job_mu(rs_job_mu),
      .seq_job_k(rs_job_k),
      .seq_job_resume(rs_job_resume),
      .seq_job_resume_pass(rs_job_resume_pass),
      .seq_job_resume_tile(rs_job_resume_tile),
      .seq_job_resume_keep(rs_job_resume_keep),
      .ckpt_valid(rb_ckpt_valid),
      .ckpt_pass(rb_ckpt_pass),
      .ckpt_tile(rb_ckpt_tile),
      .ckpt_staged(rb_ckpt_keep),
      .ckpt_keep(rs_ckpt_keep),
      .ckpt_hold(rs_ckpt_hold),
      .seq_end_valid(seq_end_valid),
      .seq_end_ready(rs_end_ready),
      .end_valid(end_valid),
      .end_ready(end_ready),
      .seq_end_status(seq_end_status),
      .end_status(end_status),
      .seq_end_retries(seq_end_retries),
      .end_retries(end_retries),
      .seq_end_corrected(seq_end_corrected),
      .end_corrected(end_corrected),
      .seq_busy(seq_busy),
      .rd_idle(rd_idle),
      .wr_idle(wr_idle),
      .job_tag(cfg_tag),
      .job_number(cfg_index),
      .rb_er_valid(rb_er_valid),
      .rb_er_record(rb_er_record),
      .er_valid(er_valid),
      .er_record(er_record),
      .rb_fail_flags(rb_fail_flags),
      .fail_flags(rs_fail_flags),
      .busy(rs_busy),
      .absorb(rs_absorb)
  );

  cpn_ls_gate u_gate0 (
      .clk(clk),
      .rst_n(rst_n),
      .agree(ls_agree),
      .absorb(rs_absorb),
      .ar_match(ls_req_match[0]),
      .aw_match(ls_req_match[2]),
      .ar_same(ls_req_same[0]),
      .aw_same(ls_req_same[2]),
      .shadow_ar(ls_shadow_req[LS_REQ_W*0+:LS_REQ_W]),
      .shadow_aw(ls_shadow_req[LS_REQ_W*2+:LS_REQ_W]),
      .eng_arvalid(rd_m0_arvalid),
      .eng_arready(rd_m0_arready),
      .eng_arid(rd_m0_arid),
      .eng_araddr(rd_m0_araddr),
      .eng_arlen(rd_m0_arlen),
      .eng_arsize(rd_m0_arsize),
      .eng_arburst(rd_m0_arburst),
      .port_arvalid(m0_arvalid),
      .port_arready(m0_arready),
      .port_arid(m0_arid),
      .port_araddr(m0_araddr),
      .port_arlen(m0_arlen),
      .port_arsize(m0_arsize),
      .port_arburst(m0_arburst),
      .port_rvalid(m0_rvalid),
      .port_rready(m0_rready),
      .port_rid(m0_rid),
      .port_rdata(m0_rdata),
      .port_rresp(m0_rresp),
      .port_rlast(m0_rlast),
      .eng_rvalid(rd_m0_rvalid),
      .eng_rready(rd_m0_rready),
      .eng_rid(rd_m0_rid),
      .eng_rdata(rd_m0_rdata),
      .eng_rresp(rd_m0_rresp),
      .eng_rlast(rd_m0_rlast),
      .eng_awvalid(wr_m0_awvalid),
      .eng_awready(wr_m0_awready),
      .eng_awid(wr_m0_awid),
      .eng_awaddr(wr_m0_awaddr),
      .eng_awlen(wr_m0_awlen),
      .eng_awsize(wr_m0_awsize),
      .eng_awburst(wr_m0_awburst),
      .port_awvalid(m0_awvalid),
      .port_awready(m0_awready),
      .port_awid(m0_awid),
      .port_awaddr(m0_awaddr),
      .port_awlen(m0_awlen),
      .port_awsize(m0_awsize),
      .port_awburst(m0_awburst),
      .eng_wvalid(wr_m0_wvalid),
      .eng_wready(wr_m0_wready),
      .eng_wlast(m0_wlast),
      .port_wvalid(m0_wvalid),
      .port_wready(m0_wready),
      .port_bvalid(m0_bvalid),
      .port_bready(m0_bready),
      .port_bid(m0_bid),
      .port_bresp(m0_bresp),
      .eng_bvalid(wr_m0_bvalid),
      .eng_bready(wr_m0_bready),
      .eng_bid(wr_m0_bid),
      .eng_bresp(wr_m0_bresp),
      .escape(gate0_escape),
      .escape_addr(gate0_escape_addr)
  );

  cpn_ls_gate u_gate1 (
      .clk(clk),
      .rst_n(rst_n),
      .agree(ls_agree),
      .absorb(rs_absorb),
      .ar_match(ls_req_match[1]),
      .aw_match(ls_req_match[3]),
      .ar_same(ls_req_same[1]),
      .aw_same(ls_req_same[3]),
      .shadow_ar(ls_shadow_req[LS_REQ_W*1+:LS_REQ_W]),
      .shadow_aw(ls_shadow_req[LS_REQ_W*3+:LS_REQ_W]),
      .eng_arvalid(rd_m1_arvalid),
      .eng_arready(rd_m1_arready),
      .eng_arid(rd_m1_arid),
      .eng_araddr(rd_m1_araddr),
      .eng_arlen(rd_m1_arlen),
      .eng_arsize(rd_m1_arsize),
      .eng_arburst(rd_m1_arburst),
      .port_arvalid(m1_arvalid),
      .port_arready(m1_arready),
      .port_arid(m1_arid),
      .port_araddr(m1_araddr),
      .port_arlen(m1_arlen),
      .port_arsize(m1_arsize),
      .port_arburst(m1_arburst),
      .port_rvalid(m1_rvalid),
      .port_rready(m1_rready),
      .port_rid(m1_rid),
      .port_rdata(m1_rdata),
      .port_rresp(m1_rresp),
      .port_rlast(m1_rlast),
      .eng_rvalid(rd_m1_rvalid),
      .eng_rready(rd_m1_rready),
      .eng_rid(rd_m1_rid),
      .eng_rdata(rd_m1_rdata),
      .eng_rresp(rd_m1_rresp),
      .eng_rlast(rd_m1_rlast),
      .eng_awvalid(wr_m1_awvalid),
      .eng_awready(wr_m1_awready),
      .eng_awid(wr_m1_awid),
      .eng_awaddr(wr_m1_awaddr),
      .eng_awlen(wr_m1_awlen),
      .eng_awsize(wr_m1_awsize),
      .eng_awburst(wr_m1_awburst),
      .port_awvalid(m1_awvalid),
      .port_awready(m1_awready),
      .port_awid(m1_awid),
      .port_awaddr(m1_awaddr),
      .port_awlen(m1_awlen),
      .port_awsize(m1_awsize),
      .port_awburst(m1_awburst),
      .eng_wvalid(wr_m1_wvalid),
      .eng_wready(wr_m1_wready),
      .eng_wlast(m1_wlast),
      .port_wvalid(m1_wvalid),
      .port_wready(m1_wready),
      .port_bvalid(m1_bvalid),
      .port_bready(m1_bready),
      .port_bid(m1_bid),
      .port_bresp(m1_bresp),
      .eng_bvalid(wr_m1_bvalid),
      .eng_bready(wr_m1_bready),
      .eng_bid(wr_m1_bid),
      .eng_bresp(wr_m1_bresp),
      .escape(gate1_escape),
      .escape_addr(gate1_escape_addr)
  );

endmodule
