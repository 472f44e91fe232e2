// PASSES OF A DECOMPOSED JOB AT THE PORTS
// Neighbouring passes read different areas, so read beats tell them apart.
// Table reads never move a job on to the next pass.
class cpn_pass_monitor;
  localparam int PASSES = 5;
  localparam int T0 = 0;
  localparam int S1 = 1;
  localparam int S2 = 2;
  localparam int S3 = 3;
  localparam int T3 = 4;

  string names[PASSES] = '{"T0", "S1", "S2", "S3", "T3"};
  cpn_desc d;
  int last_pass;  // S3 for bit-reversed output, T3 for natural
  longint unsigned read_area[PASSES];  // base of the data each pass reads
  longint unsigned write_area[PASSES];
  longint unsigned area_bytes;
  longint unsigned step2_lo;
  longint unsigned step2_hi;
  int current;  // -1 before the first data read
  longint unsigned first_read[PASSES];
  longint unsigned last_read[PASSES];
  longint unsigned read_bytes[PASSES];
  longint unsigned last_write[PASSES];
  longint unsigned write_bytes[PASSES];
  int line_reads[longint unsigned];  // reads of each source line of the watched pass
  int factor_reads[longint unsigned];  // reads of each Step 2 factor line while S2 is watched
  longint unsigned total_read;  // bytes, every area
  longint unsigned beat_cycle;  // cycle of the last read beat
  longint unsigned read_before_cycle;  // total_read before that cycle
  longint unsigned factor_first;  // cycles of the first and last Step 2 factor beat
  longint unsigned factor_last;
  longint unsigned read_before_factors;  // total_read before the first factor beat
  longint unsigned read_to_last_factor;
  int watched = -1;

  // Areas follow the pass table: natural output writes the destination in
  // T0, S2 and T3, bit-reversed output in S1 and S3.
  function void start(cpn_desc job_desc);
    longint unsigned even_area;
    longint unsigned odd_area;
    d = job_desc;
    area_bytes = ELEM_BYTES * (longint'(1) << d.log_n);
    last_pass = d.order ? S3 : T3;
    even_area = d.order ? d.scr : d.dst;
    odd_area = d.order ? d.dst : d.scr;
    for (int pass = 0; pass < PASSES; pass++) write_area[pass] = pass % 2 == 0 ? even_area : odd_area;
    read_area[T0] = d.src;
    for (int pass = 1; pass < PASSES; pass++) read_area[pass] = write_area[pass-1];
    step2_lo = d.twd + STEP2_OFFSET;
    step2_hi = step2_lo + area_bytes;
    current = -1;
    total_read = 0;
    beat_cycle = 0;
    read_before_cycle = 0;
    factor_first = 0;
    factor_last = 0;
    read_before_factors = 0;
    read_to_last_factor = 0;
    foreach (first_read[i]) begin
      first_read[i] = 0;
      last_read[i] = 0;
      read_bytes[i] = 0;
      last_write[i] = 0;
      write_bytes[i] = 0;
    end
    line_reads.delete();
    factor_reads.delete();
  endfunction

  function bit inside_area(longint unsigned address, longint unsigned base);
    return address >= base && address < base + area_bytes;
  endfunction

  // Data reads move the job on, preferring the pass under way over the next
  // one and the next one over the last.
  function int read_pass(longint unsigned address);
    if (address >= step2_lo && address < step2_hi) return S2;
    if (current < 0) return inside_area(address, read_area[T0]) ? T0 : -1;
    if (inside_area(address, read_area[current])) return current;
    if (current < last_pass && inside_area(address, read_area[current+1])) return current + 1;
    if (current > 0 && inside_area(address, read_area[current-1])) return current - 1;
    return current;
  endfunction

  function void read_beat(longint unsigned address);
    int pass;
    if (d == null) return;
    if (cycle != beat_cycle) begin
      beat_cycle = cycle;
      read_before_cycle = total_read;
    end
    total_read += LINE_BYTES;

    // The window takes whole cycles, so the other port's beat counts in both end cycles.
    if (address >= step2_lo && address < step2_hi) begin
      if (factor_first == 0) begin
        factor_first = cycle;
        read_before_factors = read_before_cycle;
      end
      factor_last = cycle;
    end
    if (factor_last == cycle) read_to_last_factor = total_read;
    pass = read_pass(address);
    if (pass < 0) return;
    if (pass > current) current = pass;
    if (first_read[pass] == 0) first_read[pass] = cycle;
    last_read[pass] = cycle;
    read_bytes[pass] += LINE_BYTES;
    if (pass == watched && inside_area(address, read_area[pass])) begin
      if (line_reads.exists(address / LINE_BYTES)) line_reads[address/LINE_BYTES]++;
      else line_reads[address/LINE_BYTES] = 1;
    end
    if (watched == S2 && address >= step2_lo && address < step2_hi) begin
      if (factor_reads.exists(address / LINE_BYTES)) factor_reads[address/LINE_BYTES]++;
      else factor_reads[address/LINE_BYTES] = 1;
    end
  endfunction

  // A write belongs to the youngest pass under way that writes its area.
  function void write_burst(longint unsigned address, int beats);
    if (d == null || current < 0) return;
    for (int pass = current; pass >= 0 && pass >= current - 1; pass--) begin
      if (inside_area(address, write_area[pass])) begin
        last_write[pass] = cycle;
        write_bytes[pass] += LINE_BYTES * longint'(beats);
        return;
      end
    end
  endfunction

  function bit started(int pass);
    return current >= pass;
  endfunction

  // Source lines of the watched pass that were read more than once
  function int lines_read_again();
    int count;
    count = 0;
    foreach (line_reads[line]) if (line_reads[line] > 1) count++;
    return count;
  endfunction

  function int factor_lines_read_again();
    int count;
    count = 0;
    foreach (factor_reads[line]) if (factor_reads[line] > 1) count++;
    return count;
  endfunction

  // Step 2 read efficiency: every byte read from the first to the last Step 2
  // factor beat over 128 bytes a cycle. Only S2 reads the factors, so this
  // window needs no other assumption about the passes.
  function longint unsigned step2_cycles();
    return factor_last > factor_first ? factor_last - factor_first + 1 : 0;
  endfunction

  function longint unsigned step2_bytes();
    return read_to_last_factor - read_before_factors;
  endfunction

  function real step2_efficiency();
    if (step2_cycles() == 0) return 0.0;
    return real'(step2_bytes()) / (128.0 * real'(step2_cycles()));
  endfunction

  function void report(longint unsigned submit_cycle);
    for (int pass = 0; pass <= last_pass; pass++) begin
      if (first_read[pass] == 0) begin
        $display("PERF pass %s not seen at the ports", names[pass]);
        continue;
      end
      $display("PERF pass %s: reads from cycle %0d to %0d, last write at %0d, %0d cycles at the ports, %0d KB read, %0d KB written",
               names[pass], first_read[pass] - submit_cycle, last_read[pass] - submit_cycle,
               last_write[pass] == 0 ? 0 : last_write[pass] - submit_cycle,
               (last_write[pass] > last_read[pass] ? last_write[pass] : last_read[pass]) - first_read[pass] + 1,
               read_bytes[pass] / 1024, write_bytes[pass] / 1024);
    end
  endfunction
endclass
