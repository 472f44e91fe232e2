  // RETURN ORDER, T3 FACTOR READS AND TWIDDLE ROUTING

  task run_order(string name);
    case (name)
      "order_reverse_t3": order_reverse_t3();
      "lockstep_t3_factor_owed": lockstep_t3_factor_owed();
      "ecc_twiddle_routing": ecc_twiddle_routing();
      "ecc_stale_twiddle": ecc_stale_twiddle();
      default: fail($sformatf("no test named '%s'", name));
    endcase
  endtask

  function void return_reverse(bit on);
    foreach (env.ports[i]) begin
      env.ports[i].reverse = on;
      env.ports[i].note_ahead = on;
      env.ports[i].clear_ahead();
    end
  endfunction

  // Waits for the record of the oldest pending job and, if none comes within
  // its limit, shows what each port last did and what is still open.
  task wait_or_show(cpn_job record);
    longint unsigned limit;
    limit = cycle + env.record_limit(record.d) + record.extra_cycles;
    while (!env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    if (env.record_written()) return;
    $display("[%0d] no record after %0d cycles, pass %s under way", cycle, limit - record.submit_cycle,
             env.passes.current < 0 ? "none" : env.passes.names[env.passes.current]);
    foreach (env.ports[i]) env.ports[i].show_open();
  endtask

  function bit is_factor(cpn_desc d, longint unsigned address);
    return address >= d.cst && address < d.cst + d.cst_bytes;
  endfunction

  // Bursts of T3 that a port started while an older burst of the other kind
  // (element row or factor row) was still open: factors_first counts the
  // factor bursts among them, elements_first the element bursts.
  function void overtakes(cpn_desc d, output int factors_first, output int elements_first);
    longint unsigned elements;
    factors_first = 0;
    elements_first = 0;
    elements = env.passes.read_area[cpn_pass_monitor::T3];
    foreach (env.ports[p])
    foreach (env.ports[p].ahead_address[i]) begin
      if (is_factor(d, env.ports[p].ahead_address[i]) && env.passes.inside_area(env.ports[p].ahead_of[i], elements))
        factors_first++;
      if (is_factor(d, env.ports[p].ahead_of[i]) && env.passes.inside_area(env.ports[p].ahead_address[i], elements))
        elements_first++;
    end
  endfunction

  // T3 reads by port and kind, and the first ones in issue order (E element
  // row, F factor row)
  function void show_t3_reads(cpn_desc d);
    int counts[2][2];
    string issued[2];
    foreach (counts[p, k]) counts[p][k] = 0;
    issued = '{"", ""};
    foreach (env.passes.shape_address[i]) begin
      int port;
      bit factor;
      if (env.passes.shape_write[i] || env.passes.shape_cycle[i] < env.passes.first_read[cpn_pass_monitor::T3])
        continue;
      port = env.passes.shape_port[i];
      factor = is_factor(d, env.passes.shape_address[i]);
      if (!factor && !env.passes.inside_area(env.passes.shape_address[i],
                                             env.passes.read_area[cpn_pass_monitor::T3]))
        continue;
      counts[port][factor]++;
      if (issued[port].len() < 24) issued[port] = {issued[port], factor ? "F" : "E"};
    end
    foreach (counts[p])
      $display("[%0d] T3 reads on port %0d: %0d element rows, %0d factor rows, first %s", cycle, p, counts[p][0],
               counts[p][1], issued[p]);
  endfunction

  // An inverse coset job with natural output (+LOG_N, 15 by default) under a
  // memory that returns each read burst whole, in rounds of due bursts taken
  // newest first (+LATENCY, 60 by default). T3 reads its drain factors
  // beside the element rows, so factor bursts overtake element bursts that
  // were issued before them.
  task order_reverse_t3();
    cpn_desc d;
    cpn_job record;
    int factors_first;
    int elements_first;
    int interleaved;
    boot_wide();
    env.traffic(plusarg("LATENCY", 60), 20, 5, 1);
    return_reverse(1);
    d = job($urandom_range(3), plusarg("LOG_N", 15), 1, 1, 1, 0);
    set_watchdog(2 * env.record_limit(d));
    env.passes.shapes_on = 1;
    submit_watched(d, record);
    wait_or_show(record);
    check_watched(record);
    overtakes(d, factors_first, elements_first);
    interleaved = env.ports[0].interleaved + env.ports[1].interleaved;
    show_t3_reads(d);
    $display("[%0d] reverse order: %0d bursts out of order, in T3 %0d factor rows ahead of an older element row and %0d element rows ahead of an older factor row, %0d interleaved",
             cycle, env.ports[0].out_of_order + env.ports[1].out_of_order, factors_first, elements_first, interleaved);
    if (interleaved != 0) fail($sformatf("%0d read bursts interleaved under the whole-burst order", interleaved));
    if (factors_first == 0)
      fail("no T3 factor row was returned ahead of an older element row on its port, so the case was not run");
    env.finish();
  endtask

  // A compared output bit flipped in the shadow's view in T3 of an inverse
  // coset job with natural output (+LOG_N, 15 by default), at a random point
  // of the first half of T3 at which a factor burst is open. The quiesce
  // then meets factor beats that no drain multiply will take. The job must
  // end OK and exact within the one-error limit of a clean run of the same
  // job. The memory answers in issue order unless +MEM_ORDER is given.
  task lockstep_t3_factor_owed();
    cpn_desc clean;
    cpn_desc d;
    cpn_job first;
    cpn_job faulty;
    cpn_error_record records[$];
    longint unsigned clean_cycles;
    longint unsigned t3_span;
    longint unsigned due;
    longint unsigned limit;
    longint signed added;
    int unsigned forced_before;
    int unsigned mismatches;
    bit seen;
    bit injected;
    bit owed;
    if (!hooks_ready()) return;
    boot_wide();
    env.traffic(200, 0, 0, 0);
    clean = job($urandom_range(3), plusarg("LOG_N", 15), 1, 1, 1, 0);
    set_watchdog(3 * env.record_limit(clean) + ERROR_CYCLES);
    submit_watched(clean, first);
    wait_or_show(first);
    check_watched(first);
    clean_cycles = first.done_cycle - first.submit_cycle;
    t3_span = env.passes.last_read[cpn_pass_monitor::T3] - env.passes.first_read[cpn_pass_monitor::T3];

    // Same buffers and shape, so only the mismatch differs
    d = new clean;
    d.tag = ~clean.tag;
    submit_watched(d, faulty);
    faulty.extra_cycles = ERROR_CYCLES;
    wait_pass(cpn_pass_monitor::T3, faulty, seen);
    if (!seen) abandon("T3 was not seen before the record");
    due = cycle + $urandom_range(32'(t3_span / 2));
    limit = cycle + env.record_limit(d);
    while ((cycle < due || !factor_read_open(d)) && !env.record_written() && cycle < limit) @(posedge env.ctl.clk);
    if (env.record_written() || cycle >= limit) abandon("no T3 factor burst was open in the first half of T3");
    $display("[%0d] T3 under way for %0d cycles with a factor burst open", cycle,
             cycle - env.passes.first_read[cpn_pass_monitor::T3]);
    forced_before = ls_forced;
    mismatches = ls_mismatches;
    env.fault.arm_lockstep(cycle, 1);
    repeat (2) @(negedge env.ctl.clk);
    env.fault.disarm_lockstep();
    injected = ls_forced != forced_before;
    owed = factor_read_open(d);
    if (!injected) abandon("the lockstep hook did not fire");
    if (!owed) fail("no T3 factor burst was open any more when the hook fired");
    repeat (8) @(posedge env.ctl.clk);
    if (ls_mismatches == mismatches)
      fail($sformatf("compared output bit %0d flipped at cycle %0d, no mismatch within 8 cycles", ls_bit,
                     ls_forced_cycle));
    faulty.fault = injected;
    wait_or_show(faulty);
    check_watched(faulty);
    pop_error_records(records);
    expect_lockstep_entry(faulty, records, cpn_pass_monitor::T3 + 1, "lockstep mismatch in T3 with factor bursts owed");
    added = longint'(faulty.done_cycle - faulty.submit_cycle) - longint'(clean_cycles);
    $display("PERF one lockstep mismatch in T3 of a 2^%0d inverse coset job with factor bursts owed, latency 200: %0d cycles clean, %0d added, limit %0d",
             d.log_n, clean_cycles, added, ERROR_CYCLES);
    if (added > longint'(ERROR_CYCLES))
      fail($sformatf("one lockstep mismatch in T3 added %0d cycles, over the limit of %0d", added, ERROR_CYCLES));
    env.expect_idle("after a lockstep mismatch in T3 with factor bursts owed");
    env.finish();
  endtask

  // A cached twiddle word put where the routing of another entry would put
  // it, with the code of its own entry, +AT cycles after the doorbell of a
  // one-tile 2 x 2^13 forward job, once the tile computes (+CASE): 0 entry 3
  // (bank 3, word 0) over entry 2 (bank 2, word 0), 1 entry 18 (bank 2,
  // word 1) over entry 2. Stages 2 to 13 read entry 2. Every code and data
  // bit of the word is right for entry 3 or 18, so only the position tag
  // can show it. The table must be reloaded before the replay, and the job
  // must end OK and exact with one retry.
  task ecc_twiddle_routing();
    cpn_desc d;
    cpn_job record;
    cpn_error_record records[$];
    int from[$];
    int to[$];
    int from_word;
    int route_case;
    longint unsigned limit;
    longint unsigned copied;
    bit read;
`ifndef CPN_RAM_BACKDOOR
    fail("built without the RAM backdoor (CPN_RAM_BACKDOOR), so no word can be moved");
    return;
`endif
    route_case = plusarg("CASE", 0);
    boot();
    start_log();
    env.traffic(20, 10, 5, 1);
    env.fault.select("u_tbuf.g_bank[2].", to);
    env.fault.select(route_case == 0 ? "u_tbuf.g_bank[3]." : "u_tbuf.g_bank[2].", from);
    if (from.size() != 1 || to.size() != 1) begin
      fail($sformatf("%0d and %0d RAM models for the tbuf banks of the move", from.size(), to.size()));
      return;
    end
    from_word = route_case == 0 ? 0 : 1;
    d = job(0, plusarg("LOG_N", 13), plusarg("BATCH", 2), 0, 0, 0);
    set_watchdog(2 * env.record_limit(d) + ERROR_CYCLES);
    env.submit(d, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;
    while (cycle < record.submit_cycle + plusarg("AT", 6_000) && !env.record_written()) @(posedge env.ctl.clk);
    requests.clear();
    requests.on = 1;
    copied = cycle;
    env.fault.copy_word(from[0], from_word, to[0], 0);
    limit = cycle + 20_000;
    while (flip_outcome == 0 && cycle < limit && !env.record_written()) @(posedge env.ctl.clk);
    read = flip_outcome == 1;
    if (!read)
      fail($sformatf("the moved table word was %s", flip_outcome == 2 ? "overwritten before any read" : "not read"));
    wait_or_show(record);
    env.check_next();
    requests.on = 0;
    pop_error_records(records);
    if (read) begin
      expect_counts(record, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, "a misplaced twiddle word", TILE_CHECK_FLAGS);
      expect_one_tile_record(records, d, CPN_EF_ECC_UNCORR, 0, int'(records.size() > 0 ? records[0].tile : 0),
                             "a misplaced twiddle word");
      if (!requests.reads.exists(d.twd))
        fail($sformatf("the table at %h was not read again after the word was moved at cycle %0d", d.twd, copied));
    end
    env.run_job(job(1, 10, 2, 1, 0, 0));
    env.finish();
  endtask

  // Entry 2 of one job's cached table (bank 2, word 0) put back after the
  // next job, with another context and size, has loaded its own entry 2
  // over it. The word's code is right for its position and for a table
  // load, and only the table it came from differs. It must be flagged as a
  // stale word, the table reloaded, and the second job must end OK and
  // exact with one retry.
  task ecc_stale_twiddle();
    cpn_desc first;
    cpn_desc second;
    cpn_job record;
    cpn_error_record records[$];
    int chosen[$];
    longint key;
    bit read;
`ifndef CPN_RAM_BACKDOOR
    fail("built without the RAM backdoor (CPN_RAM_BACKDOOR), so no word can be put back");
    return;
`endif
    boot();
    env.traffic(20, 10, 5, 1);
    env.fault.select("u_tbuf.g_bank[2].", chosen);
    if (chosen.size() != 1) begin
      fail($sformatf("%0d RAM models for tbuf bank 2", chosen.size()));
      return;
    end
    first = job(0, 12, 2, 0, 0, 0);
    second = job(1, 11, 4, 0, 0, 0);
    if (env.mem.get(first.twd + 2 * ELEM_BYTES) == env.mem.get(second.twd + 2 * ELEM_BYTES))
      abandon("entry 2 is the same in both tables, so a stale word would not be wrong");
    set_watchdog(env.record_limit(first) + env.record_limit(second) + ERROR_CYCLES + 100_000);
    stale_target = chosen[0];
    stale_word = 0;
    upset_clear();
    stale_after = '1;
    stale_state = 0;
    env.run_job(first);
    if (stale_state != 1) fail($sformatf("entry 2 of the first table was not written (state %0d)", stale_state));
    stale_after = cycle;
    env.submit(second, 1, record);
    record.fault = 1;
    record.extra_cycles = ERROR_CYCLES;
    wait_or_show(record);
    env.check_next();
    if (stale_state != 2) fail($sformatf("the stale word was never put back (state %0d)", stale_state));
    stale_target = -1;
    key = ram_key(chosen[0], 0);
    read = upset_reads.exists(key) && upset_reads[key] > 0;
    pop_error_records(records);
    if (stale_state == 2 && !read) fail("the stale word was put back but never read, so the fault never reached the engine");
    if (stale_state == 2 && read) begin
      expect_counts(record, 1, 0, 16'h1 << CPN_EF_ECC_UNCORR, "entry 2 of the previous table", TILE_CHECK_FLAGS);
      expect_one_tile_record(records, second, CPN_EF_ECC_UNCORR, 0, 0, "entry 2 of the previous table");
    end
    env.run_job(job(2, 10, 2, 1, 0, 1));
    env.finish();
  endtask
