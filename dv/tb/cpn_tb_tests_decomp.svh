  // DECOMPOSED JOBS: TRANSPOSE REPLAYS AND THE COST OF ONE ERROR
  localparam int FAULT_CBUF = 0;  // two bits of a cbuf word
  localparam int FAULT_TBUF = 1;  // two bits of a tbuf word
  localparam int FAULT_LOCKSTEP = 2;  // one compared primary bit, late in a drain
  localparam int FAULT_LOCKSTEP_MID = 3;  // one compared primary bit, 1,000 to 5,000 cycles into the pass
  localparam longint unsigned XPOSE_TILE_BYTES = ELEM_BYTES * 128 * 128;

  // Places one fault of the given kind while the pass runs; 0 when the pass
  // ended, or the record came, before it took effect
  task inject_in_pass(int kind, int pass, cpn_job record, output bit injected);
    bit seen;
    longint unsigned limit;
    longint unsigned staged;
    injected = 0;
    wait_pass(pass, record, seen);
    if (!seen) return;

    if (kind == FAULT_LOCKSTEP || kind == FAULT_LOCKSTEP_MID) begin
      limit = cycle + env.record_limit(record.d);
      if (kind == FAULT_LOCKSTEP) begin
        while (env.passes.write_bytes[pass] % XPOSE_TILE_BYTES < XPOSE_TILE_BYTES * 7 / 8 &&
               env.passes.current == pass && !env.record_written() && cycle < limit)
          @(posedge env.ctl.clk);
      end else begin
        limit = cycle + $urandom_range(1_000, 5_000);
        while (env.passes.current == pass && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
      end
      if (env.passes.current != pass || env.record_written()) begin
        $display("[%0d] pass %s ended before the flip was due, nothing injected", cycle, env.passes.names[pass]);
        return;
      end
      flip_shadow_output(injected);
      $display("[%0d] fault: lockstep bit flipped with %0d KB of %s read and %0d KB written", cycle,
               env.passes.read_bytes[pass] / 1024, env.passes.names[pass], env.passes.write_bytes[pass] / 1024);
      return;
    end

    // A transpose pass holds a staged tile in cbuf once most of its first tile
    // has been read, and a moved tile in tbuf once its drain has begun.
    if (pass == cpn_pass_monitor::S1 || pass == cpn_pass_monitor::S3) begin
      repeat ($urandom_range(300, 1500)) @(posedge env.ctl.clk);
    end else begin
      staged = XPOSE_TILE_BYTES * (pass == cpn_pass_monitor::S2 ? 2 : 1) * 3 / 4;
      limit = cycle + env.record_limit(record.d);
      while ((kind == FAULT_CBUF ? env.passes.read_bytes[pass] < staged : env.passes.write_bytes[pass] == 0) &&
             env.passes.current == pass && !env.record_written() && cycle < limit)
        @(posedge env.ctl.clk);
    end
    flip_one_read(kind == FAULT_CBUF ? "cbuf" : "tbuf", pass, injected);
    if (injected && env.passes.current != pass)
      fail($sformatf("the flipped word was read in pass %s, not %s", env.passes.names[env.passes.current],
                     env.passes.names[pass]));
  endtask

  // One compared output bit of the primary flipped in the shadow's view, which
  // must raise a mismatch within 8 cycles
  task flip_shadow_output(output bit injected);
    int unsigned forced_before;
    int unsigned mismatches;
    forced_before = ls_forced;
    mismatches = ls_mismatches;
    env.fault.arm_lockstep(cycle, 1);
    repeat (2) @(negedge env.ctl.clk);
    injected = ls_forced != forced_before;
    if (!injected) fail("the lockstep hook did not fire");
    repeat (8) @(posedge env.ctl.clk);
    if (injected && ls_mismatches == mismatches)
      fail($sformatf("compared output bit %0d flipped at cycle %0d, no mismatch within 8 cycles", ls_bit,
                     ls_forced_cycle));
  endtask

  // Two bits of one random word at a time, until a flipped word is read while
  // the pass runs. A word that is still untouched when the pass ends is flipped
  // back, so that exactly one error reaches the engine.
  task flip_one_read(string unit, int pass, output bit hit);
    int chosen[$];
    int ram;
    int word;
    int position;
    hit = 0;
    env.fault.select(unit, chosen);
    if (chosen.size() == 0) begin
      fail($sformatf("no RAM model under a path with '%s'", unit));
      return;
    end
    for (int attempt = 0; attempt < 32 && !hit && env.passes.current == pass && !env.record_written(); attempt++) begin
      ram = chosen[$urandom_range(chosen.size()-1)];
      word = $urandom_range(ram_depth[ram] - 1);
      position = $urandom_range(62);
      env.fault.flip(ram, word, position);
      env.fault.flip(ram, word, position + 1);
      while (flip_outcome == 0 && env.passes.current == pass && !env.record_written()) @(posedge env.ctl.clk);
      hit = flip_outcome == 1;
      $display("[%0d] fault: %s word %0d bits %0d and %0d flipped, %s", cycle, ram_path[ram], word, position,
               position + 1, hit ? "then read" : flip_outcome == 2 ? "then overwritten" : "never accessed");
      if (flip_outcome == 0) begin
        env.fault.flip(ram, word, position);
        env.fault.flip(ram, word, position + 1);
      end
    end
  endtask

  // A word flipped just after one of its writes in the pass, tried again at
  // most eight times while the flipped word is written again before any read.
  // A staged word is read by the move of its tile, so the flip reaches the
  // engine unless the pass ends first.
  task flip_after_write(string unit, bit pair, int pass, output bit hit);
    hit = 0;
    for (int attempt = 0; attempt < 8 && !hit && env.passes.current == pass && !env.record_written(); attempt++) begin
      flip_outcome = 0;
      if (env.fault.arm_write_flip(unit, pair) == 0) begin
        fail($sformatf("fault injector: no RAM model under a path with '%s'", unit));
        return;
      end
      while (write_flip_on && env.passes.current == pass && !env.record_written()) @(posedge env.ctl.clk);
      if (write_flip_on) begin
        write_flip_on = 0;
        $display("[%0d] fault: no %s write left in the pass to flip after", cycle, unit);
        return;
      end
      @(negedge env.ctl.clk);
      while (flip_outcome == 0 && !env.record_written()) @(posedge env.ctl.clk);
      hit = flip_outcome == 1;
      $display("[%0d] fault: the word flipped after its write was %s", cycle,
               hit ? "then read" : flip_outcome == 2 ? "overwritten before any read" : "never accessed");
    end
  endtask

  // Runs the job clean, then again on the same buffers with one fault in the
  // pass, and prints the cycles that the fault added against the limit.
  task measure_cost(string what, cpn_fault_tally tally, cpn_desc clean, int kind, int pass, output cpn_job faulty,
                    output longint signed added);
    cpn_desc d;
    cpn_job first;
    cpn_error_record entries[$];
    int records;
    bit [15:0] kinds;
    bit injected;
    longint unsigned clean_cycles;
    longint unsigned fault_cycles;
    bit [15:0] flags;
    set_watchdog(2 * env.record_limit(clean) + ERROR_CYCLES);
    submit_watched(clean, first);
    check_watched(first);
    tally.note(first, 0, env.count_wrong(first), 0);
    clean_cycles = first.done_cycle - first.submit_cycle;

    // Same buffers and shape, so only the fault differs
    d = new clean;
    d.tag = ~clean.tag;
    submit_watched(d, faulty);
    env.passes.watched = pass;
    faulty.extra_cycles = ERROR_CYCLES;
    inject_in_pass(kind, pass, faulty, injected);
    faulty.fault = injected;
    check_watched(faulty);
    if (kind == FAULT_LOCKSTEP || kind == FAULT_LOCKSTEP_MID) begin
      pop_error_records(entries);
      records = entries.size();
      kinds = '0;
      foreach (entries[i]) kinds[entries[i].kind] = 1'b1;
    end else begin
      env.drain_error_records(records, kinds);
    end
    tally.note(faulty, injected, env.count_wrong(faulty), records);
    fault_cycles = faulty.done_cycle - faulty.submit_cycle;
    added = longint'(fault_cycles) - longint'(clean_cycles);
    flags = faulty.record[CPN_C_FLAGS_LSB+:16];

    if (!injected) begin
      fail($sformatf("no fault took effect in %s, so its cost was not measured", env.passes.names[pass]));
      return;
    end
    if (faulty.record[CPN_C_STATUS_LSB+:8] != CPN_ST_OK) begin
      $display("PERF one detected error, %s: not measured, because the job ended with status %0d", what,
               faulty.record[CPN_C_STATUS_LSB+:8]);
      return;
    end
    $display("PERF one detected error, %s, 2^%0d forward, latency 200, stall 10 %%: %0d cycles clean, %0d with the error, %0d added, limit %0d",
             what, clean.log_n, clean_cycles, fault_cycles, added, ERROR_CYCLES);
    if (kind == FAULT_LOCKSTEP || kind == FAULT_LOCKSTEP_MID) begin
      expect_lockstep_entry(faulty, entries, pass + 1, what);
    end else begin
      expect_counts(faulty, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, what, TILE_CHECK_FLAGS);
    end
    if (added > longint'(ERROR_CYCLES))
      fail($sformatf("one detected error added %0d cycles, over the limit of %0d", added, ERROR_CYCLES));
  endtask

  // A double-bit flip in S2 (+CASE): 0 a staged cbuf word, so the tile is
  // staged again, 1 a transposed tbuf word, so only the move and drain repeat
  task fault_cost_transpose();
    cpn_fault_tally tally;
    cpn_job faulty;
    longint signed added;
    int fault_case;
    if (!hooks_ready()) return;
    fault_case = plusarg("CASE", 0);
    tally = new($sformatf("fault_cost_transpose case %0d", fault_case));
    boot_wide();
    env.traffic(200, 0, 10, 1);
    measure_cost(fault_case == 0 ? "staged cbuf word in S2" : "transposed tbuf word in S2", tally,
                 job($urandom_range(3), plusarg("LOG_N", 15), 1, 0, 0, 0), fault_case == 0 ? FAULT_CBUF : FAULT_TBUF,
                 cpn_pass_monitor::S2, faulty, added);
    $display("[%0d] S1 output lines read again in S2: %0d", cycle, env.passes.lines_read_again());
    tally.report();
    env.finish();
  endtask

  // A double-bit flip in a cbuf word of an NTT pass (+PASS: 1 for S1, 3 for S3)
  task fault_cost_ntt_pass();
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
    tally = new($sformatf("fault_cost_ntt_pass %s", env.passes.names[pass]));
    boot_wide();
    env.traffic(200, 0, 10, 1);
    measure_cost($sformatf("cbuf word in %s", env.passes.names[pass]), tally,
                 job($urandom_range(3), plusarg("LOG_N", 15), 1, 0, 0, 0), FAULT_CBUF, pass, faulty, added);
    tally.report();
    env.finish();
  endtask

  // Inverse coset with natural output (+LOG_N, +ORDER). T3 must multiply
  // destination element j by factor j after its transpose.
  task xpose_t3_inverse_coset_order();
    cpn_desc d;
    cpn_job record;
    boot_wide();
    env.traffic(30, 20, 5, 1);
    d = job($urandom_range(3), plusarg("LOG_N", 16), 1, 1, 1, plusarg("ORDER", 0));
    set_watchdog(env.record_limit(d));
    submit_watched(d, record);
    check_watched(record);
    if (record.record[CPN_C_STATUS_LSB+:8] == CPN_ST_OK && env.count_wrong(record) > 0) show_coset_factors(record);
    env.finish();
  endtask

  // For the first wrong elements, the coset factor that was applied instead:
  // the transform value is divided out of what the engine wrote.
  function void show_coset_factors(cpn_job record, int most = 4);
    int index_of[elem_t];
    elem_t factors[];
    elem_t p;
    elem_t value;
    elem_t got;
    elem_t applied;
    int shown;
    p = record.field.p;
    env.mem.read_elems(record.d.cst, record.d.size(), factors);
    foreach (factors[i]) if (!index_of.exists(factors[i])) index_of[factors[i]] = i;
    shown = 0;
    foreach (record.expected[j]) begin
      if (shown >= most) break;
      got = env.mem.get(record.d.dst + ELEM_BYTES * longint'(j));
      if (got === record.expected[j]) continue;
      shown++;
      value = mod_mul(record.expected[j], mod_pow(factors[j], p - 256'd2, p), p);
      if (value == 0) continue;
      applied = mod_mul(got, mod_pow(value, p - 256'd2, p), p);
      if (index_of.exists(applied))
        $display("destination element %0d carries coset factor %0d, not %0d", j, index_of[applied], j);
      else $display("destination element %0d carries no coset factor of the table", j);
    end
  endfunction

  // A double-bit tbuf flip in the T0 transpose of a 2^16 job at 10 %
  // backpressure. The staging was clean, so only the move and the drain may
  // repeat: no source line is read twice, and the cost stays within the limit.
  task xpose_replay_overrun();
    cpn_fault_tally tally;
    cpn_job faulty;
    longint signed added;
    if (!hooks_ready()) return;
    tally = new("xpose_replay_overrun");
    boot_wide();
    env.traffic(200, 0, 10, 1);
    measure_cost("transposed tbuf word in T0", tally, job($urandom_range(3), plusarg("LOG_N", 16), 1, 0, 0, 0),
                 FAULT_TBUF, cpn_pass_monitor::T0, faulty, added);
    $display("[%0d] source lines read again in T0: %0d", cycle, env.passes.lines_read_again());
    if (faulty.fault && env.passes.lines_read_again() != 0)
      fail($sformatf("%0d source lines were read again after a tbuf error, so the clean staging was not kept",
                     env.passes.lines_read_again()));
    env.passes.watched = -1;
    tally.report();
    env.finish();
  endtask

  // A lockstep mismatch late in an S2 drain, while the next tile stages. The
  // staging tile replays and reads its factor rows again, and the job must
  // still end OK and exact, each factor applied once.
  task xpose_s2_lockstep_reread();
    cpn_fault_tally tally;
    cpn_job faulty;
    longint signed added;
    bit [15:0] flags;
    if (!hooks_ready()) return;
    tally = new("xpose_s2_lockstep_reread");
    boot_wide();
    env.traffic(200, 0, 10, 1);
    measure_cost("lockstep mismatch late in an S2 drain", tally,
                 job($urandom_range(3), plusarg("LOG_N", 15), 1, 0, 0, 0), FAULT_LOCKSTEP, cpn_pass_monitor::S2, faulty,
                 added);
    flags = faulty.record[CPN_C_FLAGS_LSB+:16];
    $display("[%0d] lines read again in S2: %0d of S1 output, %0d of factors", cycle, env.passes.lines_read_again(),
             env.passes.factor_lines_read_again());
    if (faulty.fault && faulty.record[CPN_C_STATUS_LSB+:8] == CPN_ST_OK && env.passes.factor_lines_read_again() == 0)
      fail("no factor row was read again after the mismatch");
    env.passes.watched = -1;
    tally.report();
    env.finish();
  endtask

  // A double-bit flip in a staged cbuf word of a transpose pass (+PASS: 0 for
  // T0 of an inverse job, whose staging multiplies by N^-1, 4 for T3). The tile
  // must be staged again from the pass's source once, not replayed until the
  // retry limit.
  task xpose_cbuf_double_restage();
    cpn_fault_tally tally;
    cpn_desc d;
    cpn_job record;
    int pass;
    int records;
    bit [15:0] kinds;
    bit injected;
    bit [31:0] retries;
    if (!hooks_ready()) return;
    pass = plusarg("PASS", cpn_pass_monitor::T0);
    if (pass != cpn_pass_monitor::T0 && pass != cpn_pass_monitor::T3) begin
      fail($sformatf("+PASS=%0d is not a transpose pass with a cbuf staging (0 for T0, 4 for T3)", pass));
      return;
    end
    tally = new($sformatf("xpose_cbuf_double_restage %s", env.passes.names[pass]));
    boot_wide();
    env.traffic(30, 20, 5, 1);
    d = job($urandom_range(3), plusarg("LOG_N", 15), 1, pass == cpn_pass_monitor::T0, 0, 0);
    set_watchdog(env.record_limit(d) + ERROR_CYCLES);
    submit_watched(d, record);
    env.passes.watched = pass;
    record.extra_cycles = ERROR_CYCLES;
    inject_in_pass(FAULT_CBUF, pass, record, injected);
    record.fault = injected;
    check_watched(record);
    env.drain_error_records(records, kinds);
    tally.note(record, injected, env.count_wrong(record), records);
    retries = record.record[CPN_C_RETRIES_LSB+:32];
    $display("[%0d] %s source lines read again: %0d, retries %0d", cycle, env.passes.names[pass],
             env.passes.lines_read_again(), retries);
    if (!injected) fail($sformatf("no flipped staged word was read in %s", env.passes.names[pass]));
    else if (record.record[CPN_C_STATUS_LSB+:8] == CPN_ST_OK) begin
      if (env.passes.lines_read_again() == 0)
        fail($sformatf("the flagged %s tile was not staged again: no source line was read twice",
                       env.passes.names[pass]));
      expect_counts(record, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR,
                    $sformatf("one two-bit error in a staged cbuf word of %s", env.passes.names[pass]),
                    TILE_CHECK_FLAGS);
    end
    env.passes.watched = -1;
    tally.report();
    env.finish();
  endtask
