// DESCRIPTOR AND COMPLETION RINGS
class cpn_ring;
  cpn_lite lite;
  cpn_mem mem;
  longint unsigned dring_base;
  longint unsigned cring_base;
  int dring_log;
  int cring_log;
  int dring_tail;  // software copy
  int cring_head;
  bit phase;  // phase of the next record
  longint unsigned doorbell_cycle;

  function new(cpn_lite lite, cpn_mem mem);
    this.lite = lite;
    this.mem = mem;
    dring_log = 4;
    cring_log = 4;
    restart();
  endfunction

  function int dring_size();
    return 1 << dring_log;
  endfunction

  function int cring_size();
    return 1 << cring_log;
  endfunction

  // Pointers as they are after rst_n or a soft reset. Record slots are zeroed,
  // so a phase bit of 1 can only come from the engine.
  function void restart();
    dring_tail = 0;
    cring_head = 0;
    phase = 1;
    if (cring_base != 0) mem.zero(cring_base, LINE_BYTES * longint'(cring_size()));
  endfunction

  function longint unsigned record_address(int index);
    return cring_base + LINE_BYTES * longint'(index);
  endfunction

  task configure();
    lite.write(CPN_R_DRING_BASE_LO, dring_base[31:0]);
    lite.write(CPN_R_DRING_BASE_HI, {16'd0, dring_base[47:32]});
    lite.write(CPN_R_DRING_LOG_SIZE, dring_log);
    lite.write(CPN_R_CRING_BASE_LO, cring_base[31:0]);
    lite.write(CPN_R_CRING_BASE_HI, {16'd0, cring_base[47:32]});
    lite.write(CPN_R_CRING_LOG_SIZE, cring_log);
    lite.expect_value(CPN_R_DRING_LOG_SIZE, 32'h1F, dring_log, "ring size");
    lite.expect_value(CPN_R_CRING_BASE_LO, '1, {cring_base[31:6], 6'd0}, "ring base");
    lite.expect_value(CPN_R_DRING_HEAD, '1, 0, "descriptor head after reset");
    lite.expect_value(CPN_R_CRING_TAIL, '1, 0, "completion tail after reset");
  endtask

  // The descriptor goes into the next free slot; ring = 0 leaves the doorbell for later.
  task push(cpn_desc d, bit ring = 1);
    desc_bits_t bits;
    longint unsigned line;
    d.ring_index = dring_tail;
    bits = d.pack();
    line = (dring_base + 128 * longint'(dring_tail)) / LINE_BYTES;
    mem.write_line(line, bits[511:0]);
    mem.write_line(line + 1, bits[1023:512]);
    dring_tail = (dring_tail + 1) % dring_size();
    if (ring) doorbell();
  endtask

  task doorbell();
    lite.write(CPN_R_DRING_TAIL, dring_tail);
    doorbell_cycle = cycle;
  endtask

  // Waits for the record at the head slot by its phase bit, without register traffic.
  task wait_record(longint unsigned limit, output line_t record, output bit found, output int index,
                   output bit record_phase, input bit release_slot = 1);
    longint unsigned line;
    longint unsigned start;
    line = record_address(cring_head) / LINE_BYTES;
    start = cycle;
    found = 0;
    index = cring_head;
    record_phase = phase;
    while (cycle - start < limit) begin
      record = mem.read_line(line);
      if (record[CPN_C_PHASE] == phase) begin
        found = 1;
        break;
      end
      @(posedge lite.vif.clk);
    end
    if (!found) return;
    cring_head = (cring_head + 1) % cring_size();
    if (cring_head == 0) phase = !phase;
    if (release_slot) release_slots();
  endtask

  task release_slots();
    lite.write(CPN_R_CRING_HEAD, cring_head);
  endtask
endclass
