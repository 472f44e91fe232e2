  // TABLE READ ERRORS AND THE PLACE OF SOFTWARE ERRORS

  // Scalar fields of BN254 and BLS12-381, each with a root of order 2^28
  function cpn_field curve_field(bit bls);
    cpn_field field;
    logic [511:0] bound;
    logic [511:0] product;
    field = new();
    if (bls) begin
      field.name = "bls12_381";
      field.p = 256'h73eda753299d7d483339d80809a1d80553bda402fffe5bfeffffffff00000001;
      field.mu = 257'h8d54253b7fb78ddf0e2d772dc1f823b4d9410fad2f92eb5c509cde80830358e4;
      field.k = 255;
      field.root_top = 256'h52dd465e2f09425699e276b571905a7d6558e9e3f6ac7b41d7b688830a4f2089;
    end else begin
      field.name = "bn254";
      field.p = 256'h30644e72e131a029b85045b68181585d2833e84879b9709143e1f593f0000001;
      field.mu = 257'h54a47462623a04a7ab074a58680730147144852009e880ae620703a6be1de925;
      field.k = 254;
      field.root_top = 256'h2a3c09f0a58a7e8500e0a7eb8ef62abc402d111e41112ed49bd61b6e725b19f0;
    end
    field.log_top = 28;
    field.root_tile = field.root(CPN_LOG_TILE);

    // Constants checked here, since no vector file holds these fields
    bound = 512'd1 << (2 * field.k);
    product = {255'd0, field.mu} * {256'd0, field.p};
    if (!field.p[field.k-1] || (field.p >> field.k) != 0 || product > bound || bound - product >= {256'd0, field.p})
      fail($sformatf("%s: k %0d or mu %h does not fit p %h", field.name, field.k, field.mu, field.p));
    if (field.root(1) != field.p - 256'd1) fail($sformatf("%s: %h is not a root of order 2^28", field.name, field.root_top));
    return field;
  endfunction

  // The table moved to a 4 KB boundary, so that each 1 KB burst of it holds 32 entries
  function void align_table(cpn_desc d);
    elem_t entries[];
    env.mem.read_elems(d.twd, int'(d.twd_bytes / ELEM_BYTES), entries);
    d.twd = env.alloc(d.twd_bytes, 0);
    env.mem.write_elems(d.twd, entries);
  endfunction

  // Error on one beat of the 1 KB table burst that is burst-th in AR order
  function cpn_err_rule table_burst_error(cpn_desc d, bit [1:0] resp, int burst, int beat);
    cpn_err_rule rule;
    rule = env.add_error(0, d.twd, d.twd + d.twd_bytes, resp, burst, 1);
    rule.beat = beat;
    rule.beats = 16;
    return rule;
  endfunction

  function int rows_per_tile(cpn_desc d);
    return 1 << (CPN_LOG_TILE - int'(d.log_n));
  endfunction

  function int tile_count(cpn_desc d);
    return (int'(d.batch) + rows_per_tile(d) - 1) / rows_per_tile(d);
  endfunction

  // Place of the failed burst among the table bursts in AR order, and the
  // table bursts taken before the first source read
  function void table_order(cpn_desc d, cpn_err_rule rule, output int failed, output int ahead);
    bit source_seen;
    int ahead_all;
    longint unsigned first_source;
    first_source = 0;
    failed = -1;
    ahead_all = 0;
    ahead = 0;
    source_seen = 0;
    foreach (env.mem.requested_address[i]) begin
      longint unsigned address;
      if (env.mem.requested_write[i]) continue;
      address = env.mem.requested_address[i];
      if (address >= d.src && address < d.src + d.src_bytes && !source_seen) begin
        source_seen = 1;
        first_source = env.mem.requested_cycle[i];
      end
      if (address < d.twd || address >= d.twd + d.twd_bytes) continue;
      if (address == rule.hit_address && env.mem.requested_cycle[i] == rule.hit_cycle) failed = ahead_all;
      ahead_all++;
      if (!source_seen) ahead++;
    end
    $display("[%0d] table: the burst at %h (table burst %0d in AR order) was answered with an error, AR at cycle %0d, %0d table bursts went before the first source read (cycle %0d)",
             cycle, rule.hit_address, failed, rule.hit_cycle, ahead, first_source);
  endfunction

  // A job with no record by its limit is shown with its last request and
  // its open bursts, and the watchdog then ends the run
  task wait_or_show_hang(cpn_job record);
    longint unsigned limit;
    int last;
    limit = cycle + env.record_limit(record.d) + record.extra_cycles;
    while (!env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    if (env.record_written()) return;
    last = env.mem.requested_cycle.size() - 1;
    if (last >= 0)
      $display("[%0d] no record: the last request was a %s of %0d beats at %h, accepted at cycle %0d", cycle,
               env.mem.requested_write[last] ? "write" : "read", env.mem.requested_beats[last],
               env.mem.requested_address[last], env.mem.requested_cycle[last]);
    foreach (env.ports[i]) env.ports[i].show_open();
    watchdog_cycles = cycle;
  endtask

  // Outcome of one table read error in an on-chip job: OK and exact (checked
  // with the record), the table read again, and one replay and one error
  // record for each tile that read the failed entries
  task expect_table_recovery(cpn_job record, cpn_err_rule rule, cpn_line_reads lines, string what);
    cpn_error_record records[$];
    cpn_desc d;
    bit named[int];
    bit [31:0] retries;
    longint unsigned row_bytes;
    longint unsigned tile_lo;
    longint unsigned tile_hi;
    int again;
    int total;
    int table_lines;
    d = record.d;
    pop_error_records(records);
    if (rule.hits != 1) begin
      fail($sformatf("%s: the error rule hit %0d table bursts, not one", what, rule.hits));
      return;
    end
    retries = record.record[CPN_C_RETRIES_LSB+:32];
    if (retries == 0) expect_counts(record, 0, 0, 16'h1 << CPN_EF_RRESP, what);
    else
      expect_counts(record, retries, 0, 16'h1 << CPN_EF_RRESP | 16'h1 << CPN_EF_ECC_UNCORR, what, TILE_CHECK_FLAGS);
    if (retries > 32'(tile_count(d)))
      fail($sformatf("%s: %0d replays for one table error in a job of %0d tiles", what, retries, tile_count(d)));
    if (records.size() != int'(retries))
      fail($sformatf("%s: %0d error records, expected one for each of the %0d replayed tiles", what, records.size(),
                     retries));

    // Each record names a tile that read a failed entry, and that tile filled again
    row_bytes = ELEM_BYTES << d.log_n;
    foreach (records[i]) begin
      if (records[i].tag != d.tag || records[i].index != 32'(d.ring_index) ||
          records[i].kind != 4'(CPN_EF_ECC_UNCORR) || records[i].pass != 0 || records[i].retry != 0 ||
          records[i].final_record || records[i].tile >= 32'(tile_count(d)) || named.exists(int'(records[i].tile)))
        fail($sformatf("%s: error record (%s), expected tag %h kind %0d pass 0 retry 0 index %0d final 0 and a tile below %0d named once",
                       what, records[i].show(), d.tag, CPN_EF_ECC_UNCORR, d.ring_index, tile_count(d)));
      if (records[i].tile >= 32'(tile_count(d))) continue;
      named[int'(records[i].tile)] = 1;
      tile_lo = d.src + row_bytes * longint'(rows_per_tile(d)) * longint'(records[i].tile);
      tile_hi = tile_lo + row_bytes * longint'(rows_per_tile(d));
      if (tile_hi > d.src + d.src_bytes) tile_hi = d.src + d.src_bytes;
      again = lines.read_again_after(tile_lo, tile_hi, rule.hit_cycle, total);
      if (again == 0)
        fail($sformatf("%s: tile %0d was flagged, but no line of its source was read again after cycle %0d", what,
                       records[i].tile, rule.hit_cycle));
    end

    table_lines = int'(d.twd_bytes / LINE_BYTES);
    again = lines.read_again_after(d.twd, d.twd + d.twd_bytes, rule.hit_cycle, total);
    $display("[%0d] table: %0d of %0d lines read again after cycle %0d", cycle, again, table_lines, rule.hit_cycle);
    if (again != table_lines)
      fail($sformatf("%s: %0d of the %0d table lines were read again after the error, so the table was not reloaded",
                     what, again, table_lines));
  endtask

  // DECERR on one beat of one 1 KB table burst of a forward 2^12 BN254 job,
  // latency 40 and no backpressure. +BATCH (5: a last tile of one row),
  // +BURST (table burst in AR order, random by default) and +BEAT pick the case.
  task table_rresp_batch();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule rule;
    cpn_line_reads lines;
    int batch;
    int burst;
    int beat;
    int failed;
    int ahead;
    batch = plusarg("BATCH", 5);
    boot();
    env.load_context(0, curve_field(0));
    env.set_retry_limit(3);
    env.traffic(40, 0, 0, 0);
    d = job(0, 12, batch, 0, 0, 0);
    align_table(d);
    burst = plusarg("BURST", $urandom_range(int'(d.twd_bytes / 1024) - 1));
    beat = plusarg("BEAT", $urandom_range(15));
    rule = table_burst_error(d, CPN_RESP_DECERR, burst, beat);
    $display("[%0d] fault: DECERR on beat %0d of table burst %0d in AR order", cycle, beat, burst);
    lines = start_line_reads(d.src, d.twd + d.twd_bytes);
    set_watchdog(env.record_limit(d) + ERROR_CYCLES);
    env.mem.clear_requests();
    env.mem.record_on = 1;
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;
    wait_or_show_hang(record);
    table_order(d, rule, failed, ahead);
    env.check_next();
    env.mem.record_on = 0;
    lines.on = 0;
    expect_table_recovery(record, rule, lines, $sformatf("DECERR on beat %0d of table burst %0d, batch of %0d", beat,
                                                         burst, batch));
    env.clear_rules();
    env.finish();
  endtask

  // Cost of one table read error: a forward 2 x 2^14 BLS12-381 batch at
  // latency 200, clean and then with SLVERR on beat 0 of the seventh 1 KB
  // table burst (+BURST), which is read ahead of the first fill
  task table_rresp_cost();
    cpn_desc clean;
    cpn_desc d;
    cpn_job first;
    cpn_job second;
    cpn_err_rule rule;
    cpn_line_reads lines;
    longint unsigned clean_cycles;
    longint unsigned fault_cycles;
    longint signed added;
    int burst;
    int failed;
    int ahead;
    boot();
    env.load_context(0, curve_field(1));
    env.set_retry_limit(3);
    env.traffic(200, 0, 0, 0);
    clean = job(0, 14, 2, 0, 0, 0);
    align_table(clean);
    set_watchdog(2 * env.record_limit(clean) + ERROR_CYCLES);
    env.submit(clean, 1, first);
    env.check_next();
    clean_cycles = first.record[CPN_C_CYCLES_LSB+:64];

    // Same buffers and shape, so only the error differs
    d = new clean;
    d.tag = ~clean.tag;
    burst = plusarg("BURST", 6);
    rule = table_burst_error(d, CPN_RESP_SLVERR, burst, 0);
    lines = start_line_reads(d.src, d.twd + d.twd_bytes);
    env.mem.clear_requests();
    env.mem.record_on = 1;
    env.submit(d, 1, second);
    second.fault = 1;
    second.extra_cycles = ERROR_CYCLES;
    wait_or_show_hang(second);
    table_order(d, rule, failed, ahead);
    env.check_next();
    env.mem.record_on = 0;
    lines.on = 0;
    if (rule.hits == 1 && failed >= ahead)
      fail($sformatf("table burst %0d was read after the first source read, not ahead of the fill", failed));
    expect_table_recovery(second, rule, lines, $sformatf("SLVERR on beat 0 of table burst %0d", burst));
    fault_cycles = second.record[CPN_C_CYCLES_LSB+:64];
    added = longint'(fault_cycles) - longint'(clean_cycles);
    $display("PERF one table read error in a 2 x 2^14 forward batch, latency 200: CYCLES %0d clean, %0d with the error, %0d added, limit %0d",
             clean_cycles, fault_cycles, added, ERROR_CYCLES);
    if (added > longint'(ERROR_CYCLES))
      fail($sformatf("one table read error added %0d cycles, over the limit of %0d", added, ERROR_CYCLES));
    env.clear_rules();
    env.finish();
  endtask

  // FAIL_TILE and the one final error record of a software error
  task expect_software_error(cpn_job record, int kind, int pass, int tile, string what);
    cpn_error_record records[$];
    bit [31:0] fail_tile;
    pop_error_records(records);
    fail_tile = record.record[CPN_C_FAIL_TILE_LSB+:32];
    if (fail_tile != 32'(tile)) fail($sformatf("%s: FAIL_TILE %0d, expected %0d", what, fail_tile, tile));
    if (records.size() != 1) begin
      fail($sformatf("%s: %0d error records, expected one final record", what, records.size()));
      return;
    end
    if (records[0].tag != record.d.tag || records[0].index != 32'(record.d.ring_index) ||
        records[0].kind != 4'(kind) || records[0].pass != 4'(pass) || records[0].retry != 0 ||
        records[0].tile != 32'(tile) || !records[0].final_record)
      fail($sformatf("%s: error record (%s), expected tag %h kind %0d pass %0d retry 0 tile %0d index %0d final 1",
                     what, records[0].show(), record.d.tag, kind, pass, tile, record.d.ring_index));
  endtask

  // A source element equal to p in tile 1 of a batch of 256 rows of 2^7
  task bad_input_tile();
    cpn_desc d;
    cpn_job record;
    int element;
    boot();
    env.traffic(30, 20, 5, 1);
    d = job(0, 7, 256, 0, 0, 0);
    element = (128 << 7) + $urandom_range((128 << 7) - 1);
    env.mem.put(d.src + ELEM_BYTES * longint'(element), env.ctx_field[0].p);
    env.submit(d, 1, record);
    env.check_next();
    expect_software_error(record, CPN_EF_INPUT, 0, 1, $sformatf("source element %0d (row %0d) equal to p", element,
                                                                element >> 7));
    env.run_job(job(1, 9, 2, 1, 0, 0));
    env.finish();
  endtask

  // A Step 2 factor equal to p in a forward 2^15 job, read by the S2 tile
  // that holds it in the tiled layout (+ROW picks j1, tile 1 by default)
  task bad_step2_tile();
    cpn_desc d;
    cpn_job record;
    longint unsigned factor;
    int row;
    int column;
    int tile;
    int reading;
    boot_wide();
    env.traffic(30, 20, 5, 1);
    d = job(0, 15, 1, 0, 0, 0);
    row = plusarg("ROW", 128 + $urandom_range(127));
    column = $urandom_range((1 << log_columns(15)) - 1);
    tile = int'(tiled_offset(row, column, 1 << log_columns(15)) >> CPN_LOG_TILE);
    factor = env.step2_address(d, row, column);
    env.mem.put(factor, env.ctx_field[0].p);
    set_watchdog(env.record_limit(d));
    env.mem.clear_requests();
    env.mem.record_on = 1;
    env.submit(d, 1, record);
    env.check_next();
    env.mem.record_on = 0;

    // S2 reads the S1 output in the scratch area
    reading = -1;
    foreach (env.mem.requested_address[i]) begin
      longint unsigned address;
      address = env.mem.requested_address[i];
      if (env.mem.requested_write[i]) continue;
      if (address >= d.scr && address < d.scr + (ELEM_BYTES << d.log_n))
        reading = int'((address - d.scr) >> (CPN_LOG_TILE + 5));
      if (factor >= address && factor < address + LINE_BYTES * longint'(env.mem.requested_beats[i])) begin
        $display("[%0d] the factor at %h was first read at cycle %0d, after S2 reads of tile %0d", cycle, factor,
                 env.mem.requested_cycle[i], reading);
        break;
      end
    end
    expect_software_error(record, CPN_EF_TABLE, 3, tile, $sformatf("Step 2 factor (%0d, %0d) equal to p", row,
                                                                   column));
    env.finish();
  endtask
