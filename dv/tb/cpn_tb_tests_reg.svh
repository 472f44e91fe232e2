  // JOB STATE OF THE REGISTER BLOCK
  // Each test flips one register of cpn_reg through cpn_reg_hook and expects
  // the outcome that the specification gives for it.
  task arm_reg(int kind, int copy, int bit_index, longint unsigned after, string what);
    reg_kind = kind;
    reg_copy = copy;
    reg_bit = bit_index;
    reg_after = after;
    reg_armed = 1;
    $display("[%0d] armed: %s, bit %0d", cycle, what, bit_index);
  endtask

  task wait_reg_flip(int unsigned flips_before, longint unsigned limit, string what);
    while (reg_flips == flips_before && cycle < limit) @(posedge env.ctl.clk);
    reg_armed = 0;
    if (reg_flips == flips_before) abandon($sformatf("%s was never flipped", what));
  endtask

  // The oldest error record, with CORRUPT, and popped
  task pop_raw_record(output bit [127:0] record);
    bit [31:0] word;
    for (int w = 0; w < 4; w++) begin
      env.lite.read(CPN_R_ERR_W0 + 12'(4 * w), word);
      record[32*w+:32] = word;
    end
    env.lite.write(CPN_R_ERR_POP, 32'd1);
  endtask

  function bit [127:0] final_desc_record(bit [15:0] tag, int ring_index);
    bit [127:0] record;
    record = '0;
    record[CPN_E_TAG_LSB+:16] = tag;
    record[CPN_E_KIND_LSB+:4] = 4'(CPN_EF_DESC);
    record[CPN_E_PASS_LSB+:4] = CPN_PASS_NTT;
    record[CPN_E_INDEX_LSB+:32] = 32'(ring_index);
    record[CPN_E_FINAL] = 1'b1;
    return record;
  endfunction

  // A held descriptor upset while it waits behind a running job (+DESC=0), or
  // in the cycle in which the sequencer takes it (+DESC=1). The job ends
  // DESC_ERROR with tag 0 and writes nothing, and the next job is exact.
  task reg_desc_upset();
    cpn_desc first;
    cpn_desc upset;
    cpn_job first_record;
    cpn_job record;
    bit [127:0] error_record;
    bit [31:0] level;
    bit [15:0] flags;
    int unsigned flips_before;
    int kind;
    int bit_index;
    if (!hooks_ready()) return;
    kind = plusarg("DESC", 0);
    if (kind < 0 || kind > 1) begin
      fail($sformatf("+DESC=%0d names no descriptor upset", kind));
      return;
    end
    boot();
    env.traffic(30, 20, 5, 1);
    first = job(0, 12, 2, 0, 0, 0);
    upset = job(1, 10, 1, $urandom_range(1), 0, $urandom_range(1));
    set_watchdog(env.record_limit(first) + env.record_limit(upset) + 200_000);
    env.submit(first, 1, first_record);
    env.submit(upset, 1, record);
    record.status = CPN_ST_DESC_ERROR;
    record.fault = 1;
    record.expected.delete();

    // A flipped destination bit would send the job's writes 2^bit bytes away.
    bit_index = CPN_D_DST_LSB + $urandom_range(12, 40);
    flips_before = reg_flips;
    arm_reg(kind, 0, bit_index, cycle + 500, kind == 0 ? "the descriptor waiting behind a job" :
            "the descriptor in its handoff");
    env.check_next();
    wait_reg_flip(flips_before, cycle + env.record_limit(upset), "the held descriptor");
    env.check_next();
    flags = record.record[CPN_C_FLAGS_LSB+:16];
    if (flags != (16'h1 << CPN_EF_DESC)) fail($sformatf("DESC_ERROR record flags %h, expected DESC alone", flags));
    if (record.record[CPN_C_RETRIES_LSB+:32] != 0) fail("DESC_ERROR record with retries");
    if (dst_lines_written(upset) != 0)
      fail($sformatf("%0d destination lines written by the job whose descriptor failed its check",
                     dst_lines_written(upset)));

    env.lite.read(CPN_R_ERR_LEVEL, level);
    if (level != 1) fail($sformatf("ERR_LEVEL %0d after the descriptor upset, expected one final record", level));
    if (level != 0) begin
      pop_raw_record(error_record);
      if (error_record != final_desc_record(16'd0, upset.ring_index))
        fail($sformatf("error record %h, expected %h", error_record, final_desc_record(16'd0, upset.ring_index)));
    end
    env.lite.expect_value(CPN_R_STATUS, 32'h1 << CPN_STAT_FATAL, 0, "STATUS.FATAL after a descriptor upset");
    env.expect_idle("after a descriptor upset");
    run_next_jobs();
    env.finish();
  endtask

  // One copy of a ring pointer, or the DRING_TAIL register, upset in mid-job
  // (+RING=0 fetch head copy, 1 record tail copy, 2 DRING_TAIL, 4
  // CRING_BASE). The engine stops with STATUS.FATAL and the error interrupt,
  // answers every burst, fetches nothing more and writes no record, and after
  // a soft reset the next jobs are exact. CRING_BASE is written again before
  // the soft reset, which keeps it. +RING=3 upsets one copy of the record
  // address while the write is offered: the record is written where it
  // belongs, and the engine stops after it.
  task reg_ring_upset();
    cpn_desc d;
    cpn_job record;
    bit [31:0] status;
    bit [31:0] head_before;
    bit [31:0] head_after;
    int unsigned flips_before;
    int kind;
    longint unsigned limit;
    string names[5] = '{"a fetch head copy", "a record tail copy", "DRING_TAIL", "a record address copy",
                        "CRING_BASE"};
    if (!hooks_ready()) return;
    kind = plusarg("RING", 0);
    if (kind < 0 || kind > 4) begin
      fail($sformatf("+RING=%0d names no ring pointer", kind));
      return;
    end
    boot();
    start_log();
    env.traffic(30, 20, 5, 1);
    env.lite.write(CPN_R_IRQ_ENABLE, 32'h1 << CPN_IRQ_ERROR);
    d = job(0, 14, 2, 0, 0, 0);
    set_watchdog(env.record_limit(d) + 600_000);
    env.submit(d, 1, record);
    flips_before = reg_flips;
    if (kind == 3) begin
      arm_reg(9, $urandom_range(2), $urandom_range(6, 47), cycle, names[kind]);
      env.check_next();
      wait_reg_flip(flips_before, cycle + 100, names[kind]);
    end else begin
      repeat ($urandom_range(2_000, 8_000)) @(posedge env.ctl.clk);
      if (env.record_written()) abandon("the job ended before the upset");
      if (kind == 4) arm_reg(10, 0, $urandom_range(6, 47), cycle, names[kind]);
      else arm_reg(kind + 2, $urandom_range(2), $urandom_range(env.ring.dring_log - 1), cycle, names[kind]);
      wait_reg_flip(flips_before, cycle + 100, names[kind]);
    end
    repeat (4) @(posedge env.ctl.clk);
    env.lite.read(CPN_R_STATUS, status);
    if (!status[CPN_STAT_FATAL]) fail($sformatf("STATUS %h without FATAL after %s was upset", status, names[kind]));
    if (status[CPN_STAT_BUSY]) fail($sformatf("STATUS %h with BUSY while FATAL is set", status));
    env.lite.expect_value(CPN_R_IRQ_STATUS, 32'h1 << CPN_IRQ_ERROR, 32'h1 << CPN_IRQ_ERROR,
                          "IRQ_STATUS.ERROR after a ring pointer upset");
    if (!env.ctl.irq_error) fail("irq_error low after a ring pointer upset with ERROR enabled");

    // Nothing more is fetched, and the running job writes no record.
    env.lite.read(CPN_R_DRING_HEAD, head_before);
    env.submit_one(job(1, 8, 1, 0, 0, 0));
    env.wait_ports_idle(200_000, "in the fatal state");
    foreach (env.ports[i]) env.ports[i].check_balanced("in the fatal state");
    limit = cycle + 5_000;
    while (cycle < limit) @(posedge env.ctl.clk);
    env.lite.read(CPN_R_DRING_HEAD, head_after);
    if (head_after != head_before) fail($sformatf("DRING_HEAD moved from %0d to %0d in the fatal state", head_before,
                                                   head_after));
    if (env.record_written()) fail("a completion record was written in the fatal state");
    env.lite.expect_value(CPN_R_STATUS, 32'h1 << CPN_STAT_FATAL, 32'h1 << CPN_STAT_FATAL, "FATAL stays set");
    if (kind == 4) begin
      env.lite.write(CPN_R_CRING_BASE_LO, env.ring.cring_base[31:0]);
      env.lite.write(CPN_R_CRING_BASE_HI, 32'(env.ring.cring_base >> 32));
    end

    soft_reset_clears($sformatf("%0d cycles after %s was upset", cycle - reg_cycle, names[kind]));
    env.lite.expect_value(CPN_R_STATUS, 32'h1 << CPN_STAT_FATAL, 0, "STATUS.FATAL after the soft reset");
    env.lite.write(CPN_R_IRQ_ENABLE, 32'd0);
    run_next_jobs();
    env.finish();
  endtask

  // An error record upset in the FIFO (+RECORD=0 one bit of the oldest
  // record, 1 the read pointer). The record read is marked CORRUPT, and a
  // pointer upset also sets ERR_OVERFLOW, until the soft reset clears both.
  // A completion record upset on its way to memory (+RECORD=2 its status
  // held for the write, 3 one copy of its image while the write is offered):
  // the first is written RECORD_ERROR, the second is outvoted.
  // +RECORD=4 upsets the tag of the running job, which must end RECORD_ERROR.
  task reg_record_upset();
    cpn_desc bad[2];
    bit [127:0] expected[2];
    bit [127:0] record;
    int unsigned flips_before;
    int kind;
    if (!hooks_ready()) return;
    kind = plusarg("RECORD", 0);
    if (kind < 0 || kind > 4) begin
      fail($sformatf("+RECORD=%0d names no record upset", kind));
      return;
    end
    boot();
    env.traffic(20, 10, 5, 1);
    if (kind >= 2) begin
      completion_record_upset(kind - 2);
      return;
    end
    // Two invalid descriptors each push one final record.
    foreach (bad[i]) begin
      bad[i] = job(i, 6, 1, 0, 0, 0);
      bad[i].log_n = 4;
      env.submit_one(bad[i]);
    end
    env.check_all();
    foreach (bad[i]) expected[i] = final_desc_record(bad[i].tag, bad[i].ring_index);
    env.lite.expect_value(CPN_R_ERR_LEVEL, '1, 2, "ERR_LEVEL after two invalid descriptors");

    flips_before = reg_flips;
    if (kind == 0) arm_reg(5, 0, $urandom_range(CPN_ER_W - 1), cycle, "the oldest error record");
    else arm_reg(6, 0, $urandom_range(3), cycle, "the error FIFO read pointer");
    wait_reg_flip(flips_before, cycle + 100, "the error FIFO");

    pop_raw_record(record);
    if (!record[CPN_E_CORRUPT]) fail($sformatf("upset error record %h read without CORRUPT", record));
    if (kind == 0) begin
      env.lite.expect_value(CPN_R_STATUS, 32'h1 << CPN_STAT_ERR_OVERFLOW, 0, "ERR_OVERFLOW after a record upset");
      pop_raw_record(record);
      if (record != expected[1]) fail($sformatf("second error record %h, expected %h", record, expected[1]));
    end else begin
      env.lite.expect_value(CPN_R_STATUS, 32'h1 << CPN_STAT_ERR_OVERFLOW, 32'h1 << CPN_STAT_ERR_OVERFLOW,
                            "ERR_OVERFLOW after a read pointer upset");
      pop_raw_record(record);
      if (!record[CPN_E_CORRUPT]) fail($sformatf("record %h read after a pointer upset without CORRUPT", record));
      soft_reset_clears("after the error FIFO pointer upset");
      env.lite.expect_value(CPN_R_STATUS, 32'h1 << CPN_STAT_ERR_OVERFLOW, 0, "ERR_OVERFLOW after the soft reset");
      env.submit_one(bad[0]);
      env.check_all();
      pop_raw_record(record);
      if (record != final_desc_record(bad[0].tag, bad[0].ring_index))
        fail($sformatf("error record %h after the soft reset, expected %h", record,
                       final_desc_record(bad[0].tag, bad[0].ring_index)));
    end
    env.lite.expect_value(CPN_R_ERR_LEVEL, '1, 0, "ERR_LEVEL after the records were read");
    env.run_job(job(2, 9, 1, 1, 0, 1));
    env.finish();
  endtask

  task completion_record_upset(int where);
    cpn_desc d;
    cpn_job record;
    bit [31:0] level;
    bit [31:0] irq;
    longint unsigned limit;
    int unsigned flips_before;
    d = job(1, 9, 2, $urandom_range(1), 0, $urandom_range(1));
    env.submit(d, 1, record);
    flips_before = reg_flips;
    case (where)
      0: arm_reg(7, 0, $urandom_range(7), cycle, "the completion record status");
      1: arm_reg(8, $urandom_range(2), $urandom_range(232), cycle, "a copy of the completion record image");
      default: arm_reg(11, 0, $urandom_range(15), cycle + 200, "the tag of the running job");
    endcase
    if (where != 1) begin
      record.status = CPN_ST_RECORD_ERROR;
      record.fault = 1;
      record.expected.delete();
    end
    env.check_next();
    wait_reg_flip(flips_before, cycle + 100, "the completion record");
    if (where != 1) begin
      if (record.record[CPN_C_FLAGS_LSB+:16] != 0 || record.record[CPN_C_RETRIES_LSB+:32] != 0 ||
          record.record[CPN_C_CORRECTED_LSB+:32] != 0 || record.record[CPN_C_FAIL_TILE_LSB+:32] != 0)
        fail($sformatf("RECORD_ERROR record with fields set: %h", record.record[255:0]));
      // The interrupt follows the record's B response, which comes after the
      // record is seen in memory.
      limit = cycle + 2_000;
      env.lite.read(CPN_R_IRQ_STATUS, irq);
      while (!irq[CPN_IRQ_ERROR] && cycle < limit) env.lite.read(CPN_R_IRQ_STATUS, irq);
      if (!irq[CPN_IRQ_ERROR]) fail("IRQ_STATUS.ERROR not set 2,000 cycles after a RECORD_ERROR record");
    end
    env.lite.read(CPN_R_ERR_LEVEL, level);
    if (level != 0) fail($sformatf("ERR_LEVEL %0d after a completion record upset, expected 0", level));
    env.lite.expect_value(CPN_R_STATUS, 32'h1 << CPN_STAT_FATAL, 0, "STATUS.FATAL after a completion record upset");
    env.run_job(job(2, 10, 1, 1, 1, 0));
    env.finish();
  endtask
