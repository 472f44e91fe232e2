// Sequencer checker: handshakes, fill-after-drain, table gating and lane issue.
module cpn_seq_sva #(
    parameter int LOG_TILE = 14
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,

    input logic [4:0] cfg_log_n,
    input logic       rb_job_start,

    input logic        rd_cmd_valid,
    input logic        rd_cmd_ready,
    input logic [ 1:0] rd_cmd_kind,
    input logic [15:0] rd_cmd_tile,
    input logic [ 3:0] rd_cmd_chunk,
    input logic        rd_cmd_half,
    input logic [ 1:0] rd_cmd_slot,
    input logic        rd_done_valid,
    input logic [ 1:0] rd_done_kind,
    input logic [ 2:0] rd_done_table,  // table chunk number

    input logic        wr_cmd_valid,
    input logic        wr_cmd_ready,
    input logic [15:0] wr_cmd_tile,
    input logic [ 3:0] wr_cmd_chunk,
    input logic        wr_cmd_half,
    input logic [ 1:0] wr_cmd_slot,
    input logic        wr_done_valid,
    input logic [15:0] wr_done_tile,
    input logic [ 3:0] wr_done_chunk,
    input logic        rd_idle,
    input logic        wr_idle,

    input logic              ag_cmd_valid,
    input logic              ag_cmd_ready,
    input logic              ag_cmd_half,
    input logic [       3:0] ag_cmd_stage,
    input logic [LOG_TILE:0] ag_cmd_count,
    input logic              ag_flush,
    input logic [       1:0] ag_wb_busy,

    input logic ag_pe_valid,
    input logic fm_req,
    input logic fm_grant,
    input logic dm_req,
    input logic dm_grant,
    input logic pe_issue_valid,

    input logic end_valid,
    input logic end_ready,
    input logic [7:0] end_status
);

  // HANDSHAKES
  rd_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      rd_cmd_valid && !rd_cmd_ready |=> rd_cmd_valid &&
      $stable(
      {rd_cmd_kind, rd_cmd_tile, rd_cmd_chunk, rd_cmd_half, rd_cmd_slot}
  ));
  wr_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      wr_cmd_valid && !wr_cmd_ready |=> wr_cmd_valid &&
      $stable(
      {wr_cmd_tile, wr_cmd_chunk, wr_cmd_half, wr_cmd_slot}
  ));
  // A stage command may only be withdrawn while cpn_agen is flushed.
  ag_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      ag_cmd_valid && !ag_cmd_ready && !ag_flush |=> (ag_cmd_valid &&
      $stable(
      {ag_cmd_half, ag_cmd_stage, ag_cmd_count}
  )) || ag_flush);
  end_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      end_valid && !end_ready |=> end_valid && $stable(
      end_status
  ));
  end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> rd_idle && wr_idle);

  // LANE ISSUE
  one_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fm_grant && dm_grant) && !(ag_pe_valid && (fm_grant || dm_grant)));
  grant_on_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fm_grant |-> fm_req) and (dm_grant |-> dm_req));
  issue_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_issue_valid == (ag_pe_valid || fm_grant || dm_grant));

  // DRAIN AFTER COMPUTE
  drain_after_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cmd_valid |-> !ag_wb_busy[wr_cmd_half]);

  // FILL AFTER DRAIN
  // Last tile whose drain chunk d of half h was answered.
  logic [15:0] answered    [2][16];
  logic        answered_any[2][16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < 2; h++)
      for (int d = 0; d < 16; d++) begin
        answered[h][d] <= '0;
        answered_any[h][d] <= 1'b0;
      end
    end else if (eng_clear || rb_job_start) begin
      for (int h = 0; h < 2; h++) for (int d = 0; d < 16; d++) answered_any[h][d] <= 1'b0;
    end else if (wr_done_valid) begin
      answered[wr_done_tile[0]][wr_done_chunk] <= wr_done_tile;
      answered_any[wr_done_tile[0]][wr_done_chunk] <= 1'b1;
    end
  end

  function automatic logic [15:0] overlap(logic [3:0] chunk, logic [4:0] log_n);
    case (log_n)
      5'd14:   return 16'h0011 << chunk[2:1];
      5'd12:   return 16'h0003 << {chunk[2:1], 1'b0};
      default: return 16'h0001 << chunk;
    endcase
  endfunction

  function automatic logic fill_clear(logic [15:0] tile, logic [3:0] chunk, logic [4:0] log_n,
                                      logic half);
    logic [15:0] mask;
    mask = overlap(chunk, log_n);
    if (tile < 16'd2) return 1'b1;
    for (int d = 0; d < 16; d++) begin
      if (mask[d] && !(answered_any[half][d] && answered[half][d] == tile - 16'd2)) return 1'b0;
    end
    return 1'b1;
  endfunction

  fill_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cmd_valid && rd_cmd_ready && rd_cmd_kind == 2'd0 |->
      fill_clear(
      rd_cmd_tile, rd_cmd_chunk, cfg_log_n, rd_cmd_half
  ));

  // TABLE BEFORE STAGE
  logic       table_requested;
  logic [5:0] table_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_requested <= 1'b0;
      table_done      <= '0;
    end else if (eng_clear || rb_job_start) begin
      table_requested <= 1'b0;
      table_done      <= '0;
    end else begin
      if (rd_cmd_valid && rd_cmd_ready && rd_cmd_kind == 2'd1 && rd_cmd_chunk == 4'd0) begin
        table_requested <= 1'b1;
        table_done      <= '0;
      end
      if (rd_done_valid && rd_done_kind == 2'd1) table_done[rd_done_table] <= 1'b1;
    end
  end

  // Chunks 0 .. max(0, r - LOG_TILE + L - 8) hold the entries of stage r.
  function automatic logic table_covers(logic [3:0] stage, logic [4:0] log_n);
    int top;
    top = int'(stage) - LOG_TILE + int'(log_n) - 8;
    if (top < 0) top = 0;
    for (int c = 0; c <= top; c++) if (!table_done[c]) return 1'b0;
    return 1'b1;
  endfunction

  stage_after_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      ag_cmd_valid && ag_cmd_ready && table_requested |-> table_covers(
      ag_cmd_stage, cfg_log_n
  ));

endmodule

bind cpn_seq cpn_seq_sva #(
    .LOG_TILE(LOG_TILE)
) u_seq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .eng_clear(eng_clear),
    .cfg_log_n(cfg_log_n),
    .rb_job_start(rb_job_start),
    .rd_cmd_valid(rd_cmd_valid),
    .rd_cmd_ready(rd_cmd_ready),
    .rd_cmd_kind(rd_cmd_kind),
    .rd_cmd_tile(rd_cmd_tile),
    .rd_cmd_chunk(rd_cmd_chunk),
    .rd_cmd_half(rd_cmd_half),
    .rd_cmd_slot(rd_cmd_slot),
    .rd_done_valid(rd_done_valid),
    .rd_done_kind(rd_done_kind),
    .rd_done_table(rd_done_chunk[2:0]),
    .wr_cmd_valid(wr_cmd_valid),
    .wr_cmd_ready(wr_cmd_ready),
    .wr_cmd_tile(wr_cmd_tile),
    .wr_cmd_chunk(wr_cmd_chunk),
    .wr_cmd_half(wr_cmd_half),
    .wr_cmd_slot(wr_cmd_slot),
    .wr_done_valid(wr_done_valid),
    .wr_done_tile(wr_done_tile),
    .wr_done_chunk(wr_done_chunk),
    .rd_idle(rd_idle),
    .wr_idle(wr_idle),
    .ag_cmd_valid(ag_cmd_valid),
    .ag_cmd_ready(ag_cmd_ready),
    .ag_cmd_half(ag_cmd_half),
    .ag_cmd_stage(ag_cmd_stage),
    .ag_cmd_count(ag_cmd_count),
    .ag_flush(ag_flush),
    .ag_wb_busy(ag_wb_busy),
    .ag_pe_valid(ag_pe_valid),
    .fm_req(fm_req),
    .fm_grant(fm_grant),
    .dm_req(dm_req),
    .dm_grant(dm_grant),
    .pe_issue_valid(pe_issue_valid),
    .end_valid(end_valid),
    .end_ready(end_ready),
    .end_status(end_status)
);
