  // WRITE ORDER AT THE PORTS
  // Both write ports take an AW only in a cycle after a W beat of its burst,
  // which AXI4 allows a subordinate, so W beats must not wait for AWREADY.
  task w_before_aw();
    cpn_desc d;
    cpn_job record;
    boot();
    env.traffic(10, 30, 0, 1);
    foreach (env.ports[i]) env.ports[i].aw_after_w = 1;
    d = job($urandom_range(3), 5, 1, 0, 0, $urandom_range(1));
    set_watchdog(2 * env.record_limit(d));
    env.submit(d, 1, record);
    env.check_next();
    env.finish();
  endtask

  // WRITE REISSUES AGAINST RETRY_LIMIT
  // Every write of one destination burst is answered with an error, at
  // RETRY_LIMIT 0 and then 2. Each reissue counts against the tile, so the
  // burst goes out RETRY_LIMIT + 1 times and the job ends RETRY_LIMIT.
  task write_retry_limit();
    int limits[2] = '{0, 2};
    cpn_desc d;
    cpn_job record;
    cpn_err_rule rule;
    cpn_error_record records[$];
    longint unsigned line_address;
    bit [1:0] answer;
    bit [31:0] retries_before;
    bit [31:0] retries_after;
    bit [31:0] retries;
    bit [15:0] flags;
    int limit;
    boot();
    env.traffic(20, 10, 5, 1);
    foreach (limits[round]) begin
      limit = limits[round];
      env.set_retry_limit(limit);
      d = job(round, $urandom_range(5, 10), 1, $urandom_range(1), 0, $urandom_range(1));
      line_address = d.dst + LINE_BYTES * longint'($urandom_range(int'(d.dst_bytes / LINE_BYTES) - 1));
      answer = $urandom_range(1) ? CPN_RESP_SLVERR : CPN_RESP_DECERR;
      rule = env.add_error(1, line_address, line_address + LINE_BYTES, answer, 0, -1);
      env.lite.read(CPN_R_TILE_RETRIES, retries_before);
      env.mem.clear_requests();
      env.mem.record_on = 1;
      env.submit(d, 1, record);
      record.fault = 1;
      record.status = CPN_ST_RETRY_LIMIT;
      record.expected.delete();
      env.check_next();
      env.expect_idle($sformatf("after a persistent write error at RETRY_LIMIT %0d", limit));
      env.clear_rules();
      env.mem.record_on = 0;
      foreach (env.mem.requested_address[i])
        if (env.mem.requested_write[i] && line_address >= env.mem.requested_address[i] &&
            line_address < env.mem.requested_address[i] + LINE_BYTES * longint'(env.mem.requested_beats[i]))
          $display("[%0d] write of the failing burst: AW at %h, %0d beats, port %0d, cycle %0d", cycle,
                   env.mem.requested_address[i], env.mem.requested_beats[i], env.mem.requested_port[i],
                   env.mem.requested_cycle[i]);
      env.lite.read(CPN_R_TILE_RETRIES, retries_after);
      pop_error_records(records);

      retries = record.record[CPN_C_RETRIES_LSB+:32];
      flags = record.record[CPN_C_FLAGS_LSB+:16];
      $display("[%0d] RETRY_LIMIT %0d, response %0d on line %h: %0d writes of the burst, record retries %0d", cycle,
               limit, answer, line_address, rule.hits, retries);
      if (rule.hits != limit + 1)
        fail($sformatf("the burst with line %h was written %0d times at RETRY_LIMIT %0d, expected %0d",
                       line_address, rule.hits, limit, limit + 1));
      if (retries != 32'(limit) || flags != (16'h1 << CPN_EF_BRESP) ||
          record.record[CPN_C_CORRECTED_LSB+:32] != 0 || record.record[CPN_C_FAIL_TILE_LSB+:32] != 0)
        fail($sformatf("RETRY_LIMIT %0d: record retries %0d, flags %h, corrected %0d, tile %0d, expected %0d, BRESP alone, 0 and 0",
                       limit, retries, flags, record.record[CPN_C_CORRECTED_LSB+:32],
                       record.record[CPN_C_FAIL_TILE_LSB+:32], limit));
      if (retries_after - retries_before != 32'(limit))
        fail($sformatf("TILE_RETRIES moved by %0d at RETRY_LIMIT %0d, expected %0d", retries_after - retries_before,
                       limit, limit));
      check_reissue_records(records, d, limit);
    end

    env.set_retry_limit(3);
    env.run_job(job(2, 10, 1, 0, 0, 0));
    env.run_job(job(3, 9, 2, 1, 0, 1));
    env.finish();
  endtask

  // WRITE ERROR OF AN ABANDONED ATTEMPT
  // The first drain burst of the only tile to be answered SLVERR waits 20,000
  // cycles for it. Two-bit upsets of cbuf taken once that burst has gone out
  // make the drain read an uncorrectable word, which replays the tile at once.
  // The replay writes the burst again, so the error of the abandoned attempt
  // is neither reissued nor counted: two writes of the burst, RETRIES 1, one
  // ECC_UNCORR record, and the job ends OK and exact at RETRY_LIMIT 2.
  task bresp_abandoned();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule rule;
    cpn_error_record records[$];
    longint unsigned limit;
    longint unsigned line_address;
    int read;
    int reads;
    int writes;
`ifndef CPN_RAM_BACKDOOR
    fail("built without the RAM backdoor (CPN_RAM_BACKDOOR), so no bit can be flipped");
    return;
`endif
    boot();
    env.traffic(20, 10, 5, 1);
    env.set_retry_limit(2);
    d = job(0, 14, 1, $urandom_range(1), 0, 0);
    upset_clear();
    rule = env.add_error(1, d.dst, d.dst + d.dst_bytes, CPN_RESP_SLVERR, 0, 1);
    rule.delay = 20_000;
    env.mem.clear_requests();
    env.mem.record_on = 1;
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES + 20_000;
    limit = cycle + env.record_limit(d);
    while (rule.hits == 0 && cycle < limit) @(posedge env.ctl.clk);
    env.fault.upset("cbuf", 64, 1);
    env.check_next();
    env.clear_rules();
    env.mem.record_on = 0;
    line_address = rule.hit_address;
    writes = 0;
    foreach (env.mem.requested_address[i])
      if (env.mem.requested_write[i] && line_address >= env.mem.requested_address[i] &&
          line_address < env.mem.requested_address[i] + LINE_BYTES * longint'(env.mem.requested_beats[i]))
        writes++;
    read = upset_words_read("cbuf", reads);
    pop_error_records(records);
    $display("[%0d] burst at %h: %0d writes, %0d error hits, upset words read %0d, record retries %0d, flags %h",
             cycle, line_address, writes, rule.hits, read, record.record[CPN_C_RETRIES_LSB+:32],
             record.record[CPN_C_FLAGS_LSB+:16]);
    if (read == 0) fail("no upset cbuf word was read, so the tile was not replayed during its drain");
    if (rule.hits != 1 || writes != 2)
      fail($sformatf("the burst at %h was written %0d times with %0d errors, expected 2 and 1", line_address, writes,
                     rule.hits));
    expect_counts(record, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, "a SLVERR of the attempt that an uncorrectable word ended",
                  TILE_CHECK_FLAGS);
    expect_one_tile_record(records, d, CPN_EF_ECC_UNCORR, 0, 0, "a SLVERR of an abandoned attempt");
    env.run_job(job(1, 9, 1, 0, 0, 0));
    env.finish();
  endtask

  // One BRESP record for each reissue, whose RETRY counts that reissue, then
  // the record of the error with no reissue left, which ends the job.
  function void check_reissue_records(cpn_error_record records[$], cpn_desc d, int limit);
    bit final_record;
    int retry;
    if (records.size() != limit + 1) begin
      fail($sformatf("%0d error records at RETRY_LIMIT %0d, expected %0d", records.size(), limit, limit + 1));
      return;
    end
    foreach (records[i]) begin
      final_record = i == limit;
      retry = final_record ? limit : i + 1;
      if (records[i].tag != d.tag || records[i].index != 32'(d.ring_index) || records[i].kind != CPN_EF_BRESP ||
          records[i].pass != 0 || records[i].tile != 0 || records[i].retry != 8'(retry) ||
          records[i].final_record != final_record)
        fail($sformatf("error record %0d (%s), expected tag %h kind %0d pass 0 retry %0d tile 0 index %0d final %0d",
                       i, records[i].show(), d.tag, CPN_EF_BRESP, retry, d.ring_index, final_record));
    end
  endfunction

  // FETCH STOP BY CTRL.ENABLE
  // Three descriptors are posted at once, and ENABLE is cleared in the cycle
  // after the second job's first data read, while only two have been read.
  // The second job finishes, and the third is read only once ENABLE is set
  // again.
  task enable_stop_fetch();
    cpn_desc descs[3];
    cpn_job jobs[3];
    longint unsigned ring_lo;
    longint unsigned ring_hi;
    longint unsigned limit;
    longint unsigned cleared_cycle;
    longint unsigned enabled_cycle;
    longint unsigned third_read_cycle;
    int next_request;
    int fetches;
    int fetches_at_clear;
    bit data_seen;
    bit [31:0] status;
    boot();
    env.traffic(60, 0, 0, 1);
    descs[0] = job(0, 10, 1, 0, 0, 0);
    descs[1] = job(1, 10, 1, 1, 0, 1);
    descs[2] = job(2, 5, 1, 0, 0, 0);
    ring_lo = env.ring.dring_base;
    ring_hi = ring_lo + 128 * longint'(env.ring.dring_size());
    set_watchdog(4 * env.record_limit(descs[0]));
    env.mem.clear_requests();
    env.mem.record_on = 1;
    next_request = 0;
    fetches = 0;
    env.submit(descs[0], 0, jobs[0]);
    env.submit(descs[1], 0, jobs[1]);
    env.submit(descs[2], 1, jobs[2]);
    foreach (jobs[i]) jobs[i].submit_cycle = env.ring.doorbell_cycle;

    // Second job's first data read
    limit = cycle + 2 * env.record_limit(descs[0]);
    data_seen = 0;
    while (!data_seen && cycle < limit) begin
      @(negedge env.ctl.clk);
      for (; next_request < env.mem.requested_address.size() && !data_seen; next_request++) begin
        if (is_fetch(next_request, ring_lo, ring_hi)) fetches++;
        else if (reads_job(next_request, descs[1])) data_seen = 1;
      end
    end
    if (!data_seen) begin
      fail("the second job made no data read");
      abandon("the case needs the second job under way");
    end
    fetches_at_clear = fetches;
    $display("[%0d] second job's first data read at %h, cycle %0d", cycle, env.mem.requested_address[next_request-1],
             env.mem.requested_cycle[next_request-1]);
    env.lite.write(CPN_R_CTRL, 32'd0);
    cleared_cycle = cycle;
    $display("[%0d] write of CTRL with ENABLE 0 answered, %0d descriptors read before it", cycle, fetches_at_clear);
    for (; next_request < env.mem.requested_address.size(); next_request++)
      if (is_fetch(next_request, ring_lo, ring_hi)) fetches++;
    if (fetches != 2)
      fail($sformatf("%0d descriptors read when the ENABLE clear was answered, so the case needs two", fetches));

    // Second job runs with ENABLE 0
    env.check_next();
    env.lite.read(CPN_R_STATUS, status);
    if (env.record_written())
      fail("the second job ended before STATUS was read, so FETCH_STOPPED was not seen while it ran");
    else if (!status[CPN_STAT_BUSY] || status[CPN_STAT_FETCH_STOPPED])
      fail($sformatf("STATUS %h while the second job runs with ENABLE 0, expected BUSY 1 and FETCH_STOPPED 0",
                     status));
    env.check_next();
    env.wait_ports_idle(200_000, "after the second job");
    env.lite.read(CPN_R_STATUS, status);
    if (status[CPN_STAT_BUSY] || !status[CPN_STAT_FETCH_STOPPED])
      fail($sformatf("STATUS %h once the second job has ended with ENABLE 0, expected BUSY 0 and FETCH_STOPPED 1",
                     status));
    env.lite.expect_value(CPN_R_DRING_HEAD, '1, 2, "DRING_HEAD with ENABLE 0 after two jobs");
    repeat (2_000) @(posedge env.ctl.clk);
    if (env.record_written()) fail("the third job wrote its record while ENABLE was 0");
    for (; next_request < env.mem.requested_address.size(); next_request++)
      if (is_fetch(next_request, ring_lo, ring_hi)) begin
        fetches++;
        if (fetches == 3)
          fail($sformatf("descriptor %0d read on port %0d at cycle %0d, %0d cycles after the ENABLE clear was answered",
                         descs[2].ring_index, env.mem.requested_port[next_request],
                         env.mem.requested_cycle[next_request], env.mem.requested_cycle[next_request] - cleared_cycle));
      end

    // Third job after ENABLE is set again
    env.lite.write(CPN_R_CTRL, 32'h1 << CPN_CTRL_ENABLE);
    enabled_cycle = cycle;
    env.check_next();
    third_read_cycle = 0;
    for (; next_request < env.mem.requested_address.size(); next_request++)
      if (is_fetch(next_request, ring_lo, ring_hi)) begin
        fetches++;
        if (third_read_cycle == 0) third_read_cycle = env.mem.requested_cycle[next_request];
      end
    env.mem.record_on = 0;
    if (fetches != 3) fail($sformatf("%0d descriptor reads in all, expected 3", fetches));
    else if (third_read_cycle != 0)
      $display("[%0d] descriptor %0d read at cycle %0d, %0d cycles after ENABLE was set again", cycle,
               descs[2].ring_index, third_read_cycle, third_read_cycle - enabled_cycle);
    env.finish();
  endtask

  function bit is_fetch(int request, longint unsigned ring_lo, longint unsigned ring_hi);
    return !env.mem.requested_write[request] && env.mem.requested_address[request] >= ring_lo &&
        env.mem.requested_address[request] < ring_hi;
  endfunction

  function bit reads_job(int request, cpn_desc d);
    longint unsigned address;
    address = env.mem.requested_address[request];
    if (env.mem.requested_write[request]) return 0;
    return (address >= d.src && address < d.src + d.src_bytes) || (address >= d.twd && address < d.twd + d.twd_bytes);
  endfunction
