// Unit testbench of the address generators and the transpose schedule.
module tb_agen;

  `include "cpn_defs.vh"

  localparam integer LANES = 16;
  localparam integer LOG_TILE = 14;
  localparam integer TILE = 1 << LOG_TILE;
  localparam integer WORDS = TILE / 2;
  localparam integer CW = LOG_TILE - 1;
  localparam integer RAW_MARGIN = CPN_CB_WB_LAT;  // second result to a read that sees it
  localparam integer WATCHDOG = 2_000_000;

  // CLOCK AND RESET
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #5 clk = ~clk;

  integer cycle = 0;  // cycles since reset release, even cycles read
  always @(posedge clk) begin
    if (rst_n) cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  // DUT
  reg                 cmd_valid = 1'b0;
  wire                cmd_ready;
  reg                 cmd_half = 1'b0;
  reg  [         3:0] cmd_stage = 4'd0;
  reg  [         4:0] cmd_log_n = 5'd0;
  reg  [  LOG_TILE:0] cmd_count = '0;
  reg  [         1:0] cmd_slot = 2'd0;
  reg  [      CW-1:0] cmd_fix_mask = '0;
  reg  [      CW-1:0] cmd_fix_word = '0;
  reg                 hold = 1'b0;
  reg                 flush = 1'b0;
  wire                done;
  wire [         1:0] wb_busy;
  wire                wb_valid;
  wire [        47:0] wb_tag;
  wire                cr_valid;
  wire                cr_half;
  wire [      CW-1:0] cr_word;
  wire [         3:0] cr_shift;
  wire [         2:0] cr_span;
  wire [         4:0] cr_step;
  wire [        31:0] cr_mask;
  wire                tr_valid;
  wire [LANES*14-1:0] tr_entry;
  wire                pe_valid;
  wire [   LANES-1:0] pe_lane_en;
  wire [        47:0] pe_tag;

  cpn_agen #(
      .LANES(LANES),
      .LOG_TILE(LOG_TILE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_valid),
      .cmd_ready(cmd_ready),
      .cmd_half(cmd_half),
      .cmd_stage(cmd_stage),
      .cmd_log_n(cmd_log_n),
      .cmd_count(cmd_count),
      .cmd_slot(cmd_slot),
      .cmd_fix_mask(cmd_fix_mask),
      .cmd_fix_word(cmd_fix_word),
      .hold(hold),
      .flush(flush),
      .done(done),
      .wb_busy(wb_busy),
      .wb_valid(wb_valid),
      .wb_tag(wb_tag),
      .cr_valid(cr_valid),
      .cr_half(cr_half),
      .cr_word(cr_word),
      .cr_shift(cr_shift),
      .cr_span(cr_span),
      .cr_step(cr_step),
      .cr_mask(cr_mask),
      .tr_valid(tr_valid),
      .tr_entry(tr_entry),
      .pe_valid(pe_valid),
      .pe_lane_en(pe_lane_en),
      .pe_tag(pe_tag),
      .xm_start(1'b0),
      .xm_half(1'b0),
      .xm_busy(),
      .xm_done(),
      .xc_valid(),
      .xc_ready(1'b0),
      .xc_half(),
      .xc_last(),
      .xc_pos(),
      .xc_entry(),
      .xw_valid(1'b0),
      .xw_last(1'b0)
  );

  // LANE PIPELINE MODEL
  // The issue register of the lane arbiter comes first, so a compute offered
  // by cpn_agen leaves the lanes CPN_PE_LAT + 1 cycles later.
  localparam integer PIPE = CPN_PE_LAT + 1;
  localparam integer TW_LEAD = CPN_TB_RD_LAT - 1;  // twiddle read to compute offer
  reg            pipe_valid[0:PIPE-1];
  reg     [47:0] pipe_tag  [0:PIPE-1];
  reg     [15:0] pipe_en   [0:PIPE-1];
  integer        p;
  initial begin
    for (p = 0; p < PIPE; p = p + 1) begin
      pipe_valid[p] = 1'b0;
      pipe_tag[p]   = '0;
      pipe_en[p]    = '0;
    end
  end
  always @(posedge clk) begin
    for (p = PIPE - 1; p > 0; p = p - 1) begin
      pipe_valid[p] <= pipe_valid[p-1];
      pipe_tag[p]   <= pipe_tag[p-1];
      pipe_en[p]    <= pipe_en[p-1];
    end
    pipe_valid[0] <= pe_valid;
    pipe_tag[0]   <= pe_tag;
    pipe_en[0]    <= pe_lane_en;
  end
  assign wb_valid = pipe_valid[PIPE-1];
  assign wb_tag   = pipe_tag[PIPE-1];
  wire [15:0] wb_en = pipe_en[PIPE-1];

  // REFERENCE MODEL
  // Expected stage geometry, written from the bit sets of each stage group.
  function automatic integer model_shift(input integer stage);
    if (stage <= 4) return 8;
    if (stage == 5) return 7;
    if (stage <= 7) return (13 - stage) - 5;
    return 0;
  endfunction

  function automatic integer model_span(input integer stage);
    integer s;
    s = 13 - stage;
    if (s == 0) return 0;
    return s - model_shift(stage);
  endfunction

  // Position of a 6-bit rotated index: the top bit goes back to the span bit.
  function automatic integer model_pos(input integer word, input integer shift, input integer span,
                                       input integer rotated);
    integer local_index;
    integer j;
    integer src;
    integer pos;
    local_index = 0;
    src = 0;
    for (j = 0; j < 6; j = j + 1) begin
      if (j == span) begin
        local_index = local_index | (((rotated >> 5) & 1) << j);
      end else begin
        local_index = local_index | (((rotated >> src) & 1) << j);
        src = src + 1;
      end
    end
    pos = 2 * word + (local_index & 1);
    for (j = 1; j < 6; j = j + 1) begin
      pos = pos | (((local_index >> j) & 1) << (shift + j));
    end
    return pos;
  endfunction

  // CBUF MODEL: writer step and write time of each word
  integer written_step[0:1][0:WORDS-1];
  integer written_time[0:1][0:WORDS-1];

  task automatic fill_half(input integer half);
    integer w;
    for (w = 0; w < WORDS; w = w + 1) begin
      written_step[half][w] = CPN_STEP_FILL;
      written_time[half][w] = -1000;
    end
  endtask

  // COMMANDS UNDER TEST
  localparam integer MAXCMD = 4096;
  integer cmd_total = 0;  // commands accepted
  integer cmd_l[0:MAXCMD-1];
  integer cmd_r[0:MAXCMD-1];
  integer cmd_c[0:MAXCMD-1];
  integer cmd_h[0:MAXCMD-1];
  integer cmd_s[0:MAXCMD-1];
  integer cmd_fm[0:MAXCMD-1];
  integer cmd_fw[0:MAXCMD-1];
  integer cmd_flushed[0:MAXCMD-1];
  integer cmd_dcs[0:MAXCMD-1];  // double-cycles read
  integer cmd_out[0:MAXCMD-1];  // second lane cycles written back
  integer cmd_issued_out[0:MAXCMD-1];  // second lane cycles issued
  integer cmd_done[0:MAXCMD-1];  // all reads issued
  integer issue_head = 0;  // command whose reads are being issued
  integer lane_head = 0;  // command whose lane cycles are arriving

  integer errors = 0;
  localparam integer ERROR_LIMIT = 10;
  integer seen_cmd[0:TILE-1];  // butterfly u position marked by command id

  // Expected lane cycles, in issue order.
  localparam integer QSIZE = 256;
  integer q_time[0:QSIZE-1];
  integer q_cmd[0:QSIZE-1];
  integer q_word[0:QSIZE-1];
  integer q_mask[0:QSIZE-1];
  integer q_wr = 0;
  integer q_rd = 0;

  // Twiddle reads by cycle.
  integer tr_at[0:255];
  reg [LANES*14-1:0] tr_data[0:255];

  integer last_read = -100;
  integer accepted = 0;  // command handshakes
  integer arm_first = 0;
  integer first_read = -1;
  reg held_before = 1'b0;  // hold or flush in the cycle before, when a read is decided

  always @(posedge clk) held_before <= hold || flush;

  // MONITOR
  always @(posedge clk) begin
    integer id;
    integer k;
    integer w;
    integer live_words;
    integer l;
    integer b;
    integer u;
    integer v;
    integer s;
    integer e;
    integer e2;
    integer entry_model;
    integer exp_step;
    integer second;
    integer dc_time;
    integer m;
    if (rst_n) begin
      if (cmd_valid && cmd_ready) accepted = accepted + 1;
      if (cr_valid && arm_first) begin
        first_read = cycle;
        arm_first  = 0;
      end
      tr_at[cycle%256]   = tr_valid ? cycle : -1;
      tr_data[cycle%256] = tr_entry;

      // compute reads
      if (cr_valid) begin
        if (cycle % 2 != 0) begin
          $error("read on odd cycle %0d", cycle);
          errors = errors + 1;
        end
        if (held_before) begin
          $error("read after a hold or flush at cycle %0d", cycle);
          errors = errors + 1;
        end
        id = issue_head;
        if (id >= cmd_total) begin
          $error("read with no command at cycle %0d", cycle);
          errors = errors + 1;
        end else begin
          s = 13 - cmd_r[id];
          if (cr_half !== cmd_h[id][0] || cr_shift != model_shift(
                  cmd_r[id]
              ) || cr_span != model_span(
                  cmd_r[id]
              )) begin
            $error("command %0d read fields half %0d shift %0d span %0d", id, cr_half, cr_shift,
                   cr_span);
            errors = errors + 1;
          end
          exp_step = (cmd_r[id] == 14 - cmd_l[id]) ? CPN_STEP_FILL : cmd_r[id] - 1;
          if (cr_step != exp_step) begin
            $error("command %0d read step %0d, expected %0d", id, cr_step, exp_step);
            errors = errors + 1;
          end
          if ((cr_word & (31 << cr_shift)) != 0 ||
              (cr_word & cmd_fm[id]) != (cmd_fw[id] & cmd_fm[id])) begin
            $error("command %0d base word %0h outside its set", id, cr_word);
            errors = errors + 1;
          end
          live_words = 0;
          for (k = 0; k < 32; k = k + 1) begin
            w = cr_word | (k << cr_shift);
            if (cr_mask[k] != (2 * w < cmd_c[id])) begin
              $error("command %0d word %0h mask bit %0d wrong", id, w, k);
              errors = errors + 1;
            end
            if (2 * w < cmd_c[id]) begin
              live_words = live_words + 1;
              if (written_step[cmd_h[id]][w] != exp_step) begin
                $error("command %0d reads word %0h written by step %0d, expected %0d", id, w,
                       written_step[cmd_h[id]][w], exp_step);
                errors = errors + 1;
              end
              if (cycle - written_time[cmd_h[id]][w] < RAW_MARGIN) begin
                $error("command %0d reads word %0h %0d cycles after its write-back", id, w,
                       cycle - written_time[cmd_h[id]][w]);
                errors = errors + 1;
              end
            end
          end
          if (live_words == 0) begin
            $error("command %0d issued a dead double-cycle", id);
            errors = errors + 1;
          end
          cmd_dcs[id] = cmd_dcs[id] + 1;
          q_time[q_wr%QSIZE] = cycle;
          q_cmd[q_wr%QSIZE] = id;
          q_word[q_wr%QSIZE] = cr_word;
          q_mask[q_wr%QSIZE] = cr_mask;
          q_wr = q_wr + 1;
        end
        last_read = cycle;
      end
      if (done) begin
        if (!cr_valid) begin
          $error("done without a read at cycle %0d", cycle);
          errors = errors + 1;
        end
        cmd_done[issue_head] = 1;
        issue_head = issue_head + 1;
      end

      // lane issue
      if (pe_valid) begin
        second = pe_tag[CPN_PT_SECOND];
        dc_time = q_time[q_rd%QSIZE];
        id = q_cmd[q_rd%QSIZE];
        if (q_rd >= q_wr || cycle != dc_time + CPN_CB_RD_LAT - 1 + second) begin
          $error("lane cycle %0d at %0d does not follow its read", second, cycle);
          errors = errors + 1;
        end
        s = 13 - cmd_r[id];
        if (pe_tag[CPN_PT_DEST_LSB+:2] != CPN_DEST_CBUF || pe_tag[CPN_PT_HALF] != cmd_h[id][0] ||
            pe_tag[CPN_PT_WORD_LSB+:CW] != q_word[q_rd%QSIZE] ||
            pe_tag[CPN_PT_SHIFT_LSB+:4] != model_shift(
                cmd_r[id]
            ) || pe_tag[CPN_PT_SPAN_LSB+:3] != model_span(
                cmd_r[id]
            ) || pe_tag[CPN_PT_STEP_LSB+:5] != cmd_r[id] ||
                pe_tag[CPN_PT_SLOT_LSB+:2] != cmd_s[id] || pe_tag[CPN_PT_AUX_LSB+:17] != 0) begin
          $error("lane tag %h wrong for command %0d", pe_tag, id);
          errors = errors + 1;
        end
        if (tr_at[(cycle-TW_LEAD)%256] != cycle - TW_LEAD) begin
          $error("no twiddle read %0d cycles before lane cycle %0d", TW_LEAD, cycle);
          errors = errors + 1;
        end
        for (l = 0; l < LANES; l = l + 1) begin
          b = second * 16 + l;
          u = model_pos(q_word[q_rd%QSIZE], model_shift(cmd_r[id]), model_span(cmd_r[id]), b);
          v = model_pos(q_word[q_rd%QSIZE], model_shift(cmd_r[id]), model_span(cmd_r[id]), b + 32);
          if (v != u + (1 << s) || ((u >> s) & 1) != 0) begin
            $error("lane %0d pair (%0d, %0d) is not a stage %0d butterfly", l, u, v, cmd_r[id]);
            errors = errors + 1;
          end
          if (pe_lane_en[l] != (u < cmd_c[id])) begin
            $error("lane %0d enable %0d for u %0d, count %0d", l, pe_lane_en[l], u, cmd_c[id]);
            errors = errors + 1;
          end
          if (pe_lane_en[l]) begin
            if (seen_cmd[u] == id) begin
              $error("butterfly at %0d issued twice in command %0d", u, id);
              errors = errors + 1;
            end
            seen_cmd[u] = id;
          end
          entry_model = (u % (1 << cmd_l[id])) >> (s + 1);
          e = tr_data[(cycle-TW_LEAD)%256][l*14+:14];
          if (e != entry_model) begin
            $error("lane %0d twiddle entry %0d, expected %0d (stage %0d, L %0d, u %0d)", l, e,
                   entry_model, cmd_r[id], cmd_l[id], u);
            errors = errors + 1;
          end
          for (m = 0; m < l; m = m + 1) begin
            e2 = tr_data[(cycle-TW_LEAD)%256][m*14+:14];
            if ((e2 % 16) == (e % 16) && e2 != e) begin
              $error("twiddle bank %0d read twice: entries %0d and %0d", e % 16, e, e2);
              errors = errors + 1;
            end
          end
        end
        if (second) begin
          q_rd = q_rd + 1;
          cmd_issued_out[id] = cmd_issued_out[id] + 1;
          if (cmd_done[id] && cmd_issued_out[id] == cmd_dcs[id]) check_cover(id);
        end
      end

      // twiddle reads only ahead of lane cycles
      if (tr_valid) begin
        if (q_rd >= q_wr) begin
          $error("twiddle read with no double-cycle in flight at %0d", cycle);
          errors = errors + 1;
        end
      end

      // write-backs
      if (wb_valid) begin
        id = lane_head;
        for (l = 0; l < LANES; l = l + 1) begin
          b = wb_tag[CPN_PT_SECOND] * 16 + l;
          if (wb_en[l]) begin
            u = model_pos(
              wb_tag[CPN_PT_WORD_LSB+:CW],
              wb_tag[CPN_PT_SHIFT_LSB+:4],
              wb_tag[CPN_PT_SPAN_LSB+:3],
              b
            );
            v = model_pos(
              wb_tag[CPN_PT_WORD_LSB+:CW],
              wb_tag[CPN_PT_SHIFT_LSB+:4],
              wb_tag[CPN_PT_SPAN_LSB+:3],
              b + 32
            );
            written_step[wb_tag[CPN_PT_HALF]][u>>1] = wb_tag[CPN_PT_STEP_LSB+:5];
            written_step[wb_tag[CPN_PT_HALF]][v>>1] = wb_tag[CPN_PT_STEP_LSB+:5];
            written_time[wb_tag[CPN_PT_HALF]][u>>1] = cycle;
            written_time[wb_tag[CPN_PT_HALF]][v>>1] = cycle;
          end
        end
        if (wb_tag[CPN_PT_SECOND]) begin
          cmd_out[id] = cmd_out[id] + 1;
          if (cmd_done[id] && cmd_out[id] == cmd_dcs[id]) lane_head = lane_head + 1;
        end
      end
    end
    if (errors >= ERROR_LIMIT) $fatal(1, "stopped at %0d errors", errors);
  end

  // Every live butterfly of the stage, inside the word set, issued once.
  task automatic check_cover(input integer id);
    integer u;
    integer s;
    integer missing;
    integer expected_dcs;
    s = 13 - cmd_r[id];
    missing = 0;
    if (cmd_flushed[id]) return;
    for (u = 0; u < TILE; u = u + 1) begin
      if (((u >> s) & 1) == 0 && u < cmd_c[id] && (((u >> 1) & cmd_fm[id]) == (cmd_fw[id] & cmd_fm[id]))) begin
        if (seen_cmd[u] != id) missing = missing + 1;
      end
    end
    if (missing != 0) begin
      $error("command %0d (L %0d stage %0d count %0d) missed %0d butterflies", id, cmd_l[id],
             cmd_r[id], cmd_c[id], missing);
      errors = errors + 1;
    end
  endtask

  // STIMULUS
  integer hold_rate = 0;  // percent
  always @(negedge clk) begin
    hold <= ($urandom % 100) < hold_rate;
  end

  task automatic send(input integer half, input integer log_n, input integer stage,
                      input integer count, input integer fix_mask, input integer fix_word);
    integer id;
    id = cmd_total;
    cmd_l[id] = log_n;
    cmd_r[id] = stage;
    cmd_c[id] = count;
    cmd_h[id] = half;
    cmd_s[id] = id % 4;
    cmd_fm[id] = fix_mask;
    cmd_fw[id] = fix_word;
    cmd_flushed[id] = 0;
    cmd_dcs[id] = 0;
    cmd_out[id] = 0;
    cmd_issued_out[id] = 0;
    cmd_done[id] = 0;
    @(negedge clk);
    cmd_valid    <= 1'b1;
    cmd_half     <= half[0];
    cmd_stage    <= stage[3:0];
    cmd_log_n    <= log_n[4:0];
    cmd_count    <= count[LOG_TILE:0];
    cmd_slot     <= id[1:0];
    cmd_fix_mask <= fix_mask[CW-1:0];
    cmd_fix_word <= fix_word[CW-1:0];
    cmd_total = cmd_total + 1;
    @(posedge clk);
    #1;
    while (accepted <= id) begin
      @(posedge clk);
      #1;
    end
    cmd_valid <= 1'b0;
  endtask

  task automatic wait_quiet;
    integer guard;
    guard = 0;
    while ((issue_head < cmd_total || lane_head < cmd_total || wb_busy != 2'b00) && guard < 100000) begin
      @(posedge clk);
      guard = guard + 1;
    end
    if (guard >= 100000) begin
      $error("stuck waiting for commands to finish");
      errors = errors + 1;
    end
    repeat (4) @(posedge clk);
  endtask

  // Double-cycles of a stage: base words with a live word, inside the set.
  function automatic integer model_dcs(input integer stage, input integer count,
                                       input integer fix_mask, input integer fix_word);
    integer w;
    integer n;
    n = 0;
    for (w = 0; w < WORDS; w = w + 1) begin
      if ((w & (31 << model_shift(
              stage
          ))) == 0 && 2 * w < count && (w & fix_mask) == (fix_word & fix_mask))
        n = n + 1;
    end
    return n;
  endfunction

  // One tile network, whole stages, with the read-gap count checked when
  // nothing holds it back.
  task automatic run_network(input integer half, input integer log_n, input integer count);
    integer r;
    integer reads_before;
    integer dcs;
    integer expected;
    fill_half(half);
    reads_before = q_wr;
    expected = 0;
    for (r = 14 - log_n; r < 14; r = r + 1) begin
      send(half, log_n, r, count, 0, 0);
      expected = expected + model_dcs(r, count, 0, 0);
    end
    wait_quiet();
    dcs = q_wr - reads_before;
    if (dcs != expected) begin
      $error("L %0d count %0d: %0d double-cycles, expected %0d", log_n, count, dcs, expected);
      errors = errors + 1;
    end
  endtask

  // Full-rate check: back-to-back reads of a full tile take 2 cycles each.
  integer rate_start;
  integer rate_reads;
  task automatic run_rate(input integer half, input integer log_n);
    integer r;
    integer reads_start;
    fill_half(half);
    reads_start = q_wr;
    arm_first   = 1;
    for (r = 14 - log_n; r < 14; r = r + 1) send(half, log_n, r, TILE, 0, 0);
    wait_quiet();
    rate_start = first_read;
    rate_reads = q_wr - reads_start;
    if (rate_reads != log_n * 256) begin
      $error("L %0d: %0d double-cycles, expected %0d", log_n, rate_reads, log_n * 256);
      errors = errors + 1;
    end
    if (last_read - rate_start != 2 * (rate_reads - 1)) begin
      $error("L %0d: %0d reads took %0d cycles, expected %0d", log_n, rate_reads,
             last_read - rate_start + 2, 2 * rate_reads);
      errors = errors + 1;
    end else begin
      $display("L %0d: %0d stages in %0d cycles", log_n, log_n, last_read - rate_start + 2);
    end
  endtask

  // Fill chunks of a 2^14 row through stages 0 to 5, then drain chunks
  // through stages 8 to 13, with stages 6 and 7 whole.
  task automatic run_chunked(input integer half);
    integer c;
    integer r;
    integer order[0:7];
    fill_half(half);
    order = '{0, 4, 1, 5, 2, 6, 3, 7};
    for (c = 0; c < 8; c = c + 1) begin
      for (r = 0; r < 6; r = r + 1) send(half, 14, r, TILE, 13'h070, c << 4);
    end
    send(half, 14, 6, TILE, 0, 0);
    send(half, 14, 7, TILE, 0, 0);
    for (c = 0; c < 8; c = c + 1) begin
      for (r = 8; r < 14; r = r + 1) send(half, 14, r, TILE, 13'h0E0, order[c] << 5);
    end
    wait_quiet();
  endtask

  // A flush in mid-stage, then a clean network in the other half.
  task automatic run_flush;
    integer id;
    fill_half(0);
    id = cmd_total;
    send(0, 14, 0, TILE, 0, 0);
    repeat (101) @(posedge clk);
    @(negedge clk);
    flush <= 1'b1;
    cmd_flushed[id] = 1;
    @(negedge clk);
    flush <= 1'b0;
    // the flushed command never reports done
    cmd_done[id] = 1;
    issue_head   = issue_head + 1;
    wait_flush_out(id);
    run_network(1, 9, TILE);
  endtask

  task automatic wait_flush_out(input integer id);
    integer guard;
    guard = 0;
    while ((cmd_out[id] != cmd_dcs[id] || wb_busy != 2'b00) && guard < 1000) begin
      @(posedge clk);
      guard = guard + 1;
    end
    if (wb_busy != 2'b00) begin
      $error("write-backs still tracked after a flush");
      errors = errors + 1;
    end
  endtask

  // TRANSPOSE SCHEDULE
  reg x16_start = 1'b0;
  reg x16_ready = 1'b0;
  wire x16_busy;
  wire x16_valid;
  wire x16_last;
  wire [16*4-1:0] x16_src_bank;
  wire [16*10-1:0] x16_src_addr;
  wire [16*4-1:0] x16_dst_bank;
  wire [16*10-1:0] x16_dst_addr;

  cpn_agen_xpose #(
      .LOG_LANES(4),
      .LOG_SIDE (7)
  ) u_x16 (
      .clk(clk),
      .rst_n(rst_n),
      .start(x16_start),
      .stop(1'b0),
      .busy(x16_busy),
      .valid(x16_valid),
      .ready(x16_ready),
      .last(x16_last),
      .src_bank(x16_src_bank),
      .src_addr(x16_src_addr),
      .dst_bank(x16_dst_bank),
      .dst_addr(x16_dst_addr)
  );

  reg x4_start = 1'b0;
  reg x4_ready = 1'b0;
  wire x4_busy;
  wire x4_valid;
  wire x4_last;
  wire [4*2-1:0] x4_src_bank;
  wire [4*12-1:0] x4_src_addr;
  wire [4*2-1:0] x4_dst_bank;
  wire [4*12-1:0] x4_dst_addr;

  cpn_agen_xpose #(
      .LOG_LANES(2),
      .LOG_SIDE (7)
  ) u_x4 (
      .clk(clk),
      .rst_n(rst_n),
      .start(x4_start),
      .stop(1'b0),
      .busy(x4_busy),
      .valid(x4_valid),
      .ready(x4_ready),
      .last(x4_last),
      .src_bank(x4_src_bank),
      .src_addr(x4_src_addr),
      .dst_bank(x4_dst_bank),
      .dst_addr(x4_dst_addr)
  );

  reg src_seen[0:TILE-1];
  reg dst_seen[0:TILE-1];

  task automatic check_move(input integer lanes, input integer log_lanes, input integer addr_w,
                            input reg [16*4-1:0] src_bank, input reg [16*12-1:0] src_addr,
                            input reg [16*4-1:0] dst_bank, input reg [16*12-1:0] dst_addr);
    integer t;
    integer t2;
    integer sb;
    integer sa;
    integer db;
    integer da;
    integer src_index;
    integer dst_index;
    for (t = 0; t < lanes; t = t + 1) begin
      sb = (src_bank >> (t * log_lanes)) & (lanes - 1);
      sa = (src_addr >> (t * addr_w)) & ((1 << addr_w) - 1);
      db = (dst_bank >> (t * log_lanes)) & (lanes - 1);
      da = (dst_addr >> (t * addr_w)) & ((1 << addr_w) - 1);
      src_index = sa * lanes + sb;
      dst_index = da * lanes + db;
      if (src_seen[src_index] || dst_seen[dst_index]) begin
        $error("T %0d: element %0d or slot %0d moved twice", lanes, src_index, dst_index);
        errors = errors + 1;
      end
      src_seen[src_index] = 1'b1;
      dst_seen[dst_index] = 1'b1;
      if (dst_index != (src_index % 128) * 128 + src_index / 128) begin
        $error("T %0d: element %0d moved to %0d", lanes, src_index, dst_index);
        errors = errors + 1;
      end
      for (t2 = 0; t2 < t; t2 = t2 + 1) begin
        if (((src_bank >> (t2 * log_lanes)) & (lanes - 1)) == sb ||
            ((dst_bank >> (t2 * log_lanes)) & (lanes - 1)) == db) begin
          $error("T %0d: bank conflict between lanes %0d and %0d", lanes, t, t2);
          errors = errors + 1;
        end
      end
    end
  endtask

  task automatic run_xpose(input integer lanes);
    integer i;
    integer moves;
    integer guard;
    for (i = 0; i < TILE; i = i + 1) begin
      src_seen[i] = 1'b0;
      dst_seen[i] = 1'b0;
    end
    moves = 0;
    guard = 0;
    @(negedge clk);
    if (lanes == 16) x16_start <= 1'b1;
    else x4_start <= 1'b1;
    @(negedge clk);
    x16_start <= 1'b0;
    x4_start  <= 1'b0;
    while ((lanes == 16 ? x16_busy : x4_busy) && guard < 40000) begin
      x16_ready <= ($urandom % 4) != 0;
      x4_ready  <= ($urandom % 4) != 0;
      @(posedge clk);
      guard = guard + 1;
      if (lanes == 16 && x16_valid && x16_ready) begin
        check_move(16, 4, 10, x16_src_bank, {32'd0, x16_src_addr}, x16_dst_bank, {
                   32'd0, x16_dst_addr});
        moves = moves + 1;
        if (x16_last != (moves == TILE / 16)) begin
          $error("T 16: last at move %0d", moves);
          errors = errors + 1;
        end
      end
      if (lanes == 4 && x4_valid && x4_ready) begin
        check_move(4, 2, 12, {56'd0, x4_src_bank}, {144'd0, x4_src_addr}, {56'd0, x4_dst_bank}, {
                   144'd0, x4_dst_addr});
        moves = moves + 1;
        if (x4_last != (moves == TILE / 4)) begin
          $error("T 4: last at move %0d", moves);
          errors = errors + 1;
        end
      end
      @(negedge clk);
    end
    if (moves != TILE / lanes) begin
      $error("T %0d: %0d moves, expected %0d", lanes, moves, TILE / lanes);
      errors = errors + 1;
    end
    for (i = 0; i < TILE; i = i + 1) begin
      if (!src_seen[i] || !dst_seen[i]) begin
        $error("T %0d: element or slot %0d never moved", lanes, i);
        errors = errors + 1;
        break;
      end
    end
    $display("transpose T %0d: %0d moves", lanes, moves);
  endtask

  // SEQUENCE
  integer log_n;
  integer rows;
  integer i;
  initial begin
    for (i = 0; i < TILE; i = i + 1) seen_cmd[i] = -1;
    fill_half(0);
    fill_half(1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // full rate, every row length
    hold_rate = 0;
    for (log_n = 5; log_n <= 14; log_n = log_n + 1) run_rate(log_n % 2, log_n);

    // partial tiles and holds, every row length
    hold_rate = 20;
    for (log_n = 5; log_n <= 14; log_n = log_n + 1) begin
      rows = 1 + ($urandom % (1 << (14 - log_n)));
      if (log_n == 14) rows = 1;
      run_network((log_n + 1) % 2, log_n, rows << log_n);
      run_network(log_n % 2, log_n, 1 << log_n);
    end

    // chunk-restricted stages, as edge streaming will issue them
    hold_rate = 10;
    run_chunked(0);

    // flush in mid-stage
    hold_rate = 0;
    run_flush();

    run_xpose(16);
    run_xpose(4);

    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
