`ifdef CPN_RAM_BACKDOOR
module cpn_ram_hook #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 576
) (
    input logic                     clk,
    input logic                     en,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr
);

  localparam int WordW = $clog2(DEPTH);
  localparam int BitW = $clog2(WIDTH);

  int index;
  int tbuf_bank;  // bank of tbuf that this RAM is, or -1
  int watched;  // word of the last flip, -1 for none
  logic [WIDTH-1:0] stale_value;
  bit stale_due;
  bit flip_due;
  logic [WordW-1:0] flip_due_word;

  // The table checker of tbuf accepts a failed code only from an upset word,
  // so flips in tbuf are reported to it (cpn_tbuf_upset_hook).
  function automatic int bank_of_tbuf(string path);
    string key;
    int value;
    key = "u_tbuf.g_bank[";
    for (int i = 0; i + key.len() <= path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        value = 0;
        for (int j = i + key.len(); j < path.len() && path[j] >= "0" && path[j] <= "9"; j++)
          value = 10 * value + (path[j] - "0");
        return value;
      end
    end
    return -1;
  endfunction

  function automatic void report_upset(int word);
    if (tbuf_bank >= 0) cpn_tb_pkg::tbuf_upsets.push_back('{tbuf_bank, word});
  endfunction

  initial begin
    index = cpn_tb_pkg::register_ram($sformatf("%m"), DEPTH, WIDTH);
    tbuf_bank = bank_of_tbuf($sformatf("%m"));
    watched = -1;
    stale_due = 0;
    flip_due = 0;
  end

  always @(cpn_tb_pkg::flip_event) begin
    if (cpn_tb_pkg::flip_target == index) begin
      note_upset(cpn_tb_pkg::flip_word);
      cpn_ram_sp_model.flip_bit(WordW'(cpn_tb_pkg::flip_word), BitW'(cpn_tb_pkg::flip_bit));
      report_upset(cpn_tb_pkg::flip_word);
      cpn_tb_pkg::flip_outcome = 0;
      watched = cpn_tb_pkg::flip_word;
      cpn_tb_pkg::flips_done++;
    end else begin
      watched = -1;
    end
  end

  always @(cpn_tb_pkg::copy_take_event) begin
    if (cpn_tb_pkg::copy_from_ram == index) begin
      cpn_tb_pkg::copy_value = 8192'(cpn_ram_sp_model.peek(WordW'(cpn_tb_pkg::copy_from_word)));
      cpn_tb_pkg::copy_state = 1;
    end
  end

  always @(cpn_tb_pkg::copy_put_event) begin
    if (cpn_tb_pkg::copy_to_ram == index) begin
      note_upset(cpn_tb_pkg::copy_to_word);
      cpn_ram_sp_model.poke(WordW'(cpn_tb_pkg::copy_to_word), WIDTH'(cpn_tb_pkg::copy_value));
      report_upset(cpn_tb_pkg::copy_to_word);
      cpn_tb_pkg::flip_outcome = 0;
      watched = cpn_tb_pkg::copy_to_word;
      cpn_tb_pkg::flips_done++;
      cpn_tb_pkg::copy_state = 2;
    end else begin
      watched = -1;
    end
  end

  // First access to the flipped word: a read sees the error, a write erases it.
  always @(posedge clk) begin
    if (watched >= 0 && en && addr == WordW'(watched)) begin
      cpn_tb_pkg::flip_outcome = we ? 2 : 1;
      watched = -1;
    end
  end

  always @(posedge clk) begin
    if (cpn_tb_pkg::write_flip_on && en && we && cpn_tb_pkg::write_flip_ram.exists(index)) begin
      if (cpn_tb_pkg::write_flip_skip > 0) begin
        cpn_tb_pkg::write_flip_skip--;
      end else begin
        cpn_tb_pkg::write_flip_on = 0;
        flip_due = 1;
        flip_due_word = addr;
      end
    end
  end

  // Two bits stay inside the first 64 data bits, under one SECDED code.
  always @(negedge clk) begin
    if (flip_due) begin
      int position;
      flip_due = 0;
      position = cpn_tb_pkg::write_flip_pair ? $urandom_range(62) : $urandom_range(WIDTH - 1);
      note_upset(int'(flip_due_word));
      cpn_ram_sp_model.flip_bit(flip_due_word, BitW'(position));
      if (cpn_tb_pkg::write_flip_pair) cpn_ram_sp_model.flip_bit(flip_due_word, BitW'(position + 1));
      report_upset(int'(flip_due_word));
      cpn_tb_pkg::flip_outcome = 0;
      watched = int'(flip_due_word);
      cpn_tb_pkg::flips_done++;
      $display("[%0d] fault: %m word %0d %s flipped after its write", cpn_tb_pkg::cycle, flip_due_word,
               cpn_tb_pkg::write_flip_pair ? $sformatf("bits %0d and %0d", position, position + 1) :
               $sformatf("bit %0d", position));
    end
  end

  // The inputs of the next edge are settled at the falling edge, so a word
  // about to be read is flipped there.
  always @(negedge clk) begin
    if (cpn_tb_pkg::read_flip_on && en && !we && cpn_tb_pkg::read_flip_ram.exists(index)) begin
      int position;
      cpn_tb_pkg::read_flip_on = 0;
      position = cpn_tb_pkg::read_flip_pair ? $urandom_range(62) : $urandom_range(WIDTH - 1);
      cpn_ram_sp_model.flip_bit(addr, BitW'(position));
      if (cpn_tb_pkg::read_flip_pair) cpn_ram_sp_model.flip_bit(addr, BitW'(position + 1));
      cpn_tb_pkg::flip_outcome = 0;
      watched = int'(addr);
      cpn_tb_pkg::flips_done++;
      $display("[%0d] fault: %m word %0d %s flipped before its read", cpn_tb_pkg::cycle, addr,
               cpn_tb_pkg::read_flip_pair ? $sformatf("bits %0d and %0d", position, position + 1) :
               $sformatf("bit %0d", position));
    end
  end

  // The model writes on the rising edge, so the word is read or replaced at the
  // falling edge after the write.
  always @(posedge clk) begin
    if (cpn_tb_pkg::stale_target == index && en && we && addr == WordW'(cpn_tb_pkg::stale_word))
      if (cpn_tb_pkg::stale_state == 0 ||
          (cpn_tb_pkg::stale_state == 1 && cpn_tb_pkg::cycle >= cpn_tb_pkg::stale_after))
        stale_due = 1;
  end

  always @(negedge clk) begin
    if (stale_due) begin
      stale_due = 0;
      if (cpn_tb_pkg::stale_state == 0) begin
        stale_value = cpn_ram_sp_model.peek(WordW'(cpn_tb_pkg::stale_word));
        cpn_tb_pkg::stale_state = 1;
        $display("[%0d] fault: %m word %0d kept as written", cpn_tb_pkg::cycle, cpn_tb_pkg::stale_word);
      end else begin
        $display("[%0d] fault: %m word %0d written again, older value put back", cpn_tb_pkg::cycle,
                 cpn_tb_pkg::stale_word);
        note_upset(cpn_tb_pkg::stale_word);
        cpn_ram_sp_model.poke(WordW'(cpn_tb_pkg::stale_word), stale_value);
        report_upset(cpn_tb_pkg::stale_word);
        cpn_tb_pkg::stale_state = 2;
      end
    end
  end

  // UPSET WORDS
  // After each write the word is compared with its value before the upset,
  // which tells a write-back of the corrected word from other data.
  logic [WIDTH-1:0] clean_value[int];

  // A word rewritten by a table reload carries the next load's tag in its
  // check bits, so a reload is compared on the data bits of each (72,64) code.
  function automatic logic [WIDTH-1:0] data_mask();
    logic [WIDTH-1:0] mask;
    mask = '1;
    if (WIDTH % 72 == 0)
      for (int code = 0; code < WIDTH / 72; code++) mask[72*code+64+:8] = 8'h00;
    return mask;
  endfunction
  localparam logic [WIDTH-1:0] DATA_MASK = data_mask();
  bit compare_due;
  int compare_word;

  function automatic void note_upset(int word);
    longint key;
    key = cpn_tb_pkg::ram_key(index, word);
    if (cpn_tb_pkg::upset_reads.exists(key)) return;
    clean_value[word] = cpn_ram_sp_model.peek(WordW'(word));
    cpn_tb_pkg::upset_reads[key] = 0;
    cpn_tb_pkg::upset_reads_all[key] = 0;
    cpn_tb_pkg::upset_writes[key] = 0;
    cpn_tb_pkg::upset_first_read[key] = 0;
    cpn_tb_pkg::upset_first_write[key] = 0;
    cpn_tb_pkg::upset_clean[key] = 0;
    cpn_tb_pkg::upset_clean_data[key] = 0;
    cpn_tb_pkg::upset_live++;
  endfunction

  always @(posedge clk) begin
    if (cpn_tb_pkg::upset_live > 0 && en) begin
      longint key;
      key = cpn_tb_pkg::ram_key(index, int'(addr));
      if (cpn_tb_pkg::upset_reads.exists(key)) begin
        if (we) begin
          if (cpn_tb_pkg::upset_writes[key] == 0) cpn_tb_pkg::upset_first_write[key] = cpn_tb_pkg::cycle;
          cpn_tb_pkg::upset_writes[key]++;
          compare_due = 1;
          compare_word = int'(addr);
        end else begin
          if (cpn_tb_pkg::upset_reads_all[key] == 0) cpn_tb_pkg::upset_first_read[key] = cpn_tb_pkg::cycle;
          if (cpn_tb_pkg::upset_writes[key] == 0) cpn_tb_pkg::upset_reads[key]++;
          cpn_tb_pkg::upset_reads_all[key]++;
        end
      end
    end
  end

  always @(negedge clk) begin
    if (compare_due) begin
      longint key;
      compare_due = 0;
      key = cpn_tb_pkg::ram_key(index, compare_word);
      if (cpn_tb_pkg::upset_clean.exists(key) && clean_value.exists(compare_word)) begin
        cpn_tb_pkg::upset_clean[key] = cpn_ram_sp_model.peek(WordW'(compare_word)) === clean_value[compare_word];
        cpn_tb_pkg::upset_clean_data[key] = (cpn_ram_sp_model.peek(WordW'(compare_word)) & DATA_MASK) ===
            (clean_value[compare_word] & DATA_MASK);
      end
    end
  end

  // READ LOG
  always @(posedge clk) begin
    if (cpn_tb_pkg::read_log_on && en && cpn_tb_pkg::read_log_ram.exists(index)) begin
      longint key;
      key = cpn_tb_pkg::ram_key(index, int'(addr));
      if (we) cpn_tb_pkg::read_log_written[key] = 1;
      else if (cpn_tb_pkg::read_log.exists(key)) cpn_tb_pkg::read_log[key]++;
      else cpn_tb_pkg::read_log[key] = 1;
    end
  end

endmodule

// Hands the tbuf upsets that the RAM hooks report to the table checker of
// tbuf, which sits beside this hook.
module cpn_tbuf_upset_hook (
    input logic clk
);

  always @(negedge clk) begin
    while (cpn_tb_pkg::tbuf_upsets.size() > 0) begin
      cpn_tb_pkg::upset_t upset;
      upset = cpn_tb_pkg::tbuf_upsets.pop_front();
      cpn_tbuf.u_tbuf_table_sva.note_upset(upset.bank, upset.word);
    end
  end

endmodule

bind cpn_tbuf cpn_tbuf_upset_hook u_upset_hook (.clk(clk));

bind cpn_ram_sp_model cpn_ram_hook #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fault_hook (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);
`endif
