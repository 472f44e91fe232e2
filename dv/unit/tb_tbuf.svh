  // TWIDDLE BUFFER
  logic                    tw_valid = 1'b0;
  wire                     tw_ready;
  logic [            13:0] tw_entry = '0;
  logic                    tw_poison = 1'b0;
  logic [    2*WORD_W-1:0] tw_data = '0;
  logic                    tr_valid = 1'b0;
  logic [    LANES*14-1:0] tr_entry = '0;
  wire                     tr_rvalid;
  wire  [LANES*WORD_W-1:0] tr_w;
  wire                     tb_ecc_corr;
  wire                     tb_ecc_uncorr;

  cpn_tbuf #(
      .LANES   (LANES),
      .WORD_W  (WORD_W),
      .LOG_TILE(LOG_TILE)
  ) u_tbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .tw_valid  (tw_valid),
      .tw_ready  (tw_ready),
      .tw_entry  (tw_entry),
      .tw_poison (tw_poison),
      .tw_data   (tw_data),
      .tr_valid  (tr_valid),
      .tr_entry  (tr_entry),
      .tr_rvalid (tr_rvalid),
      .tr_w      (tr_w),
      .xw_valid  (xw_valid),
      .xw_entry  (xw_entry),
      .xw_poison (xw_poison),
      .xw_data   (xw_data),
      .xr_valid  (xr_valid),
      .xr_ready  (xr_ready),
      .xr_addr   (xr_addr),
      .xr_tag    (xr_tag),
      .xr_rvalid (xr_rvalid),
      .xr_rtag   (xr_rtag),
      .xr_data   (xr_data),
      .ecc_corr  (tb_ecc_corr),
      .ecc_uncorr(tb_ecc_uncorr)
  );
