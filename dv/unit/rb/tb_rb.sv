module tb_rb;

  `include "cpn_defs.vh"

  localparam string TB_NAME = "tb_rb";
  localparam int ERROR_LIMIT = 0;

  `include "tb_common.svh"

  // INPUTS
  logic [3:0] retry_limit = 4'd0;
  logic job_start = 0;
  logic tile_valid = 0;
  logic [1:0] tile_slot = 0;
  logic [31:0] tile_index = 0;
  logic [3:0] tile_pass = 0;
  logic res_valid = 0;
  logic [1:0] res_slot = 0;
  logic [15:0] res_flags = 0;
  logic wr_retry_valid = 0;
  logic [1:0] wr_retry_slot = 0;
  logic rd_resp_err = 0;
  logic wr_resp_err = 0;

  // OUTPUTS
  wire commit_valid, replay_valid, fail_valid, er_valid, retry_inc, ckpt_valid, ckpt_keep;
  wire [1:0] commit_slot, replay_slot;
  wire [7:0] fail_status;
  wire [15:0] fail_flags, wr_retry_left;
  wire [31:0] fail_tile, retries, ckpt_tile;
  wire [3:0] ckpt_pass;
  wire [127:0] er_record;

  cpn_rb u_rb (
      .clk(clk),
      .rst_n(rst_n),
      .retry_limit(retry_limit),
      .job_start(job_start),
      .job_resume(1'b0),
      .hold(1'b0),
      .spent(1'b0),
      .job_tag(16'h5a5a),
      .job_index(32'd7),
      .tile_valid(tile_valid),
      .tile_slot(tile_slot),
      .tile_index(tile_index),
      .tile_pass(tile_pass),
      .tile_half(tile_slot[0]),
      .fill_cmd_valid(1'b0),
      .fill_cmd_slot(2'd0),
      .drain_cmd_valid(1'b0),
      .drain_cmd_slot(2'd0),
      .rd_done_valid(1'b0),
      .rd_done_kind(3'd0),
      .rd_done_slot(2'd0),
      .rd_done_err(1'b0),
      .rd_ecc_uncorr(1'b0),
      .rd_ecc_slot(2'd0),
      .ecc_uncorr(1'b0),
      .ecc_uncorr_half(1'b0),
      .tb_ecc_uncorr(1'b0),
      .tb_ecc_drain(1'b0),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_pass(1'b0),
      .res_flags(res_flags),
      .sw_err_valid(1'b0),
      .sw_err_flags(16'd0),
      .sw_err_tiled(1'b0),
      .sw_err_slot(2'd0),
      .rd_resp_err(rd_resp_err),
      .wr_resp_err(wr_resp_err),
      .wr_retry_valid(wr_retry_valid),
      .wr_retry_slot(wr_retry_slot),
      .wr_retry_left(wr_retry_left),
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
      .ckpt_valid(ckpt_valid),
      .ckpt_pass(ckpt_pass),
      .ckpt_tile(ckpt_tile),
      .ckpt_keep(ckpt_keep),
      .er_valid(er_valid),
      .er_record(er_record),
      .retry_inc(retry_inc)
  );

  // RECORDS AND FAILURE
  logic [127:0] records[$];
  logic failed = 0;
  logic [7:0] status;

  always @(posedge clk) begin
    if (er_valid) records.push_back(er_record);
    if (fail_valid) begin
      failed <= 1;
      status <= fail_status;
    end
  end

  // STIMULUS
  task automatic start_job(int limit);
    @(negedge clk);
    retry_limit = 4'(limit);
    job_start = 1;
    @(negedge clk);
    job_start = 0;
    records.delete();
    failed = 0;
    repeat (2) @(negedge clk);
  endtask

  task automatic issue(int slot, int index, logic [3:0] pass);
    tile_valid = 1;
    tile_slot = 2'(slot);
    tile_index = index;
    tile_pass = pass;
    @(negedge clk);
    tile_valid = 0;
  endtask

  // One cycle of a failed verdict and a reissue report, either left out by -1
  task automatic step(int bad_slot, int report_slot);
    res_valid = bad_slot >= 0;
    res_slot = 2'(bad_slot);
    res_flags = 16'd1 << CPN_EF_RESIDUE;
    wr_retry_valid = report_slot >= 0;
    wr_retry_slot = 2'(report_slot);
    @(negedge clk);
    res_valid = 0;
    wr_retry_valid = 0;
  endtask

  function automatic void expect_record(int position, int kind, int tile, int retry, bit final_record);
    logic [127:0] record;
    if (position >= records.size()) begin
      fail($sformatf("record %0d missing, %0d records", position, records.size()));
      return;
    end
    record = records[position];
    if (record[CPN_E_KIND_LSB+:4] != 4'(kind) || record[CPN_E_TILE_LSB+:32] != 32'(tile) ||
        record[CPN_E_RETRY_LSB+:8] != 8'(retry) || record[CPN_E_FINAL] != final_record)
      fail($sformatf("record %0d: kind %0d tile %0d retry %0d final %0d, expected %0d %0d %0d %0d", position,
                     record[CPN_E_KIND_LSB+:4], record[CPN_E_TILE_LSB+:32], record[CPN_E_RETRY_LSB+:8],
                     record[CPN_E_FINAL], kind, tile, retry, final_record));
  endfunction

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1;

    // RECORDS AROUND A REPLAY
    // Two transpose tiles and a row tile. The row tile is replayed between two
    // reports, and failed verdicts of the transpose tiles hold both records
    // back, which must give RETRY 1 and 3.
    start_job(15);
    issue(0, 10, CPN_PASS_T0);
    issue(1, 11, CPN_PASS_T0);
    issue(2, 12, CPN_PASS_NTT);
    step(0, 2);
    step(2, -1);
    step(1, 2);
    repeat (6) @(negedge clk);
    if (records.size() != 5) fail($sformatf("%0d records around a replay, expected 5", records.size()));
    expect_record(0, CPN_EF_RESIDUE, 10, 0, 0);
    expect_record(1, CPN_EF_RESIDUE, 12, 1, 0);
    expect_record(2, CPN_EF_RESIDUE, 11, 0, 0);
    expect_record(3, CPN_EF_BRESP, 12, 1, 0);
    expect_record(4, CPN_EF_BRESP, 12, 3, 0);
    if (retries != 5 || failed) fail($sformatf("retries %0d, failed %0d, expected 5 and 0", retries, failed));

    // REPORT AND REPLAY IN ONE CYCLE
    // The reissue went out first and takes the only retry, so the replay is
    // refused: RETRY_LIMIT with RETRIES 1.
    start_job(1);
    issue(0, 20, CPN_PASS_NTT);
    step(0, 0);
    repeat (6) @(negedge clk);
    if (!failed || status != CPN_ST_RETRY_LIMIT || retries != 1 || fail_tile != 20)
      fail($sformatf("report and replay in one cycle: failed %0d status %0d retries %0d tile %0d, expected RETRY_LIMIT, 1, 20",
                     failed, status, retries, fail_tile));
    if (records.size() != 2) fail($sformatf("%0d records after report and replay, expected 2", records.size()));
    expect_record(0, CPN_EF_RESIDUE, 20, 1, 1);
    expect_record(1, CPN_EF_BRESP, 20, 1, 0);

    // REWOUND TILE
    // A tile that waits for its replay offers the write engine no retries.
    start_job(3);
    issue(0, 30, CPN_PASS_NTT);
    if (wr_retry_left[3:0] != 4'd3) fail($sformatf("retries left %0d, expected 3", wr_retry_left[3:0]));
    step(0, -1);
    @(negedge clk);
    if (wr_retry_left[3:0] != 4'd0) fail($sformatf("retries left %0d while rewinding, expected 0", wr_retry_left[3:0]));
    issue(0, 30, CPN_PASS_NTT);
    @(negedge clk);
    if (wr_retry_left[3:0] != 4'd2) fail($sformatf("retries left %0d after the replay, expected 2", wr_retry_left[3:0]));

    // ERROR RESPONSES OF AN ABANDONED ATTEMPT
    // Reports of a tile that waits for its replay, and of a failed job, set
    // their kinds in the flags and add no retry and no record.
    start_job(3);
    issue(0, 40, CPN_PASS_NTT);
    step(0, -1);
    rd_resp_err = 1;
    wr_resp_err = 1;
    @(negedge clk);
    rd_resp_err = 0;
    wr_resp_err = 0;
    repeat (4) @(negedge clk);
    if (fail_flags != ((16'd1 << CPN_EF_RESIDUE) | (16'd1 << CPN_EF_RRESP) | (16'd1 << CPN_EF_BRESP)) ||
        retries != 1 || records.size() != 1 || failed)
      fail($sformatf("reports while rewinding: flags %h retries %0d records %0d failed %0d, expected %h 1 1 0",
                     fail_flags, retries, records.size(), failed,
                     (16'd1 << CPN_EF_RESIDUE) | (16'd1 << CPN_EF_RRESP) | (16'd1 << CPN_EF_BRESP)));
    start_job(0);
    issue(0, 50, CPN_PASS_NTT);
    step(0, -1);
    repeat (2) @(negedge clk);
    wr_resp_err = 1;
    @(negedge clk);
    wr_resp_err = 0;
    repeat (4) @(negedge clk);
    if (!failed || fail_flags != ((16'd1 << CPN_EF_RESIDUE) | (16'd1 << CPN_EF_BRESP)) || records.size() != 1)
      fail($sformatf("report after the failure: failed %0d flags %h records %0d, expected 1 %h 1", failed, fail_flags,
                     records.size(), (16'd1 << CPN_EF_RESIDUE) | (16'd1 << CPN_EF_BRESP)));

    repeat (5) @(negedge clk);
    if (errors == 0) $display("PASS");
    else $error("tb_rb: %0d errors", errors);
    $finish;
  end

endmodule
