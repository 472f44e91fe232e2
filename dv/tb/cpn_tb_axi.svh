// ERROR INJECTION RULE
class cpn_err_rule;
  bit write;
  longint unsigned lo;
  longint unsigned hi;
  bit [1:0] resp;
  int skip;  // matching bursts let through first
  int count;  // bursts answered with resp, below zero for every one
  int beat = -1;  // read beat given resp, -1 for the middle of the burst
  int beats = 0;  // only bursts of this length, 0 for any
  int delay = 0;  // extra cycles before a write burst's B
  bit hold;  // responses of the bursts taken held while set
  int hits;
  longint unsigned hit_address;  // of the last burst taken
  longint unsigned hit_cycle;

  function new(bit write, longint unsigned lo, longint unsigned hi, bit [1:0] resp, int skip, int count);
    this.write = write;
    this.lo = lo;
    this.hi = hi;
    this.resp = resp;
    this.skip = skip;
    this.count = count;
    hits = 0;
  endfunction

  function bit take(bit is_write, longint unsigned address, int beats);
    if (is_write != write || count == 0) return 0;
    if (this.beats > 0 && beats != this.beats) return 0;
    if (!is_write && beat >= beats) return 0;
    if (address + LINE_BYTES * longint'(beats) <= lo || address >= hi) return 0;
    if (skip > 0) begin
      skip--;
      return 0;
    end
    if (count > 0) count--;
    hits++;
    hit_address = address;
    hit_cycle = cycle;
    return 1;
  endfunction
endclass

class cpn_burst;
  bit [3:0] id;
  longint unsigned address;
  int len;
  int beat;
  longint unsigned due;
  int err_beat;  // read beat answered with err_resp, -1 for none
  bit [1:0] err_resp;
  line_t data[$];
  bit [1:0] resp;
  int delay;
  cpn_err_rule rule;  // last rule that took the burst
endclass

// AXI4 SUBORDINATE MODEL OF ONE PORT
class cpn_axi_port;
  virtual cpn_axi_if vif;
  cpn_mem mem;
  string name;

  int latency = 12;  // request to first response
  int jitter = 8;
  int stall_pct = 0;  // ready low and response bubbles, percent of cycles
  bit reorder = 1;  // answer across IDs in any order and interleave read data
  bit reverse;  // rounds of due bursts, newest first, each read burst whole, over reorder (+MEM_ORDER=reverse)
  bit aw_after_w;  // AW taken only in a cycle after a W beat of its burst was seen (+AW_AFTER_W=1)
  cpn_err_rule rules[$];
  cpn_pass_monitor monitor;

  cpn_burst reads[$];
  cpn_burst writes[$];  // accepted AW waiting for W beats, in AW order
  cpn_burst answers[$];  // complete writes waiting for B
  line_t w_data[$];
  bit w_last[$];
  bit read_busy[16];
  bit write_busy[16];
  cpn_burst r_current;
  cpn_burst b_current;
  cpn_burst r_round[$];  // reverse order: bursts of the current round still to answer, newest first
  cpn_burst b_round[$];
  bit r_on;
  bit b_on;
  bit w_ahead;  // the next AW's burst has offered a W beat

  int unsigned ar_count;
  int unsigned r_done_count;
  int unsigned aw_count;
  int unsigned b_count;
  int unsigned interleaved;
  int unsigned out_of_order;
  int unsigned errors_sent;
  int unsigned max_reads_open;
  int unsigned max_writes_open;
  longint unsigned last_ar;  // cycle of the last handshake on each channel
  longint unsigned last_r;
  longint unsigned last_aw;
  longint unsigned last_w;
  longint unsigned last_b;
  longint unsigned aw_wait_start;  // first cycle of the AWVALID now waiting, 0 for none

  // Read bursts started ahead of an older open one, while note_ahead is set
  bit note_ahead;
  longint unsigned ahead_address[$];
  longint unsigned ahead_of[$];  // start address of the oldest open read at the time

  function new(string name, virtual cpn_axi_if vif, cpn_mem mem);
    string order;
    int aw_order;
    this.name = name;
    this.vif = vif;
    this.mem = mem;
    if ($value$plusargs("MEM_ORDER=%s", order)) begin
      if (order == "reverse") reverse = 1;
      else fail($sformatf("+MEM_ORDER=%s is not a return order (reverse)", order));
    end
    if ($value$plusargs("AW_AFTER_W=%d", aw_order)) aw_after_w = aw_order != 0;
    clear();
  endfunction

  function void clear();
    reads.delete();
    writes.delete();
    answers.delete();
    w_data.delete();
    w_last.delete();
    foreach (read_busy[i]) read_busy[i] = 0;
    foreach (write_busy[i]) write_busy[i] = 0;
    r_current = null;
    b_current = null;
    r_round.delete();
    b_round.delete();
    r_on = 0;
    b_on = 0;
    w_ahead = 0;
    aw_wait_start = 0;
  endfunction

  function void clear_ahead();
    ahead_address.delete();
    ahead_of.delete();
  endfunction

  function void clear_counts();
    ar_count = 0;
    r_done_count = 0;
    aw_count = 0;
    b_count = 0;
  endfunction

  function int open_bursts();
    return reads.size() + writes.size() + answers.size() + w_data.size();
  endfunction

  function bit idle();
    return open_bursts() == 0;
  endfunction

  function void check_balanced(string where);
    if (ar_count != r_done_count || aw_count != b_count || open_bursts() != 0)
      fail($sformatf("%s %s: requests not answered exactly once (AR %0d, R bursts %0d, AW %0d, B %0d, open %0d, stray W beats %0d)",
                     name, where, ar_count, r_done_count, aw_count, b_count, open_bursts(), w_data.size()));
  endfunction

  // Last activity and every open burst, for a run that hangs
  function void show_open();
    $display("[%0d] %s: last AR %0d, R %0d, AW %0d, W %0d, B %0d; rvalid %0d rready %0d, arvalid %0d, awvalid %0d, wvalid %0d",
             cycle, name, last_ar, last_r, last_aw, last_w, last_b, vif.rvalid, vif.rready, vif.arvalid, vif.awvalid,
             vif.wvalid);
    foreach (reads[i])
      $display("[%0d] %s: read ID %0d at %h, %0d of %0d beats taken, due %0d%s%s", cycle, name, reads[i].id,
               reads[i].address, reads[i].beat, reads[i].len + 1, reads[i].due, reads[i] == r_current ? ", on R" : "",
               held(reads[i]) ? ", held by its rule" : "");
    foreach (writes[i])
      $display("[%0d] %s: write ID %0d at %h, %0d of %0d W beats", cycle, name, writes[i].id, writes[i].address,
               writes[i].beat, writes[i].len + 1);
    foreach (answers[i])
      $display("[%0d] %s: write ID %0d at %h waits for its B%s", cycle, name, answers[i].id, answers[i].address,
               held(answers[i]) ? ", held by its rule" : "");
    if (w_data.size() > 0) $display("[%0d] %s: %0d W beats without an AW", cycle, name, w_data.size());
    if (aw_after_w) $display("[%0d] %s: AW taken only after a W beat of its burst, beat seen %0d", cycle, name, w_ahead);
    if (vif.awvalid && aw_wait_start != 0)
      $display("[%0d] %s: AW ID %0d at %h, %0d beats, offered since cycle %0d", cycle, name, vif.awid, vif.awaddr,
               vif.awlen + 1, aw_wait_start);
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  task drive_idle();
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
  endtask

  task step();
    // Reset of the fabric goes with rst_n, so every open burst is dropped.
    if (!vif.rst_n) begin
      clear();
      clear_counts();
      drive_idle();
      return;
    end
    observe_requests();
    observe_responses();
    drive_ready();
    drive_read();
    drive_write_response();
  endtask

  function bit stall();
    return stall_pct > 0 && $urandom_range(99) < stall_pct;
  endfunction

  function bit held(cpn_burst burst);
    return burst.rule != null && burst.rule.hold;
  endfunction

  function bit answer_due(cpn_burst burst);
    return burst.due <= cycle && !held(burst);
  endfunction

  function longint unsigned due_time();
    return cycle + longint'(latency) + longint'(jitter > 0 ? $urandom_range(jitter) : 0);
  endfunction

  function int port_index();
    return name == "port 1" ? 1 : 0;
  endfunction

  // REQUESTS
  function void observe_requests();
    cpn_burst burst;
    if (vif.arvalid && vif.arready) begin
      last_ar = cycle;
      burst = new();
      burst.id = vif.arid;
      burst.address = vif.araddr;
      burst.len = vif.arlen;
      burst.beat = 0;
      burst.due = due_time();
      burst.err_beat = -1;
      foreach (rules[i])
      if (burst.err_beat < 0 && rules[i].take(0, burst.address, burst.len + 1)) begin
        burst.err_beat = error_beat(burst, rules[i]);
        burst.err_resp = rules[i].resp;
        burst.rule = rules[i];
      end
      mem.check_read(name, burst.address, burst.len + 1);
      mem.note_request(port_index(), 0, burst.address, burst.len + 1);
      if (monitor != null) monitor.note_burst(port_index(), 0, burst.address, burst.len + 1);
      if (read_busy[burst.id]) fail($sformatf("%s: AR reuses ID %0d with a read outstanding", name, burst.id));
      read_busy[burst.id] = 1;
      reads.push_back(burst);
      ar_count++;
      if (reads.size() > max_reads_open) max_reads_open = reads.size();
      if (reads.size() > CPN_AXI_SLOTS) fail($sformatf("%s: more than 16 reads outstanding", name));
    end

    if (vif.awvalid && !vif.awready && aw_wait_start == 0) aw_wait_start = cycle;
    if (vif.awvalid && vif.awready) begin
      last_aw = cycle;
      aw_wait_start = 0;
      burst = new();
      burst.id = vif.awid;
      burst.address = vif.awaddr;
      burst.len = vif.awlen;
      burst.beat = 0;
      burst.resp = CPN_RESP_OKAY;
      burst.delay = 0;
      foreach (rules[i])
      if (burst.resp == CPN_RESP_OKAY && rules[i].take(1, burst.address, burst.len + 1)) begin
        burst.resp = rules[i].resp;
        burst.delay = rules[i].delay;
        burst.rule = rules[i];
      end
      mem.note_request(port_index(), 1, burst.address, burst.len + 1);
      if (monitor != null) monitor.note_burst(port_index(), 1, burst.address, burst.len + 1);
      if (write_busy[burst.id]) fail($sformatf("%s: AW reuses ID %0d with a write outstanding", name, burst.id));
      write_busy[burst.id] = 1;
      writes.push_back(burst);
      aw_count++;
      if (writes.size() + answers.size() > max_writes_open) max_writes_open = writes.size() + answers.size();
      if (writes.size() + answers.size() > CPN_AXI_SLOTS) fail($sformatf("%s: more than 16 writes outstanding", name));
    end

    if (vif.wvalid && vif.wready) begin
      last_w = cycle;
      w_data.push_back(vif.wdata);
      w_last.push_back(vif.wlast);
    end

    // W beats follow AW order and may arrive ahead of their AW.
    while (writes.size() > 0 && w_data.size() > 0) begin
      bit last;
      burst = writes[0];
      last = w_last.pop_front();
      burst.data.push_back(w_data.pop_front());
      if (last != (burst.beat == burst.len))
        fail($sformatf("%s: WLAST %0d on beat %0d of a %0d-beat burst at %h", name, last, burst.beat,
                       burst.len + 1, burst.address));
      burst.beat++;
      if (burst.beat > burst.len) begin
        void'(writes.pop_front());
        if (burst.resp == CPN_RESP_OKAY)
          foreach (burst.data[b]) mem.engine_write(burst.address / LINE_BYTES + longint'(b), burst.data[b]);
        if (monitor != null) monitor.write_burst(burst.address, burst.len + 1);
        burst.due = due_time() + longint'(burst.delay);
        answers.push_back(burst);
      end
    end

    // Beats left over belong to bursts whose AW has not been taken, and so
    // does a beat offered but not taken once every taken AW has its beats.
    w_ahead = w_data.size() > 0 || (vif.wvalid && !vif.wready && writes.size() == 0);
  endfunction

  // The rule's own beat, else the middle beat of the burst if the rule covers
  // it, else the first beat it covers
  function int error_beat(cpn_burst burst, cpn_err_rule rule);
    longint unsigned address;
    if (rule.beat >= 0) return rule.beat;
    address = burst.address + LINE_BYTES * longint'(burst.len / 2);
    if (address >= rule.lo && address < rule.hi) return burst.len / 2;
    for (int beat = 0; beat <= burst.len; beat++) begin
      address = burst.address + LINE_BYTES * longint'(beat);
      if (address + LINE_BYTES > rule.lo && address < rule.hi) return beat;
    end
    return burst.len / 2;
  endfunction

  // RESPONSES TAKEN
  function void observe_responses();
    if (r_on && vif.rready) begin
      last_r = cycle;
      if (monitor != null) monitor.read_beat(r_current.address + LINE_BYTES * longint'(r_current.beat));
      r_current.beat++;
      if (r_current.beat > r_current.len) begin
        foreach (reads[i])
        if (reads[i] == r_current) begin
          reads.delete(i);
          break;
        end
        read_busy[r_current.id] = 0;
        r_done_count++;
      end
      r_on = 0;
    end
    if (b_on && vif.bready) begin
      last_b = cycle;
      foreach (answers[i])
      if (answers[i] == b_current) begin
        answers.delete(i);
        break;
      end
      write_busy[b_current.id] = 0;
      b_count++;
      b_on = 0;
    end
  endfunction

  task drive_ready();
    vif.arready <= !stall();
    vif.awready <= !stall() && (!aw_after_w || w_ahead);
    vif.wready <= !stall();
  endtask

  // REVERSE ORDER
  // A round takes every due burst whose ID has no older burst open, newest
  // first, and the next round starts once it is used up, so a burst issued
  // during a round waits for the next one and none is starved. AXI keeps
  // the order of one ID, so only bursts of different IDs overtake.
  function void start_round(ref cpn_burst bursts[$], ref cpn_burst round[$]);
    bit older_same_id;
    round.delete();
    for (int i = bursts.size() - 1; i >= 0; i--) begin
      if (!answer_due(bursts[i])) continue;
      older_same_id = 0;
      for (int j = 0; j < i; j++) if (bursts[j].id == bursts[i].id) older_same_id = 1;
      if (!older_same_id) round.push_back(bursts[i]);
    end
  endfunction

  // READ DATA
  task drive_read();
    cpn_burst choice;
    int candidates[$];
    line_t data;
    bit [1:0] resp;
    if (r_on) return;
    if (reverse) begin
      if (r_current != null && r_current.beat > 0 && r_current.beat <= r_current.len) begin
        choice = r_current;
      end else begin
        if (r_round.size() == 0) start_round(reads, r_round);
        if (r_round.size() > 0) choice = r_round[0];
      end
      if (choice == null || stall()) begin
        vif.rvalid <= 1'b0;
        return;
      end
      if (r_round.size() > 0 && choice == r_round[0]) void'(r_round.pop_front());
    end else begin
      foreach (reads[i]) if (answer_due(reads[i])) candidates.push_back(i);
      if (candidates.size() == 0 || stall()) begin
        vif.rvalid <= 1'b0;
        return;
      end
      if (reorder) choice = reads[candidates[$urandom_range(candidates.size()-1)]];
      else choice = reads[candidates[0]];
    end
    if (choice != reads[0] && choice.beat == 0) begin
      out_of_order++;
      if (note_ahead) begin
        ahead_address.push_back(choice.address);
        ahead_of.push_back(reads[0].address);
      end
    end
    if (r_current != null && r_current != choice && r_current.beat > 0 && r_current.beat <= r_current.len)
      interleaved++;
    r_current = choice;
    r_on = 1;
    resp = CPN_RESP_OKAY;
    data = mem.read_line(choice.address / LINE_BYTES + longint'(choice.beat));
    if (choice.beat == choice.err_beat) begin
      resp = choice.err_resp;
      data = random_line();
      errors_sent++;
    end
    vif.rvalid <= 1'b1;
    vif.rid <= choice.id;
    vif.rdata <= data;
    vif.rresp <= resp;
    vif.rlast <= choice.beat == choice.len;
  endtask

  // WRITE RESPONSES
  task drive_write_response();
    cpn_burst choice;
    int candidates[$];
    if (b_on) return;
    if (reverse) begin
      if (b_round.size() == 0) start_round(answers, b_round);
      if (b_round.size() > 0) choice = b_round[0];
      if (choice == null || stall()) begin
        vif.bvalid <= 1'b0;
        return;
      end
      void'(b_round.pop_front());
    end else begin
      foreach (answers[i]) if (answer_due(answers[i])) candidates.push_back(i);
      if (candidates.size() == 0 || stall()) begin
        vif.bvalid <= 1'b0;
        return;
      end
      if (reorder) choice = answers[candidates[$urandom_range(candidates.size()-1)]];
      else choice = answers[candidates[0]];
    end
    if (choice != answers[0]) out_of_order++;
    if (choice.resp != CPN_RESP_OKAY) errors_sent++;
    b_current = choice;
    b_on = 1;
    vif.bvalid <= 1'b1;
    vif.bid <= choice.id;
    vif.bresp <= choice.resp;
  endtask
endclass
