  // WRITE ENGINE UPSETS
  // State of the write engine's fault hook (cpn_wr_hook)
  static bit wdata_armed;
  static longint unsigned wdata_after;
  static int unsigned wdata_flips;
  static int wdata_slot;
  static bit wbeat_armed;
  static int wbeat_case;
  static longint unsigned wbeat_after;
  static int unsigned wbeat_flips;
  static bit wr_slot_armed;
  static longint unsigned wr_slot_after;
  static int unsigned wr_slot_flips;
  static bit credit_armed;
  static int credit_case;
  static longint unsigned credit_after;
  static int unsigned credit_flips;
  static bit [11:0] gate_owed;  // owed count of each release gate, port 1 on top

  // Counts the records of one detected error in a tile: one replay, only
  // ECC_UNCORR in the completion record, and one error record of that kind
  // that is not final.
  task expect_one_uncorr(cpn_job record, string what);
    cpn_error_record records[$];
    bit [31:0] retries;
    bit [15:0] flags;
    int ecc_records;
    pop_error_records(records);
    retries = record.record[CPN_C_RETRIES_LSB+:32];
    flags = record.record[CPN_C_FLAGS_LSB+:16];
    $display("[%0d] record after %s: retries %0d, flags %h, %0d error records", cycle, what, retries, flags,
             records.size());
    if (retries != 1 || flags != (16'h1 << CPN_EF_ECC_UNCORR))
      fail($sformatf("%s: record retries %0d, flags %h, expected one retry and ECC_UNCORR alone", what, retries,
                     flags));
    ecc_records = 0;
    foreach (records[i]) if (records[i].kind == CPN_EF_ECC_UNCORR && !records[i].final_record) ecc_records++;
    if (records.size() != 1 || ecc_records != 1)
      fail($sformatf("%s: %0d error records, %0d of kind %0d and not final, expected exactly one", what,
                     records.size(), ecc_records, CPN_EF_ECC_UNCORR));
  endtask

  // One data bit of a W beat flipped in the register that drives the pins,
  // once its burst has begun, so the wrong beat reaches memory. Its tile is
  // flagged and replayed, and the job ends OK with exact data.
  task port_wdata_upset();
    cpn_desc d;
    cpn_job record;
    longint unsigned limit;
    int unsigned flips_before;
    if (!hooks_ready()) return;
    boot();
    env.traffic(40, 20, 5, 1);
    d = job($urandom_range(3), 13, 2, $urandom_range(1), $urandom_range(1), $urandom_range(1));
    set_watchdog(2 * (env.record_limit(d) + ERROR_CYCLES));
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;
    limit = cycle + env.record_limit(d);
    flips_before = wdata_flips;
    wdata_after = cycle + $urandom_range(100, 4_000);
    wdata_armed = 1;
    while (wdata_flips == flips_before && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    wdata_armed = 0;
    if (wdata_flips == flips_before) fail("no W beat was flipped at the pins before the record");
    env.check_next();
    expect_one_uncorr(record, $sformatf("a W data register flipped at the pins (tile slot %0d)", wdata_slot));
    env.expect_idle("after a W data register upset");
    env.run_job(job($urandom_range(3), 12, 2, 0, 0, 0));
    env.finish();
  endtask

  // A W beat from the wrong buffer (+CASE=0) or a burst sent before it was
  // gathered (+CASE=1, forward jobs, so no drain multiply). The beats fail
  // their check at the pins against the burst their AW named, the tile is
  // flagged and replayed, and the job ends OK with exact data.
  task wbeat_check();
    cpn_desc d;
    cpn_job record;
    longint unsigned limit;
    int unsigned flips_before;
    string names[2] = '{"a W beat read from the wrong buffer", "a burst sent before it was gathered"};
    if (!hooks_ready()) return;
    wbeat_case = plusarg("CASE", 0);
    if (wbeat_case < 0 || wbeat_case > 1) begin
      fail($sformatf("+CASE=%0d names no W beat upset", wbeat_case));
      return;
    end
    boot();
    env.traffic(40, 20, 5, 1);
    d = job($urandom_range(3), 13, 2, 0, 0, $urandom_range(1));
    set_watchdog(2 * (env.record_limit(d) + ERROR_CYCLES));
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;
    limit = cycle + env.record_limit(d);
    flips_before = wbeat_flips;
    wbeat_after = cycle + $urandom_range(100, 4_000);
    wbeat_armed = 1;
    while (wbeat_flips == flips_before && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    wbeat_armed = 0;
    if (wbeat_flips == flips_before) fail($sformatf("%s was not injected before the record", names[wbeat_case]));
    env.check_next();
    expect_one_uncorr(record, names[wbeat_case]);
    env.expect_idle($sformatf("after %s", names[wbeat_case]));
    env.run_job(job($urandom_range(3), 12, 2, 0, 0, 0));
    env.finish();
  endtask

  // One copy of a W credit register flipped for one edge: the mark of a
  // waiting AW cleared once the AW stands at the port (+CASE=0) or set while
  // the release gate holds it (+CASE=1), the credit count of a port with a
  // burst queued (+CASE=2), or the release gate's AW mark or owed count while
  // an AW waits at the port (+CASE=3). Ports hold AWREADY back at random, so
  // AWs wait there often. The job ends OK and exact with no replay, and the
  // gates owe no beats once the engine is idle.
  task w_credit_upset();
    cpn_desc d;
    cpn_job record;
    longint unsigned limit;
    int unsigned flips_before;
    if (!hooks_ready()) return;
    credit_case = plusarg("CASE", 0);
    if (credit_case < 0 || credit_case > 3) begin
      fail($sformatf("+CASE=%0d names no W credit upset", credit_case));
      return;
    end
    boot();
    env.traffic(40, 20, 30, 1);
    d = job($urandom_range(3), 12, 2, 0, 0, $urandom_range(1));
    set_watchdog(2 * env.record_limit(d));
    env.submit(d, 1, record);
    limit = cycle + env.record_limit(d);
    flips_before = credit_flips;
    credit_after = cycle + $urandom_range(100, 2_000);
    credit_armed = 1;
    while (credit_flips == flips_before && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    credit_armed = 0;
    if (credit_flips == flips_before) fail("no W credit register was upset before the record");
    env.check_next();
    env.expect_idle("after a W credit upset");
    if (gate_owed != 0) fail($sformatf("release gates owe W beats at idle (%h)", gate_owed));
    env.run_job(job($urandom_range(3), 10, 2, 0, 0, 0));
    env.finish();
    if (gate_owed != 0) fail($sformatf("release gates owe W beats at the end (%h)", gate_owed));
  endtask

  // A free write slot marked busy in the primary's slot table in mid-job.
  // The next burst on that port takes another ID than the shadow's, so the
  // lockstep restores the job once, and both copies' slot state is all free
  // after the quiesce. The job ends OK and exact, and the next job is clean.
  task lockstep_slot_free_wr();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    longint unsigned limit;
    int unsigned flips_before;
    int unsigned restores;
    if (!hooks_ready()) return;
    boot();
    env.traffic(40, 20, 5, 1);
    d = job($urandom_range(3), 14, 2, 0, 0, $urandom_range(1));
    set_watchdog(3 * env.record_limit(d) + ERROR_CYCLES);
    restores = ls_restores;
    env.submit(d, 1, record);
    record.extra_cycles = ERROR_CYCLES;
    limit = cycle + env.record_limit(d);
    flips_before = wr_slot_flips;
    wr_slot_after = cycle + $urandom_range(100, 8_000);
    wr_slot_armed = 1;
    while (wr_slot_flips == flips_before && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    wr_slot_armed = 0;
    if (wr_slot_flips == flips_before) fail("no free write slot was marked busy before the record");
    record.fault = 1;
    env.check_next();
    pop_error_records(records);
    check_lockstep_record(record, 1, records);
    if (ls_restores - restores != 1)
      fail($sformatf("a write slot marked busy: %0d restores, expected one restore from the checkpoint",
                     ls_restores - restores));
    env.expect_idle("after a write slot was marked busy");
    env.run_job(job($urandom_range(3), 13, 2, 0, 0, 0));
    env.finish();
  endtask
