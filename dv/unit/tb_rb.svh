  // RETRY BUFFER
  wire commit_valid, replay_valid, fail_valid, er_valid, retry_inc;
  wire [1:0] commit_slot, replay_slot;
  wire [ 7:0] fail_status;
  wire [15:0] fail_flags;
  wire [31:0] fail_tile, retries;
  wire [127:0] er_record;

  cpn_rb u_rb (
      .clk(clk),
      .rst_n(rst_n),
      .retry_limit(rb_retry_limit),
      .job_start(rb_job_start),
      .job_resume(1'b0),
      .hold(1'b0),
      .spent(1'b0),
      .job_tag(rb_job_tag),
      .job_index(rb_job_index),
      .tile_valid(rb_tile_valid),
      .tile_slot(rb_tile_slot),
      .tile_index(rb_tile_index),
      .tile_pass(rb_tile_pass),
      .tile_half(rb_tile_half),
      .rd_done_valid(rb_rd_done_valid),
      .rd_done_kind(rb_rd_done_kind),
      .rd_done_slot(rb_rd_done_slot),
      .rd_done_err(rb_rd_done_err),
      .rd_ecc_uncorr(1'b0),
      .rd_ecc_slot(2'd0),
      .ecc_uncorr(1'b0),
      .ecc_uncorr_half(1'b0),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_pass(res_pass),
      .res_flags(res_flags),
      .sw_err_valid(1'b0),
      .sw_err_flags(16'd0),
      .wr_retry_valid(1'b0),
      .wr_retry_slot(2'd0),
      .stage_clean(4'd0),
      .commit_valid(commit_valid),
      .commit_slot(commit_slot),
      .replay_valid(replay_valid),
      .replay_slot(replay_slot),
      .fail_valid(fail_valid),
      .fail_status(fail_status),
      .fail_flags(fail_flags),
      .fail_tile(fail_tile),
      .retries(retries),
      .ckpt_valid(),
      .ckpt_pass(),
      .ckpt_tile(),
      .ckpt_keep(),
      .er_valid(er_valid),
      .er_record(er_record),
      .retry_inc(retry_inc)
  );
