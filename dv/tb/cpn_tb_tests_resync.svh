  // LOCKSTEP RECOVERY COST AND RESYNC CORNERS

  // One LOCKSTEP error record of the job, not final, in the given pass (0
  // on-chip, 1 T0 to 5 T3), and LOCKSTEP alone in the record's flags
  function void expect_lockstep_entry(cpn_job record, cpn_error_record records[$], int pass, string what);
    bit [15:0] flags;
    flags = record.record[CPN_C_FLAGS_LSB+:16];
    if (flags != 16'h1 << CPN_EF_LOCKSTEP || record.record[CPN_C_CORRECTED_LSB+:32] != 0)
      fail($sformatf("%s: record flags %h, corrected %0d, expected flags %h and no correction", what, flags,
                     record.record[CPN_C_CORRECTED_LSB+:32], 16'h1 << CPN_EF_LOCKSTEP));
    if (records.size() != 1) begin
      fail($sformatf("%s: %0d error records, expected one LOCKSTEP record", what, records.size()));
      return;
    end
    if (records[0].tag != record.d.tag || records[0].index != 32'(record.d.ring_index) ||
        records[0].kind != CPN_EF_LOCKSTEP || records[0].pass != 4'(pass) || records[0].final_record)
      fail($sformatf("%s: error record (%s), expected tag %h kind %0d pass %0d index %0d final 0", what,
                     records[0].show(), record.d.tag, CPN_EF_LOCKSTEP, pass, record.d.ring_index));
  endfunction

  // The first AW of the recorded requests from index on that writes inside
  // [low, high); its index, or -1
  function int first_write_inside(int from, longint unsigned low, longint unsigned high);
    for (int i = from; i < env.mem.requested_address.size(); i++)
      if (env.mem.requested_write[i] && env.mem.requested_address[i] >= low && env.mem.requested_address[i] < high)
        return i;
    return -1;
  endfunction

  // An 8 x 2^14 forward batch at 200 cycles of latency, clean and then again
  // on the same buffers with one divergence while tile 4 or 5 computes, or
  // with +AT=P at P % of the clean run: a compared output bit in the shadow's
  // view, or with +SIDE=1 the primary's sequencer state. Tile 3's first drain
  // write marks the start of tile 4.
  task lockstep_cost_batch();
    cpn_desc clean;
    cpn_desc d;
    cpn_job first;
    cpn_job second;
    cpn_error_record records[$];
    longint unsigned row_bytes;
    longint unsigned clean_cycles;
    longint unsigned tile4_start;
    longint unsigned delay;
    longint unsigned limit;
    longint signed added;
    int scanned;
    int found;
    int side;
    int at;
    string where;
    bit injected;
    if (!hooks_ready()) return;
    side = plusarg("SIDE", 0);
    at = plusarg("AT", 0);
    boot();
    env.traffic(200, 0, 0, 0);
    clean = job(0, 14, 8, 0, 0, 0);
    set_watchdog(3 * env.record_limit(clean));
    env.submit(clean, 1, first);
    env.check_next();
    clean_cycles = first.done_cycle - first.submit_cycle;

    // Same buffers and shape, so only the divergence differs
    d = new clean;
    d.tag = ~clean.tag;
    row_bytes = ELEM_BYTES << d.log_n;
    env.mem.clear_requests();
    env.mem.record_on = 1;
    env.submit(d, 1, second);
    second.extra_cycles = ERROR_CYCLES;
    limit = cycle + env.record_limit(d);
    scanned = 0;
    found = -1;
    while (found < 0 && !env.record_written() && cycle < limit) begin
      repeat (16) @(posedge env.ctl.clk);
      found = first_write_inside(scanned, d.dst + 3 * row_bytes, d.dst + 4 * row_bytes);
      scanned = env.mem.requested_address.size();
    end
    env.mem.record_on = 0;
    if (found < 0) abandon("no drain write of tile 3 was seen before the record");
    tile4_start = env.mem.requested_cycle[found];
    delay = $urandom_range(500, 2 * TILE_CYCLES - 1_000);
    if (at > 0) begin
      where = $sformatf("at %0d %% of", at);
      while (cycle < second.submit_cycle + clean_cycles * at / 100) @(posedge env.ctl.clk);
      $display("[%0d] divergence due at %0d %% of the clean run", cycle, at);
    end else begin
      where = $sformatf("in tile %0d of", delay < TILE_CYCLES ? 4 : 5);
      while (cycle < tile4_start + delay) @(posedge env.ctl.clk);
      $display("[%0d] divergence due %0d cycles after tile 3's first drain write, in tile %0d", cycle, delay,
               delay < TILE_CYCLES ? 4 : 5);
    end
    if (side == 0) begin
      flip_shadow_output(injected);
    end else begin
      diverge_primary(3, env.record_limit(d), injected);
    end
    if (!injected || env.record_written()) abandon("no divergence while the batch ran");
    second.fault = 1;
    env.check_next();
    pop_error_records(records);
    if (records.size() > 0) $display("[%0d] LOCKSTEP record names tile %0d, retry %0d", cycle, records[0].tile,
                                     records[0].retry);
    expect_lockstep_entry(second, records, 0, {"divergence ", where, " an 8 x 2^14 batch"});
    added = longint'(second.done_cycle - second.submit_cycle) - longint'(clean_cycles);
    $display("PERF one lockstep mismatch %s an 8 x 2^14 forward batch, latency 200: %0d cycles clean, %0d added, limit %0d",
             where, clean_cycles, added, ERROR_CYCLES);
    if (added > longint'(ERROR_CYCLES))
      fail($sformatf("one lockstep mismatch added %0d cycles, over the limit of %0d", added, ERROR_CYCLES));
    env.expect_idle("after a lockstep mismatch in a batch");
    env.finish();
  endtask

  // A 2 x 2^14 forward job at 200 cycles of latency, clean and then again on
  // the same buffers with one AW address bit upset late in the job, in the
  // cycle the AW is first offered: in the shadow's AW register (+SIDE=0), or
  // in the primary's send register (+SIDE=1), so that the gate holds the upset
  // AW. Neither request can have left its port, so the job must be restored
  // from its checkpoint, not restarted from its descriptor, and end OK and
  // exact within the one-error limit.
  task lockstep_held_request();
    cpn_desc clean;
    cpn_desc d;
    cpn_job first;
    cpn_job second;
    cpn_error_record records[$];
    longint unsigned clean_cycles;
    longint signed added;
    int unsigned restores;
    int side;
    bit fired;
    if (!hooks_ready()) return;
    side = plusarg("SIDE", 0);
    boot();
    env.traffic(200, 0, 0, 0);
    clean = job(0, 14, 2, 0, 0, 0);
    set_watchdog(4 * env.record_limit(clean));
    env.submit(clean, 1, first);
    env.check_next();
    clean_cycles = first.done_cycle - first.submit_cycle;

    d = new clean;
    d.tag = ~clean.tag;
    restores = ls_restores;
    env.submit(d, 1, second);
    second.extra_cycles = ERROR_CYCLES;
    while (cycle < second.submit_cycle + clean_cycles * 4 / 5 && !env.record_written()) @(posedge env.ctl.clk);
    diverge_primary(side == 0 ? 8 : 5, env.record_limit(d), fired);
    if (!fired || env.record_written()) abandon("no AW was upset while the job ran");
    second.fault = 1;
    env.check_next();
    pri_watch = 0;
    if (side == 1 && pri_wrong_taken != 0)
      fail($sformatf("the upset AW to %h left its port %0d times", pri_wrong_addr, pri_wrong_taken));
    pop_error_records(records);
    check_lockstep_record(second, fired, records);
    if (ls_restores - restores != 1)
      fail($sformatf("%s: %0d restores, expected one restore from the checkpoint",
                     primary_registers[side == 0 ? 8 : 5], ls_restores - restores));
    added = longint'(second.done_cycle - second.submit_cycle) - longint'(clean_cycles);
    $display("PERF one %s upset held at the gate, four fifths into a 2 x 2^14 forward job, latency 200: %0d cycles clean, %0d added, limit %0d",
             primary_registers[side == 0 ? 8 : 5], clean_cycles, added, ERROR_CYCLES);
    if (added > longint'(ERROR_CYCLES))
      fail($sformatf("one held request upset added %0d cycles, over the limit of %0d", added, ERROR_CYCLES));
    env.expect_idle("after an upset request held at the gate");
    env.finish();
  endtask

  // One compared output bit flipped in the shadow's view 1,000 to 5,000
  // cycles into S1 (+PASS=1) or S3 (+PASS=3) of a 2^15 forward job, against a
  // clean run of the same job
  task lockstep_cost_pass();
    cpn_fault_tally tally;
    cpn_job faulty;
    longint signed added;
    int pass;
    if (!hooks_ready()) return;
    pass = plusarg("PASS", cpn_pass_monitor::S1);
    if (pass != cpn_pass_monitor::S1 && pass != cpn_pass_monitor::S3) begin
      fail($sformatf("+PASS=%0d is not an NTT pass (1 for S1, 3 for S3)", pass));
      return;
    end
    tally = new($sformatf("lockstep_cost_pass %s", env.passes.names[pass]));
    boot_wide();
    env.traffic(200, 0, 10, 1);
    measure_cost($sformatf("lockstep mismatch in %s", env.passes.names[pass]), tally,
                 job($urandom_range(3), plusarg("LOG_N", 15), 1, 0, 0, 0), FAULT_LOCKSTEP_MID, pass, faulty, added);
    env.passes.watched = -1;
    tally.report();
    env.finish();
  endtask

  // Two descriptors in the ring. One high address bit of the second one's
  // fetch is flipped in the primary's port issuer, so the release gate holds
  // that AR, the lockstep mismatches and the gate answers the held fetch
  // itself. The upset AR must never leave a port, both jobs must end OK and
  // exact in ring order, and exactly one LOCKSTEP error record must name one
  // of them, the job whose record carries LOCKSTEP while the other is clean.
  task lockstep_fetch_gate();
    cpn_desc first;
    cpn_desc second;
    cpn_job first_record;
    cpn_job second_record;
    cpn_job named;
    cpn_job other;
    cpn_error_record records[$];
    longint unsigned slot;
    longint unsigned limit;
    longint unsigned flipped;
    bit fetched;
    bit fired;
    boot();
    env.traffic(40, 20, 10, 1);
    set_watchdog(1_000_000);
    first = job(0, 12, 2, 0, 0, 0);
    second = job(1, 11, 2, 1, 1, 1);
    env.mem.clear_requests();
    env.mem.record_on = 1;
    env.submit(first, 0, first_record);
    env.submit(second, 1, second_record);
    first_record.extra_cycles = ERROR_CYCLES;
    second_record.extra_cycles = ERROR_CYCLES;
    slot = env.ring.dring_base + 128 * longint'(second.ring_index);

    // The hook is armed once the first fetch has left its port, so that the
    // flip lands on the second.
    limit = cycle + 20_000;
    fetched = 0;
    while (!fetched && cycle < limit) begin
      @(posedge env.ctl.clk);
      foreach (env.mem.requested_address[i])
        if (!env.mem.requested_write[i] && env.mem.requested_address[i] == slot - 128) fetched = 1;
    end
    env.mem.record_on = 0;
    if (!fetched) abandon("the first descriptor was not fetched");
    diverge_primary(6, env.record_limit(first) + env.record_limit(second), fired, 2_000);
    pri_watch = 0;
    if (!fired) abandon("no descriptor fetch was upset");
    flipped = pri_wrong_addr ^ slot;
    if ($countones(flipped) != 1 || flipped[27:0] != 0)
      fail($sformatf("the upset fetch to %h was not the second descriptor's, at %h", pri_wrong_addr, slot));
    $display("[%0d] fetch of descriptor %0d upset to %h, held %0d cycles at the gate, %s", cycle, second.ring_index,
             pri_wrong_addr, pri_wrong_offered, env.record_written() ? "after the first record" : "while job 0 runs");
    first_record.fault = 1;
    first_record.may_mask = 1;
    second_record.fault = 1;
    second_record.may_mask = 1;
    env.check_next();
    env.check_next();
    if (pri_wrong_offered == 0) fail($sformatf("the upset fetch to %h never reached the release gate", pri_wrong_addr));
    if (pri_wrong_taken != 0)
      fail($sformatf("the upset fetch to %h left the port %0d times", pri_wrong_addr, pri_wrong_taken));
    pop_error_records(records);
    if (records.size() != 1) begin
      fail($sformatf("%0d error records after one upset fetch, expected one LOCKSTEP record", records.size()));
    end else begin
      named = records[0].index == 32'(second.ring_index) ? second_record : first_record;
      other = named == first_record ? second_record : first_record;
      $display("[%0d] the LOCKSTEP record names job %0d (%s)", cycle, named.d.ring_index, records[0].show());
      expect_lockstep_entry(named, records, 0, "upset descriptor fetch");
      if (other.record[CPN_C_FLAGS_LSB+:16] != 0 || other.record[CPN_C_RETRIES_LSB+:32] != 0)
        fail($sformatf("job %0d without the LOCKSTEP record shows flags %h and retries %0d", other.d.ring_index,
                       other.record[CPN_C_FLAGS_LSB+:16], other.record[CPN_C_RETRIES_LSB+:32]));
    end
    env.expect_idle("after an upset descriptor fetch");
    env.run_job(job(2, 10, 4, 0, 1, 0));
    env.finish();
  endtask

  // A soft reset written as soon as a lockstep mismatch is seen, while drain
  // bursts still owe W beats and B responses (B on the destination held 400
  // cycles), so the resync and the reset both finish the same bursts. The
  // engine must end idle with every burst answered once, and the next jobs
  // are exact.
  task lockstep_soft_reset_owed();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule slow;
    longint unsigned limit;
    int unsigned mismatches;
    bit injected;
    boot();
    env.traffic(40, 20, 20, 1);
    d = job(1, 14, 3, 0, 0, 1);
    slow = env.add_error(1, d.dst, d.dst + d.dst_bytes, CPN_RESP_OKAY, 0, -1);
    slow.delay = 400;
    set_watchdog(env.record_limit(d) + 400_000);
    env.submit(d, 1, record);
    limit = cycle + env.record_limit(d);
    while (!(w_beats_owed() && b_owed()) && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    if (env.record_written() || cycle >= limit) abandon("no drain with W beats and B responses owed before the record");
    mismatches = ls_mismatches;
    flip_shadow_output(injected);
    if (!injected || ls_mismatches == mismatches) abandon("no lockstep mismatch while the drain was owed");
    if (!b_owed()) fail("every B was answered before the soft reset could meet the resync");
    soft_reset_clears($sformatf("%0d cycles after the lockstep mismatch, with B responses owed",
                                cycle - ls_mismatch_cycle));
    env.expect_idle("after a soft reset during a resync");
    mismatches = ls_mismatches;
    run_next_jobs();
    if (ls_mismatches != mismatches) fail("lockstep mismatch in the jobs after the soft reset");
    env.finish();
  endtask

  // Four tiles of four 2^12-point rows. The primary's sequencer state is upset
  // early in tile 0's drain, before tile 2 sends a fill into the same half, so
  // the restore must keep tile 0's computed half and only drain it again,
  // writing every burst again, and tile 2 must then fill behind that drain. With +FLIP=1 two bits
  // of the first cbuf word read after that are flipped, which the drain must
  // flag: tile 0 is then replayed from its fill, and the record carries
  // LOCKSTEP and ECC_UNCORR with one retry.
  task lockstep_keep_drain();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    longint unsigned limit;
    int unsigned keeps;
    bit [15:0] flags;
    bit [15:0] want;
    bit fired;
    bit flip;
    flip = plusarg("FLIP", 0);
    boot();
    start_log();
    env.traffic(40, 0, 0, 1);
    d = job(0, 12, 16, 0, 0, 0);
    set_watchdog(2 * env.record_limit(d) + ERROR_CYCLES);
    requests.clear();
    requests.on = 1;
    env.submit(d, 1, record);
    record.extra_cycles = ERROR_CYCLES;
    limit = cycle + env.record_limit(d);
    while (!(w_beats_owed() && b_owed()) && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    if (env.record_written() || cycle >= limit) abandon("no drain with W beats and B responses owed before the record");
    keeps = row_keeps;
    diverge_primary(3, 1_000, fired);
    if (!fired) abandon("the primary sequencer state was not upset while tile 0 drained");
    record.fault = 1;
    while (row_keeps == keeps && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    if (row_keeps != keeps + 1) fail($sformatf("%0d row tiles kept by the restore, expected tile 0", row_keeps - keeps));
    if (flip) begin
      if (env.fault.arm_read_flip(COST_HALF, 1) == 0) fail("fault injector: no cbuf RAM model");
      while (read_flip_on && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
      if (read_flip_on) begin
        read_flip_on = 0;
        fail("no cbuf word was read after the restore");
      end
    end
    env.check_next();
    requests.on = 0;
    pop_error_records(records);
    flags = record.record[CPN_C_FLAGS_LSB+:16];
    want = (16'h1 << CPN_EF_LOCKSTEP) | (flip ? 16'h1 << CPN_EF_ECC_UNCORR : 16'h0);
    if (flags != want || record.record[CPN_C_RETRIES_LSB+:32] != 32'(flip))
      fail($sformatf("record flags %h and %0d retries, expected flags %h and %0d", flags,
                     record.record[CPN_C_RETRIES_LSB+:32], want, flip));
    if (records.size() != 1 + int'(flip))
      fail($sformatf("%0d error records, expected %0d", records.size(), 1 + int'(flip)));
    foreach (records[i]) begin
      if (records[i].final_record || records[i].pass != 4'd0 ||
          !(records[i].kind == CPN_EF_LOCKSTEP || (flip && records[i].kind == CPN_EF_ECC_UNCORR && records[i].tile == 0)))
        fail($sformatf("error record (%s)", records[i].show()));
    end
    if (requests.written_again() == 0) fail("no burst of the kept tile was written again");
    env.expect_idle("after a restore that kept a computed tile");
    env.finish();
  endtask

  // Arms the gate hook and waits for its flip, up to wait_cycles or the record
  task upset_gate(int channel, int copies, int copy, bit at_handshake, longint unsigned lo, longint unsigned hi,
                  longint unsigned to_lo, longint unsigned to_hi, longint unsigned wait_cycles, output bit fired);
    int unsigned forced_before;
    longint unsigned limit;
    forced_before = gate_forced;
    gate_channel = channel;
    gate_copies = copies;
    gate_copy = copy;
    gate_at_handshake = at_handshake;
    gate_lo = lo;
    gate_hi = hi;
    gate_to_lo = to_lo;
    gate_to_hi = to_hi;
    gate_armed = 1;
    limit = cycle + wait_cycles;
    while (gate_forced == forced_before && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    gate_armed = 0;
    fired = gate_forced != forced_before;
  endtask

  // Error records of the FIFO, raw, oldest first
  task pop_error_words(output bit [127:0] words[$]);
    bit [31:0] level;
    bit [31:0] word[4];
    words.delete();
    env.lite.read(CPN_R_ERR_LEVEL, level);
    repeat (level) begin
      env.lite.read(CPN_R_ERR_W0, word[0]);
      env.lite.read(CPN_R_ERR_W1, word[1]);
      env.lite.read(CPN_R_ERR_W2, word[2]);
      env.lite.read(CPN_R_ERR_W3, word[3]);
      env.lite.write(CPN_R_ERR_POP, 32'd1);
      words.push_back({word[3], word[2], word[1], word[0]});
    end
  endtask

  // Each copy of the AR and AW registers of the release gates upset in turn,
  // while the request waits for ready (30 % stalls hold it) and in the cycle
  // the port takes it, in one 2 x 2^14 forward job with the AXI checkers on.
  // One copy is always outvoted, so the job must end OK and exact with no
  // trace at all: no mismatch, flag, retry or error record.
  task lockstep_gate_copy();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    int unsigned mismatches;
    int unsigned upsets;
    bit fired;
    if (!hooks_ready()) return;
    boot();
    start_log();
    env.traffic(40, 10, 30, 1);
    d = job(0, 14, 2, 0, 0, 0);
    set_watchdog(2 * env.record_limit(d));
    mismatches = ls_mismatches;
    upsets = 0;
    env.submit(d, 1, record);
    for (int channel = 0; channel < 2; channel++)
      for (int handshake = 0; handshake < 2; handshake++)
        for (int copy = 0; copy < 3; copy++) begin
          if (channel == 0)
            upset_gate(0, 1, copy, handshake, d.src, d.src + d.src_bytes, d.src, d.src + d.src_bytes, 20_000, fired);
          else
            upset_gate(1, 1, copy, handshake, d.dst, d.dst + d.dst_bytes, d.dst, d.dst + d.dst_bytes, 20_000, fired);
          if (!fired) fail($sformatf("no %s of the job to upset copy %0d of %s", channel == 0 ? "AR" : "AW", copy,
                                     handshake ? "in its handshake cycle" : "while it waits for ready"));
          else upsets++;
          repeat (8) @(posedge env.ctl.clk);
        end
    env.check_next();
    pop_error_records(records);
    if (records.size() != 0) fail($sformatf("%0d error records after single copy upsets, expected none", records.size()));
    if (ls_mismatches != mismatches)
      fail($sformatf("%0d lockstep mismatches after single copy upsets, expected none", ls_mismatches - mismatches));
    $display("[%0d] %0d single copy upsets of the gate registers, job OK and exact", cycle, upsets);
    env.expect_idle("after single copy upsets at the gates");
    env.finish();
  endtask

  // Two copies of an AR (+CASE=0) or AW (+CASE=1) register of a release gate
  // upset alike in the cycle the port takes the request, so the request
  // leaves with one address bit flipped and only the backstop can see it. The
  // read's data is dropped and its tile replayed, so the job ends OK and
  // exact, flagged RRESP. The write fails the job with status ESCAPED and a
  // final LOCKSTEP error record that gives the address that went out. The
  // next job is exact either way.
  task lockstep_gate_backstop();
    cpn_desc d;
    cpn_job record;
    bit [127:0] words[$];
    bit [47:0] address;
    bit [15:0] flags;
    int unsigned mismatches;
    int which;
    bit fired;
    if (!hooks_ready()) return;
    which = plusarg("CASE", 0);
    boot();
    start_log();
    env.traffic(40, 10, 10, 1);
    d = job(0, 14, 1, 0, 0, 0);
    set_watchdog(3 * env.record_limit(d));
    mismatches = ls_mismatches;
    env.submit(d, 1, record);
    record.extra_cycles = ERROR_CYCLES;
    repeat ($urandom_range(200, 2000)) @(posedge env.ctl.clk);
    if (which == 0)
      upset_gate(0, 2, 0, 1, d.src, d.src + d.src_bytes, d.src, d.src + d.src_bytes, env.record_limit(d), fired);
    else upset_gate(1, 2, 0, 1, d.dst, d.dst + d.dst_bytes, d.dst, d.dst + d.dst_bytes, env.record_limit(d), fired);
    if (!fired || env.record_written()) abandon("no request was upset while the job ran");
    record.fault = 1;
    if (which == 1) begin
      record.status = CPN_ST_ESCAPED;
      record.expected.delete();
    end
    env.check_next();
    if (ls_mismatches != mismatches)
      fail($sformatf("%0d lockstep mismatches, expected none: only the backstop can see the upset",
                     ls_mismatches - mismatches));
    pop_error_words(words);
    flags = record.record[CPN_C_FLAGS_LSB+:16];
    if (which == 0) begin
      if (flags != 16'h1 << CPN_EF_RRESP)
        fail($sformatf("read left different: record flags %h, expected RRESP alone", flags));
      if (words.size() != 1 || words[0][CPN_E_KIND_LSB+:4] != CPN_EF_RRESP || words[0][CPN_E_FINAL])
        fail($sformatf("read left different: %0d error records, expected one RRESP record, not final", words.size()));
    end else begin
      if (words.size() != 1) begin
        fail($sformatf("write left different: %0d error records, expected one", words.size()));
      end else begin
        address = {words[0][CPN_E_ADDR_HI_LSB+:16], words[0][CPN_E_TILE_LSB+:32]};
        if (words[0][CPN_E_KIND_LSB+:4] != CPN_EF_LOCKSTEP || !words[0][CPN_E_FINAL] || !words[0][CPN_E_ESCAPED] ||
            words[0][CPN_E_TAG_LSB+:16] != d.tag || 64'(address) != gate_addr_after)
          fail($sformatf("write left different: error record %h, expected a final LOCKSTEP record of tag %h with address %h",
                         words[0], d.tag, gate_addr_after));
        else $display("[%0d] error record gives the address that went out, %h", cycle, address);
      end
    end
    env.expect_idle("after a request that only the backstop saw");
    env.run_job(job(1, 12, 2, 1, 0, 1));
    env.finish();
  endtask

  // The write engine's AW ID is upset in the cycle its AW is first offered,
  // so the gate holds a write whose ID differs from the shadow's and answers
  // it itself during the quiesce. The job must end OK and exact after one
  // restore, every AXI request is answered once, and the next job is clean.
  task lockstep_held_id();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    bit fired;
    if (!hooks_ready()) return;
    boot();
    start_log();
    env.traffic(40, 10, 10, 1);
    d = job(0, 14, 2, 0, 0, 0);
    set_watchdog(3 * env.record_limit(d));
    env.submit(d, 1, record);
    record.extra_cycles = ERROR_CYCLES;
    repeat ($urandom_range(12_000, 16_000)) @(posedge env.ctl.clk);
    upset_gate(2, 1, 0, 0, 0, 0, 0, 0, env.record_limit(d), fired);
    if (!fired || env.record_written()) abandon("no AW ID was upset while the job ran");
    record.fault = 1;
    env.check_next();
    pop_error_records(records);
    check_lockstep_record(record, fired, records);
    env.expect_idle("after a held write with an upset ID");
    env.run_job(job(1, 12, 2, 1, 0, 1));
    env.finish();
  endtask

  // The primary sequencer's table validity bit is cleared in mid-job, after
  // the table has loaded, so the copies disagree on it. A mismatch follows
  // (from the table itself, or from a compared output flipped 2,000 cycles
  // later), and the restore must reload the table in both copies: the job
  // must end OK and exact with one LOCKSTEP error record.
  task lockstep_table_valid();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    int unsigned mismatches;
    bit fired;
    bit injected;
    if (!hooks_ready()) return;
    boot();
    start_log();
    env.traffic(40, 0, 0, 0);
    d = job(0, 14, 2, 0, 0, 0);
    set_watchdog(3 * env.record_limit(d));
    env.submit(d, 1, record);
    record.extra_cycles = ERROR_CYCLES;
    repeat (4_000) @(posedge env.ctl.clk);
    mismatches = ls_mismatches;
    upset_gate(3, 1, 0, 0, 0, 0, 0, 0, env.record_limit(d), fired);
    if (!fired || env.record_written()) abandon("the table was never valid while the job ran");
    repeat (2_000) @(posedge env.ctl.clk);
    if (ls_mismatches == mismatches && !env.record_written()) flip_shadow_output(injected);
    record.fault = 1;
    env.check_next();
    pop_error_records(records);
    check_lockstep_record(record, fired, records);
    env.expect_idle("after an upset of the table validity");
    env.finish();
  endtask
