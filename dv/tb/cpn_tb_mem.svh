// SPARSE MEMORY OF 64-BYTE LINES
class cpn_mem;
  line_t lines[longint unsigned];
  longint unsigned written_cycle[longint unsigned];  // engine writes, by line
  longint unsigned allowed_lo[$];  // byte ranges the engine may write
  longint unsigned allowed_hi[$];
  int unsigned engine_writes;

  // A line nobody wrote reads as random data, kept so that it reads the same again.
  function line_t read_line(longint unsigned line);
    if (!lines.exists(line)) lines[line] = random_line();
    return lines[line];
  endfunction

  function void write_line(longint unsigned line, line_t data);
    lines[line] = data;
  endfunction

  function void engine_write(longint unsigned line, line_t data);
    longint unsigned address;
    bit inside_range;
    address = line * LINE_BYTES;
    inside_range = 0;
    foreach (allowed_lo[i]) if (address >= allowed_lo[i] && address < allowed_hi[i]) inside_range = 1;
    if (!inside_range) fail($sformatf("engine wrote address %h, outside every destination, scratch and ring", address));
    lines[line] = data;
    written_cycle[line] = cycle;
    engine_writes++;
  endfunction

  function void allow(longint unsigned base, longint unsigned bytes);
    allowed_lo.push_back(base);
    allowed_hi.push_back(base + bytes);
  endfunction

  // Buffers of invalid descriptors, which the engine must not read
  longint unsigned forbidden_lo[$];
  longint unsigned forbidden_hi[$];

  function void forbid_read(longint unsigned base, longint unsigned bytes);
    forbidden_lo.push_back(base);
    forbidden_hi.push_back(base + bytes);
  endfunction

  function void check_read(string port, longint unsigned address, int beats);
    longint unsigned last;
    last = address + LINE_BYTES * longint'(beats);
    foreach (forbidden_lo[i])
    if (address < forbidden_hi[i] && last > forbidden_lo[i])
      fail($sformatf("%s read %h, a buffer of an invalid descriptor", port, address));
  endfunction

  // REQUEST RECORD
  // Every AR and AW that the ports accept while record_on is set, in order
  bit record_on;
  bit requested_write[$];
  int requested_port[$];
  longint unsigned requested_address[$];
  int requested_beats[$];
  longint unsigned requested_cycle[$];

  function void note_request(int port, bit write, longint unsigned address, int beats);
    if (!record_on) return;
    requested_port.push_back(port);
    requested_write.push_back(write);
    requested_address.push_back(address);
    requested_beats.push_back(beats);
    requested_cycle.push_back(cycle);
  endfunction

  function void clear_requests();
    requested_port.delete();
    requested_write.delete();
    requested_address.delete();
    requested_beats.delete();
    requested_cycle.delete();
  endfunction

  function void clear_allowed();
    allowed_lo.delete();
    allowed_hi.delete();
  endfunction

  function elem_t get(longint unsigned address);
    line_t line;
    line = read_line(address / LINE_BYTES);
    return address[5] ? line[511:256] : line[255:0];
  endfunction

  function void put(longint unsigned address, elem_t value);
    line_t line;
    line = read_line(address / LINE_BYTES);
    if (address[5]) line[511:256] = value;
    else line[255:0] = value;
    lines[address/LINE_BYTES] = line;
  endfunction

  function void read_elems(longint unsigned base, int count, ref elem_t values[]);
    values = new[count];
    for (int i = 0; i < count; i++) values[i] = get(base + ELEM_BYTES * longint'(i));
  endfunction

  function void write_elems(longint unsigned base, ref elem_t values[]);
    foreach (values[i]) put(base + ELEM_BYTES * longint'(i), values[i]);
  endfunction

  function void zero(longint unsigned base, longint unsigned bytes);
    for (longint unsigned a = base; a < base + bytes; a += LINE_BYTES) lines[a/LINE_BYTES] = '0;
  endfunction
endclass
