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
