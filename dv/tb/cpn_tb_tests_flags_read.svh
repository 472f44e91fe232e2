  // READ ERRORS OF ABANDONED ATTEMPTS IN THE JOB'S FLAGS

  cpn_burst held_read;  // R beats held back, null for none
  longint unsigned held_cycle;
  longint unsigned held_error_cycle;  // the error beat was taken, 0 before

  // Holds back the R beats of the first read burst that starts in [low, high)
  // once skip_bytes have been requested there, from its AR on.
  task hold_read(longint unsigned low, longint unsigned high, longint unsigned skip_bytes,
                 longint unsigned wait_cycles, output bit seen);
    longint unsigned limit;
    longint unsigned requested;
    longint unsigned address;
    bit [3:0] id;
    int port;
    held_read = null;
    held_error_cycle = 0;
    requested = 0;
    port = -1;
    limit = cycle + wait_cycles;
    while (held_read == null && !env.record_written() && cycle < limit) begin
      @(posedge env.ctl.clk);

      // The port model takes the AR in the same edge, so its burst is looked up from the next one on
      if (port >= 0)
        foreach (env.ports[port].reads[j])
        if (held_read == null && env.ports[port].reads[j].id == id && env.ports[port].reads[j].address == address) begin
          held_read = env.ports[port].reads[j];
          if (held_read.beat != 0 || held_read.due <= cycle)
            fail($sformatf("the read at %h was due before it could be held", address));
          held_read.due = '1;
          held_cycle = cycle;
          $display("[%0d] R beats of the read at %h (ID %0d, %0d beats, %s) held back, %0d bytes requested before it",
                   cycle, address, id, held_read.len + 1, env.ports[port].name, requested);
        end

      foreach (env.ports[i])
      if (port < 0 && env.ports[i].vif.arvalid && env.ports[i].vif.arready && env.ports[i].vif.araddr >= low &&
          env.ports[i].vif.araddr < high) begin
        if (requested >= skip_bytes) begin
          port = i;
          id = env.ports[i].vif.arid;
          address = env.ports[i].vif.araddr;
        end else begin
          requested += LINE_BYTES * longint'(env.ports[i].vif.arlen + 1);
        end
      end
    end
    seen = held_read != null;
  endtask

  // The held burst is answered at once, its middle beat with resp, and the
  // task returns once the engine has taken that beat.
  task answer_held(bit [1:0] resp, longint unsigned wait_cycles);
    longint unsigned limit;
    held_read.err_beat = held_read.len / 2;
    held_read.err_resp = resp;
    held_read.due = cycle;
    $display("[%0d] held read at %h answered after %0d cycles, beat %0d with response %0d", cycle, held_read.address,
             cycle - held_cycle, held_read.err_beat, resp);
    limit = cycle + wait_cycles;
    while (held_read.beat <= held_read.err_beat && cycle < limit) @(posedge env.ctl.clk);
    if (held_read.beat <= held_read.err_beat) begin
      fail($sformatf("the engine took %0d beats of the answered read in %0d cycles, not its error beat %0d",
                     held_read.beat, wait_cycles, held_read.err_beat));
      return;
    end
    held_error_cycle = cycle;
    $display("[%0d] error beat of the held read taken", cycle);
  endtask

  task wait_lanes(longint unsigned cycles, longint unsigned wait_cycles);
    longint unsigned busy_start;
    longint unsigned limit;
    busy_start = lane_busy_cycles;
    limit = cycle + wait_cycles;
    while (lane_busy_cycles - busy_start < cycles && !env.record_written() && cycle < limit)
      @(posedge env.ctl.clk);
  endtask

  function bit [1:0] error_response();
    return $urandom_range(1) ? CPN_RESP_SLVERR : CPN_RESP_DECERR;
  endfunction

  // FILL READ OF A REWOUND TILE
  // A 2 x 2^14 job. The R beats of a fill burst of tile 1 are held back,
  // and two bits of the next cbuf word of half 0 that tile 0 reads are
  // flipped just before that read, which replays tile 0 at once and rewinds
  // tile 1. Once tile 0's error record is in the FIFO the held burst is
  // answered with an error on one beat. The job must end OK and exact with
  // RRESP and ECC_UNCORR in FLAGS, and one ECC_UNCORR record for tile 0 with
  // RETRY 0, after which tile 0's source is read again. The error of the
  // abandoned attempt replays nothing, is not counted and pushes no record,
  // so RETRIES is 1 and that record is the only one.
  task rresp_flags_rewound();
    cpn_desc d;
    cpn_job record;
    cpn_line_reads lines;
    cpn_error_record records[$];
    bit [31:0] corrected_before;
    bit [31:0] retries_before;
    longint unsigned tile_bytes;
    longint unsigned flagged;
    longint unsigned limit;
    bit [15:0] flags;
    bit [31:0] retries;
    int again;
    int total;
    int tile0_records;
    bit held;
    bit hit;
    bit seen;
`ifndef CPN_RAM_BACKDOOR
    fail("built without the RAM backdoor (CPN_RAM_BACKDOOR), so no bit can be flipped");
    return;
`endif
    if (!hooks_ready()) return;
    boot();
    env.traffic(20, 10, 5, 1);
    d = job($urandom_range(3), 14, 2, $urandom_range(1), 0, $urandom_range(1));
    tile_bytes = ELEM_BYTES << d.log_n;
    upset_clear();
    read_counters(corrected_before, retries_before);
    lines = start_line_reads(d.src, d.src + tile_bytes);
    set_watchdog(env.record_limit(d) + 2 * ERROR_CYCLES);
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = 2 * ERROR_CYCLES;

    // Tile 1 held at its fill, tile 0 flagged in its compute
    hold_read(d.src + tile_bytes, d.src + 2 * tile_bytes, 0, env.record_limit(d), held);
    if (!held) abandon("no fill read of tile 1 was seen before the record");
    flip_outcome = 0;
    if (env.fault.arm_read_flip(COST_HALF, 1) == 0) fail($sformatf("no RAM model under a path with '%s'", COST_HALF));
    limit = cycle + ERROR_CYCLES;
    while (read_flip_on && cycle < limit) @(posedge env.ctl.clk);
    read_flip_on = 0;
    while (flip_outcome == 0 && cycle < limit) @(posedge env.ctl.clk);
    hit = flip_outcome == 1;
    flagged = cycle;
    if (!hit) begin
      fail("no upset word of cbuf half 0 was read, so tile 0 was not replayed");
      answer_held(CPN_RESP_OKAY, ERROR_CYCLES);
      abandon("the case needs tile 0 replayed while tile 1's fill is held");
    end
    wait_error_level(1, cycle + 2 * ERROR_CYCLES, seen);
    if (!seen) fail($sformatf("no error record within %0d cycles of tile 0's flag while tile 1's fill was held",
                              2 * ERROR_CYCLES));
    else $display("[%0d] tile 0's error record in the FIFO, %0d cycles after its flag", cycle, cycle - flagged);
    repeat ($urandom_range(20, 500)) @(posedge env.ctl.clk);
    answer_held(error_response(), ERROR_CYCLES);
    env.check_next();
    lines.on = 0;
    pop_error_records(records);

    flags = record.record[CPN_C_FLAGS_LSB+:16];
    retries = record.record[CPN_C_RETRIES_LSB+:32];
    $display("[%0d] read error of rewound tile 1 taken %0d cycles after tile 0's flag: record flags %h, retries %0d, %0d error records",
             cycle, held_error_cycle - flagged, flags, retries, records.size());
    if ((flags & ~TILE_CHECK_FLAGS) != ((16'h1 << CPN_EF_ECC_UNCORR) | (16'h1 << CPN_EF_RRESP)) ||
        record.record[CPN_C_CORRECTED_LSB+:32] != 0)
      fail($sformatf("a read error of the abandoned attempt of tile 1: record flags %h, corrected %0d, expected flags %h (with any of %h) and no correction",
                     flags, record.record[CPN_C_CORRECTED_LSB+:32],
                     (16'h1 << CPN_EF_ECC_UNCORR) | (16'h1 << CPN_EF_RRESP), TILE_CHECK_FLAGS));
    tile0_records = 0;
    foreach (records[i]) begin
      if (records[i].tile != 0) continue;
      tile0_records++;
      if (records[i].tag != d.tag || records[i].index != 32'(d.ring_index) ||
          records[i].kind != CPN_EF_ECC_UNCORR || records[i].pass != 0 || records[i].retry != 0 ||
          records[i].final_record)
        fail($sformatf("error record (%s), expected tag %h kind %0d pass 0 retry 0 tile 0 index %0d final 0",
                       records[i].show(), d.tag, CPN_EF_ECC_UNCORR, d.ring_index));
    end
    if (tile0_records != 1) fail($sformatf("%0d error records of tile 0, expected one", tile0_records));
    again = lines.read_again_after(d.src, d.src + tile_bytes, flagged, total);
    if (again == 0) fail($sformatf("no line of tile 0's source was read again after its flag at cycle %0d", flagged));
    $display("[%0d] %0d of tile 0's %0d source lines read again after its flag", cycle, again, total);
    if (retries != 1 || records.size() != 1)
      fail($sformatf("record retries %0d and %0d error records, expected tile 0's replay alone: 1 and 1", retries,
                     records.size()));
    expect_counters(record, corrected_before, retries_before);
    upset_clear();
    env.run_job(job(1, 9, 1, 0, 0, 0));
    env.finish();
  endtask

  // READ ERROR DURING A LOCKSTEP QUIESCE
  // A 2 x 2^14 job. The R beats of a fill burst of tile 1 are held back,
  // and a compared output bit flipped in the shadow's view during tile 0's
  // compute starts a resync, whose quiesce waits for that burst. The burst
  // is then answered with an error on one beat. No retry is counted during
  // the resync and the restore counts none, so the job must end OK and exact
  // with RETRIES 0, FLAGS LOCKSTEP and RRESP, and one LOCKSTEP record that
  // resumes the job at tile 0 with RETRY 1.
  task rresp_flags_quiesce();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    int unsigned mismatches;
    bit held;
    bit injected;
    if (!hooks_ready()) return;
    boot();
    env.traffic(20, 10, 5, 1);
    d = job($urandom_range(3), 14, 2, $urandom_range(1), 0, $urandom_range(1));
    set_watchdog(env.record_limit(d) + 2 * ERROR_CYCLES);
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = 2 * ERROR_CYCLES;
    hold_read(d.src + (ELEM_BYTES << d.log_n), d.src + 2 * (ELEM_BYTES << d.log_n), 0, env.record_limit(d), held);
    if (!held) abandon("no fill read of tile 1 was seen before the record");
    wait_lanes(1_000, env.record_limit(d));
    mismatches = ls_mismatches;
    flip_shadow_output(injected);
    if (!injected || ls_mismatches == mismatches) begin
      answer_held(CPN_RESP_OKAY, ERROR_CYCLES);
      abandon("the case needs a resync under way while tile 1's fill is held");
    end
    repeat ($urandom_range(50, 500)) @(posedge env.ctl.clk);
    answer_held(error_response(), ERROR_CYCLES);
    $display("[%0d] read error taken %0d cycles after the mismatch", cycle, held_error_cycle - ls_mismatch_cycle);
    env.check_next();
    pop_error_records(records);
    expect_counts(record, 0, 0, (16'h1 << CPN_EF_LOCKSTEP) | (16'h1 << CPN_EF_RRESP),
                  "a read error taken during a lockstep quiesce");
    if (records.size() != 1) fail($sformatf("%0d error records, expected one LOCKSTEP record", records.size()));
    if (records.size() > 0) expect_restore_record(records[0], d, 0, 0, 1, "a read error taken during a lockstep quiesce");
    env.run_job(job(1, 9, 1, 0, 0, 0));
    env.finish();
  endtask

  // READ ERROR AFTER THE JOB HAS FAILED
  // A 2 x 2^14 job at RETRY_LIMIT 0. The R beats of a fill burst of tile 1
  // are held back, and the first drain burst of tile 0 is answered with a
  // write error, which fails the job with no reissue. Once its final
  // error record is in the FIFO the held burst is answered with an error on
  // one beat. The job must end RETRY_LIMIT at tile 0 with RETRIES 0, FLAGS
  // BRESP and RRESP, and the one final BRESP record of tile 0.
  task rresp_flags_failed();
    cpn_desc d;
    cpn_job record;
    cpn_err_rule rule;
    longint unsigned tile_bytes;
    bit held;
    bit seen;
    boot();
    env.traffic(20, 10, 5, 1);
    env.set_retry_limit(0);
    d = job($urandom_range(3), 14, 2, $urandom_range(1), 0, $urandom_range(1));
    tile_bytes = ELEM_BYTES << d.log_n;
    rule = env.add_error(1, d.dst, d.dst + tile_bytes, error_response(), 0, 1);
    set_watchdog(env.record_limit(d) + 2 * ERROR_CYCLES);
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = 2 * ERROR_CYCLES;
    record.status = CPN_ST_RETRY_LIMIT;
    record.expected.delete();
    record.retries = 0;
    record.flags = (16'h1 << CPN_EF_BRESP) | (16'h1 << CPN_EF_RRESP);
    record.fail_tile = 0;
    record.records_known = 1;
    record.records.push_back(cpn_error_record::build(CPN_EF_BRESP, 0, 0, 0, 1));
    hold_read(d.src + tile_bytes, d.src + 2 * tile_bytes, 0, env.record_limit(d), held);
    if (!held) abandon("no fill read of tile 1 was seen before the record");
    wait_error_level(1, cycle + env.record_limit(d), seen);
    if (!seen) begin
      fail("no error record was pushed while tile 1's fill was held, so the job had not failed");
      answer_held(CPN_RESP_OKAY, ERROR_CYCLES);
      abandon("the case needs the job failed while tile 1's fill is held");
    end
    $display("[%0d] final error record in the FIFO, write error at cycle %0d", cycle, rule.hit_cycle);
    repeat ($urandom_range(20, 300)) @(posedge env.ctl.clk);
    answer_held(error_response(), ERROR_CYCLES);
    env.check_next();
    env.clear_rules();
    if (rule.hits != 1) fail($sformatf("the write error rule hit %0d bursts, not one", rule.hits));
    env.set_retry_limit(3);
    env.run_job(job(1, 9, 1, 0, 0, 0));
    env.finish();
  endtask

  // STAGING READ OF AN ABANDONED TRANSPOSE TILE
  // A 2^15 forward job. In T0 the R beats of tile 1's first staging read,
  // the first source read after tile 0's 512 KB, are held back, and a
  // two-bit upset placed in cbuf half 0 just after one of tile 0's staging
  // writes is read by tile 0's move. Tile 0 is then staged again and tile 1
  // issued again. Once tile 0's error record is in the FIFO the held read is
  // answered with an error on one beat. The job must end OK and exact with
  // RRESP and ECC_UNCORR in FLAGS and one ECC_UNCORR record of T0 tile 0
  // with RETRY 0. The error of the abandoned attempt is not counted and
  // pushes no record, so RETRIES is 1 and that record is the only one.
  task rresp_flags_xpose();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    bit [31:0] corrected_before;
    bit [31:0] retries_before;
    longint unsigned flagged;
    bit [15:0] flags;
    bit [31:0] retries;
    int tile0_records;
    bit held;
    bit hit;
    bit seen;
`ifndef CPN_RAM_BACKDOOR
    fail("built without the RAM backdoor (CPN_RAM_BACKDOOR), so no bit can be flipped");
    return;
`endif
    if (!hooks_ready()) return;
    boot_wide();
    env.traffic(30, 20, 5, 1);
    d = job($urandom_range(3), 15, 1, 0, 0, $urandom_range(1));
    upset_clear();
    read_counters(corrected_before, retries_before);
    set_watchdog(env.record_limit(d) + 2 * ERROR_CYCLES);
    submit_watched(d, record);
    env.passes.watched = cpn_pass_monitor::T0;
    record.fault = 1;
    record.extra_cycles = 2 * ERROR_CYCLES;
    fork
      hold_read(d.src, d.src + d.src_bytes, XPOSE_TILE_BYTES, env.record_limit(d), held);
    join_none

    // Tile 0 flagged by its move, tile 1's staging held
    wait_pass(cpn_pass_monitor::T0, record, seen);
    if (!seen) abandon("T0 was not seen before the record");
    flip_after_write(COST_HALF, 1, cpn_pass_monitor::T0, hit);
    if (!hit) fail("no upset word of cbuf half 0 was read in T0");
    wait_error_level(1, cycle + env.record_limit(d), seen);
    flagged = cycle;
    if (!seen) fail("no error record was pushed in T0");
    if (held_read == null) begin
      fail("tile 1's first staging read was not held before tile 0's error record");
      abandon("the case needs tile 1's staging read outstanding when tile 0 is flagged");
    end
    $display("[%0d] tile 0's error record in the FIFO, tile 1's staging read held since cycle %0d", cycle, held_cycle);
    repeat ($urandom_range(20, 500)) @(posedge env.ctl.clk);
    answer_held(error_response(), ERROR_CYCLES);
    check_watched(record);
    env.passes.watched = -1;
    pop_error_records(records);

    flags = record.record[CPN_C_FLAGS_LSB+:16];
    retries = record.record[CPN_C_RETRIES_LSB+:32];
    $display("[%0d] staging read error of T0 tile 1 taken %0d cycles after tile 0's record: record flags %h, retries %0d, %0d error records, %0d source lines read again",
             cycle, held_error_cycle - flagged, flags, retries, records.size(), env.passes.lines_read_again());
    if ((flags & ~TILE_CHECK_FLAGS) != ((16'h1 << CPN_EF_ECC_UNCORR) | (16'h1 << CPN_EF_RRESP)) ||
        record.record[CPN_C_CORRECTED_LSB+:32] != 0)
      fail($sformatf("a staging read error of the abandoned attempt of T0 tile 1: record flags %h, corrected %0d, expected flags %h (with any of %h) and no correction",
                     flags, record.record[CPN_C_CORRECTED_LSB+:32],
                     (16'h1 << CPN_EF_ECC_UNCORR) | (16'h1 << CPN_EF_RRESP), TILE_CHECK_FLAGS));
    tile0_records = 0;
    foreach (records[i]) begin
      if (records[i].tile != 0) continue;
      tile0_records++;
      if (records[i].tag != d.tag || records[i].index != 32'(d.ring_index) ||
          records[i].kind != CPN_EF_ECC_UNCORR || records[i].pass != 1 || records[i].retry != 0 ||
          records[i].final_record)
        fail($sformatf("error record (%s), expected tag %h kind %0d pass 1 retry 0 tile 0 index %0d final 0",
                       records[i].show(), d.tag, CPN_EF_ECC_UNCORR, d.ring_index));
    end
    if (tile0_records != 1) fail($sformatf("%0d error records of tile 0, expected one", tile0_records));
    if (env.passes.lines_read_again() == 0) fail("no source line was read twice, so tile 0 was not staged again");
    if (retries != 1 || records.size() != 1)
      fail($sformatf("record retries %0d and %0d error records, expected tile 0's restage alone: 1 and 1", retries,
                     records.size()));
    expect_counters(record, corrected_before, retries_before);
    upset_clear();
    env.finish();
  endtask
