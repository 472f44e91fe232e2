module tb_seq_pass;

  `include "cpn_defs.vh"

  localparam int WATCHDOG = 400000;
  localparam string TB_NAME = "tb_seq_pass";
  localparam int ERROR_LIMIT = 0;

  `include "tb_common.svh"

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("tb_seq_pass: watchdog expired");
    $finish;
  end

  // PASS ORDER PORTS
  logic po_clear = 0, po_begin = 0, po_advance = 0;
  logic [4:0] po_begin_log_n = 0;
  logic job_dir = 0, job_coset = 0, job_order = 0;
  logic [4:0] job_log_n = 0;
  logic [47:0] job_src = 48'h1000, job_scr = 48'h2000, job_dst = 48'h3000;
  wire pass_start, pass_src_tiled, pass_drain_mult, pass_last, pass_xpose;
  wire [3:0] pass_kind;
  wire [47:0] pass_src, pass_dst;
  wire [4:0] pass_log_cols, pass_log_rows;
  wire [1:0] pass_dst_mode, pass_fill_mult;

  cpn_seq_pass u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .clear(po_clear),
      .job_begin(po_begin),
      .job_begin_log_n(po_begin_log_n),
      .job_resume(1'b0),
      .job_resume_pass(4'd0),
      .job_resume_tile(32'd0),
      .job_resume_keep(1'b0),
      .advance(po_advance),
      .job_dir(job_dir),
      .job_coset(job_coset),
      .job_order(job_order),
      .job_log_n(job_log_n),
      .job_src(job_src),
      .job_scr(job_scr),
      .job_dst(job_dst),
      .pass_start(pass_start),
      .pass_kind(pass_kind),
      .pass_first_tile(),
      .pass_first_keep(),
      .pass_src(pass_src),
      .pass_dst(pass_dst),
      .pass_log_cols(pass_log_cols),
      .pass_log_rows(pass_log_rows),
      .pass_src_tiled(pass_src_tiled),
      .pass_dst_mode(pass_dst_mode),
      .pass_fill_mult(pass_fill_mult),
      .pass_drain_mult(pass_drain_mult),
      .pass_last(pass_last),
      .pass_xpose(pass_xpose)
  );

  // TRANSPOSE LOOP PORTS
  logic xp_clear = 0, xp_start = 0, xp_run = 0, xp_rewind = 0;
  logic [4:0] xp_log_cols = 9, xp_log_rows = 8;
  logic [15:0] xp_rewind_tile = 0;
  wire xp_finished, xp_quiet;
  wire [31:0] xp_oldest;
  wire rd_cmd_valid, rd_cmd_half, wr_cmd_valid, wr_cmd_half;
  logic rd_cmd_ready = 0, wr_cmd_ready = 0;
  wire [15:0] rd_cmd_tile, wr_cmd_tile;
  wire [3:0] rd_cmd_chunk, wr_cmd_chunk;
  wire [1:0] rd_cmd_slot, wr_cmd_slot;
  logic rd_done_valid = 0, wr_done_valid = 0;
  logic [15:0] rd_done_tile = 0;
  logic [ 2:0] rd_done_chunk = 0;
  wire xm_start, xm_half;
  logic xm_busy = 0, xm_done = 0;
  wire open_valid, open_half, open_keep, close_valid, rb_tile_valid;
  wire [1:0] open_slot, close_slot, rb_tile_slot;
  wire [31:0] rb_tile_index;
  wire [81:0] loop_state;
  logic res_valid = 0, res_pass = 0, res_restage = 0;
  logic [1:0] res_slot = 0;
  logic [15:0] res_flags = 0;
  logic rb_job_start = 0;

  // RETRY BUFFER INPUTS
  wire [ 3:0] rb_retry_limit = 4'd3;
  wire [15:0] rb_job_tag = 16'h5A5A;
  wire [31:0] rb_job_index = 32'd0;
  wire [ 3:0] rb_tile_pass = CPN_PASS_T0;
  wire rb_tile_half = 1'b0;
  wire rb_rd_done_valid = 1'b0;
  wire [2:0] rb_rd_done_kind = 3'd0;
  wire [1:0] rb_rd_done_slot = 2'd0;
  wire rb_rd_done_err = 1'b0;
  wire rb_fill_cmd_valid = 1'b0;
  wire [1:0] rb_fill_cmd_slot = 2'd0;
  wire rb_drain_cmd_valid = wr_cmd_valid & wr_cmd_ready;
  wire [1:0] rb_drain_cmd_slot = wr_cmd_slot;

  `include "tb_rb.svh"

  cpn_seq_pass_xpose u_xpose (
      .clk(clk),
      .rst_n(rst_n),
      .clear(xp_clear),
      .start(xp_start),
      .start_tile(16'd0),
      .start_keep(1'b0),
      .log_cols(xp_log_cols),
      .log_rows(xp_log_rows),
      .drain_mult(1'b0),
      .run(xp_run),
      .rewind(xp_rewind),
      .rewind_tile(xp_rewind_tile),
      .finished(xp_finished),
      .quiet(xp_quiet),
      .oldest_tile(xp_oldest),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_factor(),
      .rd_cmd_tile(rd_cmd_tile),
      .rd_cmd_chunk(rd_cmd_chunk),
      .rd_cmd_half(rd_cmd_half),
      .rd_cmd_slot(rd_cmd_slot),
      .rd_done_valid(rd_done_valid),
      .rd_done_tile(rd_done_tile),
      .rd_done_chunk(rd_done_chunk),
      .wr_cmd_valid(wr_cmd_valid),
      .wr_cmd_ready(wr_cmd_ready),
      .wr_cmd_tile(wr_cmd_tile),
      .wr_cmd_chunk(wr_cmd_chunk),
      .wr_cmd_half(wr_cmd_half),
      .wr_cmd_slot(wr_cmd_slot),
      .wr_done_valid(wr_done_valid),
      .xm_start(xm_start),
      .xm_half(xm_half),
      .xm_busy(xm_busy),
      .xm_done(xm_done),
      .chk_open_valid(open_valid),
      .chk_open_slot(open_slot),
      .chk_open_half(open_half),
      .chk_open_keep(open_keep),
      .chk_close_valid(close_valid),
      .chk_close_slot(close_slot),
      .rb_tile_valid(rb_tile_valid),
      .rb_tile_slot(rb_tile_slot),
      .rb_tile_index(rb_tile_index),
      .rb_commit_valid(commit_valid),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_restage(res_restage),
      .loop_state(loop_state)
  );

  // PASS ORDER
  function automatic int unsigned ceil_half(int unsigned value);
    return (value + 1) / 2;
  endfunction

  task automatic check_job(int log_n, bit dir, bit coset, bit order);
    logic [3:0] kinds[$];
    logic [47:0] expect_src;
    logic [47:0] expect_dst;
    int n1;
    int n2;
    job_dir = dir;
    job_coset = coset;
    job_order = order;
    po_begin_log_n = 5'(log_n);
    @(negedge clk);
    po_begin  = 1;
    job_log_n = 5'(log_n);
    @(negedge clk);
    po_begin = 0;
    n1 = ceil_half(log_n);
    n2 = log_n / 2;
    if (log_n <= 14) kinds = '{CPN_PASS_NTT};
    else if (order) kinds = '{CPN_PASS_T0, CPN_PASS_S1, CPN_PASS_S2, CPN_PASS_S3};
    else kinds = '{CPN_PASS_T0, CPN_PASS_S1, CPN_PASS_S2, CPN_PASS_S3, CPN_PASS_T3};
    expect_src = job_src;
    foreach (kinds[i]) begin
      logic [1:0] fill;
      logic [1:0] mode;
      logic drain;
      int cols;
      int rows;
      if (!pass_start) fail($sformatf("L %0d pass %0d: no pass_start", log_n, i));
      if (pass_kind != kinds[i])
        fail($sformatf("L %0d pass %0d: kind %0d, expected %0d", log_n, i, pass_kind, kinds[i]));
      // natural output ends on the destination, bit-reversed output one pass earlier
      expect_dst = ((i % 2 == 0) != order || kinds[i] == CPN_PASS_NTT) ? job_dst : job_scr;
      if (pass_src != expect_src || pass_dst != expect_dst)
        fail($sformatf(
             "L %0d order %0d pass %0d: src %h dst %h, expected %h %h",
             log_n,
             order,
             i,
             pass_src,
             pass_dst,
             expect_src,
             expect_dst
             ));
      case (kinds[i])
        CPN_PASS_NTT: begin
          cols = log_n;
          rows = 0;
        end
        CPN_PASS_S1, CPN_PASS_S2: begin
          cols = n2;
          rows = n1;
        end
        default: begin
          cols = n1;
          rows = n2;
        end
      endcase
      if (pass_log_cols != 5'(cols) || pass_log_rows != 5'(rows))
        fail($sformatf(
             "L %0d pass %0d: shape %0d x %0d, expected %0d x %0d",
             log_n,
             i,
             pass_log_rows,
             pass_log_cols,
             rows,
             cols
             ));
      if (pass_src_tiled != !(kinds[i] == CPN_PASS_NTT || kinds[i] == CPN_PASS_T0))
        fail($sformatf("L %0d pass %0d: source layout", log_n, i));
      mode = CPN_DST_TILED;
      if (kinds[i] == CPN_PASS_NTT || kinds[i] == CPN_PASS_T3) mode = CPN_DST_LINEAR;
      if (kinds[i] == CPN_PASS_S3 && order) mode = CPN_DST_BITREV_ROWS;
      if (pass_dst_mode != mode)
        fail($sformatf("L %0d pass %0d: destination layout %0d", log_n, i, pass_dst_mode));
      fill = CPN_MULT_NONE;
      if (kinds[i] == CPN_PASS_NTT || kinds[i] == CPN_PASS_T0)
        fill = dir ? CPN_MULT_NINV : coset ? CPN_MULT_COSET : CPN_MULT_NONE;
      if (kinds[i] == CPN_PASS_S2) fill = CPN_MULT_STEP2;
      drain = dir && coset && (kinds[i] == CPN_PASS_NTT || kinds[i] == CPN_PASS_T3 ||
                               (kinds[i] == CPN_PASS_S3 && order));
      if (pass_fill_mult != fill || pass_drain_mult != drain)
        fail($sformatf(
             "L %0d dir %0d coset %0d pass %0d: multiplies %0d %0d",
             log_n,
             dir,
             coset,
             i,
             pass_fill_mult,
             pass_drain_mult
             ));
      if (pass_last != (i == kinds.size() - 1))
        fail($sformatf("L %0d pass %0d: last flag", log_n, i));
      expect_src = pass_dst;
      repeat (1 + $urandom_range(0, 3)) @(negedge clk);
      if (pass_start) fail("pass_start longer than a cycle");
      if (i != kinds.size() - 1) begin
        po_advance = 1;
        @(negedge clk);
        po_advance = 0;
      end
    end
    po_clear = 1;
    @(negedge clk);
    po_clear = 0;
  endtask

  // READ AND WRITE RESPONDERS
  int staged_chunks[int];  // staging chunks answered per tile, all attempts
  int stage_starts[int];
  int moves[int];
  int commits = 0;
  int reopen_keep[int];
  bit [7:0] chunks_asked[int];  // staging chunks of the current attempt
  bit slow_reads = 0;  // staging commands taken one cycle in 32
  bit half_ready[2];
  int half_tile[2];
  int half_count[2];
  typedef struct {
    int tile;
    int chunk;
    int due;
  } done_t;
  done_t rd_queue[$];
  done_t wr_queue[$];
  int moving_tile = -1;

  always @(posedge clk) begin
    rd_cmd_ready  <= slow_reads ? ($urandom_range(0, 31) == 0) : ($urandom_range(0, 3) != 0);
    wr_cmd_ready  <= ($urandom_range(0, 3) != 0);
    rd_done_valid <= 1'b0;
    wr_done_valid <= 1'b0;
    if (rd_cmd_valid && rd_cmd_ready) begin
      int t;
      t = int'(rd_cmd_tile);
      if (rd_cmd_chunk == 0) begin
        stage_starts[t] = stage_starts.exists(t) ? stage_starts[t] + 1 : 1;
        if (t >= commits + 2)
          fail($sformatf("tile %0d staged before tile %0d committed", t, t - 2));
        half_ready[rd_cmd_half] = 0;
        half_tile[rd_cmd_half]  = t;
        half_count[rd_cmd_half] = 0;
        chunks_asked[t] = 8'd0;
      end
      if (!chunks_asked.exists(t) || half_tile[rd_cmd_half] != t)
        fail($sformatf("tile %0d staged from chunk %0d without its chunk 0", t, rd_cmd_chunk));
      else if (chunks_asked[t][rd_cmd_chunk[2:0]])
        fail($sformatf("chunk %0d of tile %0d asked twice in one staging", rd_cmd_chunk, t));
      else chunks_asked[t][rd_cmd_chunk[2:0]] = 1'b1;
      if (rd_cmd_half != rd_cmd_tile[0] || rd_cmd_slot != rd_cmd_tile[1:0])
        fail($sformatf("tile %0d staged into half %0d slot %0d", t, rd_cmd_half, rd_cmd_slot));
      rd_queue.push_back('{t, int'(rd_cmd_chunk), cycle + $urandom_range(5, 40)});
    end
    if (rd_queue.size() > 0 && rd_queue[0].due <= cycle) begin
      done_t done;
      done = rd_queue.pop_front();
      rd_done_valid <= 1'b1;
      rd_done_tile  <= 16'(done.tile);
      rd_done_chunk <= 3'(done.chunk);
      staged_chunks[done.tile] = staged_chunks.exists(done.tile) ? staged_chunks[done.tile] + 1 : 1;
      half_count[done.tile%2]++;
      if (half_count[done.tile%2] == 8) half_ready[done.tile%2] = 1;
    end
    if (wr_cmd_valid && wr_cmd_ready) begin
      if (int'(wr_cmd_tile) != moving_tile)
        fail($sformatf("drain of tile %0d while tbuf holds tile %0d", wr_cmd_tile, moving_tile));
      wr_queue.push_back('{int'(wr_cmd_tile), int'(wr_cmd_chunk), cycle + $urandom_range(10, 60)});
    end
    if (wr_queue.size() > 0 && wr_queue[0].due <= cycle) begin
      void'(wr_queue.pop_front());
      wr_done_valid <= 1'b1;
    end
  end

  // MOVE
  bit flush_move = 0;  // the move ends early without its done, as cpn_agen does on a flush
  // A tile listed in early_once is replayed during its first move, before any
  // verdict, as an early error report would do.
  int early_once[int];
  bit early_pending = 0;
  logic [1:0] early_slot;
  always @(posedge clk) begin
    xm_done <= 1'b0;
    if (xm_start) begin
      int t;
      t = half_tile[xm_half];
      if (!half_ready[xm_half])
        fail($sformatf("move of half %0d before its staging is answered", xm_half));
      if (t != commits)
        fail($sformatf("move of tile %0d while tile %0d is the oldest", t, commits));
      if (xm_busy) fail("move started while another runs");
      moving_tile = t;
      moves[t] = moves.exists(t) ? moves[t] + 1 : 1;
      if (early_once.exists(t) && moves[t] == 1) begin
        early_pending = 1;
        early_slot = 2'(t);
      end
      xm_busy <= 1'b1;
      fork
        begin
          int length;
          length = $urandom_range(20, 60);
          for (int k = 0; k < length && !flush_move; k++) @(posedge clk);
          if (flush_move) repeat ($urandom_range(1, 8)) @(posedge clk);
          xm_busy <= 1'b0;
          xm_done <= !flush_move;
        end
      join_none
    end
  end

  // VERDICTS
  // A tile listed in fail_once fails its first attempt, restaging when the value is 1.
  int fail_once[int];
  int attempts [int];
  int open_tile[4];
  always @(posedge clk) begin
    if (open_valid) begin
      open_tile[open_slot] = int'(rb_tile_index);
      if (open_keep)
        reopen_keep[rb_tile_index] = reopen_keep.exists(rb_tile_index) ? reopen_keep[rb_tile_index] + 1 : 1;
    end
    if (commit_valid) commits++;
  end

  always @(posedge clk) begin
    if (close_valid) begin
      int t;
      logic [1:0] slot;
      bit bad;
      bit again;
      slot = close_slot;
      t = open_tile[slot];
      attempts[t] = attempts.exists(t) ? attempts[t] + 1 : 1;
      bad = fail_once.exists(t) && attempts[t] == 1;
      again = bad && fail_once[t] == 1;
      fork
        begin
          repeat ($urandom_range(3, 12)) @(posedge clk);
          res_valid <= 1'b1;
          res_slot <= slot;
          res_pass <= !bad;
          res_flags <= bad ? 16'(1 << CPN_EF_XPOSE_CHECK) : 16'd0;
          res_restage <= again;
          @(posedge clk);
          res_valid <= 1'b0;
        end
      join_none
    end
  end

  // JOB CONTROL STAND-IN
  bit rewinding = 0;
  logic [1:0] rewind_slot;
  int part_staged = 0;  // rewinds that met a younger tile part staged
  int restarted[int];  // times a tile was staged over because an older tile restaged
  always @(posedge clk) begin
    if (xp_rewind && u_xpose.stage_active && u_xpose.stage_tile != xp_rewind_tile) part_staged++;
    if (xp_rewind && !u_xpose.rewind_keep && (u_xpose.stage_tile > xp_rewind_tile + 16'd1 ||
        (u_xpose.stage_tile == xp_rewind_tile + 16'd1 && u_xpose.stage_active)))
      restarted[int'(xp_rewind_tile)+1] = restarted.exists(int'(xp_rewind_tile) + 1) ?
          restarted[int'(xp_rewind_tile)+1] + 1 : 1;
    xp_rewind <= 1'b0;
    if (replay_valid) begin
      rewinding <= 1'b1;
      rewind_slot <= replay_slot;
      xp_run <= 1'b0;
    end else if (early_pending && !rewinding) begin
      early_pending = 0;
      rewinding <= 1'b1;
      rewind_slot <= early_slot;
      xp_run <= 1'b0;
      flush_move = 1;
    end else if (rewinding && xp_quiet && rd_queue.size() == 0 && wr_queue.size() == 0 && !xm_busy) begin
      rewinding <= 1'b0;
      xp_rewind <= 1'b1;
      xp_rewind_tile <= 16'(xp_oldest) + 16'(2'(rewind_slot - xp_oldest[1:0]));
      xp_run <= 1'b1;
      flush_move = 0;
    end
  end

  task automatic begin_pass(int log_cols, int log_rows);
    staged_chunks.delete();
    stage_starts.delete();
    moves.delete();
    attempts.delete();
    reopen_keep.delete();
    chunks_asked.delete();
    restarted.delete();
    commits = 0;
    xp_log_cols = 5'(log_cols);
    xp_log_rows = 5'(log_rows);
    @(negedge clk);
    rb_job_start = 1;
    xp_start = 1;
    @(negedge clk);
    rb_job_start = 0;
    xp_start = 0;
    xp_run = 1;
  endtask

  task automatic run_pass(int log_cols, int log_rows);
    int tiles;
    tiles = 1 << (log_cols + log_rows - 14);
    begin_pass(log_cols, log_rows);
    while (!xp_finished) @(negedge clk);
    xp_run = 0;
    repeat (80) @(negedge clk);
    if (commits != tiles) fail($sformatf("%0d commits, expected %0d", commits, tiles));
    for (int t = 0; t < tiles; t++) begin
      int stages;
      int move_count;
      int extra;
      stages = stage_starts.exists(t) ? stage_starts[t] : 0;
      move_count = moves.exists(t) ? moves[t] : 0;
      extra = restarted.exists(t) ? restarted[t] : 0;
      if (early_once.exists(t)) begin
        if (stages != 2 + extra || move_count != 2)
          fail($sformatf("tile %0d replayed in its move staged %0d and moved %0d times", t, stages,
                         move_count));
      end else if (fail_once.exists(t)) begin
        if (stages != 1 + fail_once[t] + extra)
          fail($sformatf("failed tile %0d staged %0d times", t, stages));
        if (move_count != 2) fail($sformatf("failed tile %0d moved %0d times", t, move_count));
        if (fail_once[t] == 0 && !reopen_keep.exists(t))
          fail($sformatf("tile %0d not reopened for a move", t));
      end else if (move_count != 1 || stages != 1 + extra) begin
        fail($sformatf("tile %0d staged %0d times and moved %0d times", t, stages, move_count));
      end
      // A staging that was started over answered only the chunks it had sent.
      if (!staged_chunks.exists(t) || staged_chunks[t] > 8 * stages ||
          staged_chunks[t] < 8 * (stages - extra))
        fail($sformatf("tile %0d staged %0d times with %0d chunks answered", t, stages,
                       staged_chunks.exists(t) ? staged_chunks[t] : 0));
    end
    if (fail_valid) fail("the pass failed");
    xp_clear = 1;
    @(negedge clk);
    xp_clear = 0;
  endtask

  // A stop in the middle of a move must let the loop go quiet within a few
  // cycles of the move's end, with no drain of the cut tile.
  task automatic stop_in_move();
    int stop_cycle;
    begin_pass(8, 7);
    while (!xm_busy) @(negedge clk);
    repeat ($urandom_range(2, 15)) @(negedge clk);
    xp_run = 0;
    flush_move = 1;
    stop_cycle = cycle;
    while (!xp_quiet && cycle - stop_cycle < 40) @(negedge clk);
    if (!xp_quiet) fail("the transpose loop still busy 40 cycles after a stop in a move");
    if (wr_cmd_valid) fail("drain command after a stopped move");
    while (rd_queue.size() != 0 || wr_queue.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    flush_move = 0;
    xp_clear = 1;
    @(negedge clk);
    xp_clear = 0;
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1;
    repeat (2) @(negedge clk);

    // every size and kind
    for (int log_n = 5; log_n <= 28; log_n++) begin
      for (int kind = 0; kind < 8; kind++) check_job(log_n, kind[0], kind[1], kind[2]);
    end

    // transpose tiles without faults, at 2 and 8 tiles
    run_pass(8, 7);
    run_pass(9, 8);

    // a re-move, a restage and a re-move of the last tile
    fail_once[1] = 0;
    fail_once[4] = 1;
    fail_once[7] = 0;
    run_pass(9, 8);

    // The same with slow staging, so that the younger tile is part staged at
    // each rewind. It keeps its chunks through a re-move and starts over
    // after a restage.
    fail_once.delete();
    fail_once[0] = 1;
    fail_once[2] = 0;
    fail_once[3] = 1;
    fail_once[6] = 1;
    slow_reads = 1;
    part_staged = 0;
    run_pass(9, 8);
    slow_reads = 0;
    if (part_staged == 0) fail("no rewind met a younger tile part staged");

    // a stop during a move, then a clean pass
    fail_once.delete();
    stop_in_move();
    run_pass(8, 7);

    // Replays during a move, before the verdict, stage the tile again. One
    // meets the younger tile part staged.
    early_once[0] = 1;
    early_once[5] = 1;
    slow_reads = 1;
    run_pass(9, 8);
    slow_reads = 0;
    early_once.delete();

    repeat (10) @(negedge clk);
    if (errors == 0) $display("PASS");
    else $error("tb_seq_pass: %0d errors", errors);
    $finish;
  end

endmodule
