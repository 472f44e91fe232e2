  // R DATA REGISTER UPSETS
  // One job for the input registers of the read engine and one for its beat
  // registers, each with one bit flipped in a fill or coset factor beat
  // (+PAIR=1 for two bits of one code). One bit is corrected when the
  // landing row is read and counted once, two flag the tile, which is
  // replayed with one ECC_UNCORR error record. Every job ends OK and exact.
  task port_rdata_upset();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    string stages[2] = '{"input", "beat"};
    bit [31:0] corrected_before;
    bit [31:0] corrected_after;
    bit [31:0] retries_before;
    bit [31:0] retries_after;
    int unsigned flips_before;
    int ecc_records;
    bit pair;
    if (!hooks_ready()) return;
    pair = plusarg("PAIR", 0) != 0;
    boot();
    env.traffic(40, 20, 5, 1);
    foreach (stages[stage]) begin
      d = job($urandom_range(3), 13, 2, 0, $urandom_range(1), $urandom_range(1));
      if (stage == 0) set_watchdog(3 * (env.record_limit(d) + ERROR_CYCLES) + 200_000);
      env.lite.read(CPN_R_ECC_CORRECTED, corrected_before);
      env.lite.read(CPN_R_TILE_RETRIES, retries_before);
      env.submit(d, 1, record);
      record.fault = 1;
      record.extra_cycles = ERROR_CYCLES;
      flips_before = rdata_flips;
      rdata_stage = stage;
      rdata_pair = pair;
      rdata_after = cycle + $urandom_range(100, 3_000);
      rdata_armed = 1;
      while (rdata_armed && !env.record_written()) @(posedge env.ctl.clk);
      rdata_armed = 0;
      env.check_next();
      env.lite.read(CPN_R_ECC_CORRECTED, corrected_after);
      env.lite.read(CPN_R_TILE_RETRIES, retries_after);
      pop_error_records(records);
      if (rdata_flips == flips_before) begin
        fail($sformatf("no beat was flipped in the %s registers before the record of %s", stages[stage], d.show()));
        continue;
      end
      if (corrected_after - corrected_before != record.record[CPN_C_CORRECTED_LSB+:32] ||
          retries_after - retries_before != record.record[CPN_C_RETRIES_LSB+:32])
        fail($sformatf("ECC_CORRECTED and TILE_RETRIES moved by %0d and %0d, the record counts %0d and %0d",
                       corrected_after - corrected_before, retries_after - retries_before,
                       record.record[CPN_C_CORRECTED_LSB+:32], record.record[CPN_C_RETRIES_LSB+:32]));
      if (pair) expect_counts(record, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, $sformatf("two-bit flip in the %s registers", stages[stage]));
      else expect_counts(record, 0, 1, 16'h1 << CPN_EF_ECC_CORR, $sformatf("one-bit flip in the %s registers", stages[stage]));
      ecc_records = 0;
      foreach (records[i]) if (records[i].kind == CPN_EF_ECC_UNCORR && !records[i].final_record) ecc_records++;
      if (records.size() != int'(pair) || ecc_records != int'(pair))
        fail($sformatf("%s flip in the %s registers: %0d error records, %0d of kind %0d, expected %0d, none final",
                       pair ? "two-bit" : "one-bit", stages[stage], records.size(), ecc_records, CPN_EF_ECC_UNCORR,
                       int'(pair)));
    end
    env.expect_idle("after the R data register flips");
    env.run_job(job(3, 12, 2, 1, 1, 1));
    env.finish();
  endtask

  // FREE SLOT UPSETS
  // One bit of a free slot map of the read engine flipped in mid-job, in the
  // primary (+COPY=0) or in the lockstep shadow (+COPY=1), by +CASE: 0 a busy
  // slot freed below the lowest free one, 1 the lowest free slot marked busy.
  // A busy slot freed in the primary is not taken while its burst or rows
  // are owed, so the job ends OK and exact with a clean record. Every other
  // upset makes the next AR of that port differ between the copies, and the
  // job must end OK and exact after one restore from the checkpoint, with
  // one LOCKSTEP error record. The next job is clean.
  task lockstep_slot_free();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    string cases[2] = '{"busy slot freed", "free slot marked busy"};
    string copies[2] = '{"primary", "shadow"};
    string what;
    int unsigned flips_before;
    int unsigned restores;
    int slot_kind;
    int copy;
    bit masked;
    if (!hooks_ready()) return;
    slot_kind = plusarg("CASE", 0);
    copy = plusarg("COPY", 0);
    if (slot_kind < 0 || slot_kind > 1 || copy < 0 || copy > 1) begin
      fail($sformatf("+CASE=%0d +COPY=%0d names no free slot upset", slot_kind, copy));
      return;
    end
    what = $sformatf("%s in the %s", cases[slot_kind], copies[copy]);
    masked = copy == 0 && slot_kind == 0;
    boot();
    env.traffic(40, 20, 5, 1);
    d = job($urandom_range(3), 14, 2, 0, 0, $urandom_range(1));
    set_watchdog(3 * (env.record_limit(d) + ERROR_CYCLES) + 200_000);
    restores = ls_restores;
    env.submit(d, 1, record);
    record.fault = !masked;
    record.extra_cycles = ERROR_CYCLES;
    flips_before = slot_flips;
    slot_case = slot_kind;
    slot_copy = copy;
    slot_after = cycle + $urandom_range(1_000, 6_000);
    slot_armed = 1;
    while (slot_armed && !env.record_written()) @(posedge env.ctl.clk);
    slot_armed = 0;
    if (slot_flips == flips_before) abandon($sformatf("no free slot bit was flipped (%s) while the job ran", what));
    env.check_next();
    pop_error_records(records);
    if (masked) begin
      expect_counts(record, 0, 0, 16'h0, what);
      if (records.size() != 0) fail($sformatf("%s: %0d error records, expected none", what, records.size()));
    end else begin
      check_lockstep_record(record, 1, records);
    end
    if (ls_restores - restores != int'(!masked))
      fail($sformatf("%s: %0d restores, expected %0d restores from the checkpoint", what,
                     ls_restores - restores, int'(!masked)));
    env.expect_idle($sformatf("after a free slot upset (%s)", what));
    env.run_job(job(3, 13, 2, 1, 0, 1));
    env.finish();
  endtask
