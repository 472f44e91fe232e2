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
  // start to the registered done after the last write entering tbuf, past one a cycle
  localparam int MOVE_EXTRA = CPN_CB_XMOVE_LAT + 1;
  localparam int MOVE_STOP = 16;  // flush to the end of a move

  typedef logic [WORD_W-1:0] elem_t;

  `include "tb_clock.svh"

  task automatic fail(string message);
    errors++;
    $error("%s", message);
  endtask

  // DUT PORTS

  logic                    tb_xw_valid = 1'b0;
  logic [    LANES*14-1:0] tb_xw_entry = '0;
  logic [       LANES-1:0] tb_xw_poison = '0;
  logic [LANES*WORD_W-1:0] tb_xw_data = '0;
  wire                     cb_xw_valid;
  wire                     cb_xw_last;
  wire  [    LANES*14-1:0] cb_xw_entry;
  wire  [       LANES-1:0] cb_xw_poison;
  wire  [LANES*WORD_W-1:0] cb_xw_data;
  wire                     xw_valid = tb_xw_valid || cb_xw_valid;
  wire  [    LANES*14-1:0] xw_entry = tb_xw_valid ? tb_xw_entry : cb_xw_entry;
  wire  [       LANES-1:0] xw_poison = tb_xw_valid ? tb_xw_poison : cb_xw_poison;
  wire  [LANES*WORD_W-1:0] xw_data = tb_xw_valid ? tb_xw_data : cb_xw_data;

  logic                    sw_valid = 1'b0;
  wire                     sw_ready;
  logic                    sw_half = 1'b0;
  bit                      half_tile[2] = '{1'b0, 1'b0};  // tile parity of each half's staging
  wire                     sw_tile = half_tile[sw_half];
  logic [    LOG_TILE-2:0] sw_word = '0;
  logic [             4:0] sw_step = '0;
  logic [       LANES-1:0] sw_wmask = '0;
  logic [2*LANES*WORD_W-1:0] sw_data = '0;

  logic                    cr_valid = 1'b0;
  logic                    cr_half = 1'b0;
  logic                    xm_start = 1'b0;
  logic                    xm_half = 1'b0;
  logic                    flush = 1'b0;
  wire                     xm_busy;
  wire                     xm_done;
  wire                     xc_valid;
  wire                     xc_ready;
  wire                     xc_half;
  wire                     xc_last;
  wire  [    LANES*14-1:0] xc_pos;
  wire  [    LANES*14-1:0] xc_entry;
  wire                     xc_ecc_corr;
  wire                     xc_ecc_uncorr;
  wire                     xc_ecc_half;
  wire                     cb_ecc_corr;
  wire                     cb_ecc_uncorr;

  logic                    xr_valid = 1'b0;
  wire                     xr_ready;
  logic [   TB_ADDR_W-1:0] xr_addr = '0;
  logic [            15:0] xr_tag = '0;
  wire                     xr_rvalid;
  wire  [            15:0] xr_rtag;
  wire  [LANES*WORD_W-1:0] xr_data;

  `include "tb_tbuf.svh"

  // The compute side stays idle. Only the transpose move of cpn_agen runs.
  cpn_agen #(
      .LANES   (LANES),
      .LOG_TILE(LOG_TILE)
  ) u_agen (
      .clk         (clk),
      .rst_n       (rst_n),
      .cmd_valid   (1'b0),
      .cmd_ready   (),
      .cmd_half    (1'b0),
      .cmd_stage   (4'd0),
      .cmd_log_n   (5'd14),
      .cmd_count   ('0),
      .cmd_slot    (2'd0),
      .cmd_fix_mask('0),
      .cmd_fix_word('0),
      .hold        (1'b0),
      .flush       (flush),
      .done        (),
      .wb_busy     (),
      .wb_valid    (1'b0),
      .wb_tag      ('0),
      .cr_valid    (),
      .cr_half     (),
      .cr_word     (),
      .cr_shift    (),
      .cr_span     (),
      .cr_step     (),
      .cr_mask     (),
      .tr_valid    (),
      .tr_entry    (),
      .pe_valid    (),
      .pe_lane_en  (),
      .pe_tag      (),
      .xm_start    (xm_start),
      .xm_half     (xm_half),
      .xm_busy     (xm_busy),
      .xm_done     (xm_done),
      .xc_valid    (xc_valid),
      .xc_ready    (xc_ready),
      .xc_half     (xc_half),
      .xc_last     (xc_last),
      .xc_pos      (xc_pos),
      .xc_entry    (xc_entry),
      .xw_valid    (cb_xw_valid),
      .xw_last     (cb_xw_last)
  );

  cpn_cbuf #(
      .LANES   (LANES),
      .WORD_W  (WORD_W),
      .LOG_TILE(LOG_TILE),
      .TILE_TAG(1)
  ) u_cbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .cr_valid       (cr_valid),
      .cr_half        (cr_half),
      .cr_tile        (1'b0),
      .cr_word        ('0),
      .cr_shift       (4'd0),
      .cr_span        (3'd0),
      .cr_step        (5'd0),
      .cr_mask        ('0),
      .cr_rvalid      (),
      .cr_rsecond     (),
      .cr_u           (),
      .cr_v           (),
      .pe_valid       (1'b0),
      .pe_tag         ('0),
      .pe_lane_en     ('0),
      .pe_x           ('0),
      .pe_y           ('0),
      .sw_valid       (sw_valid),
      .sw_ready       (sw_ready),
      .sw_half        (sw_half),
      .sw_tile        (sw_tile),
      .sw_word        (sw_word),
      .sw_step        (sw_step),
      .sw_wmask       (sw_wmask),
      .sw_data        (sw_data),
      .sr_valid       (1'b0),
      .sr_ready       (),
      .sr_half        (1'b0),
      .sr_tile        (1'b0),
      .sr_word        ('0),
      .sr_shift       (4'd0),
      .sr_mask        ('0),
      .sr_step        (5'd0),
      .sr_tag         ('0),
      .sr_rvalid      (),
      .sr_rtag        (),
      .sr_data        (),
      .xc_valid       (xc_valid),
      .xc_ready       (xc_ready),
      .xc_half        (xc_half),
      .xc_last        (xc_last),
      .xc_pos         (xc_pos),
      .xc_entry       (xc_entry),
      .xw_valid       (cb_xw_valid),
      .xw_last        (cb_xw_last),
      .xw_entry       (cb_xw_entry),
      .xw_poison      (cb_xw_poison),
      .xw_data        (cb_xw_data),
      .tap_fill_valid (),
      .tap_fill_half  (),
      .tap_fill_step  (),
      .tap_fill_word  (),
      .tap_fill_wmask (),
      .tap_fill_data  (),
      .ecc_corr       (cb_ecc_corr),
      .ecc_corr_half  (),
      .ecc_uncorr     (cb_ecc_uncorr),
      .ecc_uncorr_half(),
      .xc_ecc_corr    (xc_ecc_corr),
      .xc_ecc_uncorr  (xc_ecc_uncorr),
      .xc_ecc_half    (xc_ecc_half)
  );

  // REFERENCE MODEL
  // Entry e of tbuf holds the element it was written with and the writer it
  // expects. Backdoor flips are counted per entry and 64-bit code.
  elem_t tbuf_model[ENTRIES];
  bit    tbuf_is_tile[ENTRIES];
  bit    tbuf_poison[ENTRIES];
  int    tbuf_flips[ENTRIES][4];
  elem_t staged[2][ENTRIES];
  int    staged_flips[2][ENTRIES][4];
  bit    staged_old[2][ENTRIES];  // left by the tile staged before in the half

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
  bit       sw_fired = 1'b0;
  bit       move_done = 1'b0;
  bit       move_half = 1'b0;
  int       xc_corr_seen = 0;
  int       xc_uncorr_seen = 0;
  int       moves = 0;
  int       stopped_moves = 0;  // written by moves that a flush ended
  bit       tw_fired = 1'b0;
  int       drain_count = 0;
  int       corrected = 0;
  int       uncorrectable = 0;

  // REQUEST MONITOR
  // A taken drain read waits in the tbuf queue of two from the next cycle on
  // while a twiddle read or a transpose write of the cycle before holds the
  // banks, and its data come CPN_TB_XR_LAT cycles after it leaves.
  drain_rec drain_queue[$];
  bit out_of_reset = 1'b0;
  logic last_tr_valid = 1'b0;
  logic last_xw_valid = 1'b0;

  function automatic void record_drain();
    drain_rec rec = new();
    rec.due = -1;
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
      rec.expect_data[lane] = uncorr ? '0 : tbuf_model[entry];
      rec.corr |= corr;
      rec.uncorr |= uncorr;
    end
    drain_queue.push_back(rec);
  endfunction

  function automatic void record_lookup();
    table_rec rec = new();
    rec.due = cycle + CPN_TB_RD_LAT;
    rec.uncorr = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      int entry = tr_entry[lane*14+:14];
      bit corr;
      bit uncorr;
      entry_flags(entry, corr, uncorr);
      rec.expect_data[lane] = tbuf_model[entry];
      if (tbuf_is_tile[entry] || uncorr) rec.uncorr = 1'b1;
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
      if (out_of_reset && xr_ready !== (drain_queue.size() < 2))
        fail($sformatf("xr_ready %b with %0d drain reads waiting", xr_ready, drain_queue.size()));
      if (drain_queue.size() > 0 && !last_tr_valid && !last_xw_valid) begin
        drain_queue[0].due = cycle + CPN_TB_XR_LAT;
        drains.push_back(drain_queue.pop_front());
      end
      if (xr_valid && xr_ready) begin
        record_drain();
        xr_fired <= 1'b1;
      end
      out_of_reset  <= 1'b1;
      last_tr_valid <= tr_valid;
      last_xw_valid <= xw_valid;
      if (cb_xw_valid && !xm_busy) fail("transpose write outside a move");
      if (cb_ecc_corr || cb_ecc_uncorr) fail("SECDED flag of the compute or stream read");
      if (xc_ecc_corr) xc_corr_seen++;
      if (xc_ecc_uncorr) xc_uncorr_seen++;
      if ((xc_ecc_corr || xc_ecc_uncorr) && xc_ecc_half !== move_half)
        fail("transpose SECDED flag names the wrong half");
      if (sw_valid && sw_ready) sw_fired <= 1'b1;
      if (xm_done) move_done <= 1'b1;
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
      // A move reaches the banks a cycle after a beat taken in its cycle.
      if (tb_xw_valid) record_move();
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
      if (cb_xw_valid) moves++;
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

  int   backdoor_half;
  int   backdoor_cbank;
  int   backdoor_caddr;
  int   backdoor_cbit;
  event backdoor_cgo;

  for (genvar half = 0; half < 2; half++) begin : g_bd_half
    for (genvar bank = 0; bank < 2 * LANES; bank++) begin : g_bd_cbuf
      always @(backdoor_cgo) begin
        if (backdoor_half == half && backdoor_cbank == bank)
          u_cbuf.g_half[half].g_bank[bank].u_ram.u_model.flip_bit(8'(backdoor_caddr),
                                                                  10'(backdoor_cbit));
      end
    end
  end

  function automatic int bank_of(int word);
    return (word & 31) ^ ((word >> 5) & 31) ^ ((word >> 10) & 7);
  endfunction

  // Word w of a half holds positions 2w and 2w + 1, in bank
  // w[4:0] ^ w[9:5] ^ w[12:10] at address w[12:5].
  task automatic flip_staged_bit(bit half, int position, int code, int bit_index);
    int word = position / 2;
    backdoor_half  = half;
    backdoor_cbank = bank_of(word);
    backdoor_caddr = word >> 5;
    backdoor_cbit  = 288 * (position % 2) + 72 * code + bit_index;
    ->backdoor_cgo;
    #0;
    staged_flips[half][position][code]++;
  endtask

  // Flip bit `bit_index` of 64-bit code `code` (data bits and check bits) of
  // one tbuf entry.
  task automatic flip_entry_bit(int entry, int code, int bit_index);
    backdoor_bank = entry % LANES;
    backdoor_addr = entry / LANES;
    backdoor_bit  = 72 * code + bit_index;
    ->backdoor_go;
    #0;
    tbuf_flips[entry][code]++;
    // The table checker of tbuf accepts a failed code only from an upset word.
    u_tbuf.u_tbuf_table_sva.note_upset(entry % LANES, entry / LANES);
  endtask

  // STIMULUS
  task automatic idle(int count);
    repeat (count) @(negedge clk);
  endtask

  // One move of the RENTT schedule: lane tau takes row 16 b + c + tau and
  // column 16 a + tau of the tile.
  task automatic write_move(int b, int a, int c, ref elem_t tile[ENTRIES],
                            input logic [LANES-1:0] poison);
    tb_xw_valid  = 1'b1;
    tb_xw_poison = poison;
    for (int lane = 0; lane < LANES; lane++) begin
      int row = (LANES * b + c + lane) % SIDE;
      int col = LANES * a + lane;
      tb_xw_entry[lane*14+:14] = 14'(transposed(SIDE * row + col));
      tb_xw_data[lane*WORD_W+:WORD_W] = tile[SIDE*row+col];
    end
    @(negedge clk);
    tb_xw_valid = 1'b0;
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

  // Stage a tile row by row as 1 KB bursts of 16 words. A skipped burst keeps
  // the words of the tile staged before.
  task automatic stage_tile(bit half, ref elem_t tile[ENTRIES], input int skipped[$] = {});
    for (int word = 0; word < ENTRIES / 2; word += LANES) begin
      if (word / LANES inside {skipped}) begin
        for (int e = 0; e < 2 * LANES; e++) staged_old[half][2*word+e] = 1'b1;
        continue;
      end
      sw_valid = 1'b1;
      sw_half  = half;
      sw_word  = 13'(word);
      sw_step  = CPN_STEP_STAGING;
      sw_wmask = '1;
      for (int e = 0; e < 2 * LANES; e++) begin
        sw_data[e*WORD_W+:WORD_W] = tile[2*word+e];
        staged[half][2*word+e] = tile[2*word+e];
        staged_old[half][2*word+e] = 1'b0;
        for (int code = 0; code < 4; code++) staged_flips[half][2*word+e][code] = 0;
      end
      sw_fired = 1'b0;
      do @(negedge clk); while (!sw_fired);
      sw_fired = 1'b0;
      sw_valid = 1'b0;
      if ($urandom_range(7) == 0) idle($urandom_range(3));
    end
  endtask

  // Move a staged half into tbuf. The expected tbuf content is this
  // testbench's own transpose of what it staged.
  task automatic move_tile(bit half, bit stalled = 1'b0);
    int start_cycle;
    xm_start  = 1'b1;
    xm_half   = half;
    move_half = half;
    move_done = 1'b0;
    start_cycle = cycle;
    @(negedge clk);
    xm_start = 1'b0;
    if (!xm_busy) fail("move not busy after its start");
    while (!move_done) @(negedge clk);
    move_done = 1'b0;
    if (!stalled && cycle - start_cycle != ENTRIES / LANES + MOVE_EXTRA)
      fail($sformatf("move took %0d cycles", cycle - start_cycle));
    if (stalled && cycle - start_cycle <= ENTRIES / LANES + MOVE_EXTRA)
      fail("a move with compute reads on its half was never held");
    @(negedge clk);
    if (xm_busy) fail("move still busy after its last write");
    for (int position = 0; position < ENTRIES; position++) begin
      int entry = transposed(position);
      bit uncorr = staged_old[half][position];
      for (int code = 0; code < 4; code++) if (staged_flips[half][position][code] >= 2) uncorr = 1'b1;
      tbuf_model[entry]   = staged[half][position];
      tbuf_is_tile[entry] = 1'b1;
      tbuf_poison[entry]  = uncorr;
      clear_flips(entry);
    end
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

    // Table words with one upset bit read back corrected, with two as zero
    // and flagged.
    for (int k = 0; k < 16; k++) begin
      int entry = $urandom_range(511);
      int code = $urandom_range(3);
      int first = $urandom_range(71);
      flip_entry_bit(entry, code, first);
      if (k % 2 == 1) flip_entry_bit(entry, code, (first + 1 + $urandom_range(70)) % 72);
    end
    for (int first = 0; first < 512; first += LANES) twiddle_read(first);
    wait_drained();
  endtask

  // A table loaded over a moved tile, as a row pass does after a transpose
  // pass. Table beats never meet a move in the engine (a_move_no_queue), so the
  // load starts once the move is done. Every entry then holds the last beat,
  // which the twiddle reads compare, here and in cpn_tbuf_table_sva.
  task automatic test_table_after_moves();
    $display("table loaded over a moved tile");
    random_tile(tile);
    write_tile(tile, 0);
    for (int entry = 0; entry < 2048; entry += 2) table_beat(entry, 1'b0);
    wait_drained();
    for (int first = 0; first < 2048; first += LANES) twiddle_read(first);
    wait_drained();
  endtask

  elem_t other[ENTRIES];

  task automatic test_moves();
    $display("staged tiles moved and drained");
    for (int pass = 0; pass < 2; pass++) begin
      random_tile(tile);
      stage_tile(1'(pass), tile);
      move_tile(1'(pass));
      drain_all(pass == 1, pass == 1 ? 4 : 0);
      wait_drained();
    end

    // Compute reads with no live word take the half's banks and nothing
    // else, so the move must wait for them.
    $display("move held by compute reads on its half");
    random_tile(tile);
    stage_tile(1'b1, tile);
    fork
      move_tile(1'b1, 1'b1);
      begin
        while (!xm_busy) @(negedge clk);
        while (xm_busy) begin
          cr_valid = $urandom_range(3) == 0;
          cr_half  = $urandom_range(3) != 0;
          @(negedge clk);
          cr_valid = 1'b0;
          @(negedge clk);
        end
      end
    join
    drain_all(1'b0, 0);
    wait_drained();

    $display("move beside staging of the other half");
    random_tile(tile);
    random_tile(other);
    stage_tile(1'b0, tile);
    fork
      move_tile(1'b0);
      stage_tile(1'b1, other);
    join
    drain_all(1'b1, 0);
    wait_drained();
    move_tile(1'b1);
    drain_all(1'b0, 0);
    wait_drained();
  endtask

  // A flush ends a move early without its done. The next move of the same
  // half must still write the whole tile.
  task automatic test_move_stop();
    int stop_cycle;
    int written;
    $display("moves stopped by a flush");
    for (int k = 0; k < 4; k++) begin
      random_tile(tile);
      stage_tile(1'(k), tile);
      written = moves;
      xm_start  = 1'b1;
      xm_half   = 1'(k);
      move_half = 1'(k);
      move_done = 1'b0;
      @(negedge clk);
      xm_start = 1'b0;
      if (k > 0) idle($urandom_range(1, ENTRIES / LANES - 4 * MOVE_EXTRA));
      flush = 1'b1;
      stop_cycle = cycle;
      while (xm_busy && cycle - stop_cycle <= MOVE_STOP) @(negedge clk);
      if (xm_busy) fail($sformatf("move still busy %0d cycles after a flush", MOVE_STOP));
      if (move_done) fail("a stopped move gave its done");
      if ((moves - written) % 2 != 0) fail($sformatf("a stopped move wrote %0d moves, not pairs", moves - written));
      stopped_moves += moves - written;
      idle($urandom_range(0, 3));
      flush = 1'b0;
      move_tile(1'(k));
      drain_all(1'b0, 0);
      wait_drained();
    end
  endtask

  task automatic test_staged_faults();
    int corr_before;
    int uncorr_before;
    $display("staged half single and double flips");
    for (int half = 0; half < 2; half++) begin
      random_tile(tile);
      stage_tile(1'(half), tile);
      for (int k = 0; k < 48; k++) begin
        int position = $urandom_range(ENTRIES - 1);
        int code = $urandom_range(3);
        int first = $urandom_range(71);
        flip_staged_bit(1'(half), position, code, first);
        if (k % 3 == 2) flip_staged_bit(1'(half), position, code, (first + 1 + $urandom_range(70)) % 72);
      end
      corr_before = xc_corr_seen;
      uncorr_before = xc_uncorr_seen;
      move_tile(1'(half));
      idle(2);
      if (xc_corr_seen == corr_before) fail("no corrected staged element reported");
      if (xc_uncorr_seen == uncorr_before) fail("no uncorrectable staged element reported");
      drain_all(1'b0, 0);
      wait_drained();
    end

    $display("staged half moved twice");
    corr_before = xc_corr_seen;
    move_tile(1'b1);
    if (xc_corr_seen == corr_before) fail("a flip in the staged half was lost by the first move");
    drain_all(1'b0, 0);
    wait_drained();
  endtask

  // The next tile of a half is staged over all but a few bursts. The words
  // left from the tile before match in position and step, and the move must
  // poison them on the tile parity alone, also when it is made again.
  task automatic test_stale_staged();
    int skipped[$];
    int uncorr_before;
    $display("stale staged words of the tile before");
    for (int half = 0; half < 2; half++) begin
      skipped = {};
      for (int k = 0; k < 3; k++) skipped.push_back($urandom_range(ENTRIES / (2 * LANES) - 1));
      random_tile(tile);
      stage_tile(1'(half), tile);
      half_tile[half] = !half_tile[half];
      random_tile(other);
      stage_tile(1'(half), other, skipped);
      for (int repeat_move = 0; repeat_move < 2; repeat_move++) begin
        uncorr_before = xc_uncorr_seen;
        move_tile(1'(half));
        idle(2);
        if (xc_uncorr_seen == uncorr_before) fail("no stale staged element reported");
        drain_all(1'b1, 0);
        wait_drained();
      end
    end
  endtask

  initial begin
    foreach (staged_old[half, position]) staged_old[half][position] = 1'b0;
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
    test_table_after_moves();
    test_moves();
    test_staged_faults();
    test_move_stop();
    test_stale_staged();
    if (moves - stopped_moves != 16 * ENTRIES / LANES) fail($sformatf("%0d moves written", moves));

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
