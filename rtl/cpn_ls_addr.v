// Lockstep shadow copies of the read and write block generators.
module cpn_ls_addr #(
    parameter integer LOG_TILE = 14,
    parameter integer IN_W     = 402,
    parameter integer OUT_W    = 372
) (
    input wire clk,
    input wire rst_n,

    input wire [IN_W-1:0] pri_in,  // primary inputs, two cycles late
    output wire [OUT_W-1:0] shadow_out
);

  localparam integer RD_REQ_W = 219 + LOG_TILE;
  localparam integer WR_REQ_W = 120 + LOG_TILE;
  localparam integer RD_WORD_W = LOG_TILE - 5;
  localparam integer WR_WORD_W = LOG_TILE - 1;

  // READ INPUTS
  wire [31:0] rd_cfg_batch;
  wire rd_cfg_order;
  wire [47:0] rd_cfg_twd;
  wire [47:0] rd_cfg_cst;
  wire [3:0] rd_pass_kind;
  wire [47:0] rd_pass_src;
  wire [4:0] rd_pass_log_cols;
  wire [4:0] rd_pass_log_rows;
  wire rd_pass_src_tiled;
  wire [1:0] rd_pass_dst_mode;
  wire [1:0] rd_pass_fill_mult;
  wire rd_cmd_valid;
  wire [2:0] rd_cmd_kind;
  wire [15:0] rd_cmd_tile;
  wire [3:0] rd_cmd_chunk;
  wire rd_cmd_half;
  wire [1:0] rd_cmd_slot;
  wire [1:0] rd_cmd_id;
  wire rd_df_valid;
  wire [47:0] rd_df_addr;
  wire rd_req_ready;

  // WRITE INPUTS
  wire [31:0] wr_cfg_batch;
  wire wr_cfg_order;
  wire [3:0] wr_pass_kind;
  wire [47:0] wr_pass_dst;
  wire [4:0] wr_pass_log_cols;
  wire [4:0] wr_pass_log_rows;
  wire [1:0] wr_pass_dst_mode;
  wire wr_pass_drain_mult;
  wire wr_cmd_valid;
  wire [15:0] wr_cmd_tile;
  wire [3:0] wr_cmd_chunk;
  wire wr_cmd_half;
  wire [1:0] wr_cmd_slot;
  wire wr_cmd_multiply;
  wire wr_cmd_xpose;
  wire [1:0] wr_cmd_id;
  wire wr_req_ready;

  assign {
      rd_cfg_batch,
      rd_cfg_order,
      rd_cfg_twd,
      rd_cfg_cst,
      rd_pass_kind,
      rd_pass_src,
      rd_pass_log_cols,
      rd_pass_log_rows,
      rd_pass_src_tiled,
      rd_pass_dst_mode,
      rd_pass_fill_mult,
      rd_cmd_valid,
      rd_cmd_kind,
      rd_cmd_tile,
      rd_cmd_chunk,
      rd_cmd_half,
      rd_cmd_slot,
      rd_cmd_id,
      rd_df_valid,
      rd_df_addr,
      rd_req_ready,
      wr_cfg_batch,
      wr_cfg_order,
      wr_pass_kind,
      wr_pass_dst,
      wr_pass_log_cols,
      wr_pass_log_rows,
      wr_pass_dst_mode,
      wr_pass_drain_mult,
      wr_cmd_valid,
      wr_cmd_tile,
      wr_cmd_chunk,
      wr_cmd_half,
      wr_cmd_slot,
      wr_cmd_multiply,
      wr_cmd_xpose,
      wr_cmd_id,
      wr_req_ready
  } = pri_in;

  // READ BLOCK GENERATOR
  wire rd_cmd_ready;
  wire rd_df_ready;
  wire rd_req_valid;
  wire rd_req_live;
  wire rd_req_last;
  wire [1:0] rd_req_kind;
  wire rd_req_stage;
  wire [1:0] rd_req_mult;
  wire [47:0] rd_req_addr;
  wire [47:0] rd_req_addr_next;
  wire [47:0] rd_req_faddr;
  wire [47:0] rd_req_faddr_next;
  wire [4:0] rd_req_beats;
  wire rd_req_half;
  wire [RD_WORD_W-1:0] rd_req_word;
  wire [13:0] rd_req_entry;
  wire [1:0] rd_req_slot;
  wire [1:0] rd_req_id;
  wire rd_busy;

  cpn_rd_addr #(
      .LOG_TILE(LOG_TILE)
  ) u_rd_addr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_batch(rd_cfg_batch),
      .cfg_order(rd_cfg_order),
      .cfg_twd(rd_cfg_twd),
      .cfg_cst(rd_cfg_cst),
      .pass_kind(rd_pass_kind),
      .pass_src(rd_pass_src),
      .pass_log_cols(rd_pass_log_cols),
      .pass_log_rows(rd_pass_log_rows),
      .pass_src_tiled(rd_pass_src_tiled),
      .pass_dst_mode(rd_pass_dst_mode),
      .pass_fill_mult(rd_pass_fill_mult),
      .cmd_valid(rd_cmd_valid),
      .cmd_ready(rd_cmd_ready),
      .cmd_kind(rd_cmd_kind),
      .cmd_tile(rd_cmd_tile),
      .cmd_chunk(rd_cmd_chunk),
      .cmd_half(rd_cmd_half),
      .cmd_slot(rd_cmd_slot),
      .cmd_id(rd_cmd_id),
      .df_valid(rd_df_valid),
      .df_ready(rd_df_ready),
      .df_addr(rd_df_addr),
      .req_valid(rd_req_valid),
      .req_ready(rd_req_ready),
      .req_live(rd_req_live),
      .req_last(rd_req_last),
      .req_kind(rd_req_kind),
      .req_stage(rd_req_stage),
      .req_mult(rd_req_mult),
      .req_addr(rd_req_addr),
      .req_addr_next(rd_req_addr_next),
      .req_faddr(rd_req_faddr),
      .req_faddr_next(rd_req_faddr_next),
      .req_beats(rd_req_beats),
      .req_half(rd_req_half),
      .req_word(rd_req_word),
      .req_entry(rd_req_entry),
      .req_slot(rd_req_slot),
      .req_id(rd_req_id),
      .busy(rd_busy)
  );

  wire [RD_REQ_W-1:0] rd_req = {
    rd_req_valid,
    rd_req_live,
    rd_req_last,
    rd_req_kind,
    rd_req_stage,
    rd_req_mult,
    rd_req_addr,
    rd_req_addr_next,
    rd_req_faddr,
    rd_req_faddr_next,
    rd_req_beats,
    rd_req_half,
    rd_req_word,
    rd_req_entry,
    rd_req_slot,
    rd_req_id
  };

  // WRITE BURST GENERATOR
  wire wr_cmd_ready;
  wire wr_req_valid;
  wire wr_req_live;
  wire wr_req_last;
  wire [1:0] wr_req_id;
  wire [1:0] wr_req_slot;
  wire wr_req_half;
  wire wr_req_multiply;
  wire wr_req_xpose;
  wire wr_req_first;
  wire [47:0] wr_req_addr;
  wire [47:0] wr_req_addr_next;
  wire wr_req_split;
  wire [4:0] wr_req_beats;
  wire [WR_WORD_W-1:0] wr_req_word;
  wire [3:0] wr_req_shift;
  wire wr_req_narrow;
  wire [1:0] wr_req_mode;
  wire wr_req_select;
  wire wr_busy;

  cpn_wr_addr #(
      .LOG_TILE(LOG_TILE)
  ) u_wr_addr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_batch(wr_cfg_batch),
      .cfg_order(wr_cfg_order),
      .pass_kind(wr_pass_kind),
      .pass_dst(wr_pass_dst),
      .pass_log_cols(wr_pass_log_cols),
      .pass_log_rows(wr_pass_log_rows),
      .pass_dst_mode(wr_pass_dst_mode),
      .pass_drain_mult(wr_pass_drain_mult),
      .cmd_valid(wr_cmd_valid),
      .cmd_ready(wr_cmd_ready),
      .cmd_tile(wr_cmd_tile),
      .cmd_chunk(wr_cmd_chunk),
      .cmd_half(wr_cmd_half),
      .cmd_slot(wr_cmd_slot),
      .cmd_multiply(wr_cmd_multiply),
      .cmd_xpose(wr_cmd_xpose),
      .cmd_id(wr_cmd_id),
      .req_valid(wr_req_valid),
      .req_ready(wr_req_ready),
      .req_live(wr_req_live),
      .req_last(wr_req_last),
      .req_id(wr_req_id),
      .req_slot(wr_req_slot),
      .req_half(wr_req_half),
      .req_multiply(wr_req_multiply),
      .req_xpose(wr_req_xpose),
      .req_first(wr_req_first),
      .req_addr(wr_req_addr),
      .req_addr_next(wr_req_addr_next),
      .req_split(wr_req_split),
      .req_beats(wr_req_beats),
      .req_word(wr_req_word),
      .req_shift(wr_req_shift),
      .req_narrow(wr_req_narrow),
      .req_mode(wr_req_mode),
      .req_select(wr_req_select),
      .busy(wr_busy)
  );

  wire [WR_REQ_W-1:0] wr_req = {
    wr_req_valid,
    wr_req_live,
    wr_req_last,
    wr_req_id,
    wr_req_slot,
    wr_req_half,
    wr_req_multiply,
    wr_req_xpose,
    wr_req_first,
    wr_req_addr,
    wr_req_addr_next,
    wr_req_split,
    wr_req_beats,
    wr_req_word,
    wr_req_shift,
    wr_req_narrow,
    wr_req_mode,
    wr_req_select
  };

  // OUTPUTS
  assign shadow_out = {rd_cmd_ready, rd_df_ready, rd_req, rd_busy, wr_cmd_ready, wr_req, wr_busy};

endmodule
