  // UPSETS OF THE CACHED TWIDDLE TABLE
  localparam string TABLE_UNIT = "u_tbuf.";

  // Lane 0 live for the given cycles since busy_start
  task wait_lane_busy(cpn_job record, longint unsigned busy_start, longint unsigned wanted);
    longint unsigned limit;
    limit = cycle + env.record_limit(record.d);
    while (lane_busy_cycles - busy_start < wanted && !env.record_written() && cycle < limit)
      @(posedge env.ctl.clk);
  endtask

  // Table words are told apart from staged data by the read log: the compute
  // reads a table word over and over and never writes it. A word still
  // untouched a tile time after its upset is flipped back, so that only one
  // error reaches the engine.
  task table_upset(cpn_job record, bit pair, bit most, int window, output int ram, output int word,
                   output bit hit);
    int position;
    longint key;
    longint unsigned limit;
    hit = 0;
    for (int attempt = 0; attempt < 8 && !hit && !env.record_written(); attempt++) begin
      if (env.fault.start_read_log(TABLE_UNIT) == 0) begin
        fail($sformatf("no RAM model under a path with '%s'", TABLE_UNIT));
        return;
      end
      repeat (window) @(posedge env.ctl.clk);
      env.fault.stop_read_log();
      if (!env.fault.pick_logged(most, ram, word)) begin
        $display("[%0d] fault: no tbuf word was read without a write in %0d cycles", cycle, window);
        continue;
      end
      key = ram_key(ram, word);
      position = $urandom_range(pair ? 62 : 63);
      env.fault.flip(ram, word, position);
      if (pair) env.fault.flip(ram, word, position + 1);
      $display("[%0d] fault: %s word %0d (read %0d times in the window) %s flipped", cycle, ram_path[ram], word,
               read_log[key], pair ? $sformatf("bits %0d and %0d", position, position + 1) :
               $sformatf("bit %0d", position));
      limit = cycle + TILE_CYCLES;
      while (upset_reads_all[key] == 0 && upset_writes[key] == 0 && !env.record_written() && cycle < limit)
        @(posedge env.ctl.clk);
      hit = upset_reads[key] > 0;
      if (hit) begin
        $display("[%0d] fault: the upset word was read at cycle %0d", cycle, upset_first_read[key]);
      end else if (upset_writes[key] > 0) begin
        $display("[%0d] fault: the upset word was overwritten before any read, trying another", cycle);
        upset_forget(ram, word);
      end else begin
        $display("[%0d] fault: the upset word was not read, flipped back, trying another", cycle);
        env.fault.flip(ram, word, position);
        if (pair) env.fault.flip(ram, word, position + 1);
        upset_forget(ram, word);
      end
    end
    if (!hit) fail("no upset tbuf word was read, so the fault never reached the engine");
  endtask

  // FLAGS must equal flags apart from the bits of also
  function void expect_counts(cpn_job record, bit [31:0] retries, bit [31:0] corrected, bit [15:0] flags,
                              string what, bit [15:0] also = 16'h0);
    bit [31:0] got_retries;
    bit [31:0] got_corrected;
    bit [15:0] got_flags;
    got_retries = record.record[CPN_C_RETRIES_LSB+:32];
    got_corrected = record.record[CPN_C_CORRECTED_LSB+:32];
    got_flags = record.record[CPN_C_FLAGS_LSB+:16];
    if (got_retries != retries || got_corrected != corrected || (got_flags & ~also) != flags)
      fail($sformatf("%s: record retries %0d, corrected %0d, flags %h, expected %0d, %0d and %h%s for %s", what,
                     got_retries, got_corrected, got_flags, retries, corrected, flags,
                     also == 0 ? "" : $sformatf(" (with any of %h)", also), record.d.show()));
  endfunction

  // FLAGS and CORRECTED only
  function void expect_flags(cpn_job record, bit [15:0] flags, string what);
    if (record.record[CPN_C_FLAGS_LSB+:16] != flags || record.record[CPN_C_CORRECTED_LSB+:32] != 0)
      fail($sformatf("%s: record flags %h, corrected %0d, expected flags %h and no correction for %s", what,
                     record.record[CPN_C_FLAGS_LSB+:16], record.record[CPN_C_CORRECTED_LSB+:32], flags,
                     record.d.show()));
  endfunction

  // One wrong lane result, caught by whichever tile checks see it
  function void expect_check_replay(cpn_job record, string what);
    bit [15:0] flags;
    flags = record.record[CPN_C_FLAGS_LSB+:16];
    if (record.record[CPN_C_RETRIES_LSB+:32] != 1 || record.record[CPN_C_CORRECTED_LSB+:32] != 0 || flags == 0 ||
        (flags & ~TILE_CHECK_FLAGS) != 0)
      fail($sformatf("%s: record retries %0d, corrected %0d, flags %h, expected 1, 0 and tile check kinds only (%h) for %s",
                     what, record.record[CPN_C_RETRIES_LSB+:32], record.record[CPN_C_CORRECTED_LSB+:32], flags,
                     TILE_CHECK_FLAGS, record.d.show()));
  endfunction

  // One error record, of the flagged tile before its replay
  function void expect_one_tile_record(cpn_error_record records[$], cpn_desc d, int kind, int pass, int tile,
                                       string what);
    if (records.size() != 1) begin
      fail($sformatf("%s: %0d error records, expected one", what, records.size()));
      return;
    end
    if (records[0].tag != d.tag || records[0].index != 32'(d.ring_index) || records[0].kind != 4'(kind) ||
        records[0].pass != 4'(pass) || records[0].retry != 0 || records[0].tile != 32'(tile) ||
        records[0].final_record)
      fail($sformatf("%s: error record (%s), expected tag %h kind %0d pass %0d retry 0 tile %0d index %0d final 0",
                     what, records[0].show(), d.tag, kind, pass, tile, d.ring_index));
  endfunction

  task read_counters(output bit [31:0] corrected, output bit [31:0] retries);
    env.lite.read(CPN_R_ECC_CORRECTED, corrected);
    env.lite.read(CPN_R_TILE_RETRIES, retries);
  endtask

  // Counters moved by the record's counts
  task expect_counters(cpn_job record, bit [31:0] corrected_before, bit [31:0] retries_before);
    bit [31:0] corrected;
    bit [31:0] retries;
    read_counters(corrected, retries);
    if (corrected - corrected_before != record.record[CPN_C_CORRECTED_LSB+:32] ||
        retries - retries_before != record.record[CPN_C_RETRIES_LSB+:32])
      fail($sformatf("ECC_CORRECTED and TILE_RETRIES moved by %0d and %0d, the record counts %0d and %0d",
                     corrected - corrected_before, retries - retries_before,
                     record.record[CPN_C_CORRECTED_LSB+:32], record.record[CPN_C_RETRIES_LSB+:32]));
  endtask

  function cpn_line_reads start_line_reads(longint unsigned lo, longint unsigned hi);
    cpn_line_reads lines;
    lines = new(env.ports[0].vif, env.ports[1].vif, lo, hi);
    fork
      lines.run();
    join_none
    return lines;
  endfunction

  // Lowest row with source lines read again after the cycle, -1 for none
  function int replayed_row(cpn_line_reads lines, cpn_desc d, longint unsigned after, output int rows);
    longint unsigned row_bytes;
    int again;
    int total;
    int first;
    row_bytes = ELEM_BYTES << d.log_n;
    first = -1;
    rows = 0;
    for (int row = 0; row < int'(d.batch); row++) begin
      again = lines.read_again_after(d.src + row_bytes * longint'(row), d.src + row_bytes * longint'(row + 1), after,
                                     total);
      if (again == 0) continue;
      $display("[%0d] source row %0d: %0d of its %0d lines read again after cycle %0d", cycle, row, again, total,
               after);
      rows++;
      if (first < 0) first = row;
    end
    return first;
  endfunction

  // Two-bit error in the middle of an 8 x 2^14 batch
  task table_double_batch();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    cpn_line_reads lines;
    bit [31:0] corrected_before;
    bit [31:0] retries_before;
    longint unsigned busy_start;
    longint unsigned first_read;
    longint key;
    int ram;
    int word;
    int rows;
    int tile;
    int again;
    int total;
    int table_lines;
    bit hit;
    if (!hooks_ready()) return;
    boot();
    env.traffic(40, 20, 5, 1);
    d = job($urandom_range(3), 14, 8, 0, 0, $urandom_range(1));
    set_watchdog(env.record_limit(d) + ERROR_CYCLES);
    lines = start_line_reads(d.src, d.twd + d.twd_bytes);
    upset_clear();
    read_counters(corrected_before, retries_before);
    busy_start = lane_busy_cycles;
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;

    wait_lane_busy(record, busy_start, 4 * TILE_CYCLES + $urandom_range(500, 4_000));
    $display("[%0d] lane 0 busy for %0d cycles since the doorbell", cycle, lane_busy_cycles - busy_start);
    table_upset(record, 1, 0, 64, ram, word, hit);
    key = ram_key(ram, word);
    first_read = hit ? upset_first_read[key] : cycle;
    env.check_next();
    lines.on = 0;
    pop_error_records(records);
    if (!hit) begin
      env.finish();
      return;
    end
    expect_counts(record, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, "two-bit error in a cached table word",
                  TILE_CHECK_FLAGS);
    expect_counters(record, corrected_before, retries_before);

    // Replayed tile and table reload
    tile = replayed_row(lines, d, first_read, rows);
    if (tile < 0) fail($sformatf("no source line was read again after the error at cycle %0d, so no tile was replayed",
                                 first_read));
    else expect_one_tile_record(records, d, CPN_EF_ECC_UNCORR, 0, tile, "two-bit error in a cached table word");
    table_lines = int'(d.twd_bytes / LINE_BYTES);
    again = lines.read_again_after(d.twd, d.twd + d.twd_bytes, first_read, total);
    $display("[%0d] table: %0d of %0d lines read, %0d read again after cycle %0d", cycle, total, table_lines, again,
             first_read);
    if (again != table_lines)
      fail($sformatf("only %0d of the %0d table lines were read again after the two-bit error, so the table was not reloaded",
                     again, table_lines));
    if (upset_writes[key] == 0 || !upset_clean_data[key])
      fail($sformatf("the upset table word was %s after the error", upset_writes[key] == 0 ?
                     "never written" : "written, but not with its clean data,"));
    $display("[%0d] upset word: %0d reads of the upset value, %0d reads in all, %0d writes, clean %0d", cycle,
             upset_reads[key], upset_reads_all[key], upset_writes[key], upset_clean[key]);
    env.expect_idle("after a two-bit error in a cached table word");
    env.run_job(job((d.ctx + 1) % 4, 12, 2, 1, 0, 1));
    env.finish();
  endtask

  // Two-bit error in the S3 row pass of a 2^15 job
  task table_double_s3();
    localparam longint unsigned TileBytes = ELEM_BYTES * 128 * 128;
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    bit [31:0] corrected_before;
    bit [31:0] retries_before;
    longint unsigned busy_start;
    longint unsigned first_read;
    longint unsigned limit;
    longint unsigned lowest;
    longint key;
    int ram;
    int word;
    int pass_at_read;
    int tile;
    bit seen;
    bit hit;
    if (!hooks_ready()) return;
    boot_wide();
    env.traffic(30, 20, 5, 1);
    d = job($urandom_range(3), 15, 1, 0, 0, 0);
    set_watchdog(env.record_limit(d) + ERROR_CYCLES);
    upset_clear();
    read_counters(corrected_before, retries_before);
    submit_watched(d, record);
    env.passes.watched = cpn_pass_monitor::S3;
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;

    // Once S2 has written all its output, tbuf holds no transposed data.
    wait_pass(cpn_pass_monitor::S3, record, seen);
    limit = cycle + env.record_limit(d);
    while (env.passes.write_bytes[cpn_pass_monitor::S2] < env.passes.area_bytes && !env.record_written() &&
           cycle < limit)
      @(posedge env.ctl.clk);
    busy_start = lane_busy_cycles;
    wait_lane_busy(record, busy_start, $urandom_range(300, 1_500));
    hit = 0;
    if (seen && env.passes.current == cpn_pass_monitor::S3) table_upset(record, 1, 0, 64, ram, word, hit);
    else fail($sformatf("the job was in pass %0d, not S3, when the upset was due", env.passes.current));
    pass_at_read = env.passes.current;
    key = ram_key(ram, word);
    first_read = hit ? upset_first_read[key] : cycle;
    check_watched(record);
    env.passes.watched = -1;
    pop_error_records(records);
    if (!hit) begin
      env.finish();
      return;
    end
    if (pass_at_read != cpn_pass_monitor::S3)
      fail($sformatf("the upset word was read in pass %s, not S3", env.passes.names[pass_at_read]));
    expect_counts(record, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, "two-bit error in a cached table word in S3",
                  TILE_CHECK_FLAGS);
    expect_counters(record, corrected_before, retries_before);

    // Replayed S3 tile, from its 512 KB of S2 output read again
    lowest = '1;
    foreach (env.passes.line_reads[line])
    if (env.passes.line_reads[line] > 1 && line * LINE_BYTES < lowest) lowest = line * LINE_BYTES;
    $display("[%0d] S3 source lines read again: %0d", cycle, env.passes.lines_read_again());
    if (lowest == '1) begin
      fail("no S3 source line was read again after the two-bit error, so no S3 tile was replayed");
    end else begin
      tile = int'((lowest - env.passes.read_area[cpn_pass_monitor::S3]) / TileBytes);
      expect_one_tile_record(records, d, CPN_EF_ECC_UNCORR, 4, tile, "two-bit error in a cached table word in S3");
    end
    $display("[%0d] upset word: %0d reads of the upset value, %0d reads in all, %0d writes, clean %0d", cycle,
             upset_reads[key], upset_reads_all[key], upset_writes[key], upset_clean[key]);
    env.expect_idle("after a two-bit error in a cached table word in S3");
    env.finish();
  endtask

  // Cost of one two-bit error in a cached table word: a forward 2 x 2^14
  // batch at latency 200, clean and then with the upset read while tile 0
  // computes, so that its verdict would come a whole tile life later
  task table_double_cost();
    cpn_desc clean;
    cpn_desc d;
    cpn_job first;
    cpn_job second;
    cpn_error_record records[$];
    cpn_line_reads lines;
    bit [31:0] corrected_before;
    bit [31:0] retries_before;
    longint unsigned clean_cycles;
    longint unsigned fault_cycles;
    longint unsigned busy_start;
    longint unsigned first_read;
    longint signed added;
    longint key;
    int ram;
    int word;
    int rows;
    int tile;
    int again;
    int after;
    int total;
    int table_lines;
    bit hit;
    if (!hooks_ready()) return;
    boot();
    env.set_retry_limit(3);
    env.traffic(200, 0, 0, 0);
    clean = job(0, 14, 2, 0, 0, 0);
    set_watchdog(2 * env.record_limit(clean) + ERROR_CYCLES);
    env.submit(clean, 1, first);
    env.check_next();
    clean_cycles = first.record[CPN_C_CYCLES_LSB+:64];

    // Same buffers and shape, so only the upset differs
    d = new clean;
    d.tag = ~clean.tag;
    lines = start_line_reads(d.src, d.twd + d.twd_bytes);
    upset_clear();
    read_counters(corrected_before, retries_before);
    busy_start = lane_busy_cycles;
    env.submit(d, 1, second);
    second.fault = 1;
    second.extra_cycles = ERROR_CYCLES;
    wait_lane_busy(second, busy_start, $urandom_range(1_000, 4_000));
    $display("[%0d] lane 0 busy for %0d cycles since the doorbell", cycle, lane_busy_cycles - busy_start);
    table_upset(second, 1, 0, 64, ram, word, hit);
    key = ram_key(ram, word);
    first_read = hit ? upset_first_read[key] : cycle;
    wait_or_show_hang(second);
    env.check_next();
    lines.on = 0;
    pop_error_records(records);
    if (!hit) begin
      env.finish();
      return;
    end
    expect_counts(second, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, "two-bit error in a cached table word");
    expect_counters(second, corrected_before, retries_before);

    // Replayed tile and table reload
    tile = replayed_row(lines, d, first_read, rows);
    if (tile < 0) fail($sformatf("no source line was read again after the error at cycle %0d, so no tile was replayed",
                                 first_read));
    else expect_one_tile_record(records, d, CPN_EF_ECC_UNCORR, 0, tile, "two-bit error in a cached table word");
    // The upset can come while the first load is still on its way, so every
    // line must be read after it, and those read before it read again.
    table_lines = int'(d.twd_bytes / LINE_BYTES);
    again = lines.read_again_after(d.twd, d.twd + d.twd_bytes, first_read, total);
    after = lines.read_after(d.twd, d.twd + d.twd_bytes, first_read);
    $display("[%0d] table: %0d of %0d lines read, %0d read after cycle %0d, %0d of them read again", cycle, total,
             table_lines, after, first_read, again);
    if (after != table_lines)
      fail($sformatf("only %0d of the %0d table lines were read after the two-bit error, so the table was not reloaded",
                     after, table_lines));
    if (upset_writes[key] == 0 || !upset_clean_data[key])
      fail($sformatf("the upset table word was %s after the error", upset_writes[key] == 0 ?
                     "never written" : "written, but not with its clean data,"));

    fault_cycles = second.record[CPN_C_CYCLES_LSB+:64];
    added = longint'(fault_cycles) - longint'(clean_cycles);
    $display("PERF one two-bit error in a cached table word of a 2 x 2^14 forward batch, latency 200: CYCLES %0d clean, %0d with the error, %0d added, limit %0d",
             clean_cycles, fault_cycles, added, ERROR_CYCLES);
    if (added > longint'(ERROR_CYCLES))
      fail($sformatf("one two-bit error in a cached table word added %0d cycles, over the limit of %0d", added,
                     ERROR_CYCLES));
    env.expect_idle("after a two-bit error in a cached table word");
    env.finish();
  endtask

  // One-bit error in the table word that tile 0 of a 4 x 2^14 batch reads
  // most often (entry 0 or one like it), placed as tile 1 begins
  task table_single_many();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    cpn_line_reads lines;
    bit [31:0] corrected_before;
    bit [31:0] retries_before;
    longint unsigned busy_start;
    longint key;
    int ram;
    int word;
    int again;
    int total;
    bit hit;
    if (!hooks_ready()) return;
    boot();
    env.traffic(40, 20, 5, 1);
    d = job($urandom_range(3), 14, 4, 0, 0, $urandom_range(1));
    set_watchdog(env.record_limit(d) + ERROR_CYCLES);
    lines = start_line_reads(d.twd, d.twd + d.twd_bytes);
    upset_clear();
    read_counters(corrected_before, retries_before);
    busy_start = lane_busy_cycles;
    env.submit(d, 1, record);
    record.fault = 1;
    wait_lane_busy(record, busy_start, $urandom_range(200, 1_000));
    $display("[%0d] lane 0 busy for %0d cycles since the doorbell", cycle, lane_busy_cycles - busy_start);
    table_upset(record, 0, 1, TILE_CYCLES, ram, word, hit);
    key = ram_key(ram, word);
    env.check_next();
    lines.on = 0;
    pop_error_records(records);
    if (!hit) begin
      env.finish();
      return;
    end
    $display("[%0d] upset word: %0d reads of the upset value, %0d reads in all, %0d writes, clean %0d", cycle,
             upset_reads[key], upset_reads_all[key], upset_writes[key], upset_clean[key]);
    expect_counts(record, 0, 1, 16'h1 << CPN_EF_ECC_CORR, "one-bit error in a cached table word");
    expect_counters(record, corrected_before, retries_before);
    if (upset_reads_all[key] < 2)
      fail($sformatf("the upset table word was read %0d times, so the test did not show a word read many times",
                     upset_reads_all[key]));
    if (upset_writes[key] == 0 || !upset_clean[key])
      fail($sformatf("the corrected table word was %s", upset_writes[key] == 0 ? "never written back" :
                     "written, but does not hold its clean value"));
    again = lines.read_again_after(d.twd, d.twd + d.twd_bytes, 0, total);
    $display("[%0d] table: %0d lines read, %0d of them more than once", cycle, total, again);
    env.expect_idle("after a one-bit error in a cached table word");
    env.run_job(job((d.ctx + 1) % 4, 13, 2, 1, 0, 0));
    env.finish();
  endtask
