  // LOCKSTEP RESTORES: REPEATS, TRANSPOSE PASSES, INTERRUPTS AND HELD RECORDS

  function cpn_write_answers start_answers(longint unsigned lo, longint unsigned hi, longint unsigned block_bytes);
    cpn_write_answers answers;
    answers = new(env.ports[0].vif, env.ports[1].vif);
    answers.start(lo, hi, block_bytes);
    fork
      answers.run();
    join_none
    return answers;
  endfunction

  // Until the error FIFO holds level records; 0 when the record or the limit came first
  task wait_error_level(int level, longint unsigned limit, output bit seen);
    bit [31:0] value;
    forever begin
      env.lite.read(CPN_R_ERR_LEVEL, value);
      if (value >= level || env.record_written() || cycle >= limit) break;
      repeat (16) @(posedge env.ctl.clk);
    end
    seen = value >= level;
  endtask

  // A LOCKSTEP record of the job, not final, with the given restore count and resume point
  function void expect_restore_record(cpn_error_record entry, cpn_desc d, int pass, int tile, int restores,
                                      string what);
    if (entry.tag != d.tag || entry.index != 32'(d.ring_index) || entry.kind != CPN_EF_LOCKSTEP ||
        entry.pass != 4'(pass) || entry.tile != 32'(tile) || entry.retry != 8'(restores) || entry.final_record)
      fail($sformatf("%s: error record (%s), expected tag %h kind %0d pass %0d retry %0d tile %0d index %0d final 0",
                     what, entry.show(), d.tag, CPN_EF_LOCKSTEP, pass, restores, tile, d.ring_index));
  endfunction

  function bit slot_written(int index, bit phase);
    line_t record;
    record = env.mem.read_line(env.ring.record_address(index) / LINE_BYTES);
    return record[CPN_C_PHASE] == phase;
  endfunction

  // TWO RESTORES IN ONE JOB
  // A 4 x 2^14 forward batch at 200 cycles of latency, clean and then on the
  // same buffers with a compared output bit flipped in the shadow's view 15 to
  // 35 % into the run, and again once the tile that the first restore resumed
  // at has been written back whole. Each LOCKSTEP record must name the tile
  // that the job resumed at, the oldest whose writes were not all answered
  // OKAY when the record was pushed, and count its restore.
  task lockstep_restore_twice();
    cpn_write_answers answers;
    cpn_desc clean;
    cpn_desc d;
    cpn_job first;
    cpn_job second;
    cpn_error_record records[$];
    longint unsigned clean_cycles;
    longint unsigned tile_bytes;
    longint unsigned due;
    longint unsigned limit;
    longint signed added;
    int resumed[2];
    int tiles;
    bit injected;
    bit seen;
    if (!hooks_ready()) return;
    boot();
    env.traffic(200, 0, 0, 0);
    clean = job(0, 14, 4, 0, 0, 0);
    set_watchdog(3 * env.record_limit(clean) + 2 * ERROR_CYCLES);
    env.submit(clean, 1, first);
    env.check_next();
    clean_cycles = first.done_cycle - first.submit_cycle;

    d = new clean;
    d.tag = ~clean.tag;
    tile_bytes = ELEM_BYTES << d.log_n;
    tiles = int'(d.batch);
    answers = start_answers(d.dst, d.dst + d.dst_bytes, tile_bytes);
    env.submit(d, 1, second);
    second.fault = 1;
    second.extra_cycles = 2 * ERROR_CYCLES;
    limit = cycle + env.record_limit(d) + 2 * ERROR_CYCLES;
    due = cycle + clean_cycles * longint'($urandom_range(15, 35)) / 100;
    while (cycle < due && !env.record_written()) @(posedge env.ctl.clk);

    for (int n = 0; n < 2; n++) begin
      if (env.record_written()) abandon($sformatf("the record came before mismatch %0d", n + 1));
      $display("[%0d] mismatch %0d due with %0d of %0d tiles written back", cycle, n + 1, answers.whole_blocks(),
               tiles);
      flip_shadow_output(injected);
      if (!injected) abandon("the lockstep hook did not fire");
      wait_error_level(n + 1, limit, seen);
      if (!seen) abandon($sformatf("no LOCKSTEP error record was pushed after mismatch %0d", n + 1));
      resumed[n] = answers.whole_blocks();
      $display("[%0d] LOCKSTEP record %0d pushed, %0d cycles after the mismatch, with %0d tiles written back", cycle,
               n + 1, cycle - ls_mismatch_cycle, resumed[n]);
      if (n == 1) break;

      // The second mismatch waits until the resumed tile is whole again.
      while (answers.whole_blocks() <= resumed[0] && !env.record_written() && cycle < limit)
        @(posedge env.ctl.clk);
      repeat ($urandom_range(200, 3_000)) @(posedge env.ctl.clk);
      if (answers.whole_blocks() >= tiles) abandon("every tile was written back before the second mismatch");
    end

    env.check_next();
    pop_error_records(records);
    expect_counts(second, 0, 0, 16'h1 << CPN_EF_LOCKSTEP, "two lockstep restores in one batch");
    if (records.size() != 2) begin
      fail($sformatf("%0d error records after two restores, expected two LOCKSTEP records", records.size()));
    end else begin
      foreach (records[i]) expect_restore_record(records[i], d, 0, resumed[i], i + 1, $sformatf("restore %0d", i + 1));
    end
    added = longint'(second.done_cycle - second.submit_cycle) - longint'(clean_cycles);
    $display("PERF two lockstep restores in a 4 x 2^14 forward batch, latency 200: %0d cycles clean, %0d added, limit %0d",
             clean_cycles, added, 2 * ERROR_CYCLES);
    if (added > longint'(2 * ERROR_CYCLES))
      fail($sformatf("two lockstep restores added %0d cycles, over the limit of %0d for two errors", added,
                     2 * ERROR_CYCLES));
    env.expect_idle("after two lockstep restores");
    env.finish();
  endtask

  // RESTORE IN A TRANSPOSE PASS
  // A 2^15 forward job with natural output at 200 cycles of latency and 10 %
  // backpressure, clean and then with a compared output bit flipped in the
  // shadow's view inside T0 (+PASS=0, 500 to 3,000 cycles after its first
  // read) or T3 (+PASS=4, once every write of S3 has been answered, so that
  // no S3 tile is left to resume at), and with +LATE=1 up to 1,000 cycles
  // after the first tile of the pass is written back whole. The record must
  // name the pass and the tile that the job resumes at: the first tile of
  // the pass whose writes were not all answered OKAY when the record was
  // pushed.
  task lockstep_restore_xpose();
    cpn_write_answers area;
    cpn_write_answers prior;
    cpn_write_answers later;
    cpn_desc clean;
    cpn_desc d;
    cpn_job first;
    cpn_job faulty;
    cpn_error_record records[$];
    longint unsigned clean_cycles;
    longint unsigned limit;
    longint signed added;
    int pass;
    int tiles;
    int resume_pass;
    int resume_tile;
    bit seen;
    bit injected;
    if (!hooks_ready()) return;
    pass = plusarg("PASS", cpn_pass_monitor::T0);
    if (pass != cpn_pass_monitor::T0 && pass != cpn_pass_monitor::T3) begin
      fail($sformatf("+PASS=%0d is not a transpose pass with a resume point (0 for T0, 4 for T3)", pass));
      return;
    end
    boot_wide();
    env.traffic(200, 0, 10, 1);
    clean = job($urandom_range(3), 15, 1, 0, 0, 0);
    set_watchdog(2 * env.record_limit(clean) + ERROR_CYCLES);
    submit_watched(clean, first);
    check_watched(first);
    clean_cycles = first.done_cycle - first.submit_cycle;

    d = new clean;
    d.tag = ~clean.tag;
    tiles = d.size() >> CPN_LOG_TILE;
    submit_watched(d, faulty);
    faulty.extra_cycles = ERROR_CYCLES;
    limit = cycle + env.record_limit(d);
    if (pass == cpn_pass_monitor::T0) begin
      area = start_answers(env.passes.write_area[pass], env.passes.write_area[pass] + env.passes.area_bytes,
                           XPOSE_TILE_BYTES);
      later = start_answers(env.passes.write_area[pass+1], env.passes.write_area[pass+1] + env.passes.area_bytes,
                            XPOSE_TILE_BYTES);
      wait_pass(pass, faulty, seen);
      if (!seen) abandon("T0 was not seen before the record");
      repeat ($urandom_range(500, 3_000)) @(posedge env.ctl.clk);
    end else begin
      wait_pass(cpn_pass_monitor::S3, faulty, seen);
      if (!seen) abandon("S3 was not seen before the record");
      prior = start_answers(env.passes.write_area[pass-1],
                             env.passes.write_area[pass-1] + env.passes.area_bytes, XPOSE_TILE_BYTES);
      wait_pass(pass, faulty, seen);
      if (!seen) abandon("T3 was not seen before the record");
      area = start_answers(env.passes.write_area[pass], env.passes.write_area[pass] + env.passes.area_bytes,
                           XPOSE_TILE_BYTES);
      while (!prior.all_answered() && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
      $display("[%0d] every S3 write answered, %0d of %0d T3 tiles written back", cycle, area.whole_blocks(), tiles);
      repeat ($urandom_range(0, 500)) @(posedge env.ctl.clk);
    end
    // +LATE=1 waits until the first tile of the pass is written back whole,
    // so that the job resumes at its second.
    if (plusarg("LATE", 0) != 0) begin
      while (area.whole_blocks() == 0 && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
      repeat ($urandom_range(0, 1_000)) @(posedge env.ctl.clk);
    end
    if (env.record_written() || env.passes.current != pass || area.whole_blocks() >= tiles)
      abandon($sformatf("%s had ended before the mismatch was due", env.passes.names[pass]));
    flip_shadow_output(injected);
    if (!injected) abandon("the lockstep hook did not fire");
    faulty.fault = 1;
    $display("[%0d] fault: lockstep bit flipped with %0d KB of %s read and %0d KB written", cycle,
             env.passes.read_bytes[pass] / 1024, env.passes.names[pass], env.passes.write_bytes[pass] / 1024);
    wait_error_level(1, limit, seen);
    if (!seen) abandon("no LOCKSTEP error record was pushed after the mismatch");

    // The resume point as the ports saw it when the record was pushed
    resume_pass = pass;
    resume_tile = area.whole_blocks();
    if (resume_tile >= tiles) begin
      if (pass == cpn_pass_monitor::T3 || later.answered.num() != 0)
        abandon($sformatf("%s had written back every tile when the record was pushed", env.passes.names[pass]));
      resume_pass = pass + 1;
      resume_tile = 0;
    end
    $display("[%0d] LOCKSTEP record pushed %0d cycles after the mismatch, resume expected at %s tile %0d", cycle,
             cycle - ls_mismatch_cycle, env.passes.names[resume_pass], resume_tile);

    check_watched(faulty);
    pop_error_records(records);
    expect_counts(faulty, 0, 0, 16'h1 << CPN_EF_LOCKSTEP, $sformatf("lockstep restore in %s", env.passes.names[pass]));
    if (records.size() != 1)
      fail($sformatf("%0d error records after one restore, expected one LOCKSTEP record", records.size()));
    else expect_restore_record(records[0], d, resume_pass + 1, resume_tile, 1, env.passes.names[pass]);
    added = longint'(faulty.done_cycle - faulty.submit_cycle) - longint'(clean_cycles);
    $display("PERF one lockstep restore in %s, 2^15 forward, latency 200, stall 10 %%: %0d cycles clean, %0d added, limit %0d",
             env.passes.names[pass], clean_cycles, added, ERROR_CYCLES);
    if (added > longint'(ERROR_CYCLES))
      fail($sformatf("one lockstep restore added %0d cycles, over the limit of %0d", added, ERROR_CYCLES));
    env.finish();
  endtask

  // RESTORE OF A FLAGGED TRANSPOSE TILE
  // Two bits of a staged cbuf word flipped in T0 of a 2^15 inverse job
  // (+PASS=0) or in T3 of a forward one (+PASS=4), and a compared output bit
  // flipped in the shadow's view +GAP cycles after the move read the word,
  // before the tile's verdict. The specification fixes the outcome, OK and
  // exact with one LOCKSTEP record, but not whether the flagged attempt is
  // counted, so the record may show at most the one replay of the flag. The
  // kind of every error record pushed must stand in the record's flags.
  task lockstep_xpose_flagged();
    cpn_desc clean;
    cpn_desc d;
    cpn_job first;
    cpn_job faulty;
    cpn_error_record records[$];
    longint unsigned clean_cycles;
    longint signed added;
    bit [15:0] flags;
    bit [31:0] retries;
    int pass;
    int lockstep_records;
    int tile_records;
    bit flipped;
    bit injected;
    if (!hooks_ready()) return;
    pass = plusarg("PASS", cpn_pass_monitor::T0);
    if (pass != cpn_pass_monitor::T0 && pass != cpn_pass_monitor::T3) begin
      fail($sformatf("+PASS=%0d is not a transpose pass with a cbuf staging (0 for T0, 4 for T3)", pass));
      return;
    end
    boot_wide();
    env.traffic(30, 0, 0, 0);
    clean = job($urandom_range(3), 15, 1, pass == cpn_pass_monitor::T0, 0, 0);
    set_watchdog(2 * env.record_limit(clean) + 2 * ERROR_CYCLES);
    submit_watched(clean, first);
    check_watched(first);
    clean_cycles = first.done_cycle - first.submit_cycle;

    d = new clean;
    d.tag = ~clean.tag;
    submit_watched(d, faulty);
    env.passes.watched = pass;
    faulty.extra_cycles = 2 * ERROR_CYCLES;
    inject_in_pass(FAULT_CBUF, pass, faulty, flipped);
    if (!flipped) abandon($sformatf("no flipped staged word was read in %s", env.passes.names[pass]));
    repeat (plusarg("GAP", 0)) @(posedge env.ctl.clk);
    flip_shadow_output(injected);
    if (!injected) abandon("the lockstep hook did not fire");
    $display("[%0d] lockstep mismatch %0d cycles after the flipped staged word was read", cycle,
             ls_mismatch_cycle - upset_first_read_cycle());
    faulty.fault = 1;
    check_watched(faulty);
    env.passes.watched = -1;
    pop_error_records(records);

    flags = faulty.record[CPN_C_FLAGS_LSB+:16];
    retries = faulty.record[CPN_C_RETRIES_LSB+:32];
    lockstep_records = 0;
    tile_records = 0;
    foreach (records[i]) begin
      if (records[i].tag != d.tag || records[i].index != 32'(d.ring_index) || records[i].final_record)
        fail($sformatf("error record (%s), expected one of tag %h index %0d, not final", records[i].show(), d.tag,
                       d.ring_index));
      if (!flags[records[i].kind])
        fail($sformatf("error record of kind %0d (%s), but the record's flags %h lack that kind", records[i].kind,
                       records[i].show(), flags));
      if (records[i].kind == CPN_EF_LOCKSTEP) lockstep_records++;
      else tile_records++;
    end
    if (!flags[CPN_EF_LOCKSTEP] || (flags & ~(TILE_CHECK_FLAGS | 16'h1 << CPN_EF_ECC_UNCORR | 16'h1 << CPN_EF_LOCKSTEP)) != 0 ||
        faulty.record[CPN_C_CORRECTED_LSB+:32] != 0 || retries > 1)
      fail($sformatf("flagged %s tile restored: record retries %0d, corrected %0d, flags %h, expected LOCKSTEP with at most one replay of ECC_UNCORR or tile check kinds",
                     env.passes.names[pass], retries, faulty.record[CPN_C_CORRECTED_LSB+:32], flags));
    if (lockstep_records != 1 || tile_records != int'(retries))
      fail($sformatf("%0d LOCKSTEP and %0d tile error records with %0d retries, expected one LOCKSTEP record and one tile record a retry",
                     lockstep_records, tile_records, retries));
    added = longint'(faulty.done_cycle - faulty.submit_cycle) - longint'(clean_cycles);
    $display("PERF staged word flag and lockstep restore in %s, 2^15, latency 30: %0d cycles clean, %0d added, limit %0d for two errors",
             env.passes.names[pass], clean_cycles, added, 2 * ERROR_CYCLES);
    if (added > longint'(2 * ERROR_CYCLES))
      fail($sformatf("a flagged tile and a restore added %0d cycles, over the limit of %0d", added, 2 * ERROR_CYCLES));
    env.finish();
  endtask

  function longint unsigned upset_first_read_cycle();
    longint unsigned first;
    first = 0;
    foreach (upset_first_read[key]) if (upset_first_read[key] > first) first = upset_first_read[key];
    return first;
  endfunction

  // RESTORE MET BY ABORT AND RESETS
  // A 3 x 2^14 forward batch with a compared output bit flipped in the
  // shadow's view while tile 1 computes. Once the restore is over and the
  // resumed tile reads its source again, +CASE=0 writes CTRL.ABORT, 1 a soft
  // reset and 2 asserts rst_n. The engine must end idle with every burst
  // answered once, and the next jobs are exact.
  task lockstep_restore_break();
    cpn_write_answers answers;
    cpn_line_reads lines;
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    longint unsigned limit;
    int action;
    int total;
    bit injected;
    if (!hooks_ready()) return;
    action = plusarg("CASE", 0);
    if (action < 0 || action > 2) begin
      fail($sformatf("+CASE=%0d names no interrupt (0 abort, 1 soft reset, 2 rst_n)", action));
      return;
    end
    boot();
    env.traffic(50, 20, 5, 1);
    d = job(0, 14, 3, 0, 0, 0);
    set_watchdog(3 * env.record_limit(d) + 4 * ERROR_CYCLES);
    answers = start_answers(d.dst, d.dst + d.dst_bytes, ELEM_BYTES << d.log_n);
    lines = start_line_reads(d.src, d.src + d.src_bytes);
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;
    limit = cycle + env.record_limit(d);

    while (answers.answered.num() == 0 && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    repeat ($urandom_range(200, 4_000)) @(posedge env.ctl.clk);
    if (env.record_written()) abandon("the record came before the mismatch");
    flip_shadow_output(injected);
    if (!injected) abandon("the lockstep hook did not fire");
    while (lines.read_again_after(d.src, d.src + d.src_bytes, ls_mismatch_cycle, total) == 0 &&
           !env.record_written() && cycle < limit)
      repeat (32) @(posedge env.ctl.clk);
    if (env.record_written() || cycle >= limit) abandon("no source line was read again after the mismatch");
    $display("[%0d] restore over, source read again %0d cycles after the mismatch", cycle, cycle - ls_mismatch_cycle);
    repeat ($urandom_range(20, 600)) @(posedge env.ctl.clk);
    if (env.record_written()) abandon("the record came before the interrupt");

    case (action)
      0: begin
        record.status = CPN_ST_ABORTED;
        $display("[%0d] abort written during the replay after a restore", cycle);
        env.lite.write(CPN_R_CTRL, (32'h1 << CPN_CTRL_ENABLE) | (32'h1 << CPN_CTRL_ABORT));
        env.check_next();
        expect_counts(record, 0, 0, 16'h1 << CPN_EF_LOCKSTEP, "abort during the replay after a restore");
        pop_error_records(records);
        if (records.size() != 1)
          fail($sformatf("%0d error records, expected the one LOCKSTEP record of the restore", records.size()));
        else expect_restore_record(records[0], d, 0, records[0].tile, 1, "abort after a restore");
        env.expect_idle("after an abort during the replay after a restore");
      end
      1: begin
        soft_reset_clears("during the replay after a restore");
        env.expect_idle("after a soft reset during the replay after a restore");
      end
      default: begin
        $display("[%0d] rst_n asserted during the replay after a restore", cycle);
        env.reset_and_probe($urandom_range(1, 20));
        expect_registers("after rst_n", 0);
        env.lite.expect_value(CPN_R_STATUS, '1, 32'h1 << CPN_STAT_FETCH_STOPPED, "STATUS after rst_n");
        env.bring_up();
      end
    endcase
    run_next_jobs();
    env.finish();
  endtask

  // RECORD WRITE MET BY THE NEXT JOB'S FAILURE
  // A 2 x 2^10 job whose completion record write is answered 3,000 cycles
  // late, and a 2 x 2^11 inverse job behind it. The shadow's view is upset
  // every 64 cycles from the second job's first read on, while the first
  // record's B is still owed, so the second job runs over its RETRY_LIMIT
  // (+LIMIT, 0 unless given) of restores. The first record must reach memory
  // OK and clean, IRQ_STATUS.DONE must not rise before its B, and the second
  // job must end RETRY_LIMIT with one LOCKSTEP record a restore and a final
  // one.
  // With +AIM=1 a clean pair of the same shapes is run first, and the upsets
  // begin +GAP cycles before the first record's AW left its port in that run,
  // while it waits at the release gate. The specification does not say which
  // job a mismatch there belongs to, so either may end RETRY_LIMIT, with the
  // other OK and clean.
  task lockstep_record_held_limit();
    cpn_write_answers record_answer;
    cpn_write_answers data_answers;
    cpn_line_reads lines;
    cpn_desc first;
    cpn_desc second;
    cpn_job first_record;
    cpn_job second_record;
    cpn_job failing;
    cpn_err_rule slow;
    cpn_error_record records[$];
    line_t record;
    longint unsigned limit;
    longint unsigned slot_address;
    longint unsigned due;
    longint unsigned lead;
    int slot;
    int restores;
    int lockstep_records;
    int finals;
    int flips;
    bit aim;
    bit phase;
    bit second_phase;
    if (!hooks_ready()) return;
    restores = plusarg("LIMIT", 0);
    aim = plusarg("AIM", 0) != 0;
    boot();
    env.traffic(40, 0, 0, 0);
    env.set_retry_limit(restores);
    set_watchdog(600_000);
    lead = 0;
    if (aim) begin
      first = job(0, 10, 2, 0, 0, 0);
      second = job(1, 11, 2, 1, 0, 1);
      slot_address = env.ring.record_address(env.ring.cring_head);
      data_answers = start_answers(first.dst, first.dst + first.dst_bytes, first.dst_bytes);
      env.mem.clear_requests();
      env.mem.record_on = 1;
      env.submit(first, 0, first_record);
      env.submit(second, 1, second_record);
      env.check_next();
      env.check_next();
      env.mem.record_on = 0;
      data_answers.on = 0;
      lead = record_aw_cycle(slot_address) - data_answers.last_cycle;
      $display("[%0d] clean pair: the first record's AW left %0d cycles after the last data B", cycle, lead);

      // The last record's B must be in before IRQ_STATUS is cleared.
      env.wait_ports_idle(20_000, "after the clean pair");
    end

    first = job(0, 10, 2, 0, 0, 0);
    second = job(1, 11, 2, 1, 0, 1);
    env.lite.write(CPN_R_IRQ_STATUS, 32'h3);
    slot = env.ring.cring_head;
    phase = env.ring.phase;
    second_phase = slot + 1 == env.ring.cring_size() ? !phase : phase;
    slot_address = env.ring.record_address(slot);
    slow = env.add_error(1, slot_address, slot_address + LINE_BYTES, CPN_RESP_OKAY, 0, 1);
    slow.delay = 3_000;
    record_answer = start_answers(slot_address, slot_address + LINE_BYTES, LINE_BYTES);
    data_answers = start_answers(first.dst, first.dst + first.dst_bytes, first.dst_bytes);
    env.mem.clear_requests();
    env.mem.record_on = 1;
    lines = start_line_reads(second.src, second.twd + second.twd_bytes);
    fork
      watch_done(slot_address / LINE_BYTES, phase, record_answer);
    join_none
    env.submit(first, 0, first_record);
    env.submit(second, 1, second_record);
    first_record.submit_cycle = second_record.submit_cycle;
    limit = cycle + env.record_limit(first) + env.record_limit(second);

    if (aim) begin
      while (!data_answers.all_answered() && cycle < limit) @(posedge env.ctl.clk);
      due = data_answers.last_cycle + lead - longint'(plusarg("GAP", 2));
      while (cycle < due) @(posedge env.ctl.clk);
      if (record_aw_cycle(slot_address) != 0) abandon("the first record's AW had left its port before the upset");
    end else begin
      while (lines.reads.num() == 0 && cycle < limit) @(posedge env.ctl.clk);
      if (lines.reads.num() == 0) abandon("the second job read nothing");
      if (record_answer.answered.num() != 0)
        abandon("the first record's B came before the second job read, so its restores cannot meet the owed write");
    end
    $display("[%0d] upsets begin; last data B of the first job at cycle %0d, second job %s", cycle,
             data_answers.last_cycle, lines.reads.num() == 0 ? "not reading" : "reading");

    flips = 0;
    while (!slot_written((slot + 1) % env.ring.cring_size(), second_phase) && cycle < limit) begin
      env.fault.arm_lockstep(cycle, 1);
      repeat (2) @(negedge env.ctl.clk);
      flips++;
      repeat (62) @(posedge env.ctl.clk);
    end
    env.fault.disarm_lockstep();
    env.mem.record_on = 0;
    $display("[%0d] %0d shadow upsets, %0d mismatches, first record AW %s, its B %s", cycle, flips, ls_mismatches,
             record_aw_cycle(slot_address) != 0 ? $sformatf("at cycle %0d", record_aw_cycle(slot_address)) : "not seen",
             record_answer.answered.num() != 0 ? $sformatf("at cycle %0d", record_answer.last_cycle) : "owed");

    // The job that took the mismatch is the one whose record failed.
    failing = second_record;
    record = env.mem.read_line(slot_address / LINE_BYTES);
    if (aim && record[CPN_C_PHASE] == phase && record[CPN_C_STATUS_LSB+:8] != CPN_ST_OK) failing = first_record;
    failing.status = CPN_ST_RETRY_LIMIT;
    failing.fault = 1;
    env.check_next();
    env.check_next();
    pop_error_records(records);
    expect_counts(failing, 0, 0, 16'h1 << CPN_EF_LOCKSTEP, "job over its RETRY_LIMIT of restores");
    lockstep_records = 0;
    finals = 0;
    foreach (records[i]) begin
      if (records[i].tag != failing.d.tag || records[i].index != 32'(failing.d.ring_index) ||
          records[i].kind != CPN_EF_LOCKSTEP)
        fail($sformatf("error record (%s), expected LOCKSTEP records of job %0d (tag %h) only", records[i].show(),
                       failing.d.ring_index, failing.d.tag));
      else if (records[i].final_record) finals++;
      else if (records[i].retry != 8'(lockstep_records + 1))
        fail($sformatf("error record (%s), expected retry %0d", records[i].show(), lockstep_records + 1));
      else lockstep_records++;
    end
    if (lockstep_records != restores || finals != 1)
      fail($sformatf("%0d LOCKSTEP restore records and %0d final records, expected %0d and one", lockstep_records,
                     finals, restores));
    env.expect_idle("after a record write met by the next job's failure");
    env.clear_rules();
    env.set_retry_limit(CPN_RETRY_LIMIT_RESET);
    env.run_job(job(2, 10, 4, 0, 1, 0));
    env.finish();
  endtask

  function longint unsigned record_aw_cycle(longint unsigned address);
    foreach (env.mem.requested_address[i])
      if (env.mem.requested_write[i] && env.mem.requested_address[i] == address) return env.mem.requested_cycle[i];
    return 0;
  endfunction

  // IRQ_STATUS.DONE must not rise before the record is in memory and its B
  // has been given at the port.
  task watch_done(longint unsigned line, bit phase, cpn_write_answers record_answer);
    line_t record;
    while (env.ctl.irq_done !== 1'b0) @(posedge env.ctl.clk);
    while (env.ctl.irq_done !== 1'b1) @(posedge env.ctl.clk);
    record = env.mem.read_line(line);
    if (record[CPN_C_PHASE] != phase)
      fail($sformatf("irq_done rose at cycle %0d without the first job's completion record in memory", cycle));
    else if (record_answer.answered.num() == 0)
      fail($sformatf("irq_done rose at cycle %0d before the B of the first job's completion record", cycle));
    else $display("[%0d] irq_done rose after the first record's B at cycle %0d", cycle, record_answer.last_cycle);
  endtask
