// Unit test of the transpose datapath against the testbench's own transpose.
module tb_xpose;

  /* verilator lint_off UNUSEDPARAM */
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LANES = 16;
  localparam int WORD_W = 256;
  localparam int LOG_TILE = 14;
  localparam int ENTRIES = 1 << LOG_TILE;
  localparam int SIDE = 128;
  localparam int TB_ADDR_W = LOG_TILE - 4;
  localparam int CYCLE_LIMIT = 400000;

  typedef logic [WORD_W-1:0] elem_t;

  // CLOCK, RESET, WATCHDOG
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cycle = 0;
  int   errors = 0;
  int   checks = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) begin
      $error("watchdog: no end after %0d cycles", CYCLE_LIMIT);
      $finish;
    end
  end

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // DUT PORTS
  logic                    tw_valid = 1'b0;
  wire                     tw_ready;
  logic [            13:0] tw_entry = '0;
  logic                    tw_poison = 1'b0;
  logic [    2*WORD_W-1:0] tw_data = '0;
  logic                    tr_valid = 1'b0;
  logic [    LANES*14-1:0] tr_entry = '0;
  wire                     tr_rvalid;
  wire  [LANES*WORD_W-1:0] tr_w;

  logic                    xw_valid = 1'b0;
  logic [    LANES*14-1:0] xw_entry = '0;
  logic [       LANES-1:0] xw_poison = '0;
  logic [LANES*WORD_W-1:0] xw_data = '0;

  logic                    xr_valid = 1'b0;
  wire                     xr_ready;
  logic [   TB_ADDR_W-1:0] xr_addr = '0;
  logic [            15:0] xr_tag = '0;
  wire                     xr_rvalid;
  wire  [            15:0] xr_rtag;
  wire  [LANES*WORD_W-1:0] xr_data;

  wire                     tb_ecc_corr;
  wire                     tb_ecc_uncorr;

  cpn_tbuf #(
      .LANES   (LANES),
      .WORD_W  (WORD_W),
      .LOG_TILE(LOG_TILE)
  ) u_tbuf (
      .clk       (clk),
      .rst_n     (rst_n),
      .tw_valid  (tw_valid),
      .tw_ready  (tw_ready),
      .tw_entry  (tw_entry),
      .tw_poison (tw_poison),
      .tw_data   (tw_data),
      .tr_valid  (tr_valid),
      .tr_entry  (tr_entry),
      .tr_rvalid (tr_rvalid),
      .tr_w      (tr_w),
      .xw_valid  (xw_valid),
      .xw_entry  (xw_entry),
      .xw_poison (xw_poison),
      .xw_data   (xw_data),
      .xr_valid  (xr_valid),
      .xr_ready  (xr_ready),
      .xr_addr   (xr_addr),
      .xr_tag    (xr_tag),
      .xr_rvalid (xr_rvalid),
      .xr_rtag   (xr_rtag),
      .xr_data   (xr_data),
      .ecc_corr  (tb_ecc_corr),
      .ecc_uncorr(tb_ecc_uncorr)
  );

  // REFERENCE MODEL
  // Entry e of tbuf holds the element it was written with and the writer it
  // expects. Backdoor flips are counted per entry and 64-bit code.
  elem_t tbuf_model[ENTRIES];
  bit    tbuf_is_tile[ENTRIES];
  bit    tbuf_poison[ENTRIES];
  int    tbuf_flips[ENTRIES][4];

  function automatic elem_t random_elem();
    elem_t value;
    for (int i = 0; i < WORD_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  // Entry 128 c + r of tbuf receives tile position 128 r + c.
  function automatic int transposed(int position);
    return SIDE * (position % SIDE) + position / SIDE;
  endfunction

  function automatic void entry_flags(int entry, output bit corr, output bit uncorr);
    corr   = 1'b0;
    uncorr = tbuf_poison[entry];
    for (int code = 0; code < 4; code++) begin
      if (tbuf_flips[entry][code] == 1) corr = 1'b1;
      if (tbuf_flips[entry][code] >= 2) uncorr = 1'b1;
    end
  endfunction

  function automatic void clear_flips(int entry);
    for (int code = 0; code < 4; code++) tbuf_flips[entry][code] = 0;
  endfunction

  // RECORDS
  class drain_rec;
    int    due;
    int    addr;
    logic  [15:0] tag;
    elem_t expect_data[LANES];
    bit    lane_uncorr[LANES];
    bit    corr;
    bit    uncorr;
  endclass

  class table_rec;
    int    due;
    elem_t expect_data[LANES];
    bit    uncorr;
  endclass

  drain_rec drains [$];
  table_rec lookups[$];
  bit       xr_fired = 1'b0;
  bit       tw_fired = 1'b0;
  int       drain_count = 0;
  int       corrected = 0;
  int       uncorrectable = 0;

  // REQUEST MONITOR
  function automatic void record_drain();
    drain_rec rec = new();
    rec.due = cycle + CPN_TB_XR_LAT;
    rec.addr = xr_addr;
    rec.tag = xr_tag;
    rec.corr = 1'b0;
    rec.uncorr = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int entry = LANES * xr_addr + lane;
      bit corr;
      bit uncorr;
      entry_flags(entry, corr, uncorr);
      if (!tbuf_is_tile[entry]) uncorr = 1'b1;
      rec.lane_uncorr[lane] = uncorr;
      rec.expect_data[lane] = uncorr ? '0 : tbuf_model[entry];
      rec.corr |= corr;
      rec.uncorr |= uncorr;
    end
    drains.push_back(rec);
  endfunction

  function automatic void record_lookup();
    table_rec rec = new();
    rec.due = cycle + CPN_TB_RD_LAT;
    rec.uncorr = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int entry = tr_entry[lane*14+:14];
      rec.expect_data[lane] = tbuf_model[entry];
      if (tbuf_is_tile[entry] || tbuf_poison[entry]) rec.uncorr = 1'b1;
    end
    lookups.push_back(rec);
  endfunction

  function automatic void record_move();
    for (int lane = 0; lane < LANES; lane++) begin
      int entry = xw_entry[lane*14+:14];
      tbuf_model[entry] = xw_data[lane*WORD_W+:WORD_W];
      tbuf_is_tile[entry] = 1'b1;
      tbuf_poison[entry] = xw_poison[lane];
      clear_flips(entry);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (xr_valid && xr_ready && (xw_valid || tr_valid))
        fail("drain read taken beside a transpose write or twiddle read");
      if (xr_valid && xr_ready) begin
        record_drain();
        xr_fired <= 1'b1;
      end
      if (xw_valid) record_move();
      if (tr_valid) record_lookup();
      if (tw_valid && tw_ready) begin
        for (int e = 0; e < 2; e++) begin
          tbuf_model[tw_entry+e]   = tw_data[e*WORD_W+:WORD_W];
          tbuf_is_tile[tw_entry+e] = 1'b0;
          tbuf_poison[tw_entry+e]  = tw_poison;
          clear_flips(tw_entry + e);
        end
        tw_fired <= 1'b1;
      end
    end
  end

  // RESPONSE CHECK
  always @(posedge clk) begin
    if (rst_n) begin
      if (xr_rvalid) begin
        if (drains.size() == 0) fail("drain data without a read");
        else begin
          automatic drain_rec rec = drains.pop_front();
          checks++;
          drain_count++;
          if (rec.due != cycle) fail($sformatf("drain of address %0d %0d cycles late", rec.addr,
                                               cycle - rec.due));
          if (xr_rtag !== rec.tag)
            fail($sformatf("drain tag %h, expected %h", xr_rtag, rec.tag));
          for (int lane = 0; lane < LANES; lane++) begin
            if (xr_data[lane*WORD_W+:WORD_W] !== rec.expect_data[lane])
              fail($sformatf("drain of entry %0d differs", LANES * rec.addr + lane));
          end
          if (tb_ecc_corr !== rec.corr || tb_ecc_uncorr !== rec.uncorr)
            fail($sformatf("drain of address %0d flags corr %b uncorr %b, expected %b %b",
                           rec.addr, tb_ecc_corr, tb_ecc_uncorr, rec.corr, rec.uncorr));
          if (rec.corr) corrected++;
          if (rec.uncorr) uncorrectable++;
        end
      end
      if (tr_rvalid) begin
        if (lookups.size() == 0) fail("twiddle data without a read");
        else begin
          automatic table_rec rec = lookups.pop_front();
          checks++;
          if (rec.due != cycle) fail("twiddle data late");
          if (tb_ecc_uncorr !== rec.uncorr)
            fail($sformatf("twiddle read uncorr %b, expected %b", tb_ecc_uncorr, rec.uncorr));
          for (int lane = 0; lane < LANES && !rec.uncorr; lane++) begin
            if (tr_w[lane*WORD_W+:WORD_W] !== rec.expect_data[lane])
              fail($sformatf("twiddle lane %0d differs", lane));
          end
        end
      end
      if (!xr_rvalid && !tr_rvalid && (tb_ecc_corr || tb_ecc_uncorr))
        fail("tbuf SECDED flag without a read");
    end
  end

  // BACKDOOR
  int   backdoor_bank;
  int   backdoor_addr;
  int   backdoor_bit;
  event backdoor_go;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bd_tbuf
    always @(backdoor_go) begin
      if (backdoor_bank == bank)
        u_tbuf.g_bank[bank].u_ram.u_model.flip_bit(10'(backdoor_addr), 9'(backdoor_bit));
    end
  end

  // Flip bit `bit_index` of 64-bit code `code` (data bits and check bits) of
  // one tbuf entry.
  task automatic flip_entry_bit(int entry, int code, int bit_index);
    backdoor_bank = entry % LANES;
    backdoor_addr = entry / LANES;
    backdoor_bit  = 72 * code + bit_index;
    ->backdoor_go;
    #0;
    tbuf_flips[entry][code]++;
  endtask

  // STIMULUS
  task automatic idle(int count);
    repeat (count) @(negedge clk);
  endtask

  // One move of the RENTT schedule: lane tau takes row 16 b + c + tau and
  // column 16 a + tau of the tile.
  task automatic write_move(int b, int a, int c, ref elem_t tile[ENTRIES],
                            input logic [LANES-1:0] poison);
    xw_valid  = 1'b1;
    xw_poison = poison;
    for (int lane = 0; lane < LANES; lane++) begin
      int row = (LANES * b + c + lane) % SIDE;
      int col = LANES * a + lane;
      xw_entry[lane*14+:14] = 14'(transposed(SIDE * row + col));
      xw_data[lane*WORD_W+:WORD_W] = tile[SIDE*row+col];
    end
    @(negedge clk);
    xw_valid = 1'b0;
  endtask

  task automatic write_tile(ref elem_t tile[ENTRIES], input int poison_lanes);
    for (int b = 0; b < SIDE / LANES; b++) begin
      for (int a = 0; a < SIDE / LANES; a++) begin
        for (int c = 0; c < LANES; c++) begin
          logic [LANES-1:0] poison = '0;
          for (int k = 0; k < poison_lanes; k++) poison[$urandom_range(LANES-1)] = 1'b1;
          write_move(b, a, c, tile, poison);
          if ($urandom_range(15) == 0) idle($urandom_range(3));
        end
      end
    end
  endtask

  task automatic drain_read(int addr, logic [15:0] tag);
    xr_valid = 1'b1;
    xr_addr  = TB_ADDR_W'(addr);
    xr_tag   = tag;
    xr_fired = 1'b0;
    do @(negedge clk); while (!xr_fired);
    xr_fired = 1'b0;
    xr_valid = 1'b0;
  endtask

  task automatic drain_all(bit shuffle, int gap_odds);
    int order[ENTRIES/LANES];
    for (int addr = 0; addr < ENTRIES / LANES; addr++) order[addr] = addr;
    if (shuffle) order.shuffle();
    foreach (order[k]) begin
      drain_read(order[k], 16'($urandom));
      if (gap_odds > 0 && $urandom_range(gap_odds - 1) == 0) idle($urandom_range(4));
    end
  endtask

  task automatic wait_drained();
    while (drains.size() > 0 || lookups.size() > 0) @(negedge clk);
    idle(2);
  endtask

  task automatic table_beat(int entry, bit poison);
    tw_valid  = 1'b1;
    tw_entry  = 14'(entry);
    tw_poison = poison;
    tw_data   = {random_elem(), random_elem()};
    tw_fired  = 1'b0;
    do @(negedge clk); while (!tw_fired);
    tw_fired = 1'b0;
    tw_valid = 1'b0;
  endtask

  task automatic twiddle_read(int first);
    tr_valid = 1'b1;
    for (int lane = 0; lane < LANES; lane++) tr_entry[lane*14+:14] = 14'(first + lane);
    @(negedge clk);
    tr_valid = 1'b0;
  endtask

  task automatic random_tile(ref elem_t tile[ENTRIES]);
    foreach (tile[i]) tile[i] = random_elem();
  endtask

  // TESTS
  elem_t tile[ENTRIES];

  task automatic test_drain_ports();
    $display("transposed writes and drain reads");
    for (int pass = 0; pass < 2; pass++) begin
      random_tile(tile);
      write_tile(tile, 0);
      drain_all(pass == 1, pass == 1 ? 5 : 0);
      wait_drained();
    end
  endtask

  task automatic test_tbuf_faults();
    $display("tbuf single and double flips");
    random_tile(tile);
    write_tile(tile, 0);
    idle(2);
    for (int k = 0; k < 64; k++) begin
      int entry = $urandom_range(ENTRIES - 1);
      int code = $urandom_range(3);
      int first = $urandom_range(71);
      flip_entry_bit(entry, code, first);
      if (k % 2 == 1) flip_entry_bit(entry, code, (first + 1 + $urandom_range(70)) % 72);
    end
    drain_all(1'b0, 3);
    wait_drained();

    $display("poisoned moves");
    random_tile(tile);
    write_tile(tile, 1);
    drain_all(1'b1, 0);
    wait_drained();
  endtask

  // A table word read as a tile, or a tile read as a table, fails its tag.
  task automatic test_table_between();
    $display("table loads and reads around a tile");
    for (int entry = 0; entry < 512; entry += 2) table_beat(entry, 1'b0);
    for (int first = 0; first < 512; first += LANES) twiddle_read(first);
    wait_drained();
    for (int addr = 0; addr < 4; addr++) drain_read(addr, 16'(addr));
    random_tile(tile);
    write_tile(tile, 0);
    for (int first = 0; first < 64; first += LANES) twiddle_read(first);
    wait_drained();
    fork
      drain_all(1'b1, 0);
      for (int k = 0; k < 200; k++) begin
        twiddle_read(LANES * $urandom_range(ENTRIES / LANES - 1));
        idle($urandom_range(2));
      end
    join
    wait_drained();
    for (int entry = 0; entry < 512; entry += 2) table_beat(entry, entry == 100);
    for (int first = 0; first < 512; first += LANES) twiddle_read(first);
    wait_drained();
  endtask

  initial begin
    foreach (tbuf_model[i]) begin
      tbuf_model[i]   = '0;
      tbuf_is_tile[i] = 1'b0;
      tbuf_poison[i]  = 1'b0;
      clear_flips(i);
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(3);

    test_drain_ports();
    test_tbuf_faults();
    test_table_between();

    if (corrected == 0 || uncorrectable == 0) fail("no corrected or no uncorrectable drain");
    $display("%0d cycles, %0d drains", cycle, drain_count);
    if (errors == 0 && checks > 0)
      $display(
          "PASS: %0d checks, %0d corrected and %0d uncorrectable drains",
          checks,
          corrected,
          uncorrectable
      );
    else $error("FAIL: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
