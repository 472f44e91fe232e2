  // READ ENGINE OUTPUTS
  wire             rd_cmd_ready;
  wire             rd_done_valid;
  wire  [     2:0] rd_done_kind;
  wire  [    15:0] rd_done_tile;
  wire  [     3:0] rd_done_chunk;
  wire  [     1:0] rd_done_slot;
  wire             rd_done_err;
  wire             df_req_ready;
  wire             df_rsp_valid;
  wire             df_rsp_last;
  wire             df_rsp_err;
  wire  [   511:0] df_rsp_data;
  wire             sw_valid;
  wire             sw_half;
  wire  [    12:0] sw_word;
  wire  [     4:0] sw_step;
  wire  [    15:0] sw_wmask;
  wire  [32*W-1:0] sw_data;
  wire             fm_req;
  wire  [    47:0] fm_tag;
  wire  [    15:0] fm_lane_en;
  wire  [16*W-1:0] fill_a;
  wire  [16*W-1:0] fill_b;
  wire             tw_valid;
  wire  [    13:0] tw_entry;
  wire             tw_poison;
  wire  [ 2*W-1:0] tw_data;
  wire             fct_valid;
  wire             fct_ready;
  wire  [ 2*W-1:0] fct_data;
  wire  [     1:0] rd_tap_valid;
  wire  [     3:0] rd_tap_kind;
  wire  [     3:0] rd_tap_slot;
  wire  [  1023:0] rd_tap_data;
  wire             rd_idle;
  wire             rd_const_err;
  wire             rd_ecc_corr;

  // WRITE ENGINE OUTPUTS
  wire             wr_cmd_ready;
  wire             xr_valid;
  wire  [     9:0] xr_addr;
  wire  [    15:0] xr_tag;
  wire             wr_done_valid;
  wire  [    15:0] wr_done_tile;
  wire  [     3:0] wr_done_chunk;
  wire  [     1:0] wr_done_slot;
  wire             wr_done_err;
  wire             sr_valid;
  wire             sr_half;
  wire  [    12:0] sr_word;
  wire  [     3:0] sr_shift;
  wire  [    31:0] sr_mask;
  wire  [     4:0] sr_step;
  wire  [    15:0] sr_tag;
  wire             dm_req;
  wire  [    47:0] dm_tag;
  wire  [    15:0] dm_lane_en;
  wire  [16*W-1:0] drain_a;
  wire  [16*W-1:0] drain_b;
  wire             cw_req_ready;
  wire             cw_rsp_valid;
  wire             cw_rsp_err;
  wire             wr_retry_valid;
  wire  [     1:0] wr_retry_slot;

  // Reissues of each tile slot, counted against a retry limit as cpn_rb does. A limit
  // below zero allows every reissue.
  int              wr_retry_limit = -1;
  int              wr_reports[4];
  logic [    15:0] wr_retry_left;

  always_comb begin
    for (int s = 0; s < 4; s++)
    wr_retry_left[4*s+:4] = (wr_retry_limit < 0) ? 4'd15 :
        (wr_reports[s] < wr_retry_limit) ? 4'(wr_retry_limit - wr_reports[s]) : 4'd0;
  end

  always @(posedge clk) if (wr_retry_valid) wr_reports[wr_retry_slot]++;
  wire             wr_tap_valid;
  wire  [     1:0] wr_tap_slot;
  wire  [    31:0] wr_tap_emask;
  wire  [    31:0] wr_tap_first;
  wire             wr_tap_xpose;
  wire  [32*W-1:0] wr_tap_data;
  wire             wr_idle;

  // AXI PORTS
  wire m0_arvalid, m0_arready, m0_rvalid, m0_rready, m0_rlast;
  wire [3:0] m0_arid, m0_rid;
  wire [47:0] m0_araddr;
  wire [ 7:0] m0_arlen;
  wire [ 2:0] m0_arsize;
  wire [1:0] m0_arburst, m0_rresp;
  wire [511:0] m0_rdata;
  wire m1_arvalid, m1_arready, m1_rvalid, m1_rready, m1_rlast;
  wire [3:0] m1_arid, m1_rid;
  wire [47:0] m1_araddr;
  wire [ 7:0] m1_arlen;
  wire [ 2:0] m1_arsize;
  wire [1:0] m1_arburst, m1_rresp;
  wire [511:0] m1_rdata;
  wire m0_awvalid, m0_awready, m0_wvalid, m0_wready, m0_wlast, m0_bvalid, m0_bready;
  wire [3:0] m0_awid, m0_bid;
  wire [47:0] m0_awaddr;
  wire [ 7:0] m0_awlen;
  wire [ 2:0] m0_awsize;
  wire [1:0] m0_awburst, m0_bresp;
  wire [511:0] m0_wdata;
  wire [ 63:0] m0_wstrb;
  wire m1_awvalid, m1_awready, m1_wvalid, m1_wready, m1_wlast, m1_bvalid, m1_bready;
  wire [3:0] m1_awid, m1_bid;
  wire [47:0] m1_awaddr;
  wire [ 7:0] m1_awlen;
  wire [ 2:0] m1_awsize;
  wire [1:0] m1_awburst, m1_bresp;
  wire [511:0] m1_wdata;
  wire [ 63:0] m1_wstrb;
  wire mem0_empty, mem1_empty;

  // ENGINES
  cpn_rd #(
      .WORD_W  (W),
      .LOG_TILE(14)
  ) u_rd (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_valid(cfg_valid),
      .cfg_batch(cfg_batch),
      .cfg_order(cfg_order),
      .cfg_twd(cfg_twd),
      .cfg_cst(cfg_cst),
      .cfg_ninv(cfg_ninv),
      .cfg_p({W{1'b1}}),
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
      .slot_clear(1'b0),
      .idle(rd_idle),
      .m0_arvalid(m0_arvalid),
      .m0_arready(m0_arready),
      .m0_arid(m0_arid),
      .m0_araddr(m0_araddr),
      .m0_arlen(m0_arlen),
      .m0_arsize(m0_arsize),
      .m0_arburst(m0_arburst),
      .m0_rvalid(m0_rvalid),
      .m0_rready(m0_rready),
      .m0_rid(m0_rid),
      .m0_rdata(m0_rdata),
      .m0_rresp(m0_rresp),
      .m0_rlast(m0_rlast),
      .m1_arvalid(m1_arvalid),
      .m1_arready(m1_arready),
      .m1_arid(m1_arid),
      .m1_araddr(m1_araddr),
      .m1_arlen(m1_arlen),
      .m1_arsize(m1_arsize),
      .m1_arburst(m1_arburst),
      .m1_rvalid(m1_rvalid),
      .m1_rready(m1_rready),
      .m1_rid(m1_rid),
      .m1_rdata(m1_rdata),
      .m1_rresp(m1_rresp),
      .m1_rlast(m1_rlast)
  );

  // No fault is injected here, so the constant check never fires.
  always @(posedge clk) if (rst_n && rd_const_err) fail("constant check fired");
  always @(posedge clk) if (rst_n && rd_ecc_corr) fail("landing word corrected in a clean run");

  cpn_wr #(
      .WORD_W  (W),
      .LOG_TILE(14)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .discard(1'b0),
      .slot_clear(1'b0),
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
      .xr_data({16 * W{1'b0}}),
      .done_valid(wr_done_valid),
      .done_tile(wr_done_tile),
      .done_chunk(wr_done_chunk),
      .done_slot(wr_done_slot),
      .done_err(wr_done_err),
      .sr_valid(sr_valid),
      .sr_ready(sr_ready),
      .sr_half(sr_half),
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
      .pe_valid(pe_valid),
      .pe_tag(pe_tag),
      .pe_x(pe_x),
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
      .tap_valid(wr_tap_valid),
      .tap_slot(wr_tap_slot),
      .tap_emask(wr_tap_emask),
      .tap_first(wr_tap_first),
      .tap_xpose(wr_tap_xpose),
      .tap_data(wr_tap_data),
      .idle(wr_idle),
      .aw_posted({m1_awvalid, m0_awvalid}),
      .m0_awvalid(m0_awvalid),
      .m0_awready(m0_awready),
      .m0_awid(m0_awid),
      .m0_awaddr(m0_awaddr),
      .m0_awlen(m0_awlen),
      .m0_awsize(m0_awsize),
      .m0_awburst(m0_awburst),
      .m0_wvalid(m0_wvalid),
      .m0_wready(m0_wready),
      .m0_wdata(m0_wdata),
      .m0_wstrb(m0_wstrb),
      .m0_wlast(m0_wlast),
      .m0_bvalid(m0_bvalid),
      .m0_bready(m0_bready),
      .m0_bid(m0_bid),
      .m0_bresp(m0_bresp),
      .m1_awvalid(m1_awvalid),
      .m1_awready(m1_awready),
      .m1_awid(m1_awid),
      .m1_awaddr(m1_awaddr),
      .m1_awlen(m1_awlen),
      .m1_awsize(m1_awsize),
      .m1_awburst(m1_awburst),
      .m1_wvalid(m1_wvalid),
      .m1_wready(m1_wready),
      .m1_wdata(m1_wdata),
      .m1_wstrb(m1_wstrb),
      .m1_wlast(m1_wlast),
      .m1_bvalid(m1_bvalid),
      .m1_bready(m1_bready),
      .m1_bid(m1_bid),
      .m1_bresp(m1_bresp)
  );

  // MEMORY
  tb_axi_mem #(
      .PORT(0)
  ) u_mem0 (
      .clk(clk),
      .rst_n(rst_n),
      .arvalid(m0_arvalid),
      .arready(m0_arready),
      .arid(m0_arid),
      .araddr(m0_araddr),
      .arlen(m0_arlen),
      .rvalid(m0_rvalid),
      .rready(m0_rready),
      .rid(m0_rid),
      .rdata(m0_rdata),
      .rresp(m0_rresp),
      .rlast(m0_rlast),
      .awvalid(m0_awvalid),
      .awready(m0_awready),
      .awid(m0_awid),
      .awaddr(m0_awaddr),
      .awlen(m0_awlen),
      .wvalid(m0_wvalid),
      .wready(m0_wready),
      .wdata(m0_wdata),
      .wlast(m0_wlast),
      .bvalid(m0_bvalid),
      .bready(m0_bready),
      .bid(m0_bid),
      .bresp(m0_bresp),
      .empty(mem0_empty)
  );

  tb_axi_mem #(
      .PORT(1)
  ) u_mem1 (
      .clk(clk),
      .rst_n(rst_n),
      .arvalid(m1_arvalid),
      .arready(m1_arready),
      .arid(m1_arid),
      .araddr(m1_araddr),
      .arlen(m1_arlen),
      .rvalid(m1_rvalid),
      .rready(m1_rready),
      .rid(m1_rid),
      .rdata(m1_rdata),
      .rresp(m1_rresp),
      .rlast(m1_rlast),
      .awvalid(m1_awvalid),
      .awready(m1_awready),
      .awid(m1_awid),
      .awaddr(m1_awaddr),
      .awlen(m1_awlen),
      .wvalid(m1_wvalid),
      .wready(m1_wready),
      .wdata(m1_wdata),
      .wlast(m1_wlast),
      .bvalid(m1_bvalid),
      .bready(m1_bready),
      .bid(m1_bid),
      .bresp(m1_bresp),
      .empty(mem1_empty)
  );
