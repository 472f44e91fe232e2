  // CACHED TWIDDLE TABLE ECC
  // Directed checks of the twiddle buffer's table handling: a two-bit error
  // in a cached table word clears and reloads the table before the replay,
  // and a one-bit error is written back and counted once however often the
  // word is read.

  // Flips one bit, or two neighbouring bits, of tbuf bank word (bank, word)
  task flip_table_word(int bank, int word, bit pair, output bit read);
    int chosen[$];
    int ram;
    int position;
    longint unsigned limit;
    env.fault.select($sformatf("u_tbuf.g_bank[%0d].", bank), chosen);
    read = 0;
    if (chosen.size() != 1) begin
      fail($sformatf("%0d RAM models for tbuf bank %0d", chosen.size(), bank));
      return;
    end
    ram = chosen[0];
    if (pair) begin
      env.fault.double_flip(ram, word);
    end else begin
      position = $urandom_range(ram_width[ram] - 1);
      env.fault.flip(ram, word, position);
      $display("[%0d] fault: %s word %0d bit %0d flipped", cycle, ram_path[ram], word, position);
    end
    limit = cycle + 20_000;
    while (flip_outcome == 0 && cycle < limit && !env.record_written()) @(posedge env.ctl.clk);
    read = flip_outcome == 1;
    if (!read) $display("[%0d] fault: the flipped table word was %s", cycle,
                        flip_outcome == 2 ? "overwritten before any read" : "not read");
  endtask

  task table_ecc();
    cpn_desc d;
    cpn_desc keep;
    cpn_job record;
    cpn_fault_tally tally;
    int records;
    bit [15:0] kinds;
    bit read;
    bit [31:0] retries;
    bit [31:0] corrected;
`ifndef CPN_RAM_BACKDOOR
    fail("built without the RAM backdoor (CPN_RAM_BACKDOOR), so no bit can be flipped");
    return;
`endif
    boot();
    env.traffic(20, 10, 5, 1);
    tally = new("table_ecc");

    // Two-bit error in a table word while tile 1 of a batch of four computes
    d = job(0, 14, 4, 0, 0, 0);
    env.submit(d, 1, record);
    record.fault = 1;
    repeat (12_000) @(posedge env.ctl.clk);
    flip_table_word(2, 0, 1, read);
    if (!read) fail("the two-bit table flip was never read");
    check_faulty(tally, record, 1, records, kinds);
    retries = record.record[CPN_C_RETRIES_LSB+:32];
    if (record.record[CPN_C_STATUS_LSB+:8] != CPN_ST_OK || retries != 1)
      fail($sformatf("two-bit table error: status %0d, retries %0d, expected OK and one retry",
                     record.record[CPN_C_STATUS_LSB+:8], retries));

    // Two-bit error in a table word read while the rest of the table still
    // loads: the load finishing afterwards must not make the table valid
    d = job(1, 14, 2, 0, 0, 0);
    env.submit(d, 1, record);
    record.fault = 1;
    repeat (1_200) @(posedge env.ctl.clk);
    flip_table_word(2, 0, 1, read);
    if (!read) fail("the two-bit table flip during the load was never read");
    check_faulty(tally, record, 1, records, kinds);
    retries = record.record[CPN_C_RETRIES_LSB+:32];
    if (record.record[CPN_C_STATUS_LSB+:8] != CPN_ST_OK || retries != 1)
      fail($sformatf("two-bit table error during the load: status %0d, retries %0d, expected OK and one retry",
                     record.record[CPN_C_STATUS_LSB+:8], retries));

    // The reloaded table serves a job with KEEP
    keep = job(1, 14, 1, 0, 0, 1);
    keep.twd = d.twd;
    keep.keep = 1;
    env.run_job(keep);

    // Two-bit error after the load, found only by the next job with KEEP:
    // that job's replay must reload the table too
    d = job(1, 12, 8, 0, 0, 0);
    env.run_job(d);
    flip_table_word(3, 1, 1, read);  // not read yet: the engine is idle
    keep = job(1, 12, 8, 0, 0, 0);
    keep.twd = d.twd;
    keep.keep = 1;
    env.submit(keep, 1, record);
    record.fault = 1;
    check_faulty(tally, record, 1, records, kinds);
    retries = record.record[CPN_C_RETRIES_LSB+:32];
    if (record.record[CPN_C_STATUS_LSB+:8] != CPN_ST_OK || retries != 1)
      fail($sformatf("two-bit error in a kept table: status %0d, retries %0d, expected OK and one retry",
                     record.record[CPN_C_STATUS_LSB+:8], retries));

    // One-bit error in a table word read many times: one correction
    d = job(2, 14, 3, 1, 0, 0);
    env.submit(d, 1, record);
    record.fault = 1;
    repeat (9_000) @(posedge env.ctl.clk);
    flip_table_word(1, 0, 0, read);
    if (!read) fail("the one-bit table flip was never read");
    check_faulty(tally, record, 1, records, kinds);
    corrected = record.record[CPN_C_CORRECTED_LSB+:32];
    retries = record.record[CPN_C_RETRIES_LSB+:32];
    if (record.record[CPN_C_STATUS_LSB+:8] != CPN_ST_OK || corrected != 1 || retries != 0)
      fail($sformatf("one-bit table error: status %0d, corrected %0d, retries %0d, expected OK, 1 and 0",
                     record.record[CPN_C_STATUS_LSB+:8], corrected, retries));
    run_clean(tally, job(3, 12, 1, 0, 0, 1));
    tally.report();
    env.finish();
  endtask

  // A two-bit error in a table word of a row pass of a 2^15 job (+PASS: 1
  // for S1, 3 for S3): the pass reloads its table before the replay, and the
  // job ends OK and exact with one retry.
  task table_ecc_pass();
    cpn_desc d;
    cpn_job record;
    cpn_fault_tally tally;
    int pass;
    int records;
    bit [15:0] kinds;
    bit seen;
    bit read;
`ifndef CPN_RAM_BACKDOOR
    fail("built without the RAM backdoor (CPN_RAM_BACKDOOR), so no bit can be flipped");
    return;
`endif
    pass = plusarg("PASS", cpn_pass_monitor::S3);
    if (pass != cpn_pass_monitor::S1 && pass != cpn_pass_monitor::S3) begin
      fail($sformatf("+PASS=%0d is not an NTT pass (1 for S1, 3 for S3)", pass));
      return;
    end
    tally = new($sformatf("table_ecc_pass %s", env.passes.names[pass]));
    boot_wide();
    env.traffic(20, 10, 5, 1);
    d = job($urandom_range(3), 15, 1, 0, 0, 0);
    set_watchdog(env.record_limit(d) + ERROR_CYCLES);
    submit_watched(d, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;
    wait_pass(pass, record, seen);
    if (!seen) return;
    repeat (1_500) @(posedge env.ctl.clk);
    flip_table_word(2, 0, 1, read);
    if (!read) fail($sformatf("the two-bit table flip in %s was never read", env.passes.names[pass]));
    check_watched(record);
    env.drain_error_records(records, kinds);
    tally.note(record, read, env.count_wrong(record), records);
    if (record.record[CPN_C_STATUS_LSB+:8] != CPN_ST_OK || record.record[CPN_C_RETRIES_LSB+:32] != 1)
      fail($sformatf("two-bit table error in %s: status %0d, retries %0d, expected OK and one retry",
                     env.passes.names[pass], record.record[CPN_C_STATUS_LSB+:8],
                     record.record[CPN_C_RETRIES_LSB+:32]));
    tally.report();
    env.finish();
  endtask
