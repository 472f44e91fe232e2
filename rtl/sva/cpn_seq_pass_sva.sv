// Pass checker: pass order and configuration, and the transpose tile loop.
module cpn_seq_pass_sva (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,

    input logic        cfg_valid,
    input logic [ 4:0] job_log_n,
    input logic        pass_start,
    input logic [ 3:0] pass_kind,
    input logic [47:0] pass_src,
    input logic [47:0] pass_dst,
    input logic [ 4:0] pass_log_cols,
    input logic [ 4:0] pass_log_rows,
    input logic        pass_src_tiled,
    input logic [ 1:0] pass_dst_mode,
    input logic [ 1:0] pass_fill_mult,
    input logic        pass_drain_mult,
    input logic        pass_xpose,

    input logic        rd_cmd_valid,
    input logic [ 2:0] rd_cmd_kind,
    input logic        ntt_rd_valid,
    input logic        ntt_wr_valid,
    input logic        ag_cmd_valid,
    input logic        xm_start,
    input logic        xm_busy,
    input logic [15:0] xp_stage_tile,
    input logic [15:0] xp_xfer_tile,
    input logic [15:0] xp_commit_tile
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // HISTORY
  logic cfg_valid_d;
  logic [3:0] kind_d;
  logic [47:0] src_d;
  logic [47:0] dst_d;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_valid_d <= 1'b0;
      kind_d <= CPN_PASS_NTT;
      src_d <= '0;
      dst_d <= '0;
    end else begin
      cfg_valid_d <= cfg_valid;
      kind_d <= pass_kind;
      src_d <= pass_src;
      dst_d <= pass_dst;
    end
  end

  wire [3:0] kind_next = (kind_d == CPN_PASS_T0) ? CPN_PASS_S1 : (kind_d == CPN_PASS_S1) ?
      CPN_PASS_S2 : (kind_d == CPN_PASS_S2) ? CPN_PASS_S3 : CPN_PASS_T3;

  // PASSES
  pass_config_stable :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      cfg_valid && cfg_valid_d && !pass_start |-> $stable(
      {
        pass_kind,
        pass_src,
        pass_dst,
        pass_log_cols,
        pass_log_rows,
        pass_src_tiled,
        pass_dst_mode,
        pass_fill_mult,
        pass_drain_mult
      }
  ));
  pass_first :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      pass_start && (pass_kind == CPN_PASS_NTT || pass_kind == CPN_PASS_T0) |-> !cfg_valid_d);
  pass_order :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      pass_start && cfg_valid_d |-> kind_d != CPN_PASS_NTT && pass_kind == kind_next);
  // Every pass reads what the one before it wrote, and writes elsewhere.
  pass_chained :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      pass_start && cfg_valid_d |-> pass_src == dst_d &&
      (pass_dst == src_d || kind_d == CPN_PASS_T0));
  pass_rows_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_valid && pass_kind != CPN_PASS_NTT |->
      pass_log_cols + pass_log_rows == job_log_n && pass_log_cols >= 5'd7 &&
      pass_log_rows >= 5'd7);

  // TRANSPOSE TILES
  stage_kind :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      rd_cmd_valid |-> (rd_cmd_kind == CPN_RDK_STAGE) == (pass_xpose && !(pass_drain_mult &&
      rd_cmd_kind == 3'd2)));
  no_tile_walk_in_transpose :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      pass_xpose |-> !ntt_rd_valid && !ntt_wr_valid && !ag_cmd_valid);
  move_alone :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      xm_start |-> pass_xpose && !xm_busy);
  // A half is staged again only after the tile it held has committed.
  half_kept :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      pass_xpose |-> 17'(xp_stage_tile) <= 17'(xp_commit_tile) + 17'd2 &&
      xp_xfer_tile <= xp_stage_tile && xp_commit_tile <= xp_xfer_tile);

endmodule

bind cpn_seq cpn_seq_pass_sva u_seq_pass_sva (
    .clk(clk),
    .rst_n(rst_n),
    .eng_clear(eng_clear),
    .cfg_valid(cfg_valid),
    .job_log_n(job_log_n),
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
    .pass_xpose(pass_xpose),
    .rd_cmd_valid(rd_cmd_valid),
    .rd_cmd_kind(rd_cmd_kind),
    .ntt_rd_valid(ntt_rd_valid),
    .ntt_wr_valid(ntt_wr_valid),
    .ag_cmd_valid(ag_cmd_valid),
    .xm_start(xm_start),
    .xm_busy(xm_busy),
    .xp_stage_tile(xp_loop_state[81:66]),
    .xp_xfer_tile(xp_loop_state[65:50]),
    .xp_commit_tile(xp_loop_state[49:34])
);
