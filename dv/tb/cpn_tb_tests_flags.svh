  // ERROR KINDS OF RESPONSES NO ATTEMPT TAKES
  // An inverse coset job of two tiles at RETRY_LIMIT 3, memory latency 30
  // with no backpressure. The first coset factor read for tile 0's drain is
  // answered SLVERR on one beat, which acts at tile 0's verdict. The B of a
  // tile 0 burst in the last 64 KB of its destination is held until tile 1's
  // first write burst has gone out, and answered OKAY, so tile 0's verdict
  // replays it and rewinds tile 1. The B of tile 1's burst is held until
  // tile 1 has sent no write for 2,000 cycles or tile 0's refill has begun,
  // and answered SLVERR. That burst is neither reissued nor counted, since
  // the rewound tile writes it again, but its kind is set in FLAGS like that
  // of every error response of the job. The seed picks L 7 or 8, a partial
  // or full second tile and the output order, and seed 1 is L 7, BATCH 222,
  // natural output.
  task bresp_flags_rewound();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule factor_rule;
    cpn_err_rule late_rule;
    cpn_err_rule rewound_rule;
    cpn_error_record records[$];
    bit [31:0] corrected_before;
    bit [31:0] retries_before;
    longint unsigned tile_bytes;
    longint unsigned late_line;
    longint unsigned limit;
    longint unsigned late_cycle;
    longint unsigned last_write;
    int variant;
    int log_n;
    int rows;
    int scanned;
    int refills;
    int late_writes;
    int rewound_writes;
    bit full;
    bit order;

    // Variant of the seed
    variant = int'((run_seed + 7) % 8);
    log_n = variant[0] ? 8 : 7;
    full = variant[1];
    order = variant[2];
    rows = 1 << (CPN_LOG_TILE - log_n);
    tile_bytes = ELEM_BYTES << CPN_LOG_TILE;

    boot();
    env.traffic(30, 0, 0, 0);
    env.set_retry_limit(3);
    d = job(0, log_n, full ? 2 * rows : rows + rows * 94 / 128, 1, 1, order);
    late_line = d.dst + tile_bytes - 64 * 1024 + LINE_BYTES * longint'($urandom_range(1023));
    factor_rule = env.add_error(0, d.cst, d.cst + d.cst_bytes, CPN_RESP_SLVERR, 0, 1);
    late_rule = env.add_error(1, late_line, late_line + LINE_BYTES, CPN_RESP_OKAY, 0, 1);
    late_rule.hold = 1;
    rewound_rule = env.add_error(1, d.dst + tile_bytes, d.dst + d.dst_bytes, CPN_RESP_SLVERR, 0, 1);
    rewound_rule.hold = 1;
    set_watchdog(3 * (env.record_limit(d) + ERROR_CYCLES));
    read_counters(corrected_before, retries_before);
    env.mem.clear_requests();
    env.mem.record_on = 1;
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = 2 * ERROR_CYCLES;

    // Tile 0's late OKAY once tile 1 has begun its drain
    limit = cycle + env.record_limit(d);
    while ((late_rule.hits == 0 || rewound_rule.hits == 0) && cycle < limit) @(posedge env.ctl.clk);
    if (late_rule.hits == 0 || rewound_rule.hits == 0) begin
      fail($sformatf("by cycle %0d the held tile 0 burst was taken %0d times and tile 1's first burst %0d times",
                     cycle, late_rule.hits, rewound_rule.hits));
      env.report_state();
      abandon("the case needs both held bursts");
    end
    $display("[%0d] tile 0 burst at %h held since cycle %0d, tile 1 burst at %h since cycle %0d, factor errors %0d",
             cycle, late_rule.hit_address, late_rule.hit_cycle, rewound_rule.hit_address, rewound_rule.hit_cycle,
             factor_rule.hits);
    late_rule.hold = 0;
    late_cycle = cycle;

    // Tile 1's SLVERR once it has stopped writing or tile 0 reads its source again
    scanned = 0;
    refills = 0;
    last_write = rewound_rule.hit_cycle;
    limit = cycle + 20_000;
    do begin
      @(posedge env.ctl.clk);
      for (; scanned < env.mem.requested_address.size(); scanned++)
        if (!env.mem.requested_write[scanned]) begin
          if (d.src >= env.mem.requested_address[scanned] &&
              d.src < env.mem.requested_address[scanned] + LINE_BYTES * longint'(env.mem.requested_beats[scanned]))
            refills++;
        end else if (env.mem.requested_address[scanned] >= d.dst + tile_bytes) begin
          last_write = env.mem.requested_cycle[scanned];
        end
    end while (refills < 2 && (cycle - late_cycle < 2_000 || cycle - last_write < 2_000) && cycle < limit);
    rewound_rule.hold = 0;
    $display("[%0d] tile 0 OKAY from cycle %0d, last tile 1 AW at %0d, tile 0 source reads %0d, tile 1 SLVERR now",
             cycle, late_cycle, last_write, refills);
    if (cycle >= limit)
      fail("tile 1 kept writing and tile 0 was not refilled in 20,000 cycles, so the case was not reached");

    // Outcome
    env.check_next();
    env.expect_idle("after a write error of a rewound tile");
    env.clear_rules();
    env.mem.record_on = 0;
    late_writes = requests_of(1, late_line);
    rewound_writes = requests_of(1, rewound_rule.hit_address);
    $display("[%0d] tile 0 refill from cycle %0d, tile 0 burst written %0d times, tile 1 burst %0d times", cycle,
             second_request(0, d.src), late_writes, rewound_writes);
    if (factor_rule.hits != 1) fail($sformatf("%0d factor reads answered SLVERR, expected 1", factor_rule.hits));
    if (late_writes != 2)
      fail($sformatf("the tile 0 burst with line %h was written %0d times, expected 2 (first attempt and replay)",
                     late_line, late_writes));
    if (rewound_writes != 2)
      fail($sformatf("the tile 1 burst at %h was written %0d times, expected 2 (first attempt and rewound attempt)",
                     rewound_rule.hit_address, rewound_writes));
    expect_counts(record, 1, 0, (16'h1 << CPN_EF_RRESP) | (16'h1 << CPN_EF_BRESP),
                  "a SLVERR of a tile rewound by the replay of the tile before it");
    expect_counters(record, corrected_before, retries_before);
    pop_error_records(records);
    expect_one_tile_record(records, d, CPN_EF_RRESP, 0, 0, "a SLVERR of a rewound tile");
    env.run_job(job(1, 9, 1, 0, 0, 0));
    env.finish();
  endtask

  // A job of two tiles at RETRY_LIMIT 0. Tile 1's first fill read carries a
  // SLVERR beat and is held until tile 0's first write burst has gone out,
  // whose B is held in turn. The read error fails the job at once. The B is
  // answered SLVERR or DECERR only once the engine has pushed the failing
  // tile's record and left that burst alone at the ports, so it reaches a
  // job that has already failed. The burst is not reissued, and its kind is
  // set in FLAGS, and it pushes no error record, so the failing tile's
  // record is the only one. The seed picks L 7 or 8, the output order and
  // the write answer.
  task bresp_flags_failed();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule fill_rule;
    cpn_err_rule write_rule;
    cpn_error_record records[$];
    bit [31:0] corrected_before;
    bit [31:0] retries_before;
    longint unsigned tile_bytes;
    longint unsigned limit;
    longint unsigned fill_cycle;
    longint unsigned pushed_cycle;
    longint unsigned answer_cycle;
    int variant;
    int log_n;
    int rows;
    int quiet;
    int writes;
    bit order;
    bit [1:0] answer;

    // Variant of the seed
    variant = int'((run_seed + 7) % 8);
    log_n = variant[0] ? 8 : 7;
    order = variant[1];
    answer = variant[2] ? CPN_RESP_DECERR : CPN_RESP_SLVERR;
    rows = 1 << (CPN_LOG_TILE - log_n);
    tile_bytes = ELEM_BYTES << CPN_LOG_TILE;

    boot();
    env.traffic(30, 0, 0, 0);
    env.set_retry_limit(0);
    d = job(0, log_n, rows + rows * 94 / 128, 0, 0, order);
    fill_rule = env.add_error(0, d.src + tile_bytes, d.src + d.src_bytes, CPN_RESP_SLVERR, 0, 1);
    fill_rule.hold = 1;
    write_rule = env.add_error(1, d.dst, d.dst + tile_bytes, answer, 0, 1);
    write_rule.hold = 1;
    set_watchdog(3 * (env.record_limit(d) + ERROR_CYCLES));
    read_counters(corrected_before, retries_before);
    env.mem.clear_requests();
    env.mem.record_on = 1;
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = 2 * ERROR_CYCLES;
    record.status = CPN_ST_RETRY_LIMIT;
    record.fail_tile = 1;
    record.expected.delete();

    // Fill error once tile 0 drains
    limit = cycle + env.record_limit(d);
    while ((fill_rule.hits == 0 || write_rule.hits == 0) && cycle < limit) @(posedge env.ctl.clk);
    if (fill_rule.hits == 0 || write_rule.hits == 0) begin
      fail($sformatf("by cycle %0d the held fill read of tile 1 was taken %0d times and tile 0's first write %0d times",
                     cycle, fill_rule.hits, write_rule.hits));
      env.report_state();
      abandon("the case needs both held bursts");
    end
    if (env.ctl.irq_error) fail("an error was reported before the held fill read was answered");
    fill_rule.hold = 0;
    fill_cycle = cycle;

    // Write error once the failure is out
    limit = cycle + 20_000;
    while (!env.ctl.irq_error && cycle < limit) @(posedge env.ctl.clk);
    pushed_cycle = env.ctl.irq_error ? cycle : 0;
    quiet = 0;
    while (quiet < 256 && cycle < limit) begin
      @(posedge env.ctl.clk);
      quiet = (env.ports[0].open_bursts() + env.ports[1].open_bursts() == 1) ? quiet + 1 : 0;
    end
    write_rule.hold = 0;
    answer_cycle = cycle;
    $display("[%0d] tile 1 fill at %h answered from cycle %0d, error interrupt at %0d, tile 0 write at %h answered %0d",
             cycle, fill_rule.hit_address, fill_cycle, pushed_cycle, write_rule.hit_address, answer);
    if (pushed_cycle == 0 || quiet < 256)
      fail($sformatf("error interrupt %0d and only the held burst open %0d 20,000 cycles after the fill error",
                     pushed_cycle != 0, quiet >= 256));

    // Outcome
    env.check_next();
    env.expect_idle("after a write error of a failed job");
    env.clear_rules();
    env.mem.record_on = 0;
    writes = requests_of(1, write_rule.hit_address);
    $display("[%0d] record at cycle %0d, held burst written %0d times, retries %0d, flags %h, failing tile %0d", cycle,
             record.done_cycle, writes, record.record[CPN_C_RETRIES_LSB+:32], record.record[CPN_C_FLAGS_LSB+:16],
             record.record[CPN_C_FAIL_TILE_LSB+:32]);
    if (record.done_cycle <= answer_cycle)
      fail($sformatf("the record was written at cycle %0d, before the held B was answered at cycle %0d",
                     record.done_cycle, answer_cycle));
    if (writes != 1)
      fail($sformatf("the held burst at %h was written %0d times, expected 1", write_rule.hit_address, writes));
    expect_counts(record, 0, 0, (16'h1 << CPN_EF_RRESP) | (16'h1 << CPN_EF_BRESP),
                  "a write error answered after a fill error failed the job");
    expect_counters(record, corrected_before, retries_before);
    pop_error_records(records);
    if (records.size() == 0) fail("no error record for the failing tile");
    else if (records[0].tag != d.tag || records[0].index != 32'(d.ring_index) || records[0].kind != CPN_EF_RRESP ||
             records[0].pass != 0 || records[0].retry != 0 || records[0].tile != 1 || !records[0].final_record)
      fail($sformatf("error record 0 (%s), expected tag %h kind %0d pass 0 retry 0 tile 1 index %0d final 1",
                     records[0].show(), d.tag, CPN_EF_RRESP, d.ring_index));
    if (records.size() > 1)
      fail($sformatf("%0d error records, expected the failing tile's alone", records.size()));

    env.set_retry_limit(3);
    env.run_job(job(1, 9, 1, 0, 0, 0));
    env.finish();
  endtask

  // Cycle of the second request whose burst holds the line at address, 0 for none
  function longint unsigned second_request(bit write, longint unsigned address);
    int count;
    count = 0;
    foreach (env.mem.requested_address[i])
      if (env.mem.requested_write[i] == write && address >= env.mem.requested_address[i] &&
          address < env.mem.requested_address[i] + LINE_BYTES * longint'(env.mem.requested_beats[i])) begin
        count++;
        if (count == 2) return env.mem.requested_cycle[i];
      end
    return 0;
  endfunction

  // Requests at the ports whose bursts hold the line at address
  function int requests_of(bit write, longint unsigned address);
    int count;
    count = 0;
    foreach (env.mem.requested_address[i])
      if (env.mem.requested_write[i] == write && address >= env.mem.requested_address[i] &&
          address < env.mem.requested_address[i] + LINE_BYTES * longint'(env.mem.requested_beats[i]))
        count++;
    return count;
  endfunction
