// RAM BACKDOOR REGISTRY
// Every RAM model instance registers through a bound hook (cpn_ram_hook) and
// flips its own bits when the injector names it.
string ram_path[$];
int ram_depth[$];
int ram_width[$];
int flip_target = -1;
int flip_word;
int flip_bit;
int flips_done;
int flip_outcome;  // of the last flip: 0 pending, 1 read, 2 overwritten before any read
event flip_event;

function automatic int register_ram(string path, int depth, int width);
  ram_path.push_back(path);
  ram_depth.push_back(depth);
  ram_width.push_back(width);
  return ram_path.size() - 1;
endfunction

function automatic bit contains(string text, string part);
  if (part.len() > text.len()) return 0;
  for (int i = 0; i + part.len() <= text.len(); i++) if (text.substr(i, i + part.len() - 1) == part) return 1;
  return 0;
endfunction

// UPSET WORDS
// Followed by the hooks until upset_forget or upset_clear, by ram_key
int upset_reads[longint];
int upset_reads_all[longint];
int upset_writes[longint];
longint unsigned upset_first_read[longint];  // 0 before the first read
longint unsigned upset_first_write[longint];
bit upset_clean[longint];
bit upset_clean_data[longint];  // data bits alone, check bits aside
int upset_live;

function automatic longint ram_key(int ram, int word);
  return (longint'(ram) << 32) | longint'(word);
endfunction

function automatic int key_ram(longint key);
  return int'(key >>> 32);
endfunction

function automatic int key_word(longint key);
  return int'(key & 64'hFFFF_FFFF);
endfunction

function automatic void upset_forget(int ram, int word);
  longint key;
  key = ram_key(ram, word);
  if (!upset_reads.exists(key)) return;
  upset_reads.delete(key);
  upset_reads_all.delete(key);
  upset_writes.delete(key);
  upset_first_read.delete(key);
  upset_first_write.delete(key);
  upset_clean.delete(key);
  upset_clean_data.delete(key);
  upset_live--;
endfunction

function automatic void upset_clear();
  upset_reads.delete();
  upset_reads_all.delete();
  upset_writes.delete();
  upset_first_read.delete();
  upset_first_write.delete();
  upset_clean.delete();
  upset_clean_data.delete();
  upset_live = 0;
endfunction

// Upset words read before any write, "" for every RAM
function automatic int upset_words_read(string unit, output int reads);
  int words;
  words = 0;
  reads = 0;
  foreach (upset_reads[key]) begin
    if (unit != "" && !contains(ram_path[key_ram(key)], unit)) continue;
    if (upset_reads[key] > 0) words++;
    reads += upset_reads[key];
  end
  return words;
endfunction

// First access of each upset word
function automatic string upset_summary(string unit);
  int read;
  int written;
  int untouched;
  read = 0;
  written = 0;
  untouched = 0;
  foreach (upset_reads[key]) begin
    if (unit != "" && !contains(ram_path[key_ram(key)], unit)) continue;
    if (upset_reads[key] > 0) read++;
    else if (upset_writes[key] > 0) written++;
    else untouched++;
  end
  return $sformatf("%0d read, %0d overwritten before any read, %0d untouched", read, written, untouched);
endfunction

// READ LOG
bit read_log_on;
bit read_log_ram[int];
int read_log[longint];
bit read_log_written[longint];
// Words of tbuf whose bits were changed, for the table checker of tbuf
typedef struct {
  int bank;
  int word;
} upset_t;
upset_t tbuf_upsets[$];

// FLIP AFTER A WRITE
// Data that was just written is read later, so a flip placed right after a
// write reaches the engine. The first armed RAM to write takes the flip.
bit write_flip_on;
bit write_flip_ram[int];
bit write_flip_pair;
int write_flip_skip;  // armed writes let through first

// FLIP BEFORE A READ
// A word that is read only on rare paths, such as a factor store word that only
// a reissued burst reads, is flipped just before the first read of an armed RAM.
bit read_flip_on;
bit read_flip_ram[int];
bit read_flip_pair;

// STALE WORD
// The armed RAM keeps what its word holds after the first write, and puts
// that value back after the first write from cycle stale_after on.
int stale_target = -1;
int stale_word;
longint unsigned stale_after = '1;
int stale_state;  // 0 waiting to keep, 1 kept, 2 put back

// MISPLACED WORD
// The word at copy_from_word of RAM copy_from_ram, code and all, is written
// over the word at copy_to_word of RAM copy_to_ram, as if routing had put
// it in the wrong place. The two RAMs must have the same width.
int copy_from_ram = -1;
int copy_from_word;
int copy_to_ram = -1;
int copy_to_word;
logic [8191:0] copy_value;  // wide enough for every RAM model
int copy_state;  // 1 taken, 2 written
event copy_take_event;
event copy_put_event;

// LANE OUTPUT HOOKS
// Each butterfly lane has a bound cpn_pe_hook. The armed lane overwrites one
// live result at the first busy cycle from lane_after on, then disarms.
string lane_path[$];
int lane_target = -1;
int lane_mode;  // 0 one bit flipped, 1 another value, both below p, 2 a value at or above p
bit lane_products;  // a lone plain multiply (fill or drain factor) may take the fault too
longint unsigned lane_after;
int unsigned lane_forced;
longint unsigned lane_forced_cycle;
longint unsigned lane_busy_cycles;  // cycles with live results in lane 0
bit range_waived;  // the operand check of a tile slot is off after a result forced at or above p

// HELD CONSTANTS OF A LANE
// The armed lane flips one bit of its held p, mu or k (lane_p, lane_mu,
// lane_k, by held_kind) at the first falling edge from held_after on, then
// disarms.
int held_target = -1;
int held_kind;  // 0 p, 1 mu, 2 k
longint unsigned held_after;
int held_bit;
int unsigned held_flips;
longint unsigned held_cycle;

// STAGED CONSTANTS OF THE READ ENGINE
// cpn_rd_hook clears one set bit of the read engine's staged N^-1 (ninv_q) or
// of a staged factor row waiting for the fill multiply (fs_factor), by
// staged_kind, at the first falling edge from staged_after on where a fill
// multiply is waiting, then disarms. A cleared one keeps the value below p.
bit staged_armed;
int staged_kind;  // 1 N^-1, 2 factor row
longint unsigned staged_after;
int staged_bit;
int unsigned staged_flips;
longint unsigned staged_cycle;

// R DATA REGISTERS OF THE READ ENGINE
// cpn_rd_port_hook flips one bit, or two bits of one SECDED code (rdata_pair),
// of a fill or coset factor beat in the read engine's input registers
// (rdata_stage 0) or beat registers (1), at the first falling edge from
// rdata_after on where such a beat is held, then disarms.
bit rdata_armed;
int rdata_stage;
bit rdata_pair;
longint unsigned rdata_after;
int unsigned rdata_flips;
longint unsigned rdata_cycle;

// FREE LANDING SLOTS OF THE READ ENGINE
// cpn_rd_slot_hook flips one bit of the read engine's free slot map in the
// primary (slot_copy 0) or in the lockstep shadow (1, cpn_ls_slot_hook) at
// the first falling edge from slot_after on where the case can be met:
// slot_case 0 frees a busy slot below the lowest free one, 1 marks the
// lowest free slot busy, so that the next AR of that port would pick
// another ID in that copy.
bit slot_armed;
int slot_copy;
int slot_case;
longint unsigned slot_after;
int unsigned slot_flips;
longint unsigned slot_cycle;

function automatic int register_lane(string path);
  lane_path.push_back(path);
  return lane_path.size() - 1;
endfunction

// LOCKSTEP HOOK
bit ls_armed;
bit ls_on_out;  // 1 flips the primary outputs the shadow compares, 0 the inputs it follows
longint unsigned ls_after;
int ls_bit;
int unsigned ls_forced;
longint unsigned ls_forced_cycle;
int unsigned ls_mismatches;
longint unsigned ls_mismatch_cycle;
int unsigned row_keeps;  // row tiles reopened for their drain alone after a restore

// FAULT INJECTOR
class cpn_fault;
  int unsigned flips;

  function int ram_total();
    return ram_path.size();
  endfunction

  function int lane_total();
    return lane_path.size();
  endfunction

  function void show_targets();
    foreach (ram_path[i]) $display("fault target RAM %0d: %s (%0d x %0d)", i, ram_path[i], ram_depth[i], ram_width[i]);
    foreach (lane_path[i]) $display("fault target lane %0d: %s", i, lane_path[i]);
  endfunction

  // RAMs whose instance path contains the unit name, for example "cbuf" or "tbuf"
  function void select(string unit, ref int chosen[$]);
    chosen.delete();
    foreach (ram_path[i]) if (contains(ram_path[i], unit)) chosen.push_back(i);
  endfunction

  // Arms every RAM whose path contains the unit name
  function int arm_write_flip(string unit, bit pair);
    write_flip_ram.delete();
    foreach (ram_path[i]) if (contains(ram_path[i], unit)) write_flip_ram[i] = 1;
    write_flip_pair = pair;
    write_flip_skip = $urandom_range(63);
    write_flip_on = write_flip_ram.num() > 0;
    return write_flip_ram.num();
  endfunction

  // Arms every RAM whose path contains the unit name, for a flip before its next read
  function int arm_read_flip(string unit, bit pair);
    read_flip_ram.delete();
    foreach (ram_path[i]) if (contains(ram_path[i], unit)) read_flip_ram[i] = 1;
    read_flip_pair = pair;
    read_flip_on = read_flip_ram.num() > 0;
    return read_flip_ram.num();
  endfunction

  task flip(int ram, int word, int bit_index);
    int previous;
    previous = flips_done;
    flip_target = ram;
    flip_word = word;
    flip_bit = bit_index;
    ->flip_event;
    wait (flips_done != previous);
    flips++;
  endtask

  task copy_word(int from_ram, int from_word, int to_ram, int to_word);
    copy_from_ram = from_ram;
    copy_from_word = from_word;
    copy_to_ram = to_ram;
    copy_to_word = to_word;
    copy_state = 0;
    ->copy_take_event;
    wait (copy_state == 1);
    ->copy_put_event;
    wait (copy_state == 2);
    flips++;
    $display("[%0d] fault: %s word %0d written over %s word %0d", cycle, ram_path[from_ram], from_word,
             ram_path[to_ram], to_word);
  endtask

  // Many random words, none upset twice, so that each holds one error. A
  // pair stays under one SECDED code, as in double_flip.
  task upset(string unit, int words, bit pair);
    int chosen[$];
    int ram;
    int word;
    int position;
    bit taken[longint];
    select(unit, chosen);
    if (chosen.size() == 0) begin
      fail($sformatf("fault injector: no RAM model under a path with '%s'", unit));
      return;
    end
    foreach (upset_reads[key]) taken[key] = 1;
    repeat (words) begin
      do begin
        ram = chosen[$urandom_range(chosen.size()-1)];
        word = $urandom_range(ram_depth[ram] - 1);
      end while (taken.exists(ram_key(ram, word)));
      taken[ram_key(ram, word)] = 1;
      position = pair ? $urandom_range(62) : $urandom_range(ram_width[ram] - 1);
      flip(ram, word, position);
      if (pair) flip(ram, word, position + 1);
    end
  endtask

  // READ LOG OF A WINDOW
  function int start_read_log(string unit);
    read_log.delete();
    read_log_written.delete();
    read_log_ram.delete();
    foreach (ram_path[i]) if (contains(ram_path[i], unit)) read_log_ram[i] = 1;
    read_log_on = read_log_ram.num() > 0;
    return read_log_ram.num();
  endfunction

  function void stop_read_log();
    read_log_on = 0;
  endfunction

  // A word the window read and never wrote: the most read, or a random one
  // read at least half as often
  function bit pick_logged(bit most, output int ram, output int word);
    longint keys[$];
    longint best;
    longint frequent[$];
    foreach (read_log[key]) if (!read_log_written.exists(key)) keys.push_back(key);
    if (keys.size() == 0) return 0;
    best = keys[0];
    foreach (keys[i]) if (read_log[keys[i]] > read_log[best]) best = keys[i];
    if (!most) begin
      foreach (keys[i]) if (2 * read_log[keys[i]] >= read_log[best]) frequent.push_back(keys[i]);
      best = frequent[$urandom_range(frequent.size() - 1)];
    end
    ram = key_ram(best);
    word = key_word(best);
    return 1;
  endfunction

  // Two neighbouring bits inside the first 64 data bits of a word, which one
  // SECDED code covers whether the codes are packed after the data or beside
  // each 64-bit group.
  task double_flip(int ram, int word);
    int position;
    position = $urandom_range(62);
    flip(ram, word, position);
    flip(ram, word, position + 1);
    $display("[%0d] fault: %s word %0d bits %0d and %0d flipped", cycle, ram_path[ram], word, position,
             position + 1);
  endtask

  // Arms a random lane; it fires at its first live result from cycle after on.
  function void arm_lane(longint unsigned after, int mode = -1, bit products = 0);
    lane_target = $urandom_range(lane_path.size() - 1);
    lane_mode = mode < 0 ? $urandom_range(1) : mode;
    lane_products = products;
    lane_after = after;
  endfunction

  function void disarm_lane();
    lane_target = -1;
  endfunction

  // kind 0 p, 1 mu, 2 k
  function void arm_held(longint unsigned after, int kind);
    held_after = after;
    held_kind = kind;
    held_target = $urandom_range(lane_path.size() - 1);
  endfunction

  // kind 1 the staged N^-1, 2 a staged factor row
  function void arm_staged(longint unsigned after, int kind);
    staged_after = after;
    staged_kind = kind;
    staged_armed = 1;
  endfunction

  function void arm_lockstep(longint unsigned after, bit on_out);
    ls_on_out = on_out;
    ls_after = after;
    ls_armed = 1;
  endfunction

  function void disarm_lockstep();
    ls_armed = 0;
  endfunction
endclass

// REQUEST LOG
// Start addresses of the bursts accepted on both ports while the log is on,
// and the first AR after a given cycle that covers a watched line
class cpn_request_log;
  virtual cpn_axi_if vifs[2];
  bit on;
  int reads[longint unsigned];  // AR count by start address
  int writes[longint unsigned];  // AW count by start address
  longint unsigned watch_line = '1;
  longint unsigned watch_after;
  bit watch_seen;
  longint unsigned watch_cycle;
  longint unsigned floor;  // requests below it are not timed
  longint unsigned first_read;
  longint unsigned last_read;
  longint unsigned first_write;
  longint unsigned last_write;

  function new(virtual cpn_axi_if m0, virtual cpn_axi_if m1);
    vifs[0] = m0;
    vifs[1] = m1;
    clear();
  endfunction

  function void clear();
    reads.delete();
    writes.delete();
    first_read = '1;
    last_read = 0;
    first_write = '1;
    last_write = 0;
  endfunction

  function void watch(longint unsigned line_address, longint unsigned after);
    watch_line = line_address;
    watch_after = after;
    watch_seen = 0;
  endfunction

  function bit covers(longint unsigned address, int len, longint unsigned line_address);
    return line_address >= address && line_address < address + LINE_BYTES * longint'(len + 1);
  endfunction

  task run();
    forever begin
      @(posedge vifs[0].clk);
      foreach (vifs[i]) begin
        if (vifs[i].arvalid && vifs[i].arready) begin
          if (on) reads[vifs[i].araddr]++;
          if (on && vifs[i].araddr >= floor) begin
            if (first_read == '1) first_read = cycle;
            last_read = cycle;
          end
          if (!watch_seen && cycle > watch_after && covers(vifs[i].araddr, vifs[i].arlen, watch_line)) begin
            watch_seen = 1;
            watch_cycle = cycle;
          end
        end
        if (on && vifs[i].awvalid && vifs[i].awready) begin
          writes[vifs[i].awaddr]++;
          if (vifs[i].awaddr >= floor) begin
            if (first_write == '1) first_write = cycle;
            last_write = cycle;
          end
        end
      end
    end
  endtask

  // Addresses from floor up in this log that the other never saw. Ring
  // slots sit below the job's buffers and differ from job to job.
  function int strays(cpn_request_log clean, bit write, longint unsigned floor, output longint unsigned first);
    int count;
    count = 0;
    first = 0;
    if (write) begin
      foreach (writes[address])
      if (address >= floor && !clean.writes.exists(address)) begin
        if (count == 0) first = address;
        count++;
      end
    end else begin
      foreach (reads[address])
      if (address >= floor && !clean.reads.exists(address)) begin
        if (count == 0) first = address;
        count++;
      end
    end
    return count;
  endfunction

  function int written_again();
    int count;
    count = 0;
    foreach (writes[address]) if (writes[address] > 1) count++;
    return count;
  endfunction
endclass

// LINE READS
// Reads of every line in [lo, hi), counted at the AR of each covering burst
class cpn_line_reads;
  virtual cpn_axi_if vifs[2];
  longint unsigned lo;
  longint unsigned hi;
  bit on;
  int reads[longint unsigned];  // by line address
  longint unsigned last_cycle[longint unsigned];

  function new(virtual cpn_axi_if m0, virtual cpn_axi_if m1, longint unsigned lo, longint unsigned hi);
    vifs[0] = m0;
    vifs[1] = m1;
    this.lo = lo;
    this.hi = hi;
    on = 1;
  endfunction

  task run();
    longint unsigned address;
    forever begin
      @(posedge vifs[0].clk);
      foreach (vifs[i]) begin
        if (on && vifs[i].arvalid && vifs[i].arready) begin
          for (int beat = 0; beat <= int'(vifs[i].arlen); beat++) begin
            address = vifs[i].araddr + LINE_BYTES * longint'(beat);
            if (address < lo || address >= hi) continue;
            if (reads.exists(address)) reads[address]++;
            else reads[address] = 1;
            last_cycle[address] = cycle;
          end
        end
      end
    end
  endtask

  // Lines read more than once, the last time after the given cycle
  // Lines of the range whose last read came after the cycle
  function int read_after(longint unsigned low, longint unsigned high, longint unsigned after);
    int count;
    count = 0;
    for (longint unsigned address = low; address < high; address += LINE_BYTES) begin
      if (reads.exists(address) && last_cycle[address] > after) count++;
    end
    return count;
  endfunction

  function int read_again_after(longint unsigned low, longint unsigned high, longint unsigned after,
                                output int total);
    int count;
    count = 0;
    total = 0;
    for (longint unsigned address = low; address < high; address += LINE_BYTES) begin
      if (!reads.exists(address)) continue;
      total++;
      if (reads[address] > 1 && last_cycle[address] > after) count++;
    end
    return count;
  endfunction
endclass

// ONE ENTRY OF THE ERROR RECORD FIFO
class cpn_error_record;
  bit [15:0] tag;
  bit [3:0] kind;
  bit [3:0] pass;
  bit [7:0] retry;
  bit [31:0] tile;
  bit [31:0] index;
  bit final_record;

  function new(bit [31:0] words[4]);
    tag = words[0][15:0];
    kind = words[0][19:16];
    pass = words[0][23:20];
    retry = words[0][31:24];
    tile = words[1];
    index = words[2];
    final_record = words[3][0];
  endfunction

  function string show();
    return $sformatf("tag %h kind %0d pass %0d retry %0d tile %0d index %0d final %0d", tag, kind, pass, retry, tile,
                     index, final_record);
  endfunction

  // An expected record; tag and index are the job's
  static function cpn_error_record build(int kind, int pass, int retry, int tile, bit final_record);
    bit [31:0] words[4];
    cpn_error_record entry;
    words[0] = {8'(retry), 4'(pass), 4'(kind), 16'd0};
    words[1] = 32'(tile);
    words[2] = 32'd0;
    words[3] = {31'd0, final_record};
    entry = new(words);
    return entry;
  endfunction
endclass

// WRITE ANSWERS
// Lines in [lo, hi) written by a burst that was answered OKAY at a port
// since start, and how many of each block of block_bytes from lo are whole.
// A tile is committed only once every B of it is OKAY, so whole blocks of
// tile size count the tiles that may have committed.
class cpn_write_answers;
  virtual cpn_axi_if vifs[2];
  longint unsigned lo;
  longint unsigned hi;
  longint unsigned block_bytes;
  bit on;
  bit arm_when_whole;  // arm the lockstep hook in the cycle the last line is answered
  longint unsigned armed_cycle;
  bit answered[longint unsigned];  // by line address
  int whole_lines[int];  // answered lines by block
  longint unsigned last_cycle;  // of the last answer inside the area
  longint unsigned issued_address[2][16];
  int issued_beats[2][16];

  function new(virtual cpn_axi_if m0, virtual cpn_axi_if m1);
    vifs[0] = m0;
    vifs[1] = m1;
  endfunction

  function void start(longint unsigned lo, longint unsigned hi, longint unsigned block_bytes);
    this.lo = lo;
    this.hi = hi;
    this.block_bytes = block_bytes;
    answered.delete();
    whole_lines.delete();
    last_cycle = 0;
    on = 1;
  endfunction

  // The B of an ID is taken before an AW that reuses it in the same cycle.
  task run();
    longint unsigned address;
    int block;
    forever begin
      @(posedge vifs[0].clk);
      foreach (vifs[i]) begin
        if (on && vifs[i].rst_n && vifs[i].bvalid && vifs[i].bready && !vifs[i].bresp[1]) begin
          for (int beat = 0; beat < issued_beats[i][vifs[i].bid]; beat++) begin
            address = issued_address[i][vifs[i].bid] + LINE_BYTES * longint'(beat);
            if (address < lo || address >= hi || answered.exists(address)) continue;
            answered[address] = 1;
            block = int'((address - lo) / block_bytes);
            if (whole_lines.exists(block)) whole_lines[block]++;
            else whole_lines[block] = 1;
            last_cycle = cycle;
          end
        end
        if (vifs[i].awvalid && vifs[i].awready) begin
          issued_address[i][vifs[i].awid] = vifs[i].awaddr;
          issued_beats[i][vifs[i].awid] = int'(vifs[i].awlen) + 1;
        end
      end

      // The hook then fires at the next falling edge, ahead of any request
      // that the engine makes in answer to this B.
      if (arm_when_whole && all_answered()) begin
        ls_on_out = 1;
        ls_after = cycle;
        ls_armed = 1;
        arm_when_whole = 0;
        armed_cycle = cycle;
      end
    end
  endtask

  function int whole_blocks();
    int count;
    count = 0;
    foreach (whole_lines[block]) if (longint'(whole_lines[block]) * LINE_BYTES >= block_bytes) count++;
    return count;
  endfunction

  function bit all_answered();
    return longint'(answered.num()) * LINE_BYTES >= hi - lo;
  endfunction
endclass
