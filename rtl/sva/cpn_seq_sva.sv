// Sequencer checker: handshakes, chunk order, fill-after-drain, table gating and lane issue.
module cpn_seq_sva #(
    parameter int LOG_TILE = 14
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,

    input logic [ 4:0] cfg_log_n,
    input logic [31:0] cfg_batch,
    input logic        rb_job_start,
    input logic [15:0] first_tile,    // first tile of the pass, after a restore the checkpoint
    input logic        rewind,
    input logic [15:0] rewind_tile,
    input logic [ 1:0] oldest_tile,
    input logic        open_keep,     // a restored tile enters the window computed
    input logic        open_half,
    input logic [15:0] open_tile,

    input logic        rd_cmd_valid,
    input logic        rd_cmd_ready,
    input logic [ 1:0] rd_cmd_kind,
    input logic [15:0] rd_cmd_tile,
    input logic [ 3:0] rd_cmd_chunk,
    input logic        rd_cmd_half,
    input logic [ 1:0] rd_cmd_slot,
    input logic        rd_done_valid,
    input logic [ 1:0] rd_done_kind,
    input logic        rd_done_half,
    input logic [ 3:0] rd_done_chunk,
    input logic        rd_done_err,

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

    input logic                ag_cmd_valid,
    input logic                ag_cmd_ready,
    input logic                ag_cmd_half,
    input logic [         3:0] ag_cmd_stage,
    input logic [  LOG_TILE:0] ag_cmd_count,
    input logic [         1:0] ag_cmd_slot,
    input logic [LOG_TILE-2:0] ag_cmd_fix_mask,
    input logic [LOG_TILE-2:0] ag_cmd_fix_word,
    input logic                ag_flush,

    input logic ag_pe_valid,
    input logic fm_req,
    input logic fm_grant,
    input logic dm_req,
    input logic dm_grant,
    input logic pe_issue_valid,
    input logic [47:0] pe_issue_tag,
    input logic [47:0] fm_tag,
    input logic [47:0] dm_tag,
    input logic pe_out_valid,
    input logic [47:0] pe_out_tag,

    input logic end_valid,
    input logic end_ready,
    input logic [7:0] end_status,
    input logic busy,

    input logic        job_running,
    input logic        pass_xpose,
    input logic        rb_tile_valid,
    input logic [ 1:0] rb_tile_slot,
    input logic [31:0] rb_tile_index,
    input logic        rb_commit_valid,
    input logic [ 1:0] rb_commit_slot,
    input logic        rb_replay_valid,
    input logic [ 1:0] rb_replay_slot
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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
      {ag_cmd_half, ag_cmd_stage, ag_cmd_count, ag_cmd_slot, ag_cmd_fix_mask, ag_cmd_fix_word}
  )) || ag_flush);
  // A command pending at a stop must not start when a rewound job resumes.
  logic flush_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) flush_q <= 1'b0;
    else flush_q <= ag_flush;
  end

  no_command_across_flush :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      flush_q && !ag_flush |-> !ag_cmd_valid);
  end_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      end_valid && !end_ready |=> end_valid && $stable(
      end_status
  ));
  end_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> rd_idle && wr_idle);
  // The resync takes a sequencer that is not busy as quiet, so cpn_agen must not run a stage.
  idle_flushes :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> ag_flush);

  // LANE ISSUE
  // cpn_agen offers a compute a cycle before it takes the lanes.
  logic compute_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compute_q <= 1'b0;
    else compute_q <= ag_pe_valid;
  end

  one_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fm_grant && dm_grant) && !(compute_q && (fm_grant || dm_grant)));
  grant_on_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fm_grant |-> fm_req) and (dm_grant |-> dm_req));
  issue_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_issue_valid == (compute_q || fm_grant || dm_grant));
  // The arbiter makes the tag of a multiply a cycle before the requester shows it.
  multiply_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fm_grant |-> pe_issue_tag == fm_tag) and (dm_grant |-> pe_issue_tag == dm_tag));

  // CHUNK GEOMETRY
  localparam int CW = LOG_TILE - 1;

  // Chunk bits of a cbuf word (word w holds positions 2w and 2w + 1).
  /* verilator lint_off UNUSEDSIGNAL */
  // Each row length reads only its own chunk bits of the word.
  function automatic logic [3:0] fill_chunk_of(logic [CW-1:0] w, logic [4:0] log_n);
    case (log_n)
      5'd14:   return {1'b0, w[6:4]};
      5'd13:   return {1'b0, w[12], w[6:5]};
      5'd12:   return {1'b0, w[12:11], w[6]};
      5'd11:   return {1'b0, w[12:10]};
      default: return w[12:9];
    endcase
  endfunction

  function automatic logic [3:0] drain_chunk_of(logic [CW-1:0] w, logic [4:0] log_n);
    case (log_n)
      5'd14:   return {1'b0, w[7:5]};
      5'd13:   return {1'b0, w[12], w[6:5]};
      5'd12:   return {1'b0, w[12:11], w[5]};
      5'd11:   return {1'b0, w[12:10]};
      default: return w[12:9];
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int live_chunks(int count, logic [4:0] log_n);
    return (log_n >= 5'd11) ? count / 2048 : (count + 1023) / 1024;
  endfunction

  // Live positions of tile t of the job.
  function automatic int tile_count(logic [15:0] tile);
    longint rows;
    rows = longint'(cfg_batch) - (longint'(tile) << (LOG_TILE - int'(cfg_log_n)));
    if (rows >= (longint'(1) << (LOG_TILE - int'(cfg_log_n)))) return 1 << LOG_TILE;
    return int'(rows) << cfg_log_n;
  endfunction

  // Stage-13 double-cycles of a drain chunk, 64 positions each.
  function automatic int final_cycles(logic [15:0] tile, logic [3:0] chunk);
    int count;
    int live;
    count = tile_count(tile);
    if (cfg_log_n >= 5'd11) return 32;
    live = count - 1024 * int'(chunk);
    if (live > 1024) live = 1024;
    return (live + 63) / 64;
  endfunction

  logic [31:0] now;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) now <= '0;
    else now <= now + 32'd1;
  end

  // NO STAGE ON AN UNFILLED CHUNK
  // A first stage may only read fill chunks of its own tile that arrived and
  // then settled for the lane latency.
  logic        filled     [2][16];
  logic [ 1:0] filled_slot[2][16];
  logic [31:0] filled_at  [2][16];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < 2; h++)
      for (int c = 0; c < 16; c++) begin
        filled[h][c]      <= 1'b0;
        filled_slot[h][c] <= '0;
        filled_at[h][c]   <= '0;
      end
    end else if (eng_clear || rb_job_start) begin
      for (int h = 0; h < 2; h++) for (int c = 0; c < 16; c++) filled[h][c] <= 1'b0;
    end else begin
      if (rd_cmd_valid && rd_cmd_ready && rd_cmd_kind == 2'd0) begin
        filled[rd_cmd_half][rd_cmd_chunk]      <= 1'b0;
        filled_slot[rd_cmd_half][rd_cmd_chunk] <= rd_cmd_slot;
      end
      if (rd_done_valid && rd_done_kind == 2'd0) begin
        filled[rd_done_half][rd_done_chunk]    <= 1'b1;
        filled_at[rd_done_half][rd_done_chunk] <= now;
      end
    end
  end

  function automatic logic stage_on_filled(logic half, logic [1:0] slot, logic [LOG_TILE:0] count,
                                           logic [CW-1:0] mask, logic [CW-1:0] word);
    logic [3:0] chunk_mask;
    logic [3:0] chunk_word;
    chunk_mask = fill_chunk_of(mask, cfg_log_n);
    chunk_word = fill_chunk_of(word, cfg_log_n);
    for (int c = 0; c < live_chunks(int'(count), cfg_log_n); c++) begin
      if ((4'(c) & chunk_mask) == (chunk_word & chunk_mask)) begin
        if (!filled[half][c] || filled_slot[half][c] != slot) return 1'b0;
        if (now - filled_at[half][c] < CPN_PE_LAT + 8) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  stage_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      ag_cmd_valid && ag_cmd_ready && 5'(ag_cmd_stage) == 5'(LOG_TILE) - cfg_log_n |->
      stage_on_filled(
      ag_cmd_half, ag_cmd_slot, ag_cmd_count, ag_cmd_fix_mask, ag_cmd_fix_word
  ));

  // NO DRAIN CHUNK BEFORE ITS STAGE 13
  // Every stage-13 double-cycle of a drain chunk must have left the lanes
  // before the chunk is handed to the write engine, and none may follow.
  // A rewind forgets only the counts of the replayed tile and younger ones,
  // because an older tile goes on draining. A tile kept through a restore
  // computed its half before the clear, so its counts are taken as whole.
  logic [ 5:0] final_seen  [2][16];
  logic [ 1:0] final_slot  [2][16];
  logic [31:0] final_at    [2][16];
  logic [ 3:0] final_chunk;
  logic        final_wb;

  function automatic logic slot_rewound(logic [1:0] slot);
    return (slot - oldest_tile) >= (rewind_tile[1:0] - oldest_tile);
  endfunction
  assign final_wb = pe_out_valid && pe_out_tag[CPN_PT_DEST_LSB+:2] == CPN_DEST_CBUF &&
      pe_out_tag[CPN_PT_SECOND] && pe_out_tag[CPN_PT_STEP_LSB+:CPN_STEP_W] == 5'(LOG_TILE - 1);
  assign final_chunk = drain_chunk_of(pe_out_tag[CPN_PT_WORD_LSB+:CW], cfg_log_n);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < 2; h++)
      for (int d = 0; d < 16; d++) begin
        final_seen[h][d] <= '0;
        final_at[h][d]   <= '0;
      end
    end else if (eng_clear || rb_job_start) begin
      for (int h = 0; h < 2; h++) for (int d = 0; d < 16; d++) final_seen[h][d] <= '0;
    end else if (rewind) begin
      for (int h = 0; h < 2; h++)
      for (int d = 0; d < 16; d++) if (slot_rewound(final_slot[h][d])) final_seen[h][d] <= '0;
    end else begin
      if (final_wb) begin
        final_seen[pe_out_tag[CPN_PT_HALF]][final_chunk] <=
            final_seen[pe_out_tag[CPN_PT_HALF]][final_chunk] + 6'd1;
        final_slot[pe_out_tag[CPN_PT_HALF]][final_chunk] <= pe_out_tag[CPN_PT_SLOT_LSB+:2];
        final_at[pe_out_tag[CPN_PT_HALF]][final_chunk] <= now;
      end
      if (wr_cmd_valid && wr_cmd_ready) final_seen[wr_cmd_half][wr_cmd_chunk] <= '0;
      if (open_keep) begin
        for (int d = 0; d < 16; d++) begin
          final_seen[open_half][d] <= 6'(final_cycles(open_tile, 4'(d)));
          final_slot[open_half][d] <= open_tile[1:0];
        end
      end
    end
  end

  drain_after_final :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      wr_cmd_valid && wr_cmd_ready |->
      int'(final_seen[wr_cmd_half][wr_cmd_chunk]) == final_cycles(
      wr_cmd_tile, wr_cmd_chunk
  ));
  // The bank write trails the lane output by up to CPN_CB_WB_LAT cycles.
  drain_after_landing :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      wr_cmd_valid && wr_cmd_ready |->
      now - final_at[wr_cmd_half][wr_cmd_chunk] >= CPN_CB_WB_LAT);
  final_not_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      wr_cmd_valid && wr_cmd_ready |-> !(final_wb && pe_out_tag[CPN_PT_HALF] == wr_cmd_half &&
      final_chunk == wr_cmd_chunk));

  // DRAIN ORDER
  // Whole 2^14 rows drain bits 8 to 6 as 0, 4, 1, 5, 2, 6, 3, 7. A drain of
  // a tile older than the replayed one goes on across the rewind.
  logic [ 3:0] drain_prev;
  logic [15:0] drain_prev_tile;
  logic        drain_any;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_prev      <= '0;
      drain_prev_tile <= '0;
      drain_any       <= 1'b0;
    end else if (eng_clear || rb_job_start || (rewind && drain_prev_tile >= rewind_tile)) begin
      drain_any <= 1'b0;
    end else if (wr_cmd_valid && wr_cmd_ready) begin
      drain_prev      <= wr_cmd_chunk;
      drain_prev_tile <= wr_cmd_tile;
      drain_any       <= 1'b1;
    end
  end

  function automatic logic [3:0] drain_next(logic [3:0] chunk);
    return (chunk == 4'd7) ? 4'd0 : ((chunk < 4'd4) ? chunk + 4'd4 : chunk - 4'd3);
  endfunction

  drain_order :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
      wr_cmd_valid && wr_cmd_ready && cfg_log_n == 5'(LOG_TILE) |->
      wr_cmd_chunk == (drain_any ? drain_next(
      drain_prev
  ) : 4'd0));

  // FILL AFTER DRAIN
  // Last tile whose drain chunk d of half h was answered.
  logic [15:0] answered    [2][16];
  logic        answered_any[2][16];
  logic [15:0] first_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      for (int h = 0; h < 2; h++)
      for (int d = 0; d < 16; d++) begin
        answered[h][d] <= '0;
        answered_any[h][d] <= 1'b0;
      end
    end else if (eng_clear || rb_job_start) begin
      for (int h = 0; h < 2; h++) for (int d = 0; d < 16; d++) answered_any[h][d] <= 1'b0;
      first_q <= rb_job_start ? first_tile : 16'd0;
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
    // Tiles before the first tile of a restored pass have committed.
    if (tile < first_q + 16'd2) return 1'b1;
    // After a replay the previous occupant of the half may be the tile itself.
    for (int d = 0; d < 16; d++) begin
      if (mask[d] && !(answered_any[half][d] && answered[half][d] >= tile - 16'd2)) return 1'b0;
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
  // A chunk answered with an error is not there until a repeat of it is
  // answered without one, so a stage that needs it must hold.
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
      if (rd_cmd_valid && rd_cmd_ready && rd_cmd_kind == 2'd1 && rd_cmd_chunk == 4'd0 &&
          rd_cmd_tile == 16'd0) begin
        table_requested <= 1'b1;
        table_done      <= '0;
      end
      if (rd_done_valid && rd_done_kind == 2'd1) table_done[rd_done_chunk[2:0]] <= !rd_done_err;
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

  // REWOUND TILES ISSUED AGAIN
  // A replay rewinds the replayed tile and, in a row pass, every open tile younger than
  // it. Each must be issued again while the job runs. The wait covers the bursts in
  // flight and the drain of the tile two ahead of a rewound one, which the testbench's
  // backpressure can stretch to a few times the cycles one error may add.
  localparam int REWIND_CYCLES = 1 << 16;
  logic [ 3:0] tile_open;
  logic [31:0] tile_number  [4];
  logic [ 3:0] reissue_owed;
  logic [16:0] owed_cycles  [4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_open <= 4'd0;
      reissue_owed <= 4'd0;
      for (int s = 0; s < 4; s++) owed_cycles[s] <= '0;
    end else if (eng_clear || rb_job_start) begin
      tile_open <= 4'd0;
      reissue_owed <= 4'd0;
      for (int s = 0; s < 4; s++) owed_cycles[s] <= '0;
    end else begin
      if (rb_commit_valid) tile_open[rb_commit_slot] <= 1'b0;
      if (rb_tile_valid) begin
        tile_open[rb_tile_slot] <= 1'b1;
        tile_number[rb_tile_slot] <= rb_tile_index;
        reissue_owed[rb_tile_slot] <= 1'b0;
      end
      for (int s = 0; s < 4; s++) begin
        if (rb_replay_valid && tile_open[s] && (2'(s) == rb_replay_slot ||
            (!pass_xpose && tile_number[s] > tile_number[rb_replay_slot])))
          reissue_owed[s] <= 1'b1;
        if (!reissue_owed[s]) owed_cycles[s] <= '0;
        else if (job_running) owed_cycles[s] <= owed_cycles[s] + 17'd1;
      end
    end
  end

  for (genvar g = 0; g < 4; g++) begin : g_rewound
    a_rewound_issued :
    assert property (@(posedge clk) disable iff (!rst_n) owed_cycles[g] < 17'(REWIND_CYCLES));
  end

endmodule

bind cpn_seq cpn_seq_sva #(
    .LOG_TILE(LOG_TILE)
) u_seq_sva (
    .clk(clk),
    .rst_n(rst_n),
    .eng_clear(eng_clear),
    .cfg_log_n(pass_log_cols),
    .cfg_batch(pass_rows),
    .rb_job_start(pass_start),
    .first_tile(pass_first_tile[15:0]),
    .rewind(tile_rewind),
    .rewind_tile(replay_tile[15:0]),
    .oldest_tile(oldest_tile[1:0]),
    .open_keep(ntt_open_keep),
    .open_half(ntt_open_half),
    .open_tile(ntt_tile_index[15:0]),
    .rd_cmd_valid(ntt_rd_valid),
    .rd_cmd_ready(rd_cmd_ready),
    .rd_cmd_kind(ntt_rd_kind),
    .rd_cmd_tile(ntt_rd_tile),
    .rd_cmd_chunk(ntt_rd_chunk),
    .rd_cmd_half(ntt_rd_half),
    .rd_cmd_slot(ntt_rd_slot),
    .rd_done_valid(rd_done_valid & ~rd_done_kind[2]),
    .rd_done_kind(rd_done_kind[1:0]),
    .rd_done_half(rd_done_tile[0]),
    .rd_done_chunk(rd_done_chunk),
    .rd_done_err(rd_done_err),
    .wr_cmd_valid(ntt_wr_valid),
    .wr_cmd_ready(wr_cmd_ready),
    .wr_cmd_tile(ntt_wr_tile),
    .wr_cmd_chunk(ntt_wr_chunk),
    .wr_cmd_half(ntt_wr_half),
    .wr_cmd_slot(ntt_wr_slot),
    .wr_done_valid(wr_done_valid & ~pass_xpose),
    .wr_done_tile(wr_done_tile),
    .wr_done_chunk(wr_done_chunk),
    .rd_idle(rd_idle),
    .wr_idle(wr_idle),
    .ag_cmd_valid(ag_cmd_valid),
    .ag_cmd_ready(ag_cmd_ready),
    .ag_cmd_half(ag_cmd_half),
    .ag_cmd_stage(ag_cmd_stage),
    .ag_cmd_count(ag_cmd_count),
    .ag_cmd_slot(ag_cmd_slot),
    .ag_cmd_fix_mask(ag_cmd_fix_mask),
    .ag_cmd_fix_word(ag_cmd_fix_word),
    .ag_flush(ag_flush),
    .ag_pe_valid(ag_pe_valid),
    .fm_req(fm_req),
    .fm_grant(fm_grant),
    .dm_req(dm_req),
    .dm_grant(dm_grant),
    .pe_issue_valid(pe_issue_valid),
    .pe_issue_tag(pe_issue_tag),
    .fm_tag(fm_tag),
    .dm_tag(dm_tag),
    .pe_out_valid(pe_out_valid),
    .pe_out_tag(pe_out_tag),
    .end_valid(end_valid),
    .end_ready(end_ready),
    .end_status(end_status),
    .busy(busy),
    .job_running(state == ST_RUN || state == ST_REWIND),
    .pass_xpose(pass_xpose),
    .rb_tile_valid(rb_tile_valid),
    .rb_tile_slot(rb_tile_slot),
    .rb_tile_index(rb_tile_index),
    .rb_commit_valid(rb_commit_valid),
    .rb_commit_slot(rb_commit_slot),
    .rb_replay_valid(rb_replay_valid),
    .rb_replay_slot(rb_replay_slot)
);
