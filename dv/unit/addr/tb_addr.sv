module tb_addr;

  import tb_axi_pkg::*;

  `include "cpn_defs.vh"

  localparam int W = 256;
  localparam int TILE = 16384;
  localparam longint WATCHDOG = 40_000_000;
  localparam int SIZES[4] = '{15, 16, 27, 28};

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // MEMORY MAP
  // Bases sit 64 bytes off a page and 64 GB apart, so that every block can cross a 4 KB
  // boundary and no 8 GB matrix overlaps another.
  localparam longint unsigned SRC = 48'h0010_0000_0040;
  localparam longint unsigned SCR = 48'h0020_0000_0FC0;
  localparam longint unsigned DST = 48'h0030_0000_0840;
  localparam longint unsigned TWD = 48'h0040_0000_07C0;
  localparam longint unsigned CST = 48'h0050_0000_0440;

  // PASS CONFIGURATION
  logic [     3:0] pass_kind = CPN_PASS_NTT;
  logic [    47:0] pass_src = '0;
  logic [    47:0] pass_dst = '0;
  logic [     4:0] pass_log_cols = 5'd5;
  logic [     4:0] pass_log_rows = 5'd0;
  logic            pass_src_tiled = 1'b0;
  logic [     1:0] pass_dst_mode = CPN_DST_LINEAR;
  logic [     1:0] pass_fill_mult = CPN_MULT_NONE;
  logic            pass_drain_mult = 1'b0;

  // JOB CONSTANTS
  wire             cfg_valid = 1'b1;
  wire  [    31:0] cfg_batch = 32'd1;
  wire             cfg_order = 1'b0;
  wire  [    47:0] cfg_twd = TWD;
  wire  [    47:0] cfg_cst = CST;
  wire  [   W-1:0] cfg_ninv = '0;

  // READ ENGINE INPUTS
  logic            rd_cmd_valid = 1'b0;
  logic [     2:0] rd_cmd_kind = '0;
  logic [    15:0] rd_cmd_tile = '0;
  logic [     3:0] rd_cmd_chunk = '0;
  wire             rd_cmd_half = 1'b0;
  wire  [     1:0] rd_cmd_slot = '0;
  wire             df_req_valid = 1'b0;
  wire  [    47:0] df_req_addr = '0;
  wire             sw_ready = 1'b1;
  wire             fm_grant;
  wire             tw_ready = 1'b1;

  // WRITE ENGINE INPUTS
  logic            wr_cmd_valid = 1'b0;
  logic [    15:0] wr_cmd_tile = '0;
  logic [     3:0] wr_cmd_chunk = '0;
  wire             wr_cmd_half = 1'b0;
  wire  [     1:0] wr_cmd_slot = '0;
  logic            wr_cmd_multiply = 1'b0;
  logic            wr_cmd_xpose = 1'b0;
  logic            xr_ready;
  logic            xr_rvalid;
  logic [    15:0] xr_rtag;
  wire             sr_ready = 1'b1;
  logic            sr_rvalid;
  logic [    15:0] sr_rtag;
  wire  [64*W-1:0] sr_data = '0;
  wire             dm_grant;
  logic            pe_valid;
  logic [    47:0] pe_tag;
  wire  [16*W-1:0] pe_x = '0;
  wire             cw_req_valid = 1'b0;
  wire  [    47:0] cw_req_addr = '0;
  wire  [   511:0] cw_req_data = '0;

  `include "tb_rd_wr.svh"

  // Lane requests are granted at once.
  assign fm_grant = fm_req;
  assign dm_grant = dm_req;

  // BUFFER AND LANE STAND-INS
  // Only addresses are checked here, so gathers and products come back as zeros.
  typedef struct {
    longint t;
    bit [47:0] tag;
  } echo_t;
  echo_t gather_queue[$];
  echo_t product_queue[$];
  echo_t line_queue[$];

  always @(posedge clk) begin
    sr_rvalid <= 1'b0;
    pe_valid  <= 1'b0;
    xr_rvalid <= 1'b0;
    xr_ready  <= rst_n && ($urandom_range(99) < 80);
    if (rst_n && xr_valid && xr_ready)
      line_queue.push_back('{cycle + CPN_TB_XR_LAT - 1, {32'd0, xr_tag}});
    if (line_queue.size() != 0 && line_queue[0].t <= cycle) begin
      xr_rvalid <= 1'b1;
      xr_rtag   <= line_queue.pop_front().tag[15:0];
    end
    if (rst_n && sr_valid) gather_queue.push_back('{cycle + CPN_CB_SR_LAT - 1, {32'd0, sr_tag}});
    if (rst_n && dm_req) product_queue.push_back('{cycle + CPN_PE_LAT - 1, dm_tag});
    if (gather_queue.size() != 0 && gather_queue[0].t <= cycle) begin
      sr_rvalid <= 1'b1;
      sr_rtag   <= gather_queue.pop_front().tag[15:0];
    end
    if (product_queue.size() != 0 && product_queue[0].t <= cycle) begin
      pe_valid <= 1'b1;
      pe_tag   <= product_queue.pop_front().tag;
    end
  end

  // LAYOUT FUNCTIONS
  // Written from the interface specification (tiled layout) and the architecture notes
  // (linear and bit-reversed rows), independently of the RTL.
  function automatic longint unsigned tiled(longint unsigned r, longint unsigned c,
                                            longint unsigned columns);
    return ((r / 128) * (columns / 128) + c / 128) * 16384 + (r % 128) * 128 + c % 128;
  endfunction

  function automatic longint unsigned bitrev(longint unsigned value, int bits);
    longint unsigned result = 0;
    for (int k = 0; k < bits; k++) result |= ((value >> k) & 1) << (bits - 1 - k);
    return result;
  endfunction

  function automatic longint unsigned place(longint unsigned r, longint unsigned c, int log_cols,
                                            int log_rows, int mode);
    longint unsigned columns = longint'(1) << log_cols;
    case (mode)
      CPN_DST_TILED: return tiled(r, c, columns);
      CPN_DST_BITREV_ROWS: return bitrev(r, log_rows) * columns + c;
      default: return r * columns + c;
    endcase
  endfunction

  // EXPECTED AND SEEN ELEMENTS
  int expected[longint unsigned];
  int seen[longint unsigned];
  int bursts = 0;

  task automatic expect_element(longint unsigned addr);
    expected[addr]++;
  endtask

  // BURST SHAPES
  // Every run of consecutive elements that a pass moves starts at its area's base offset
  // within a 4 KB page. A transpose pass moves 4 KB tile rows, each one burst or two cut at
  // a page boundary. An NTT pass moves 1 KB blocks, each one burst or two cut likewise.
  function automatic int base_offset(longint unsigned addr);
    case (addr >> 36)
      1: return SRC % 4096;
      2: return SCR % 4096;
      3: return DST % 4096;
      4: return TWD % 4096;
      default: return CST % 4096;
    endcase
  endfunction

  function automatic bit shape_ok(longint unsigned addr, int beats, int run);
    int start = (addr - base_offset(addr)) % run;
    int page = (addr - start) % 4096;
    int first = (4096 - page) / 64;
    if (page + run <= 4096) return start == 0 && beats == run / 64;
    if (start == 0) return beats == first;
    return start == 64 * first && beats == run / 64 - first;
  endfunction

  task automatic see_burst(int port, longint unsigned addr, int len, bit write);
    string name = write ? "AW" : "AR";
    int run = 1024;
    if (is_transpose(pass_kind) && !write) run = 4096;
    bursts++;
    if (addr % 64 != 0) fail($sformatf("%s %h not 64-byte aligned", name, addr));
    if (len > 63) fail($sformatf("%s %h: AxLEN %0d above 4 KB", name, addr, len));
    if (addr % 4096 + 64 * (len + 1) > 4096)
      fail($sformatf("%s %h: %0d beats cross a 4 KB boundary", name, addr, len + 1));
    if (!shape_ok(addr, len + 1, run))
      fail($sformatf("%s %h: %0d beats, not a %0d-byte run or its part at a page boundary",
                     name, addr, len + 1, run));
    for (int k = 0; k < 2 * (len + 1); k++) seen[addr+32*k]++;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (m0_arvalid && m0_arready) see_burst(0, m0_araddr, m0_arlen, 1'b0);
      if (m1_arvalid && m1_arready) see_burst(1, m1_araddr, m1_arlen, 1'b0);
      if (m0_awvalid && m0_awready) see_burst(0, m0_awaddr, m0_awlen, 1'b1);
      if (m1_awvalid && m1_awready) see_burst(1, m1_awaddr, m1_awlen, 1'b1);
    end
  end

  // Every expected element is carried by exactly one beat, and no beat carries anything else.
  task automatic compare(string what);
    int missing = 0;
    int extra = 0;
    foreach (expected[addr]) if (!seen.exists(addr) || seen[addr] != expected[addr]) missing++;
    foreach (seen[addr]) if (!expected.exists(addr)) extra++;
    if (missing != 0 || extra != 0)
      fail($sformatf("%s: %0d expected elements missing or repeated, %0d unexpected", what,
                     missing, extra));
    expected.delete();
    seen.delete();
  endtask

  // PASSES
  typedef struct {
    string name;
    int kind;
    longint unsigned src;
    longint unsigned dst;
    int log_cols;
    int log_rows;
    bit src_tiled;
    int dst_mode;
    int fill_mult;
    bit drain_mult;
  } pass_t;

  function automatic bit is_transpose(int kind);
    return kind == CPN_PASS_T0 || kind == CPN_PASS_S2 || kind == CPN_PASS_T3;
  endfunction

  // FILLED VALUES
  // Position p of the tile in the cbuf half must receive the source element that the tile
  // maps there, and its factor when the pass multiplies.
  pass_t fill_pass;
  longint unsigned fill_rows[$];
  longint unsigned fill_columns[$];
  int fill_count[int];

  function automatic bit [W-1:0] source_value(int p);
    return element(fill_pass.src + 32 * place(
                   fill_rows[p], fill_columns[p], fill_pass.log_cols, fill_pass.log_rows,
                   fill_pass.src_tiled ? CPN_DST_TILED : CPN_DST_LINEAR));
  endfunction

  function automatic bit [W-1:0] factor_value(int p);
    longint unsigned width = longint'(1) << fill_pass.log_cols;
    case (fill_pass.fill_mult)
      CPN_MULT_COSET: return element(CST + 32 * (fill_rows[p] * width + fill_columns[p]));
      CPN_MULT_STEP2:
      return element(TWD + CPN_STEP2_OFFSET + 32 * tiled(fill_rows[p], fill_columns[p], width));
      default: return '0;
    endcase
  endfunction

  always @(posedge clk) begin
    if (rst_n && sw_valid && fill_rows.size() != 0) begin
      if (sw_step != (is_transpose(fill_pass.kind) ? CPN_STEP_STAGING : CPN_STEP_FILL))
        fail($sformatf("block write step %0d", sw_step));
      for (int i = 0; i < 32; i++) begin
        automatic int p = 2 * sw_word + i;
        if (sw_data[i*W+:W] != source_value(p)) fail($sformatf("position %0d: wrong element", p));
        fill_count[p]++;
      end
    end
    if (rst_n && fm_req && fill_rows.size() != 0) begin
      automatic int word = fm_tag[CPN_PT_WORD_LSB+:13];
      automatic bit second = fm_tag[CPN_PT_SECOND];
      if (fm_tag[CPN_PT_DEST_LSB+:2] != (is_transpose(fill_pass.kind) ? CPN_DEST_STAGE :
                                         CPN_DEST_FILL) ||
          fm_tag[CPN_PT_STEP_LSB+:5] != (is_transpose(fill_pass.kind) ? CPN_STEP_STAGING :
                                         CPN_STEP_FILL))
        fail($sformatf("fill multiply tag %h", fm_tag));
      for (int j = 0; j < 16; j++) begin
        automatic int p = 2 * word + 16 * second + j;
        if (fill_a[j*W+:W] != source_value(p))
          fail($sformatf("fill multiply position %0d: wrong element", p));
        if (fill_b[j*W+:W] != factor_value(p))
          fail($sformatf("fill multiply position %0d: wrong factor", p));
        fill_count[p]++;
      end
    end
  end

  // TRANSPOSED DRAIN TAP
  // Every run of 32 tbuf entries of a transposed tile passes the tap exactly once.
  int tap_entries[int];

  always @(posedge clk) begin
    if (rst_n && wr_tap_valid) begin
      if (wr_tap_xpose != wr_cmd_xpose) fail("drain tap transpose flag wrong");
      if (wr_tap_xpose) tap_entries[wr_tap_first]++;
    end
  end

  // DONE COUNTS
  int rd_done_count = 0;
  int wr_done_count = 0;

  always @(posedge clk) begin
    if (rst_n && rd_done_valid) begin
      rd_done_count++;
      if (rd_done_err) fail("read chunk reported an error");
    end
    if (rst_n && wr_done_valid) begin
      wr_done_count++;
      if (wr_done_err) fail("write chunk reported an error");
    end
  end

  // COMMAND DRIVERS
  task automatic rd_command(int kind, int tile, int chunk);
    @(negedge clk);
    rd_cmd_valid = 1'b1;
    rd_cmd_kind  = kind[2:0];
    rd_cmd_tile  = tile[15:0];
    rd_cmd_chunk = chunk[3:0];
    do @(posedge clk); while (!rd_cmd_ready);
    rd_cmd_valid <= 1'b0;
  endtask

  task automatic wr_command(int tile, int chunk, bit multiply);
    @(negedge clk);
    wr_cmd_valid    = 1'b1;
    wr_cmd_tile     = tile[15:0];
    wr_cmd_chunk    = chunk[3:0];
    wr_cmd_multiply = multiply;
    do @(posedge clk); while (!wr_cmd_ready);
    wr_cmd_valid <= 1'b0;
  endtask

  task automatic wait_idle(int rd_target, int wr_target);
    while (rd_done_count < rd_target || wr_done_count < wr_target || !rd_idle || !wr_idle ||
           !mem0_empty || !mem1_empty)
      @(posedge clk);
    repeat (4) @(posedge clk);
  endtask

  // ONE PASS

  // Elements of a tile as (row, column) of the matrix the pass reads.
  task automatic tile_elements(pass_t pass, int tile, ref longint unsigned rows[$],
                               ref longint unsigned columns[$]);
    longint unsigned width = longint'(1) << pass.log_cols;
    rows.delete();
    columns.delete();
    if (is_transpose(pass.kind)) begin
      longint unsigned grid = width / 128;
      for (int r = 0; r < 128; r++)
      for (int c = 0; c < 128; c++) begin
        rows.push_back((tile / grid) * 128 + r);
        columns.push_back((tile % grid) * 128 + c);
      end
    end else begin
      for (longint e = longint'(tile) * TILE; e < longint'(tile + 1) * TILE; e++) begin
        rows.push_back(e / width);
        columns.push_back(e % width);
      end
    end
  endtask

  task automatic run_tile(pass_t pass, int tile);
    longint unsigned rows[$];
    longint unsigned columns[$];
    bit transpose = is_transpose(pass.kind);
    int chunks = (transpose || pass.log_cols >= 11) ? 8 : 16;
    int fill_kind = transpose ? int'(CPN_RDK_STAGE) : 0;
    int rd_target;
    int wr_target;
    string label = $sformatf("%s tile %0d", pass.name, tile);

    tile_elements(pass, tile, rows, columns);

    // Reads: source elements, then their fill factors.
    foreach (rows[k]) begin
      expect_element(pass.src + 32 * place(rows[k], columns[k], pass.log_cols, pass.log_rows,
                                          pass.src_tiled ? CPN_DST_TILED : CPN_DST_LINEAR));
      if (pass.fill_mult == CPN_MULT_COSET)
        expect_element(CST + 32 * (rows[k] * (longint'(1) << pass.log_cols) + columns[k]));
      if (pass.fill_mult == CPN_MULT_STEP2)
        expect_element(TWD + CPN_STEP2_OFFSET +
                       32 * tiled(rows[k], columns[k], longint'(1) << pass.log_cols));
    end
    rd_target = rd_done_count + chunks;
    fill_pass = pass;
    fill_rows = rows;
    fill_columns = columns;
    for (int c = 0; c < chunks; c++) rd_command(fill_kind, tile, c);
    wait_idle(rd_target, wr_done_count);
    compare({label, " reads"});
    begin
      int unfilled = 0;
      for (int p = 0; p < TILE; p++) if (!fill_count.exists(p) || fill_count[p] != 1) unfilled++;
      if (unfilled != 0) fail($sformatf("%s: %0d positions not filled exactly once", label, unfilled));
    end
    fill_rows.delete();
    fill_columns.delete();
    fill_count.delete();

    // Writes: destination elements, and the drain factors of the destination element.
    foreach (rows[k]) begin
      longint unsigned dest;
      if (transpose)
        dest = place(columns[k], rows[k], pass.log_rows, pass.log_cols, pass.dst_mode);
      else dest = place(rows[k], columns[k], pass.log_cols, pass.log_rows, pass.dst_mode);
      expect_element(pass.dst + 32 * dest);
      if (pass.drain_mult)
        expect_element(CST + 32 * place(
                       transpose ? columns[k] : rows[k], transpose ? rows[k] : columns[k],
                       transpose ? pass.log_rows : pass.log_cols, pass.log_rows,
                       (pass.dst_mode == CPN_DST_BITREV_ROWS) ? CPN_DST_BITREV_ROWS :
                       CPN_DST_LINEAR));
    end
    rd_target = rd_done_count + (pass.drain_mult ? chunks : 0);
    wr_target = wr_done_count + chunks;
    fork
      for (int c = 0; c < chunks; c++) if (pass.drain_mult) rd_command(2, tile, c);
      for (int c = 0; c < chunks; c++) wr_command(tile, c, pass.drain_mult && !transpose);
    join
    wait_idle(rd_target, wr_target);
    compare({label, " writes"});
    if (transpose) begin
      int wrong = 0;
      for (int e = 0; e < TILE; e += 32) if (!tap_entries.exists(e) || tap_entries[e] != 1) wrong++;
      if (wrong != 0 || tap_entries.size() != TILE / 32)
        fail($sformatf("%s: %0d tbuf entry runs missing from the drain tap", label, wrong));
    end
    tap_entries.delete();
  endtask

  task automatic run_pass(pass_t pass, bit every_tile);
    int tiles = 1 << (pass.log_cols + pass.log_rows - 14);
    @(negedge clk);
    pass_kind       = pass.kind[3:0];
    pass_src        = pass.src[47:0];
    pass_dst        = pass.dst[47:0];
    pass_log_cols   = pass.log_cols[4:0];
    pass_log_rows   = pass.log_rows[4:0];
    pass_src_tiled  = pass.src_tiled;
    pass_dst_mode   = pass.dst_mode[1:0];
    pass_fill_mult  = pass.fill_mult[1:0];
    pass_drain_mult = pass.drain_mult;
    wr_cmd_xpose    = is_transpose(pass.kind);
    for (int t = 0; t < tiles; t++) if (every_tile || t == 0 || t == tiles - 1) run_tile(pass, t);
  endtask

  // JOBS
  // Natural output: T0 to DST, S1 to SCR, S2 to DST, S3 to SCR, T3 to DST. Bit-reversed
  // output: T0 to SCR, S1 to DST, S2 to SCR, S3 to DST in bit-reversed rows.
  task automatic run_job(int log_n, bit reversed, bit inverse);
    int log_n1 = (log_n + 1) / 2;
    int log_n2 = log_n / 2;
    longint unsigned first = reversed ? SCR : DST;
    longint unsigned second = reversed ? DST : SCR;
    bit every_tile = log_n == 15;
    pass_t pass;
    $display("job: log n %0d, %s output, %s coset", log_n, reversed ? "bit-reversed" : "natural",
             inverse ? "inverse" : "forward");

    pass = '{"T0", CPN_PASS_T0, SRC, first, log_n1, log_n2, 1'b0, CPN_DST_TILED,
             inverse ? CPN_MULT_NINV : CPN_MULT_COSET, 1'b0};
    run_pass(pass, every_tile);
    pass = '{"S1", CPN_PASS_S1, first, second, log_n2, log_n1, 1'b1, CPN_DST_TILED,
             CPN_MULT_NONE, 1'b0};
    run_pass(pass, every_tile);
    pass = '{"S2", CPN_PASS_S2, second, first, log_n2, log_n1, 1'b1, CPN_DST_TILED,
             CPN_MULT_STEP2, 1'b0};
    run_pass(pass, every_tile);
    pass = '{"S3", CPN_PASS_S3, first, second, log_n1, log_n2, 1'b1,
             reversed ? CPN_DST_BITREV_ROWS : CPN_DST_TILED, CPN_MULT_NONE,
             reversed & inverse};
    run_pass(pass, every_tile);
    if (!reversed) begin
      pass = '{"T3", CPN_PASS_T3, second, first, log_n1, log_n2, 1'b1, CPN_DST_LINEAR,
               CPN_MULT_NONE, inverse};
      run_pass(pass, every_tile);
    end
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > WATCHDOG) begin
      $error("watchdog: %0d cycles", cycle);
      $finish;
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    foreach (SIZES[i])
    for (int reversed = 0; reversed < 2; reversed++)
    for (int inverse = 0; inverse < 2; inverse++) run_job(SIZES[i], reversed[0], inverse[0]);
    if (errors == 0) $display("PASS: %0d bursts checked", bursts);
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

endmodule
