  // ROLLBACK AND FAULT TESTS
  cpn_request_log requests;
  string soak_kinds[10] = '{
      "one-bit SRAM flip",
      "two-bit SRAM flip",
      "forced lane result",
      "shadow divergence",
      "primary divergence",
      "SLVERR on R",
      "DECERR on R",
      "SLVERR on B",
      "DECERR on B",
      "shadow divergence with drain factors owed"
  };
  string primary_registers[9] = '{
      "read beat counter",
      "read burst address",
      "write burst address",
      "sequencer state",
      "read issuer address",
      "write send address",
      "descriptor fetch address",
      "write engine AW address at the gate",
      "shadow AW address"
  };

  task start_log();
    if (requests != null) return;
    requests = new(env.ports[0].vif, env.ports[1].vif);
    fork
      requests.run();
    join_none
  endtask

  task pop_error_records(output cpn_error_record records[$]);
    env.pop_records(records);
  endtask

  // One record for each flag of the tile, RETRY counting up from 0, and
  // the given number of final records
  function void check_records(cpn_error_record records[$], cpn_desc d, int tile, int flagged, int finals);
    int tile_records;
    int final_records;
    tile_records = 0;
    final_records = 0;
    foreach (records[i]) begin
      if (records[i].tag != d.tag || records[i].index != 32'(d.ring_index))
        fail($sformatf("error record of another job (%s), expected tag %h index %0d", records[i].show(), d.tag,
                       d.ring_index));
      if (records[i].final_record) final_records++;
      // The record of a tile that ran out of replays is also the final one
      if (!records[i].final_record || (records[i].kind == CPN_EF_RRESP && records[i].tile == 32'(tile))) begin
        if (records[i].tile != 32'(tile) || records[i].kind != CPN_EF_RRESP || records[i].pass != 0 ||
            records[i].retry != 8'(tile_records))
          fail($sformatf("error record %0d (%s), expected kind %0d pass 0 retry %0d tile %0d", i, records[i].show(),
                         CPN_EF_RRESP, tile_records, tile));
        tile_records++;
      end
    end
    if (tile_records != flagged)
      fail($sformatf("%0d error records for tile %0d, expected one for each of its %0d flags", tile_records, tile,
                     flagged));
    if (final_records != finals) fail($sformatf("%0d final error records, expected %0d", final_records, finals));
  endfunction

  function longint unsigned source_line(cpn_desc d, int tile);
    longint unsigned row_bytes;
    row_bytes = ELEM_BYTES << d.log_n;
    return d.src + row_bytes * longint'(tile) + LINE_BYTES * longint'($urandom_range(row_bytes / LINE_BYTES - 1));
  endfunction

  // Waits for the rule's first hit, then for the next AR that reads the same
  // line, which only the tile's replay can issue; 0 when the record came first
  task wait_replay(cpn_job record, cpn_err_rule rule, longint unsigned line_address, output bit seen);
    longint unsigned limit;
    limit = cycle + env.record_limit(record.d);
    while (rule.hits == 0 && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    requests.watch(line_address, cycle + 1);
    while (!requests.watch_seen && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    seen = requests.watch_seen && !env.record_written();
    if (seen)
      $display("[%0d] replay under way: line %h read again at cycle %0d after its SLVERR", cycle, line_address,
               requests.watch_cycle);
    else fail($sformatf("line %h was not read again before the record, so no replay was seen", line_address));
  endtask

  // A 3 x 2^14 forward batch with SLVERR on one source line of tile 1 in
  // count attempts (below zero for all), returned once the replay reads it
  task rollback_start(int count, int limit, output cpn_desc d, output cpn_job record, output cpn_err_rule rule,
                      output bit seen);
    longint unsigned line_address;
    boot();
    start_log();
    env.set_retry_limit(limit);
    env.traffic(50, 20, 5, 1);
    d = job(0, 14, 3, 0, 0, 0);
    line_address = source_line(d, 1);
    rule = env.add_error(0, line_address, line_address + LINE_BYTES, CPN_RESP_SLVERR, 0, count);
    set_watchdog(3 * env.record_limit(d) + 4 * ERROR_CYCLES);
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;
    wait_replay(record, rule, line_address, seen);
  endtask

  task run_next_jobs();
    env.run_job(job(1, 12, 2, 1, 1, 1));
    env.run_job(job(2, 10, 4, 0, 0, 0));
  endtask

  task expect_registers(string where, bit [31:0] ctrl);
    env.lite.expect_value(CPN_R_CTRL, '1, ctrl, {"CTRL ", where});
    env.lite.expect_value(CPN_R_ERR_LEVEL, '1, 0, {"ERR_LEVEL ", where});
    env.lite.expect_value(CPN_R_JOBS_OK, '1, 0, {"JOBS_OK ", where});
    env.lite.expect_value(CPN_R_JOBS_FAILED, '1, 0, {"JOBS_FAILED ", where});
    env.lite.expect_value(CPN_R_TILE_RETRIES, '1, 0, {"TILE_RETRIES ", where});
    env.lite.expect_value(CPN_R_DRING_HEAD, '1, 0, {"DRING_HEAD ", where});
    env.lite.expect_value(CPN_R_DRING_TAIL, '1, 0, {"DRING_TAIL ", where});
    env.lite.expect_value(CPN_R_CRING_TAIL, '1, 0, {"CRING_TAIL ", where});
    env.lite.expect_value(CPN_R_IRQ_STATUS, '1, 0, {"IRQ_STATUS ", where});
  endtask

  // ROLLBACK MET BY ABORT, RESET AND EXHAUSTION
  task rollback_abort();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule rule;
    cpn_error_record records[$];
    bit seen;
    rollback_start(1, CPN_RETRY_LIMIT_RESET, d, record, rule, seen);
    record.status = CPN_ST_ABORTED;
    if (seen) begin
      repeat ($urandom_range(20, 600)) @(posedge env.ctl.clk);
      $display("[%0d] abort written during the replay of tile 1", cycle);
      env.lite.write(CPN_R_CTRL, (32'h1 << CPN_CTRL_ENABLE) | (32'h1 << CPN_CTRL_ABORT));
    end
    env.check_next();
    expect_counts(record, 1, 0, 16'h1 << CPN_EF_RRESP, "abort during the replay after one SLVERR");
    pop_error_records(records);
    check_records(records, d, 1, 1, 0);
    env.expect_idle("after an abort during a replay");
    env.clear_rules();
    run_next_jobs();
    env.finish();
  endtask

  task rollback_rst();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule rule;
    bit seen;
    rollback_start(1, CPN_RETRY_LIMIT_RESET, d, record, rule, seen);
    if (seen) repeat ($urandom_range(20, 600)) @(posedge env.ctl.clk);
    if (env.record_written()) fail("the job wrote its record before the reset could meet its replay");
    $display("[%0d] rst_n asserted during the replay of tile 1", cycle);
    env.reset_and_probe($urandom_range(1, 20));
    expect_registers("after rst_n", 0);
    env.lite.expect_value(CPN_R_STATUS, '1, 32'h1 << CPN_STAT_FETCH_STOPPED, "STATUS after rst_n");
    env.clear_rules();
    env.bring_up();
    run_next_jobs();
    env.finish();
  endtask

  // Soft reset of a running job, which gets no record
  task soft_reset_clears(string where);
    bit [31:0] status;
    longint unsigned limit;
    $display("[%0d] soft reset written %s", cycle, where);
    env.lite.write(CPN_R_CTRL, (32'h1 << CPN_CTRL_ENABLE) | (32'h1 << CPN_CTRL_SOFT_RESET));
    limit = cycle + 200_000;
    env.lite.read(CPN_R_STATUS, status);
    while (status[CPN_STAT_RESETTING] && cycle < limit) env.lite.read(CPN_R_STATUS, status);
    if (status[CPN_STAT_RESETTING]) begin
      env.report_state();
      abandon("STATUS.RESETTING still set 200,000 cycles after the soft reset");
    end
    $display("[%0d] STATUS.RESETTING cleared", cycle);

    // Nothing is issued after the clear, so every burst must be answered by now.
    foreach (env.ports[i]) env.ports[i].check_balanced("when STATUS.RESETTING cleared");
    if (env.record_written()) fail("a completion record was written for the job stopped by the soft reset");
    expect_registers("after a soft reset", 32'h1 << CPN_CTRL_ENABLE);
    env.lite.expect_value(CPN_R_RETRY_LIMIT, '1, env.retry_limit, "RETRY_LIMIT kept by a soft reset");
    env.pending.delete();
    env.jobs_ok = 0;
    env.jobs_failed = 0;
    env.ring.restart();
    env.clear_rules();
  endtask

  task rollback_soft_reset();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule rule;
    bit seen;
    rollback_start(1, CPN_RETRY_LIMIT_RESET, d, record, rule, seen);
    if (seen) repeat ($urandom_range(20, 600)) @(posedge env.ctl.clk);
    soft_reset_clears("during the replay of tile 1");
    run_next_jobs();
    env.finish();
  endtask

  // A fault on every attempt of tile 1, so that the last allowed replay fails
  task rollback_exhaust();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule rule;
    int limit;
    bit seen;
    limit = $urandom_range(1, 2);
    rollback_start(-1, limit, d, record, rule, seen);
    record.status = CPN_ST_RETRY_LIMIT;
    record.retries = limit;
    record.flags = 16'h1 << CPN_EF_RRESP;
    record.fail_tile = 1;
    record.records_known = 1;
    for (int retry = 0; retry <= limit; retry++)
      record.records.push_back(cpn_error_record::build(CPN_EF_RRESP, 0, retry, 1, retry == limit));
    env.check_next();
    env.clear_rules();
    if (rule.hits != limit + 1)
      fail($sformatf("the read error rule hit %0d bursts, expected one in each of the %0d attempts", rule.hits,
                     limit + 1));
    expect_counts(record, limit, 0, 16'h1 << CPN_EF_RRESP, "SLVERR on every attempt of tile 1");
    env.expect_idle("after retry exhaustion");
    env.set_retry_limit(CPN_RETRY_LIMIT_RESET);
    run_next_jobs();
    env.finish();
  endtask

  // FAULT WITH A DRAIN FACTOR READ OUTSTANDING
  function bit read_open(longint unsigned low, longint unsigned high);
    foreach (env.ports[i])
    foreach (env.ports[i].reads[j])
    if (env.ports[i].reads[j].address >= low && env.ports[i].reads[j].address < high) return 1;
    return 0;
  endfunction

  function bit factor_read_open(cpn_desc d);
    return read_open(d.cst, d.cst + d.cst_bytes);
  endfunction

  // Inverse coset 3 x 2^14 batch, fault planted once tile 0 drains with a
  // coset factor burst open (+CASE): 0 SLVERR on the next source burst of
  // tile 2, 1 two bits in a word of tile 0's cbuf half, 2 SLVERR in the
  // middle of the next factor burst
  task rollback_factor_read();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule rule;
    cpn_error_record records[$];
    longint unsigned row_bytes;
    longint unsigned limit;
    int fault_case;
    bit injected;
    fault_case = plusarg("CASE", 0);
    boot();
    start_log();
    env.traffic(60, 20, 5, 1);
    d = job(fault_case % 4, 14, 3, 1, 1, fault_case % 2);
    row_bytes = ELEM_BYTES << d.log_n;
    set_watchdog(2 * env.record_limit(d) + ERROR_CYCLES);
    requests.clear();
    requests.on = 1;
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;
    rule = null;
    injected = 0;

    limit = cycle + env.record_limit(d);
    while (!(requests.writes.num() > 0 && factor_read_open(d)) && !env.record_written() && cycle < limit)
      @(posedge env.ctl.clk);
    if (env.record_written() || cycle >= limit) begin
      fail("no coset factor burst was open while the job drained");
    end else begin
      $display("[%0d] drain under way with a coset factor burst open, fault case %0d", cycle, fault_case);
      case (fault_case)
        0: rule = env.add_error(0, d.src + 2 * row_bytes, d.src + 3 * row_bytes, CPN_RESP_SLVERR, 0, 1);
        1: flip_until_read(COST_HALF, 1, injected);
        default: rule = env.add_error(0, d.cst, d.cst + d.cst_bytes, CPN_RESP_SLVERR, 0, 1);
      endcase
    end
    env.check_next();
    requests.on = 0;
    if (rule != null) begin
      injected = rule.hits == 1;
      if (rule.hits > 1) fail($sformatf("the read error rule hit %0d bursts, not one", rule.hits));
    end
    // A flip the hook saw overwritten or untouched may still have been read
    // after it stopped watching, and then the record shows it.
    if (fault_case == 1 && record.record[CPN_C_FLAGS_LSB+CPN_EF_ECC_UNCORR]) injected = 1;
    if (!injected) fail($sformatf("case %0d: the fault never reached the engine", fault_case));
    pop_error_records(records);

    // The test does not fix which tile the factor burst of case 2 serves.
    if (injected) begin
      if (fault_case == 1) begin
        expect_counts(record, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, "case 1, a two-bit error in tile 0's half",
                      TILE_CHECK_FLAGS);
        expect_one_tile_record(records, d, CPN_EF_ECC_UNCORR, 0, 0, "case 1, a two-bit error in tile 0's half");
      end else begin
        expect_counts(record, 1, 0, 16'h1 << CPN_EF_RRESP, $sformatf("case %0d, one SLVERR", fault_case));
        if (fault_case == 0) expect_one_tile_record(records, d, CPN_EF_RRESP, 0, 2, "case 0, one SLVERR in tile 2");
        else if (records.size() != 1 || records[0].kind != CPN_EF_RRESP || records[0].pass != 0 ||
                 records[0].retry != 0 || records[0].final_record)
          fail($sformatf("case 2: %0d error records, expected one of kind %0d, pass 0, retry 0, not final",
                         records.size(), CPN_EF_RRESP));
      end
    end
    env.clear_rules();
    env.run_job(job((fault_case + 1) % 4, 14, 1, 1, 1, 1));
    env.finish();
  endtask

  // STALE BUFFER WORD
  // A cbuf word of half 0 as tile 0's fill left it, put back after tile 2's
  // fill wrote the same word, so that position and step match and only the
  // tile differs
  task ecc_stale_tile();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    int chosen[$];
    longint unsigned row_bytes;
    longint unsigned limit;
    longint key;
    int stale_ram;
    bit read;
`ifndef CPN_RAM_BACKDOOR
    fail("built without the RAM backdoor (CPN_RAM_BACKDOOR), so no word can be put back");
    return;
`endif
    boot();
    env.traffic(40, 20, 5, 1);
    env.fault.select(COST_HALF, chosen);
    if (chosen.size() == 0) begin
      fail($sformatf("no RAM model under a path with '%s'", COST_HALF));
      return;
    end
    d = job(0, 14, 3, 0, 0, 0);
    row_bytes = ELEM_BYTES << d.log_n;
    set_watchdog(env.record_limit(d) + ERROR_CYCLES + 100_000);
    stale_target = chosen[$urandom_range(chosen.size() - 1)];
    stale_ram = stale_target;
    stale_word = $urandom_range(ram_depth[stale_target] - 1);
    upset_clear();
    stale_after = '1;
    stale_state = 0;
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;

    // Tile 2 fills half 0 only after tile 0 has drained from it.
    limit = cycle + env.record_limit(d);
    while (!read_open(d.src + 2 * row_bytes, d.src + 3 * row_bytes) && !env.record_written() && cycle < limit)
      @(posedge env.ctl.clk);
    stale_after = cycle;
    $display("[%0d] tile 2 fills, %s word %0d armed", cycle, ram_path[stale_target], stale_word);
    env.check_next();
    if (stale_state != 2) fail($sformatf("the stale word was never put back (state %0d)", stale_state));
    stale_target = -1;
    key = ram_key(stale_ram, stale_word);
    read = upset_reads.exists(key) && upset_reads[key] > 0;
    pop_error_records(records);
    if (stale_state == 2 && !read) fail("the stale word was put back but never read, so the fault never reached the engine");
    if (stale_state == 2 && read) begin
      expect_counts(record, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, "a stale cbuf word of tile 0 read by tile 2",
                    TILE_CHECK_FLAGS);
      expect_one_tile_record(records, d, CPN_EF_ECC_UNCORR, 0, 2, "a stale cbuf word of tile 0 read by tile 2");
    end
    env.run_job(job(1, 12, 2, 1, 0, 1));
    env.finish();
  endtask

  // PRIMARY DIVERGENCE
  // The upset must raise a mismatch within detect cycles. A port issuer's
  // block or the send register may wait for a free slot or AW register before
  // its request is made, so those kinds are given longer.
  task diverge_primary(int kind, longint unsigned wait_cycles, output bit fired, input int detect = 8);
    int unsigned forced_before;
    int unsigned mismatches;
    longint unsigned armed;
    longint unsigned limit;
    forced_before = pri_forced;
    mismatches = ls_mismatches;
    armed = cycle;
    pri_kind = kind;
    pri_after = cycle;
    pri_armed = 1;
    limit = cycle + wait_cycles;
    while (pri_forced == forced_before && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    pri_armed = 0;
    fired = pri_forced != forced_before;
    if (!fired) begin
      fail($sformatf("primary %s armed at cycle %0d never flipped (pri_forced stays %0d), so the fault never reached the engine",
                     primary_registers[kind], armed, pri_forced));
      return;
    end
    $display("[%0d] %s%s diverged at cycle %0d", cycle, kind == 8 ? "" : "primary ", primary_registers[kind],
             pri_forced_cycle);
    for (int i = 0; i < detect && ls_mismatches == mismatches; i++) @(posedge env.ctl.clk);
    if (ls_mismatches == mismatches)
      fail($sformatf("primary %s flipped at cycle %0d, no lockstep mismatch within %0d cycles",
                     primary_registers[kind], pri_forced_cycle, detect));
  endtask

  // A drain burst accepted with some of its W beats sent and some owed
  function bit w_beats_owed();
    foreach (env.ports[i]) foreach (env.ports[i].writes[j]) if (env.ports[i].writes[j].beat > 0) return 1;
    return 0;
  endfunction

  function bit b_owed();
    foreach (env.ports[i]) if (env.ports[i].answers.size() > 0) return 1;
    return 0;
  endfunction

  // One LOCKSTEP error record, not final
  function void check_lockstep_record(cpn_job record, bit fired, cpn_error_record records[$]);
    bit [15:0] flags;
    if (!fired) return;
    flags = record.record[CPN_C_FLAGS_LSB+:16];
    if (flags != 16'h1 << CPN_EF_LOCKSTEP || record.record[CPN_C_CORRECTED_LSB+:32] != 0)
      fail($sformatf("primary divergence, record flags %h, corrected %0d, expected flags %h and no correction", flags,
                     record.record[CPN_C_CORRECTED_LSB+:32], 16'h1 << CPN_EF_LOCKSTEP));
    if (records.size() != 1 || records[0].kind != CPN_EF_LOCKSTEP || records[0].final_record ||
        records[0].tag != record.d.tag || records[0].index != 32'(record.d.ring_index))
      fail($sformatf("primary divergence: %0d error records%s, expected one LOCKSTEP record of the job, not final",
                     records.size(), records.size() == 0 ? "" : $sformatf(", the first %s", records[0].show())));
  endfunction

  // Write burst address flipped while a drain burst of tile 0 has W beats
  // owed: those beats come from the diverged primary, so their bursts must be
  // written again.
  task lockstep_w_order();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    longint unsigned limit;
    bit fired;
    boot();
    start_log();
    env.traffic(40, 20, 15, 1);
    d = job(0, 14, 3, 0, 0, 0);
    set_watchdog(env.record_limit(d) + ERROR_CYCLES + env.record_limit(d));
    requests.clear();
    requests.on = 1;
    env.submit(d, 1, record);
    record.extra_cycles = ERROR_CYCLES;
    limit = cycle + env.record_limit(d);
    while (!(requests.writes.num() > 0 && w_beats_owed()) && !env.record_written() && cycle < limit)
      @(posedge env.ctl.clk);
    fired = 0;
    if (!env.record_written() && cycle < limit) diverge_primary(2, 1_000, fired);
    else fail("no drain burst with W beats owed was seen before the record");
    record.fault = fired;
    env.check_next();
    requests.on = 0;
    pop_error_records(records);
    check_lockstep_record(record, fired, records);
    if (fired && requests.written_again() == 0) fail("no drain burst was written again after the divergence");
    $display("[%0d] drain bursts written more than once: %0d", cycle, requests.written_again());
    env.expect_idle("after a diverged W stream");
    env.run_job(job(1, 11, 2, 1, 0, 1));
    env.finish();
  endtask

  // Write, then read, burst address flipped: the release gate must hold the
  // upset request, so every AW and AR address is one the clean run of the
  // same job issued.
  task lockstep_addr_gate();
    cpn_request_log baseline;
    cpn_desc clean;
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    longint unsigned first;
    int kinds[2] = '{2, 1};
    int strays;
    int log_n;
    int batch;
    bit fired;
    log_n = plusarg("LOG_N", 12);
    batch = plusarg("BATCH", 4);
    boot();
    start_log();
    baseline = new(env.ports[0].vif, env.ports[1].vif);
    fork
      baseline.run();
    join_none
    env.traffic(40, 0, 0, 0);
    set_watchdog(800_000);
    foreach (kinds[k]) begin
      clean = job(k, log_n, batch, k, 0, 1);
      baseline.clear();
      baseline.on = 1;
      env.run_job(clean);
      baseline.on = 0;

      d = new clean;
      d.tag = ~clean.tag;
      requests.clear();
      requests.on = 1;
      env.submit(d, 1, record);
      record.extra_cycles = ERROR_CYCLES;
      repeat ($urandom_range(200, 200 + array_cycles(d) / 2 < 3000 ? 200 + array_cycles(d) / 2 : 3000))
        @(posedge env.ctl.clk);
      diverge_primary(kinds[k], env.record_limit(d), fired);
      record.fault = fired;
      env.check_next();
      requests.on = 0;
      pop_error_records(records);
      check_lockstep_record(record, fired, records);
      strays = requests.strays(baseline, kinds[k] == 2, d.src, first);
      if (strays > 0)
        fail($sformatf("%0d %s addresses that the clean run never issued, first %h", strays,
                       kinds[k] == 2 ? "AW" : "AR", first));
      env.expect_idle("after an upset burst address");
    end
    env.finish();
  endtask

  // Whether [address, address + bytes) lies inside [base, base + size)
  function bit inside_buffer(longint unsigned address, longint unsigned bytes, longint unsigned base,
                             longint unsigned size);
    return size != 0 && address >= base && address + bytes <= base + size;
  endfunction

  // Requests recorded by the memory model that lie outside the buffers and
  // rings the job may read or write; the first one is returned
  function int outside_job(cpn_desc d, output string first);
    longint unsigned address;
    longint unsigned bytes;
    bit in_job;
    int count;
    count = 0;
    first = "";
    foreach (env.mem.requested_address[i]) begin
      address = env.mem.requested_address[i];
      bytes = LINE_BYTES * longint'(env.mem.requested_beats[i]);
      if (env.mem.requested_write[i])
        in_job = inside_buffer(address, bytes, d.dst, d.dst_bytes) ||
            inside_buffer(address, bytes, d.scr, d.log_n > CPN_LOG_TILE ? ELEM_BYTES << d.log_n : 0) ||
            inside_buffer(address, bytes, env.ring.cring_base, LINE_BYTES * longint'(env.ring.cring_size()));
      else
        in_job = inside_buffer(address, bytes, d.src, d.src_bytes) ||
            inside_buffer(address, bytes, d.twd, d.twd_bytes) ||
            inside_buffer(address, bytes, d.cst, d.cst_bytes) ||
            inside_buffer(address, bytes, d.scr, d.log_n > CPN_LOG_TILE ? ELEM_BYTES << d.log_n : 0) ||
            inside_buffer(address, bytes, env.ring.dring_base, 2 * LINE_BYTES * longint'(env.ring.dring_size()));
      if (!in_job) begin
        if (count == 0)
          first = $sformatf("%s of %0d beats at %h on port %0d, cycle %0d", env.mem.requested_write[i] ? "AW" : "AR",
                            env.mem.requested_beats[i], address, env.mem.requested_port[i],
                            env.mem.requested_cycle[i]);
        count++;
      end
    end
    return count;
  endfunction

  // One high address bit of the next AR of a port issuer (after the block
  // generator), then of the next AW of the send path (after the burst
  // contexts), flipped in mid-job. The shadow makes the right request, so the
  // release gate holds the upset one and the job is restored: every
  // AR and AW the memory model sees lies in the job's buffers and rings, the
  // upset address never reaches a port, and the job ends OK and exact.
  task lockstep_issuer_addr();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    int kinds[2] = '{4, 5};
    int strays;
    string first;
    bit fired;
    boot();
    start_log();
    env.traffic(40, 20, 10, 1);
    set_watchdog(1_000_000);
    foreach (kinds[k]) begin
      // forward coset 2^13 (its fills read coset factors too), then inverse 2^14 bit-reversed
      d = k == 0 ? job(0, 13, 2, 0, 1, 0) : job(1, 14, 2, 1, 0, 1);
      env.mem.clear_requests();
      env.mem.record_on = 1;
      env.submit(d, 1, record);
      record.extra_cycles = ERROR_CYCLES;
      repeat ($urandom_range(500, 4000)) @(posedge env.ctl.clk);
      diverge_primary(kinds[k], env.record_limit(d), fired, 2_000);
      record.fault = fired;
      env.check_next();
      env.mem.record_on = 0;
      pri_watch = 0;
      pop_error_records(records);
      check_lockstep_record(record, fired, records);
      if (fired && pri_wrong_offered == 0)
        fail($sformatf("the upset %s to %h never reached the release gate", kinds[k] == 4 ? "AR" : "AW",
                       pri_wrong_addr));
      if (pri_wrong_taken != 0)
        fail($sformatf("the upset %s to %h left the port %0d times", kinds[k] == 4 ? "AR" : "AW", pri_wrong_addr,
                       pri_wrong_taken));
      strays = outside_job(d, first);
      if (strays > 0) fail($sformatf("%0d requests outside the job's buffers, first %s", strays, first));
      $display("[%0d] %s: upset request to %h held %0d cycles at the gate, %0d requests, all in the job's buffers",
               cycle, primary_registers[kinds[k]], pri_wrong_addr, pri_wrong_offered,
               env.mem.requested_address.size());
      pop_error_records(records);
      env.expect_idle("after an upset issuer address");
    end
    env.finish();
  endtask

  // A drain AW in the last quarter of tile 1 of a two-tile job has the address
  // of the same burst of tile 0 written into the write engine's AW register
  // while the release gate holds its own copy, after the compare. The gate
  // offers the compared copy, so the upset address never reaches a port, and
  // the job is restored from its checkpoint: it must end OK and exact with one
  // LOCKSTEP record, within the one-error limit of a clean run.
  task lockstep_escaped_write();
    cpn_desc clean;
    cpn_desc d;
    cpn_job first;
    cpn_job record;
    cpn_error_record records[$];
    longint signed added;
    bit fired;
    boot();
    start_log();
    env.traffic(40, 0, 0, 0);
    clean = job(0, 14, 2, 0, 0, 0);
    set_watchdog(3 * env.record_limit(clean) + 400_000);
    env.submit(clean, 1, first);
    env.check_next();

    d = new clean;
    d.tag = ~clean.tag;
    env.submit(d, 1, record);
    record.extra_cycles = ERROR_CYCLES;
    pri_escape_lo = d.dst + d.dst_bytes * 3 / 4;
    pri_escape_hi = d.dst + d.dst_bytes;
    pri_escape_back = d.dst_bytes / 2;
    diverge_primary(7, env.record_limit(d), fired);
    if (!fired || env.record_written()) abandon("no drain AW of tile 1 was upset while the job ran");
    record.fault = fired;
    env.check_next();
    pri_watch = 0;
    if (pri_wrong_taken != 0) fail($sformatf("the upset AW to %h left port %0d", pri_wrong_addr, pri_wrong_port));
    $display("[%0d] AW to %h upset to %h at the gate of port %0d, lockstep mismatch at cycle %0d", cycle,
             pri_escape_from, pri_escape_to, pri_wrong_port, ls_mismatch_cycle);
    pop_error_records(records);
    check_lockstep_record(record, fired, records);
    added = longint'(record.done_cycle - record.submit_cycle) - longint'(first.done_cycle - first.submit_cycle);
    $display("PERF one AW register upset at the gate, last quarter of a 2 x 2^14 forward job, latency 40: %0d cycles added, limit %0d",
             added, ERROR_CYCLES);
    if (added > longint'(ERROR_CYCLES))
      fail($sformatf("one AW register upset added %0d cycles, over the limit of %0d", added, ERROR_CYCLES));
    env.expect_idle("after an AW register upset at the gate");
    env.run_job(job(1, 10, 4, 1, 1, 0));
    env.finish();
  endtask

  // Write burst address flipped in one pass of a decomposed 2^15 job (+PASS,
  // 0 T0 to 4 T3, S1 unless given), at an address bit of 32 or above, which
  // takes the burst outside every area the job may write. The release gate
  // must hold the upset burst, so its address never reaches AW. Without
  // to_end a soft reset then ends the job, which keeps the case short, and the
  // next jobs are exact. With to_end the recovery runs to the job's record,
  // which must say OK with exact data and one LOCKSTEP error record.
  task lockstep_addr_pass(bit to_end);
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    int pass;
    int unsigned misplaced;
    bit seen;
    bit fired;
    pass = plusarg("PASS", cpn_pass_monitor::S1);
    boot_wide();
    start_log();
    env.traffic(40, 0, 0, 0);
    d = job(0, 15, 1, 0, 0, 0);
    set_watchdog(env.record_limit(d) + 400_000);
    submit_watched(d, record);
    record.extra_cycles = ERROR_CYCLES;
    wait_pass(pass, record, seen);
    if (!seen) abandon($sformatf("pass %s was not seen before the record", env.passes.names[pass]));
    requests.clear();
    requests.on = 1;
    misplaced = pri_misplaced;
    pri_bit_lo = 32;
    diverge_primary(2, env.record_limit(d), fired);
    pri_bit_lo = 0;
    if (!fired || env.record_written()) abandon("no write burst address was flipped while the job ran");
    if (env.passes.current != pass)
      fail($sformatf("the flip came in pass %s, not in %s", env.passes.names[env.passes.current],
                     env.passes.names[pass]));
    if (pri_misplaced != misplaced) fail("the flip did not land on the write burst address alone");
    if (to_end) begin
      record.fault = 1;
      check_watched(record);
    end else begin
      repeat (400) @(posedge env.ctl.clk);
    end
    requests.on = 0;
    if (requests.writes.exists(pri_addr_after))
      fail($sformatf("the upset write burst went out: AW at %h (flipped from %h)", pri_addr_after, pri_addr_before));
    $display("[%0d] write burst address %h flipped to %h in pass %s, held at the gate", cycle, pri_addr_before,
             pri_addr_after, env.passes.names[pass]);
    if (to_end) begin
      // The burst may still belong to the pass before, whose drain overlaps this one's first reads.
      if (pass > 0 && !env.passes.inside_area(pri_addr_before, env.passes.write_area[pass])) pass--;
      pop_error_records(records);
      expect_lockstep_entry(record, records, pass + 1,
                            $sformatf("write address flip in a %s burst", env.passes.names[pass]));
    end else begin
      soft_reset_clears($sformatf("%0d cycles after the lockstep mismatch", cycle - ls_mismatch_cycle));
    end
    env.expect_idle("after a write address flip in a decomposed pass");
    env.run_job(job(2, 10, 4, 1, 1, 0));
    env.finish();
  endtask

  // Sequencer state flipped in mid-drain with W beats and B responses owed
  task lockstep_mid_drain();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule slow;
    cpn_error_record records[$];
    longint unsigned limit;
    bit fired;
    boot();
    start_log();
    env.traffic(40, 20, 20, 1);
    d = job(1, 14, 3, 0, 0, 1);
    slow = env.add_error(1, d.dst, d.dst + d.dst_bytes, CPN_RESP_OKAY, 0, -1);
    slow.delay = 400;
    set_watchdog(2 * env.record_limit(d) + ERROR_CYCLES);
    requests.clear();
    requests.on = 1;
    env.submit(d, 1, record);
    record.extra_cycles = ERROR_CYCLES;
    limit = cycle + env.record_limit(d);
    while (!(w_beats_owed() && b_owed()) && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    fired = 0;
    if (!env.record_written() && cycle < limit) diverge_primary(3, 1_000, fired);
    else fail("no drain with W beats and B responses owed was seen before the record");
    record.fault = fired;
    env.check_next();
    requests.on = 0;
    env.clear_rules();
    pop_error_records(records);
    check_lockstep_record(record, fired, records);
    if (fired && requests.written_again() == 0) fail("no burst owed at the mismatch was written again");
    env.expect_idle("after a mismatch in mid-drain");
    env.run_job(job(2, 12, 2, 1, 1, 0));
    env.finish();
  endtask

  // Sequencer state flipped in mid-job, then a soft reset while the resync
  // runs
  task lockstep_soft_reset();
    cpn_desc d;
    cpn_job record;
    int unsigned mismatches;
    bit fired;
    boot();
    start_log();
    env.traffic(40, 20, 10, 1);
    d = job(1, 14, 2, 0, 0, 1);
    set_watchdog(2 * env.record_limit(d) + 400_000);
    env.submit(d, 1, record);
    repeat ($urandom_range(2_000, 8_000)) @(posedge env.ctl.clk);
    diverge_primary(3, env.record_limit(d), fired);
    if (!fired || env.record_written()) abandon("no mismatch while the job ran, so no resync could meet the reset");
    repeat ($urandom_range(0, 12)) @(posedge env.ctl.clk);
    soft_reset_clears($sformatf("%0d cycles after the lockstep mismatch", cycle - ls_mismatch_cycle));
    env.expect_idle("after a soft reset during a resync");
    mismatches = ls_mismatches;
    run_next_jobs();
    if (ls_mismatches != mismatches) fail("lockstep mismatch in the jobs after the soft reset");
    env.finish();
  endtask

  // COST OF A LATE READ ERROR
  // DECERR on one of the last source bursts of a one-tile 2^13 inverse coset
  // job at 200 cycles of latency, against a clean run of the same job
  task rollback_cost_late_read();
    cpn_desc clean;
    cpn_desc d;
    cpn_job first;
    cpn_job record;
    cpn_err_rule rule;
    cpn_error_record records[$];
    longint unsigned clean_cycles;
    longint signed added;
    int bursts;
    boot();
    env.traffic(200, 0, 0, 0);
    clean = job(0, 13, 1, 1, 1, 0);
    set_watchdog(2 * env.record_limit(clean) + ERROR_CYCLES);
    env.submit(clean, 1, first);
    env.check_next();
    clean_cycles = first.done_cycle - first.submit_cycle;

    d = new clean;
    d.tag = ~clean.tag;
    bursts = int'(d.src_bytes / 1024);
    rule = env.add_error(0, d.src, d.src + d.src_bytes, CPN_RESP_DECERR, bursts - 1 - $urandom_range(3), 1);
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;
    env.check_next();
    if (rule.hits != 1) fail($sformatf("the read error rule hit %0d bursts, not one", rule.hits));
    env.clear_rules();
    pop_error_records(records);
    if (rule.hits == 1) begin
      expect_counts(record, 1, 0, 16'h1 << CPN_EF_RRESP, "one DECERR on a late source burst");
      expect_one_tile_record(records, d, CPN_EF_RRESP, 0, 0, "one DECERR on a late source burst");
    end
    added = longint'(record.done_cycle - record.submit_cycle) - longint'(clean_cycles);
    $display("PERF one DECERR on a late source burst of a 2^13 inverse coset job, latency 200: %0d cycles clean, %0d added, limit %0d",
             clean_cycles, added, ERROR_CYCLES);
    if (added > longint'(ERROR_CYCLES))
      fail($sformatf("one read error added %0d cycles, over the limit of %0d", added, ERROR_CYCLES));
    env.expect_idle("after a late read error");
    env.finish();
  endtask

  // FAULT SOAK
  longint unsigned clean_reads[2];  // first and last job AR of the clean run, from its doorbell
  longint unsigned clean_writes[2];

  function void note_phases(cpn_job clean);
    clean_reads = '{0, 0};
    clean_writes = '{0, 0};
    if (requests.first_read != '1)
      clean_reads = '{requests.first_read - clean.submit_cycle, requests.last_read - clean.submit_cycle};
    if (requests.first_write != '1)
      clean_writes = '{requests.first_write - clean.submit_cycle, requests.last_write - clean.submit_cycle};
  endfunction

  // The primary's burst registers change only while a request is live, so
  // their flip is armed in the first half of the job's read or write phase of
  // the clean run. Without a clean run it is armed at the job's first request.
  task primary_due(cpn_job record, bit write, output longint unsigned due);
    longint unsigned phase[2];
    longint unsigned limit;
    phase = write ? clean_writes : clean_reads;
    if (phase[1] > phase[0]) begin
      due = record.submit_cycle + phase[0] + $urandom_range(32'((phase[1] - phase[0]) / 2));
      return;
    end
    limit = cycle + env.record_limit(record.d);
    while ((write ? requests.first_write : requests.first_read) == '1 && !env.record_written() && cycle < limit)
      @(posedge env.ctl.clk);
    due = cycle;
  endtask

  // Plants a fault of the given kind in the running job; span is the job's
  // clean run time, so that the fault lands while it runs.
  task soak_inject(cpn_job record, int kind, longint unsigned span, output bit injected, output cpn_err_rule rule);
    cpn_desc d;
    longint unsigned due;
    longint unsigned limit;
    int unsigned count_before;
    int bursts;
    int primary;  // register of a primary divergence
    bit on_table;  // tbuf is written at the table load, early in the job
    d = record.d;
    injected = 0;
    rule = null;
    on_table = kind <= 1 && $urandom_range(3) == 0;
    primary = $urandom_range(3);
    due = cycle + (on_table ? 0 : 50 + $urandom_range(span / 3));
    if (kind == 4 && primary < 3) primary_due(record, primary == 2, due);
    limit = cycle + env.record_limit(d);
    case (kind)
      5, 6: begin
        bursts = int'(d.src_bytes / 1024);
        rule = env.add_error(0, d.src, d.src + d.src_bytes, kind == 5 ? CPN_RESP_SLVERR : CPN_RESP_DECERR,
                             $urandom_range(bursts > 1 ? bursts - 1 : 0), 1);
        return;
      end
      7, 8: begin
        bursts = int'(d.dst_bytes / 1024);
        rule = env.add_error(1, d.dst, d.dst + d.dst_bytes, kind == 7 ? CPN_RESP_SLVERR : CPN_RESP_DECERR,
                             $urandom_range(bursts > 1 ? bursts - 1 : 0), 1);
        return;
      end
      default: ;
    endcase
    while (cycle < due && !env.record_written()) @(posedge env.ctl.clk);
    if (env.record_written()) return;
    case (kind)
      9: begin
        while (!(factor_read_open(d) && (d.log_n <= CPN_LOG_TILE || env.passes.current == cpn_pass_monitor::T3)) &&
               !env.record_written() && cycle < limit)
          @(posedge env.ctl.clk);
        if (env.record_written() || cycle >= limit) return;
        count_before = ls_forced;
        env.fault.arm_lockstep(cycle, 1);
        repeat (2) @(negedge env.ctl.clk);
        env.fault.disarm_lockstep();
        injected = ls_forced != count_before;
        if (injected && !factor_read_open(d)) fail("the drain factor burst closed before the shadow diverged");
      end
      0, 1: begin
        void'(env.fault.arm_write_flip(on_table ? "tbuf" : "cbuf", kind == 1));
        while (write_flip_on && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
        injected = !write_flip_on;
        write_flip_on = 0;
      end

      // Not every lane has live results in every stage, so the armed lane
      // changes until one fires.
      2: begin
        count_before = lane_forced;
        while (lane_forced == count_before && !env.record_written() && cycle < limit) begin
          env.fault.arm_lane(cycle, $urandom_range(1));
          repeat (300) if (lane_forced == count_before) @(posedge env.ctl.clk);
          env.fault.disarm_lane();
        end
        injected = lane_forced != count_before;
      end
      3: begin
        count_before = ls_forced;
        env.fault.arm_lockstep(cycle, 1);
        repeat (2) @(negedge env.ctl.clk);
        env.fault.disarm_lockstep();
        injected = ls_forced != count_before;
      end
      default: diverge_primary(primary, limit - cycle, injected);
    endcase
  endtask

  // measure runs the job clean first, for its phases and, with cost, its time
  task soak_job(cpn_fault_tally tally, cpn_desc clean, int kind, bit measure, bit cost, bit reverse);
    cpn_desc d;
    cpn_job first;
    cpn_job record;
    cpn_err_rule rule;
    cpn_error_record records[$];
    longint unsigned clean_cycles;
    longint signed added;
    bit injected;
    clean_cycles = env.record_limit(clean) / 3;
    foreach (env.ports[i]) env.ports[i].reverse = reverse;
    clean_reads = '{0, 0};
    clean_writes = '{0, 0};
    requests.floor = clean.src;
    if (measure) begin
      requests.clear();
      requests.on = 1;
      env.submit(clean, 1, first);
      wait_or_show(first);
      env.check_next();
      requests.on = 0;
      note_phases(first);
      clean_cycles = first.done_cycle - first.submit_cycle;
      d = new clean;
      d.tag = ~clean.tag;
    end else begin
      d = clean;
    end
    $display("[%0d] soak: %s in %s%s", cycle, soak_kinds[kind], d.show(), reverse ? ", newest burst first" : "");
    requests.clear();
    requests.on = 1;
    upset_clear();
    if (d.log_n > CPN_LOG_TILE) env.passes.start(d);
    env.submit(d, 1, record);
    record.extra_cycles = ERROR_CYCLES;
    soak_inject(record, kind, clean_cycles, injected, rule);
    record.fault = injected || rule != null;

    // A flipped word that a replay overwrites before any read leaves no trace,
    // so the record is judged after the job, once the hook knows.
    record.may_mask = kind <= 1;
    wait_or_show(record);
    env.check_next();
    requests.on = 0;
    if (kind <= 1 && injected && flip_outcome == 1 && record.record[CPN_C_RETRIES_LSB+:32] == 0 &&
        record.record[CPN_C_CORRECTED_LSB+:32] == 0 && record.record[CPN_C_FLAGS_LSB+:16] == 0)
      fail($sformatf("a flipped word was read, but the record shows no trace of it for %s", d.show()));
    if (rule != null) begin
      injected = rule.hits == 1;
      env.clear_rules();
    end
    // The primary hook reports its own miss.
    if (!injected && kind != 4) fail($sformatf("%s never reached the engine in %s", soak_kinds[kind], d.show()));
    pop_error_records(records);
    if (injected) soak_expect(record, kind, records);
    tally.note(record, injected, env.count_wrong(record), records.size());
    env.expect_idle($sformatf("after a soak job with a %s", soak_kinds[kind]));
    if (!cost || !measure || !injected) return;
    added = longint'(record.done_cycle - record.submit_cycle) - longint'(clean_cycles);
    $display("[%0d] soak: %s added %0d cycles to %0d, limit %0d", cycle, soak_kinds[kind], added, clean_cycles,
             ERROR_CYCLES);
    if (added > longint'(ERROR_CYCLES))
      fail($sformatf("one %s added %0d cycles, over the limit of %0d, in %s", soak_kinds[kind], added, ERROR_CYCLES,
                     d.show()));
  endtask

  // Record after one soak fault. A flipped word never read leaves no trace.
  function void soak_expect(cpn_job record, int kind, cpn_error_record records[$]);
    int reads;
    string what;
    what = {"one ", soak_kinds[kind]};
    case (kind)
      0, 1: begin
        if (upset_words_read("", reads) == 0) expect_counts(record, 0, 0, 16'h0, {what, " that was never read"});
        else if (kind == 0) expect_counts(record, 0, 1, 16'h1 << CPN_EF_ECC_CORR, what);
        else expect_counts(record, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, what, TILE_CHECK_FLAGS);
      end
      2: expect_check_replay(record, what);
      3, 4, 9: check_lockstep_record(record, 1, records);
      5, 6: expect_counts(record, 1, 0, 16'h1 << CPN_EF_RRESP, what);
      default: expect_counts(record, 1, 0, 16'h1 << CPN_EF_BRESP, what);
    endcase
  endfunction

  // One bit of a stream of its own, which leaves the thread's draws alone
  function bit draw_order(inout int seed);
    int value;
    value = $random(seed);
    return value[16];
  endfunction

  // Random on-chip jobs of up to 2^13 points, each run clean and then with
  // one fault, kinds taken in a random order (+SOAK_JOBS, +SOAK_KINDS as a
  // mask of soak_kinds). A divergence with drain factors owed runs in one
  // more inverse coset job after them, so that the draws of the others stay
  // as they were. +SOAK_DECOMP=1 adds a 2^15 job with a fault, whose cost is
  // not measured, and +SOAK_DECOMP=2 a 2^15 inverse coset job with natural
  // output whose divergence is timed in T3. Each job draws, from a stream of
  // its own, whether the memory returns the newest burst first, each read
  // burst whole (+SOAK_ORDER=0 never, 1 always).
  // With jitter and backpressure (fault_soak_bp) a clean run does not take
  // the same time as the faulty one, so that variant makes no cost check. It
  // still checks the destination against the model and one response per
  // request.
  task fault_soak(bit jitter);
    cpn_fault_tally tally;
    cpn_desc d;
    int order[$];
    int jobs;
    int log_n;
    int rows;
    int kind;
    int decomposed;
    int order_choice;
    int order_seed;
    bit [9:0] kinds;
    if (!hooks_ready()) return;
    tally = new(jitter ? "fault_soak_bp" : "fault_soak");
    jobs = plusarg("SOAK_JOBS", 4);
    kinds = 10'(plusarg("SOAK_KINDS", 'h3FF));
    decomposed = plusarg("SOAK_DECOMP", 0);
    order_choice = plusarg("SOAK_ORDER", -1);
    order_seed = int'(run_seed);
    if (kinds[8:0] == 0 && (jobs > 0 || decomposed == 1)) begin
      fail("+SOAK_KINDS selects none of the first nine fault kinds, which the drawn jobs need");
      return;
    end
    boot_wide();
    start_log();
    if (jitter) env.traffic($urandom_range(20, 200), $urandom_range(10, 60), 10, 1);
    else env.traffic($urandom_range(20, 200), 0, 0, 0);
    set_watchdog(longint'(jobs + kinds[9]) * 120_000 + (decomposed != 0 ? 500_000 : 0));
    for (int j = 0; j < jobs; j++) begin
      if (order.size() == 0)
        for (int k = 0; k < 9; k++) if (kinds[k]) order.insert($urandom_range(order.size()), k);
      kind = order.pop_front();
      log_n = $urandom_range(8, 13);
      rows = 1 << $urandom_range(13 - log_n > 3 ? 3 : 13 - log_n);
      d = job($urandom_range(3), log_n, rows, $urandom_range(1), $urandom_range(1), $urandom_range(1));
      soak_job(tally, d, kind, 1, !jitter, order_choice < 0 ? draw_order(order_seed) : order_choice != 0);
    end
    if (kinds[9] && jobs > 0) begin
      log_n = $urandom_range(8, 13);
      rows = 1 << $urandom_range(13 - log_n > 3 ? 3 : 13 - log_n);
      d = job($urandom_range(3), log_n, rows, 1, 1, $urandom_range(1));
      soak_job(tally, d, 9, 1, !jitter, order_choice < 0 ? draw_order(order_seed) : order_choice != 0);
    end
    if (decomposed == 2) begin
      d = job($urandom_range(3), 15, 1, 1, 1, 0);
      soak_job(tally, d, 9, 0, 0, order_choice < 0 ? draw_order(order_seed) : order_choice != 0);
    end else if (decomposed != 0) begin
      d = job($urandom_range(3), 15, 1, $urandom_range(1), $urandom_range(1), $urandom_range(1));
      kind = $urandom_range(8);
      while (!kinds[kind]) kind = $urandom_range(8);
      soak_job(tally, d, kind, 0, 0, order_choice < 0 ? draw_order(order_seed) : order_choice != 0);
    end
    tally.report();
    env.finish();
  endtask

  // HELD CONSTANT UPSET
  // One bit of one held constant flipped while the job runs, by +CONST: 0 a
  // lane's held p, 1 its mu, 2 its k (once the lanes compute), 3 the read
  // engine's staged N^-1 of an inverse job, 4 a staged factor row of a
  // forward coset job (both while fill multiplies are still to come).
  // Each ends CONST_ERROR with no retry and one final CONST error record.
  task fault_held_const();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    longint unsigned busy_start;
    longint unsigned busy_wanted;
    longint unsigned limit;
    int unsigned flips_before;
    int finals;
    int kind;
    bit staged;
    bit [7:0] status;
    bit [15:0] flags;
    bit [31:0] retries;
    string names[5] = '{"a lane's held p", "a lane's held mu", "a lane's held k", "the staged N^-1",
                        "a staged factor row"};
    if (!hooks_ready()) return;
    kind = plusarg("CONST", 0);
    if (kind < 0 || kind > 4) begin
      fail($sformatf("+CONST=%0d names no held constant", kind));
      return;
    end
    staged = kind >= 3;
    boot();
    env.traffic(40, 20, 5, 1);
    // Two tiles, so that fill multiplies of the second follow the flip of a staged value.
    case (kind)
      3: d = job($urandom_range(3), 12, 8, 1, $urandom_range(1), $urandom_range(1));
      4: d = job($urandom_range(3), 12, 8, 0, 1, $urandom_range(1));
      default: d = job($urandom_range(3), 13, 2, $urandom_range(1), 0, $urandom_range(1));
    endcase
    set_watchdog(2 * env.record_limit(d));
    env.submit(d, 1, record);
    record.status = CPN_ST_CONST_ERROR;
    record.fault = 1;
    limit = cycle + env.record_limit(d);
    if (staged) begin
      flips_before = staged_flips;
      env.fault.arm_staged(cycle + $urandom_range(100, 600), kind == 3 ? 1 : 2);
      while (staged_flips == flips_before && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
      staged_armed = 0;
      if (staged_flips == flips_before) fail($sformatf("%s was not flipped before the record", names[kind]));
    end else begin
      busy_start = lane_busy_cycles;
      busy_wanted = 200 + $urandom_range(2_000);
      while (lane_busy_cycles - busy_start < busy_wanted && !env.record_written() && cycle < limit)
        @(posedge env.ctl.clk);
      flips_before = held_flips;
      env.fault.arm_held(cycle, kind);
      repeat (2) @(negedge env.ctl.clk);
      held_target = -1;
      if (held_flips == flips_before) fail($sformatf("%s was flipped in no lane before the record", names[kind]));
    end
    env.check_next();
    status = record.record[CPN_C_STATUS_LSB+:8];
    flags = record.record[CPN_C_FLAGS_LSB+:16];
    retries = record.record[CPN_C_RETRIES_LSB+:32];
    $display("[%0d] record after %s was flipped: status %0d, retries %0d, flags %h", cycle, names[kind], status,
             retries, flags);
    pop_error_records(records);
    if (status == CPN_ST_CONST_ERROR) begin
      // No retry, and the final record names the check that ended the job.
      if (!flags[CPN_EF_CONST]) fail($sformatf("%s flipped, record flags %h without CONST", names[kind], flags));
      if (retries != 0) fail($sformatf("%s flipped: CONST_ERROR after %0d retries, expected none", names[kind], retries));
      finals = 0;
      foreach (records[i])
      if (records[i].final_record) begin
        finals++;
        if (records[i].kind != CPN_EF_CONST || records[i].tag != d.tag || records[i].index != 32'(d.ring_index))
          fail($sformatf("final error record (%s), expected kind %0d tag %h index %0d", records[i].show(),
                         CPN_EF_CONST, d.tag, d.ring_index));
      end
      if (finals != 1) fail($sformatf("%0d final error records after CONST_ERROR, expected one", finals));
    end
    env.expect_idle("after a held constant upset");
    env.run_job(job($urandom_range(3), 12, 2, 1, 1, 0));
    env.finish();
  endtask

  // SECDED OF THE AXI ENGINE STORES
  // Arms the stores under the unit until a flip placed after a write is read,
  // at most eight times; a flip overwritten before any read is tried again.
  task store_flip(cpn_job record, string unit, bit pair, output bit armed);
    longint unsigned limit;
    longint unsigned fired;
    armed = 0;
    limit = cycle + env.record_limit(record.d);
    for (int attempt = 0; attempt < 8 && !env.record_written(); attempt++) begin
      flip_outcome = 0;
      if (env.fault.arm_write_flip(unit, pair) == 0) begin
        fail($sformatf("fault injector: no RAM model under a path with '%s'", unit));
        return;
      end
      while (write_flip_on && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
      if (write_flip_on) begin
        write_flip_on = 0;
        return;
      end
      @(negedge env.ctl.clk);
      armed = 1;
      fired = cycle;
      while (flip_outcome == 0 && !env.record_written() && cycle < fired + 4_000) @(posedge env.ctl.clk);
      if (flip_outcome != 2) return;
      $display("[%0d] fault: the flipped word was overwritten before any read, trying another", cycle);
    end
  endtask

  // Every multiply burst reads its factors from the factor store, and the
  // first word read after arming is flipped just before that read. One B of
  // the job is answered SLVERR, so that a reissue reads the store as well.
  task reissue_flip(cpn_job record, string unit, bit pair, output bit armed);
    longint unsigned limit;
    int bursts;
    cpn_err_rule rule;
    armed = 0;
    flip_outcome = 0;
    limit = cycle + env.record_limit(record.d);
    bursts = int'(record.d.dst_bytes / 1024);
    rule = env.add_error(1, record.d.dst, record.d.dst + record.d.dst_bytes, CPN_RESP_SLVERR,
                         $urandom_range(bursts > 1 ? bursts - 1 : 0), 1);
    if (env.fault.arm_read_flip(unit, pair) == 0) begin
      fail($sformatf("fault injector: no RAM model under a path with '%s'", unit));
      return;
    end
    while (read_flip_on && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    if (read_flip_on) begin
      read_flip_on = 0;
      return;
    end
    armed = 1;
    while (flip_outcome == 0 && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
  endtask

  // One job for the read engine's landing rows, one for the write engine's
  // burst buffers and one inverse coset job for its factor store (+PAIR=1
  // for two-bit flips). The factor store round also has the BRESP reissue
  // that reads the store, with its retry and error record.
  task ecc_axi_store();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    string units[3] = '{"u_rd.u_land.", "u_wr.u_buf.", "u_wr.u_mul.u_store."};
    bit [31:0] corrected_before;
    bit [31:0] corrected_after;
    bit [31:0] retries_before;
    bit [31:0] retries_after;
    bit [31:0] retries;
    bit [31:0] corrected;
    bit [15:0] flags;
    bit [15:0] reissue_flag;
    int unsigned reissues;
    int ecc_records;
    int bresp_records;
    bit pair;
    bit armed;
`ifndef CPN_RAM_BACKDOOR
    fail("built without the RAM backdoor (CPN_RAM_BACKDOOR), so no bit can be flipped");
    return;
`endif
    pair = plusarg("PAIR", 0) != 0;
    boot();
    start_log();
    env.traffic(40, 20, 5, 1);
    foreach (units[round]) begin
      d = job(round, 13, 2, round == 2, round == 2, round % 2);
      if (round == 0) set_watchdog(3 * (env.record_limit(d) + ERROR_CYCLES) + 200_000);
      env.lite.read(CPN_R_ECC_CORRECTED, corrected_before);
      env.lite.read(CPN_R_TILE_RETRIES, retries_before);
      env.submit(d, 1, record);
      record.fault = 1;
      record.extra_cycles = ERROR_CYCLES;
      reissues = round == 2;
      reissue_flag = reissues != 0 ? 16'h1 << CPN_EF_BRESP : 16'h0;
      if (reissues != 0) begin
        reissue_flip(record, units[round], pair, armed);
      end else begin
        repeat ($urandom_range(100, 3_000)) @(posedge env.ctl.clk);
        store_flip(record, units[round], pair, armed);
      end
      env.check_next();
      env.lite.read(CPN_R_ECC_CORRECTED, corrected_after);
      env.lite.read(CPN_R_TILE_RETRIES, retries_after);
      pop_error_records(records);
      if (!armed || flip_outcome != 1) begin
        fail($sformatf("no flipped word of a store under '%s' was read, so the fault never reached the engine in %s",
                       units[round], d.show()));
        continue;
      end
      retries = record.record[CPN_C_RETRIES_LSB+:32];
      corrected = record.record[CPN_C_CORRECTED_LSB+:32];
      flags = record.record[CPN_C_FLAGS_LSB+:16];
      if (corrected_after - corrected_before != corrected || retries_after - retries_before != retries)
        fail($sformatf("ECC_CORRECTED and TILE_RETRIES moved by %0d and %0d, the record counts %0d and %0d",
                       corrected_after - corrected_before, retries_after - retries_before, corrected, retries));
      if (!pair && (corrected != 1 || retries != reissues || flags != ((16'h1 << CPN_EF_ECC_CORR) | reissue_flag)))
        fail($sformatf("one-bit flip in a store under '%s': record corrected %0d, retries %0d, flags %h, expected 1, %0d and flags %h",
                       units[round], corrected, retries, flags, reissues, (16'h1 << CPN_EF_ECC_CORR) | reissue_flag));
      if (pair && (retries != 1 + reissues || !flags[CPN_EF_ECC_UNCORR] || flags[CPN_EF_RRESP] ||
                   flags[CPN_EF_BRESP] != (reissues != 0)))
        fail($sformatf("two-bit flip in a store under '%s': record retries %0d, flags %h, expected %0d retries and ECC_UNCORR%s",
                       units[round], retries, flags, 1 + reissues, reissues != 0 ? " with BRESP" : " without a response error"));
      ecc_records = 0;
      bresp_records = 0;
      foreach (records[i]) begin
        if (records[i].kind == CPN_EF_ECC_UNCORR && !records[i].final_record) ecc_records++;
        if (records[i].kind == CPN_EF_BRESP && !records[i].final_record) bresp_records++;
      end
      if (records.size() != ecc_records + bresp_records || ecc_records != int'(pair) || bresp_records != reissues)
        fail($sformatf("%s flip in a store under '%s': %0d error records, %0d of kind %0d and %0d of kind %0d, expected %0d and %0d, none final",
                       pair ? "two-bit" : "one-bit", units[round], records.size(), ecc_records, CPN_EF_ECC_UNCORR,
                       bresp_records, CPN_EF_BRESP, int'(pair), reissues));
    end
    env.expect_idle("after the store flips");
    env.run_job(job(3, 12, 2, 1, 1, 1));
    env.finish();
  endtask
