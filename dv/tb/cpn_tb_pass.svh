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

  // READ STREAM STOPS
  // One entry a cycle and port while the trace runs: a read beat, or the cause
  // that the port shows for its absence.
  localparam byte unsigned BEAT = 0;
  localparam byte unsigned R_HELD = 1;  // R valid, engine not ready
  localparam byte unsigned AR_HELD = 2;  // AR valid, fabric not ready
  localparam byte unsigned NO_READ = 3;  // nothing outstanding and no AR offered
  localparam byte unsigned SLOTS_FULL = 4;  // 16 reads outstanding, data not back
  localparam byte unsigned SLOTS_FREE = 5;  // fewer outstanding and no AR offered, data not back
  localparam int STOP_KINDS = 6;
  string stop_names[STOP_KINDS] = '{
      "read beat",
      "R held by the engine",
      "AR held by backpressure",
      "no AR outstanding",
      "waiting for data, 16 reads open",
      "waiting for data, fewer than 16 open"
  };
  byte unsigned stop_cause[2][$];
  byte unsigned open_reads[2][$];  // reads outstanding in the same cycle
  longint unsigned burst_cycle[2][$];  // AR accepted: cycle and beats
  int burst_beats[2][$];
  longint unsigned stop_first;  // cycle of stop_cause[port][0]
  bit stop_trace_on;

  // BURST SHAPES
  // Every AR and AW of the job while shapes_on is set, checked against the
  // areas of its passes at the job's end
  bit shapes_on;
  int shape_port[$];
  bit shape_write[$];
  longint unsigned shape_address[$];
  int shape_beats[$];
  longint unsigned shape_cycle[$];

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
    shape_port.delete();
    shape_write.delete();
    shape_address.delete();
    shape_beats.delete();
    shape_cycle.delete();
  endfunction

  function void note_burst(int port, bit write, longint unsigned address, int beats);
    if (d == null || !shapes_on) return;
    shape_port.push_back(port);
    shape_write.push_back(write);
    shape_address.push_back(address);
    shape_beats.push_back(beats);
    shape_cycle.push_back(cycle);
  endfunction

  // The chunk a data burst must stay in, by area: a 4 KB tile row for the
  // reads of the transpose passes (T0 source reads, S2 and T3 reads of the odd
  // area, Step 2 factors, T3 drain factors of an inverse coset job), 1 KB for
  // every write and for S1 and S3 reads (reads of the even area, and the drain
  // factors of a bit-reversed inverse coset job, which has no T3). Table
  // reads, forward coset factors, descriptors and records get 0.
  function longint unsigned shape_chunk(bit write, longint unsigned address, output longint unsigned base,
                                        output string what);
    base = 0;
    what = "";
    if (write) begin
      if (inside_area(address, write_area[T0])) begin
        base = write_area[T0];
        what = "T0, S2 or T3 write";
        return 1024;
      end
      if (inside_area(address, write_area[S1])) begin
        base = write_area[S1];
        what = "S1 or S3 write";
        return 1024;
      end
      return 0;
    end
    if (inside_area(address, read_area[T0])) begin
      base = read_area[T0];
      what = "T0 element read";
      return 4096;
    end
    if (inside_area(address, read_area[S2])) begin
      base = read_area[S2];
      what = "S2 or T3 element read";
      return 4096;
    end
    if (inside_area(address, read_area[S1])) begin
      base = read_area[S1];
      what = "S1 or S3 element read";
      return 1024;
    end
    if (address >= step2_lo && address < step2_hi) begin
      base = step2_lo;
      what = "Step 2 factor read";
      return 4096;
    end
    if (d.coset && d.dir && inside_area(address, d.cst)) begin
      base = d.cst;
      if (last_pass == S3) begin
        what = "S3 drain factor read";
        return 1024;
      end
      what = "T3 drain factor read";
      return 4096;
    end
    return 0;
  endfunction

  // A burst holds part of one chunk and is cut only at a 4 KB page boundary,
  // so with a 4 KB aligned base a tile row is one burst of 64 beats and an
  // NTT pass chunk one of 16. No burst crosses a page.
  function bit shape_ok(int i, output string rule);
    longint unsigned address;
    longint unsigned last;
    longint unsigned chunk;
    longint unsigned base;
    longint unsigned start;
    string what;
    address = shape_address[i];
    last = address + LINE_BYTES * longint'(shape_beats[i]);
    rule = "";
    if (address / 4096 != (last - 1) / 4096) begin
      rule = "crosses a 4 KB boundary";
      return 0;
    end
    chunk = shape_chunk(shape_write[i], address, base, what);
    if (chunk == 0) return 1;
    start = base + (address - base) / chunk * chunk;
    if (last > start + chunk || (address != start && address % 4096 != 0) ||
        (last != start + chunk && last % 4096 != 0)) begin
      rule = $sformatf("%s, expected the whole %0d-byte chunk at %h, cut only at 4 KB boundaries", what, chunk,
                       start);
      return 0;
    end
    return 1;
  endfunction

  function void check_shapes();
    int broken;
    int first;
    int full[2];
    int parts[2];
    string rule;
    string first_rule;
    longint unsigned base;
    string what;
    int broken_by[string];
    if (!shapes_on) return;
    broken = 0;
    first = -1;
    full = '{0, 0};
    parts = '{0, 0};
    foreach (shape_address[i]) begin
      if (!shape_ok(i, rule)) begin
        if (first < 0) begin
          first = i;
          first_rule = rule;
        end
        broken++;
      end
      case (shape_chunk(shape_write[i], shape_address[i], base, what))
        4096: if (shape_beats[i] == 64) full[1]++; else parts[1]++;
        1024: if (shape_beats[i] == 16) full[0]++; else parts[0]++;
        default: ;
      endcase
      if (rule != "") begin
        if (what == "") what = "other";
        if (broken_by.exists(what)) broken_by[what]++;
        else broken_by[what] = 1;
      end
    end
    $display("bursts of the job: %0d, 4 KB chunks %0d whole and %0d cut, 1 KB chunks %0d whole and %0d cut, %0d out of shape",
             shape_address.size(), full[1], parts[1], full[0], parts[0], broken);
    foreach (broken_by[kind]) $display("bursts out of shape: %0d of %s", broken_by[kind], kind);
    if (shape_address.size() == 0) fail("no burst of the decomposed job was recorded for the shape check");
    if (broken > 0)
      fail($sformatf("%0d of %0d bursts out of shape, first %s of %0d beats at %h on port %0d, cycle %0d: %s", broken,
                     shape_address.size(), shape_write[first] ? "AW" : "AR", shape_beats[first], shape_address[first],
                     shape_port[first], shape_cycle[first], first_rule));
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

  task trace_stops(virtual cpn_axi_if port0, virtual cpn_axi_if port1);
    virtual cpn_axi_if ports[2];
    int open[2];
    byte unsigned cause;
    ports[0] = port0;
    ports[1] = port1;
    open = '{0, 0};
    foreach (stop_cause[port]) begin
      stop_cause[port].delete();
      open_reads[port].delete();
      burst_cycle[port].delete();
      burst_beats[port].delete();
    end
    stop_trace_on = 1;
    @(posedge port0.clk);
    stop_first = cycle;
    while (stop_trace_on) begin
      for (int port = 0; port < 2; port++) begin
        if (ports[port].rvalid && ports[port].rready) cause = BEAT;
        else if (ports[port].rvalid) cause = R_HELD;
        else if (ports[port].arvalid && !ports[port].arready) cause = AR_HELD;
        else if (open[port] == 0 && !ports[port].arvalid) cause = NO_READ;
        else if (open[port] >= CPN_AXI_SLOTS) cause = SLOTS_FULL;
        else cause = SLOTS_FREE;
        stop_cause[port].push_back(cause);
        open_reads[port].push_back(8'(open[port]));
        if (ports[port].arvalid && ports[port].arready) begin
          open[port]++;
          burst_cycle[port].push_back(cycle);
          burst_beats[port].push_back(int'(ports[port].arlen) + 1);
        end
        if (ports[port].rvalid && ports[port].rready && ports[port].rlast) open[port]--;
      end
      @(posedge port0.clk);
    end
  endtask

  // Cycles of the Step 2 window without a read beat, by cause and port, and
  // the longest stretches in which neither port took a beat
  function void report_step2_stops(int longest = 8);
    longint unsigned counts[2][STOP_KINDS];
    longint unsigned mixed[STOP_KINDS];
    longint unsigned bytes;
    longint unsigned run_start;
    longint unsigned run_bytes;
    longint unsigned index;
    longint unsigned stop_start[$];
    longint unsigned stop_length[$];
    longint unsigned stop_bytes[$];
    string stop_mix[$];
    int top;
    string line;
    if (step2_cycles() == 0 || factor_first < stop_first ||
        factor_last >= stop_first + stop_cause[0].size()) begin
      fail($sformatf("read stop trace holds cycles %0d to %0d, not the Step 2 window %0d to %0d", stop_first,
                     stop_first + stop_cause[0].size(), factor_first, factor_last));
      return;
    end
    foreach (counts[port, kind]) counts[port][kind] = 0;
    foreach (mixed[kind]) mixed[kind] = 0;

    // Causes by port
    bytes = 0;
    run_start = 0;
    run_bytes = 0;
    for (longint unsigned c = factor_first; c <= factor_last + 1; c++) begin
      bit beat;
      index = c - stop_first;
      beat = c > factor_last || stop_cause[0][index] == BEAT || stop_cause[1][index] == BEAT;
      if (c <= factor_last) begin
        for (int port = 0; port < 2; port++) begin
          counts[port][stop_cause[port][index]]++;
          if (stop_cause[port][index] == BEAT) bytes += LINE_BYTES;
        end
      end

      // Stretches with no beat on either port
      if (!beat && run_start == 0) begin
        run_start = c;
        run_bytes = bytes;
        foreach (mixed[kind]) mixed[kind] = 0;
      end
      if (!beat) begin
        mixed[stop_cause[0][index]]++;
        mixed[stop_cause[1][index]]++;
      end
      if (beat && run_start != 0) begin
        line = "";
        for (int kind = 1; kind < STOP_KINDS; kind++)
          if (mixed[kind] != 0) line = {line, $sformatf("%s%s %0d", line == "" ? "" : ", ", stop_names[kind], mixed[kind])};
        stop_start.push_back(run_start);
        stop_length.push_back(c - run_start);
        stop_bytes.push_back(run_bytes);
        stop_mix.push_back(line);
        run_start = 0;
      end
    end

    $display("PERF Step 2 read stream, %0d cycles from the first to the last factor beat, cycles by cause on port 0 and port 1:",
             step2_cycles());
    for (int kind = 0; kind < STOP_KINDS; kind++) begin
      line = stop_names[kind];
      while (line.len() < 40) line = {line, " "};
      $display("PERF   %s %8d %8d", line, counts[0][kind], counts[1][kind]);
    end
    $display("PERF Step 2 reads open on average: %0.1f on port 0, %0.1f on port 1", mean_open(0), mean_open(1));
    for (int port = 0; port < 2; port++) show_bursts(port);
    $display("PERF Step 2 stops with no beat on either port: %0d, longest first (cycle from the first factor beat, length, KB read before it, port cycles by cause):",
             stop_start.size());
    for (int shown = 0; shown < longest && stop_start.size() > 0; shown++) begin
      top = 0;
      foreach (stop_length[i]) if (stop_length[i] > stop_length[top]) top = i;
      $display("PERF   +%0d  %0d cycles  %0d KB  %s", stop_start[top] - factor_first, stop_length[top],
               stop_bytes[top] / 1024, stop_mix[top]);
      stop_start.delete(top);
      stop_length.delete(top);
      stop_bytes.delete(top);
      stop_mix.delete(top);
    end
  endfunction

  function real mean_open(int port);
    longint unsigned sum;
    sum = 0;
    for (longint unsigned c = factor_first; c <= factor_last; c++) sum += open_reads[port][c-stop_first];
    return real'(sum) / real'(step2_cycles());
  endfunction

  // Read bursts that the port accepted in the Step 2 window, by length
  function void show_bursts(int port);
    int counts[4];
    longint unsigned beats;
    foreach (counts[i]) counts[i] = 0;
    beats = 0;
    foreach (burst_cycle[port][i]) begin
      if (burst_cycle[port][i] < factor_first || burst_cycle[port][i] > factor_last) continue;
      beats += burst_beats[port][i];
      if (burst_beats[port][i] == 64) counts[3]++;
      else if (burst_beats[port][i] >= 32) counts[2]++;
      else if (burst_beats[port][i] >= 16) counts[1]++;
      else counts[0]++;
    end
    $display("PERF Step 2 read bursts on port %0d: %0d of 64 beats, %0d of 32 to 63, %0d of 16 to 31, %0d shorter, %0d beats in all",
             port, counts[3], counts[2], counts[1], counts[0], beats);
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
