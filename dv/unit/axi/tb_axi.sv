module tb_axi;

  import tb_axi_pkg::*;

  `include "cpn_defs.vh"

  localparam int W = 256;
  localparam int TILE = 16384;
  // The longest seed passes in about 180,000 cycles. A hung mutant runs to the
  // watchdog, so it is kept near five times that.
  localparam longint WATCHDOG = 1_000_000;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // JOB GEOMETRY
  logic            cfg_valid = 1'b1;
  logic [     4:0] cfg_log_n = 5'd5;
  logic [    31:0] cfg_batch = 32'd1;
  logic            cfg_dir = 1'b0;
  logic            cfg_coset = 1'b0;
  logic            cfg_order = 1'b0;
  logic [    47:0] cfg_src = '0;
  logic [    47:0] cfg_twd = '0;
  logic [    47:0] cfg_cst = '0;
  logic [    47:0] cfg_dst = '0;
  logic [   W-1:0] cfg_ninv = '0;

  // PASS CONFIGURATION OF AN ON-CHIP JOB
  wire  [     3:0] pass_kind = CPN_PASS_NTT;
  wire  [    47:0] pass_src = cfg_src;
  wire  [    47:0] pass_dst = cfg_dst;
  wire  [     4:0] pass_log_cols = cfg_log_n;
  wire  [     4:0] pass_log_rows = 5'd0;
  wire             pass_src_tiled = 1'b0;
  wire  [     1:0] pass_dst_mode = CPN_DST_LINEAR;
  wire  [     1:0] pass_fill_mult = cfg_dir ? CPN_MULT_NINV :
      (cfg_coset ? CPN_MULT_COSET : CPN_MULT_NONE);
  wire             pass_drain_mult = cfg_dir & cfg_coset;

  // READ ENGINE INPUTS
  logic            rd_cmd_valid = 1'b0;
  logic [     2:0] rd_cmd_kind = '0;
  logic [    15:0] rd_cmd_tile = '0;
  logic [     3:0] rd_cmd_chunk = '0;
  logic            rd_cmd_half = 1'b0;
  logic [     1:0] rd_cmd_slot = '0;
  logic            df_req_valid = 1'b0;
  logic [    47:0] df_req_addr = '0;
  logic            sw_ready;
  wire             fm_grant;
  logic            tw_ready;

  // WRITE ENGINE INPUTS
  logic            wr_cmd_valid = 1'b0;
  logic [    15:0] wr_cmd_tile = '0;
  logic [     3:0] wr_cmd_chunk = '0;
  logic            wr_cmd_half = 1'b0;
  logic [     1:0] wr_cmd_slot = '0;
  logic            wr_cmd_multiply = 1'b0;
  wire             wr_cmd_xpose = 1'b0;
  wire             xr_ready = 1'b0;
  wire             xr_rvalid = 1'b0;
  wire  [    15:0] xr_rtag = '0;
  logic            sr_ready;
  logic            sr_rvalid;
  logic [    15:0] sr_rtag;
  logic [64*W-1:0] sr_data;
  wire             dm_grant;
  logic            pe_valid;
  logic [    47:0] pe_tag;
  logic [16*W-1:0] pe_x;
  logic            cw_req_valid = 1'b0;
  logic [    47:0] cw_req_addr = '0;
  logic [   511:0] cw_req_data = '0;

  `include "tb_rd_wr.svh"

  // GEOMETRY HELPERS
  function automatic int n_points();
    return 1 << cfg_log_n;
  endfunction

  function automatic int live_count(int tile);
    longint total = longint'(cfg_batch) << cfg_log_n;
    longint left = total - longint'(tile) * TILE;
    if (left <= 0) return 0;
    return (left > TILE) ? TILE : int'(left);
  endfunction

  function automatic int bitrev(int value, int bits);
    int result = 0;
    for (int k = 0; k < bits; k++) if (value & (1 << k)) result |= 1 << (bits - 1 - k);
    return result;
  endfunction

  // Expected tile position of output o under the configured order.
  function automatic int drain_position(int o);
    int n = n_points();
    if (cfg_order) return o;
    return (o / n) * n + bitrev(o % n, int'(cfg_log_n));
  endfunction

  // CHUNK NUMBERING
  // Chunk bits of a tile position, MSB first, as the numbering defines them per row size.
  // Fill and drain chunks differ only in one low bit, for rows of 2^14 and 2^12.
  function automatic int chunk_of(int p, bit drain);
    case (cfg_log_n)
      14: return (p >> (drain ? 6 : 5)) & 7;
      13: return (((p >> 13) & 1) << 2) | ((p >> 6) & 3);
      12: return (((p >> 12) & 3) << 1) | ((p >> (drain ? 6 : 7)) & 1);
      11: return (p >> 11) & 7;
      default: return (p >> 10) & 15;
    endcase
  endfunction

  function automatic int fill_chunk_of(int p);
    return chunk_of(p, 1'b0);
  endfunction

  function automatic int drain_chunk_of(int p);
    return chunk_of(p, 1'b1);
  endfunction

  function automatic int table_chunk_of(int entry);
    int c = 0;
    while ((256 << c) <= entry) c++;
    return c;
  endfunction

  function automatic int chunk_count();
    return (cfg_log_n >= 11) ? 8 : 16;
  endfunction

  // Live fill chunks are a prefix, in units of 2,048 or 1,024 positions.
  function automatic int fill_chunks(int tile);
    int unit = (cfg_log_n >= 11) ? 2048 : 1024;
    return (live_count(tile) + unit - 1) / unit;
  endfunction

  // Live drain chunks in issue order.
  typedef int chunk_list_t[$];
  function automatic chunk_list_t drain_chunks(int tile);
    chunk_list_t list;
    bit live[16];
    int order14[8] = '{0, 4, 1, 5, 2, 6, 3, 7};
    for (int p = 0; p < live_count(tile); p++) live[drain_chunk_of(p)] = 1;
    for (int k = 0; k < chunk_count(); k++) begin
      int c = (cfg_log_n == 14) ? order14[k] : k;
      if (live[c]) list.push_back(c);
    end
    return list;
  endfunction

  function automatic chunk_list_t slice(chunk_list_t list, int first, int last);
    chunk_list_t part;
    for (int k = first; k <= last && k < list.size(); k++) part.push_back(list[k]);
    return part;
  endfunction

  // BURST SHAPE CHECKS
  // Every data burst stays inside one run of 32 elements of a requested chunk.
  bit fill_allowed[16];
  int fill_check_tile = -1;
  bit drain_allowed[16];
  int drain_check_tile = -1;

  task automatic check_read_burst(longint unsigned addr, int len);
    longint unsigned last = addr + 64 * (len + 1) - 1;
    if (addr >= cfg_src && addr < cfg_src + 32 * ((longint'(cfg_batch) << cfg_log_n) + 64)) begin
      longint e = (addr - cfg_src) / 32;
      int p = int'(e % TILE);
      if (e / 32 != (last - cfg_src) / 1024)
        fail($sformatf("fill read at element %0d leaves its 32-element run", e));
      if (e / TILE != fill_check_tile || !fill_allowed[fill_chunk_of(p)])
        fail($sformatf("fill read at element %0d outside the requested chunks", e));
    end else if (addr >= cfg_twd && addr < cfg_twd + 32 * 16384) begin
      longint e = (addr - cfg_twd) / 32;
      if (table_chunk_of(
              int'(e)
          ) != table_chunk_of(
              int'((last - cfg_twd) / 32)
          ) || e / 32 != (last - cfg_twd) / 1024)
        fail($sformatf("table read at entry %0d crosses a chunk or block", e));
    end
  endtask

  task automatic check_write_burst(longint unsigned addr, int len);
    longint unsigned last = addr + 64 * (len + 1) - 1;
    if (addr >= cfg_dst && addr < cfg_dst + 32 * ((longint'(cfg_batch) << cfg_log_n) + 64)) begin
      longint e = (addr - cfg_dst) / 32;
      int o = int'(e % TILE);
      if (e / 32 != (last - cfg_dst) / 1024)
        fail($sformatf("drain write at element %0d leaves its 32-element run", e));
      if (e / TILE != drain_check_tile || !drain_allowed[drain_chunk_of(drain_position(o))])
        fail($sformatf("drain write at element %0d outside the requested chunks", e));
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (m0_arvalid && m0_arready) check_read_burst(m0_araddr, m0_arlen);
      if (m1_arvalid && m1_arready) check_read_burst(m1_araddr, m1_arlen);
      if (m0_awvalid && m0_awready) check_write_burst(m0_awaddr, m0_awlen);
      if (m1_awvalid && m1_awready) check_write_burst(m1_awaddr, m1_awlen);
    end
  end

  // COEFFICIENT BUFFER MODEL
  bit [W-1:0] cbuf[2][TILE];
  int fill_tile[2];
  int fill_count[2][TILE];
  bit fill_bad[2][16];

  always @(posedge clk) begin
    if (!rst_n) sw_ready <= 1'b0;
    else sw_ready <= ($urandom_range(99) < 85);
  end

  always @(posedge clk) begin
    if (rst_n && sw_valid && sw_ready) begin
      automatic int h = sw_half;
      if (sw_step != CPN_STEP_FILL || sw_wmask != 16'hFFFF || sw_word[3:0] != 0)
        fail($sformatf("stream write fields: step %0d mask %h word %0d", sw_step, sw_wmask, sw_word
             ));
      if (cfg_dir || cfg_coset) fail($sformatf("stream write in a multiply mode"));
      for (int i = 0; i < 32; i++) begin
        automatic int p = 2 * sw_word + i;
        automatic
        bit [W-1:0]
        expect_value = element(
            cfg_src + 32 * (longint'(fill_tile[h]) * TILE + p)
        );
        automatic bit [W-1:0] got = sw_data[i*W+:W];
        if (got != expect_value) begin
          if (got != '0)
            fail($sformatf("fill half %0d position %0d: wrong element", h, p));
          fill_bad[h][fill_chunk_of(p)] = 1;
        end
        fill_count[h][p]++;
      end
    end
  end

  // STREAM READS
  typedef struct {
    longint t;
    bit [15:0] tag;
    bit [12:0] word;
    bit [3:0] shift;
    bit [31:0] mask;
    bit half;
  } gather_t;
  gather_t gq[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      sr_ready  <= 1'b0;
      sr_rvalid <= 1'b0;
      sr_rtag   <= '0;
    end else begin
      sr_ready <= ($urandom_range(99) < 80);
      if (sr_valid && sr_ready) begin
        if (sr_step != 5'd13) fail($sformatf("gather step %0d", sr_step));
        if (((sr_word >> sr_shift) & 13'h1F) != 0)
          fail($sformatf("gather base has varying bits set"));
        gq.push_back('{cycle + CPN_CB_SR_LAT - 1, sr_tag, sr_word, sr_shift, sr_mask, sr_half});
      end
      sr_rvalid <= 1'b0;
      if (gq.size() != 0 && gq[0].t <= cycle) begin
        sr_rvalid <= 1'b1;
        sr_rtag   <= gq[0].tag;
        // Masked words come back as zero, as from the buffer.
        for (int k = 0; k < 32; k++)
        for (int e = 0; e < 2; e++)
        sr_data[(2*k+e)*W+:W] <= gq[0].mask[k] ?
            cbuf[gq[0].half][2*(gq[0].word|(k<<gq[0].shift))+e] : '0;
        void'(gq.pop_front());
      end
    end
  end

  // TWIDDLE BUFFER MODEL
  int tw_seen  [8192];
  bit table_bad[   8];

  always @(posedge clk) begin
    if (!rst_n) tw_ready <= 1'b0;
    else tw_ready <= ($urandom_range(99) < 85);
  end

  always @(posedge clk) begin
    if (rst_n && tw_valid && tw_ready) begin
      automatic bit [2*W-1:0] expect_value;
      if (tw_entry[0]) fail($sformatf("odd table entry %0d", tw_entry));
      expect_value = {element(cfg_twd + 32 * (tw_entry + 1)), element(cfg_twd + 32 * tw_entry)};
      if (tw_poison) begin
        if (tw_data != '0)
          fail($sformatf("poisoned table beat %0d not the one sent", tw_entry));
        table_bad[table_chunk_of(tw_entry)] = 1;
      end else if (tw_data != expect_value) begin
        fail($sformatf("table entry %0d wrong", tw_entry));
      end
      tw_seen[tw_entry]++;
    end
  end

  // LANES
  typedef struct {
    longint t;
    bit [47:0] tag;
    bit [16*W-1:0] x;
  } product_t;
  product_t pq[$];
  logic pe_enable;
  logic pe_pick_drain;

  assign fm_grant = fm_req & pe_enable & (~dm_req | ~pe_pick_drain);
  assign dm_grant = dm_req & pe_enable & (~fm_req | pe_pick_drain);

  always @(posedge clk) begin
    if (!rst_n) begin
      pe_enable <= 1'b0;
      pe_pick_drain <= 1'b0;
      pe_valid <= 1'b0;
      pe_tag <= '0;
    end else begin
      pe_enable <= ($urandom_range(99) < 75);
      pe_pick_drain <= $urandom_range(1);
      if (dm_req && dm_grant) begin
        automatic bit [16*W-1:0] sum;
        if (dm_tag[1:0] != CPN_DEST_DRAIN || dm_lane_en != 16'hFFFF)
          fail($sformatf("drain multiply tag"));
        for (int j = 0; j < 16; j++) sum[j*W+:W] = drain_a[j*W+:W] + drain_b[j*W+:W];
        pq.push_back('{cycle + CPN_PE_LAT - 1, dm_tag, sum});
      end else if (fm_req && fm_grant) begin
        check_fill_multiply();
        pq.push_back('{cycle + CPN_PE_LAT - 1, fm_tag, ~fill_a});
      end
      pe_valid <= 1'b0;
      if (pq.size() != 0 && pq[0].t <= cycle) begin
        pe_valid <= 1'b1;
        pe_tag <= pq[0].tag;
        pe_x <= pq[0].x;
        void'(pq.pop_front());
      end
    end
  end

  task automatic check_fill_multiply();
    int h = fm_tag[CPN_PT_HALF];
    int second = fm_tag[CPN_PT_SECOND];
    int word = fm_tag[CPN_PT_WORD_LSB+:13];
    if (fm_tag[1:0] != CPN_DEST_FILL || fm_tag[CPN_PT_STEP_LSB+:5] != CPN_STEP_FILL ||
        fm_tag[CPN_PT_SLOT_LSB+:2] != h[1:0] || fm_lane_en != 16'hFFFF || word[3:0] != 0)
      fail($sformatf("fill multiply tag %h", fm_tag));
    if (!cfg_dir && !cfg_coset) fail($sformatf("fill multiply in a plain job"));
    for (int j = 0; j < 16; j++) begin
      int p = 2 * word + 16 * second + j;
      bit [W-1:0] expect_a = element(cfg_src + 32 * (longint'(fill_tile[h]) * TILE + p));
      bit [W-1:0] expect_b = cfg_dir ? cfg_ninv : element(cfg_cst + 32 * (p % n_points()));
      if (fill_a[j*W+:W] != expect_a) begin
        if (fill_a[j*W+:W] != '0)
          fail($sformatf("fill multiply position %0d: wrong element", p));
        fill_bad[h][fill_chunk_of(p)] = 1;
      end
      if (fill_b[j*W+:W] != expect_b) begin
        if (cfg_dir || fill_b[j*W+:W] != '0)
          fail($sformatf("fill multiply position %0d: wrong factor", p));
        fill_bad[h][fill_chunk_of(p)] = 1;
      end
      fill_count[h][p]++;
    end
  endtask

  // DRAIN FACTORS AND TAPS
  bit [2*W-1:0] fct_expect[$];
  int taps_expect[$];  // first output of each burst, in gather order
  int tap_tile;
  int tap_half;

  always @(posedge clk) begin
    if (rst_n && fct_valid && fct_ready) begin
      if (fct_expect.size() == 0) fail($sformatf("drain factor beat not expected"));
      else if (fct_data != fct_expect.pop_front()) fail($sformatf("drain factor beat wrong"));
    end
    if (rst_n && wr_tap_valid) begin
      if (taps_expect.size() == 0) begin
        fail($sformatf("drain tap not expected"));
      end else begin
        automatic int o0 = taps_expect.pop_front();
        if (wr_tap_slot != tap_half[1:0] || wr_tap_emask != '1 ||
            wr_tap_first != {31'd0, (o0 % n_points()) == 0})
          fail($sformatf("drain tap fields at output %0d", o0));
        for (int t = 0; t < 32; t++)
        if (wr_tap_data[t*W+:W] != cbuf[tap_half][drain_position(o0+t)])
          fail($sformatf("drain tap output %0d wrong", o0 + t));
      end
    end
  end

  // DESCRIPTOR FETCH CHECK
  longint unsigned df_expect[$];
  int df_beat = 0;

  always @(posedge clk) begin
    if (rst_n && df_rsp_valid) begin
      if (df_expect.size() == 0) begin
        fail($sformatf("descriptor beat not expected"));
      end else begin
        automatic bit [511:0] line = read_line((df_expect[0] >> 6) + df_beat);
        if (df_rsp_data != (df_rsp_err ? '0 : line))
          fail($sformatf(
               "descriptor beat %0d wrong at %h: %h", df_beat, df_expect[0], df_rsp_data[63:0]));
        if (df_rsp_last != (df_beat == 1)) fail($sformatf("descriptor last on beat %0d", df_beat));
        df_beat = df_rsp_last ? 0 : df_beat + 1;
        if (df_rsp_last) void'(df_expect.pop_front());
      end
    end
  end

  // DONE COLLECTION
  typedef struct {
    int kind;
    int tile;
    int chunk;
    int slot;
    bit err;
  } done_t;
  done_t rd_dones[$];
  done_t wr_dones[$];
  int cw_responses = 0;
  bit cw_last_err;
  int rd_err_dones = 0;
  int wr_err_dones = 0;
  int reissues = 0;

  always @(posedge clk) begin
    if (rst_n && rd_done_valid && rd_done_err) rd_err_dones++;
    if (rst_n && wr_done_valid && wr_done_err) wr_err_dones++;
    if (rst_n && rd_done_valid)
      rd_dones.push_back('{rd_done_kind, rd_done_tile, rd_done_chunk, rd_done_slot, rd_done_err});
    if (rst_n && wr_done_valid)
      wr_dones.push_back('{0, wr_done_tile, wr_done_chunk, wr_done_slot, wr_done_err});
    if (rst_n && cw_rsp_valid) begin
      cw_responses++;
      cw_last_err = cw_rsp_err;
    end
  end

  // CHUNK COMPLETE AT ITS DONE
  // A done must find every element of its own chunk in place, so a mis-shaped chunk shows
  // even when all chunks of a phase are requested together.
  always @(posedge clk) begin
    if (rst_n && rd_done_valid && rd_done_kind == 3'd0) begin
      automatic int h = rd_done_slot[0];
      for (int p = 0; p < live_count(fill_tile[h]); p++)
      if (fill_chunk_of(p) == rd_done_chunk && fill_count[h][p] != 1)
        fail($sformatf("fill chunk %0d done before position %0d", rd_done_chunk, p));
    end
    if (rst_n && rd_done_valid && rd_done_kind == 3'd1) begin
      for (int e = 0; e < 8192; e += 2)
      if (table_chunk_of(e) == rd_done_chunk && e < n_points() / 2 && tw_seen[e] != 1)
        fail($sformatf("table chunk %0d done before entry %0d", rd_done_chunk, e));
    end
    if (rst_n && wr_done_valid && !wr_done_err) begin
      for (int o = 0; o < live_count(tap_tile); o++)
      if (drain_chunk_of(
              drain_position(o)
          ) == wr_done_chunk && element(
              cfg_dst + 32 * (longint'(tap_tile) * TILE + o)
          ) != drained(
              tap_tile, o, wr_cmd_multiply
          ))
        fail($sformatf("drain chunk %0d done before output %0d", wr_done_chunk, o));
    end
  end

  // COMMAND DRIVERS
  task automatic rd_command(int kind, int tile, int chunk, int half);
    @(negedge clk);
    rd_cmd_valid = 1'b1;
    rd_cmd_kind  = kind[2:0];
    rd_cmd_tile  = tile[15:0];
    rd_cmd_chunk = chunk[3:0];
    rd_cmd_half  = half[0];
    rd_cmd_slot  = half[1:0];
    do @(posedge clk); while (!rd_cmd_ready);
    rd_cmd_valid <= 1'b0;
  endtask

  task automatic wr_command(int tile, int chunk, int half, bit multiply);
    @(negedge clk);
    wr_cmd_valid = 1'b1;
    wr_cmd_tile = tile[15:0];
    wr_cmd_chunk = chunk[3:0];
    wr_cmd_half = half[0];
    wr_cmd_slot = half[1:0];
    wr_cmd_multiply = multiply;
    do @(posedge clk); while (!wr_cmd_ready);
    wr_cmd_valid <= 1'b0;
  endtask

  task automatic wait_rd_dones(int count);
    while (rd_dones.size() < count) @(posedge clk);
  endtask

  task automatic wait_wr_dones(int count);
    while (wr_dones.size() < count) @(posedge clk);
  endtask

  // PHASES
  task automatic phase_table();
    int n = (cfg_log_n > 14) ? TILE : n_points();
    int chunks = (cfg_log_n <= 9) ? 1 : cfg_log_n - 8;
    foreach (tw_seen[e]) tw_seen[e] = 0;
    foreach (table_bad[c]) table_bad[c] = 0;
    for (int c = 0; c < chunks; c++) rd_command(1, 0, c, 0);
    wait_rd_dones(chunks);
    for (int c = 0; c < chunks; c++) begin
      done_t d = rd_dones.pop_front();
      if (d.kind != 1 || d.tile != 0 || d.chunk != c) fail($sformatf("table done out of order"));
      if (d.err != table_bad[c]) fail($sformatf("table chunk %0d error flag %0d", c, d.err));
    end
    for (int e = 0; e < 8192; e += 2)
      if (tw_seen[e] != ((e < n / 2) ? 1 : 0))
        fail($sformatf("table entry %0d written %0d times", e, tw_seen[e]));
    $display("table: %0d chunks for %0d entries", chunks, n / 2);
  endtask

  task automatic phase_descriptor(int count);
    for (int k = 0; k < count; k++) begin
      longint unsigned addr = 48'h5000_0000 + 64 * $urandom_range(4095);
      if (k == 0) addr = 48'h5000_0FC0;  // crosses a 4 KB line
      df_expect.push_back(addr);
      @(negedge clk);
      df_req_valid = 1'b1;
      df_req_addr  = addr;
      do @(posedge clk); while (!df_req_ready);
      df_req_valid <= 1'b0;
    end
    while (df_expect.size() != 0) @(posedge clk);
  endtask

  task automatic phase_fill(int tile);
    int h = tile & 1;
    int live = live_count(tile);
    int chunks = fill_chunks(tile);
    fill_tile[h] = tile;
    for (int p = 0; p < TILE; p++) fill_count[h][p] = 0;
    for (int c = 0; c < 16; c++) fill_bad[h][c] = 0;
    for (int c = 0; c < 16; c++) fill_allowed[c] = c < chunks;
    fill_check_tile = tile;
    for (int c = 0; c < chunks; c++) rd_command(0, tile, c, h);
    wait_rd_dones(chunks);
    for (int c = 0; c < chunks; c++) begin
      done_t d = rd_dones.pop_front();
      if (d.kind != 0 || d.tile != tile || d.chunk != c || d.slot != h)
        fail($sformatf("fill done fields: kind %0d tile %0d chunk %0d", d.kind, d.tile, d.chunk));
      if (d.err != fill_bad[h][c]) fail($sformatf("fill chunk %0d error flag %0d", c, d.err));
    end
    for (int p = 0; p < TILE; p++)
      if (fill_count[h][p] != ((p < live) ? 1 : 0))
        fail($sformatf("tile %0d position %0d filled %0d times", tile, p, fill_count[h][p]));
    fill_check_tile = -1;
    $display("fill: tile %0d, %0d chunks, %0d live positions, dir %0d coset %0d", tile, chunks,
             live, cfg_dir, cfg_coset);
  endtask

  function automatic bit [W-1:0] drained(int tile, int o, bit multiply);
    bit [W-1:0] value = cbuf[tile&1][drain_position(o)];
    if (multiply) value = value + element(cfg_cst + 32 * (o % n_points()));
    return value;
  endfunction

  // Bursts of a drain chunk: its live outputs in increasing order, 32 consecutive a burst.
  typedef int burst_list_t[$];
  function automatic burst_list_t drain_bursts(int tile, int chunk);
    burst_list_t outputs;
    burst_list_t bursts;
    for (int o = 0; o < live_count(tile); o++)
    if (drain_chunk_of(drain_position(o)) == chunk) outputs.push_back(o);
    if (outputs.size() % 32 != 0) fail($sformatf("drain chunk %0d is not whole runs", chunk));
    for (int k = 0; k < outputs.size(); k++)
    if (outputs[k] != outputs[k-k%32] + k % 32 || outputs[k-k%32] % 32 != 0)
      fail($sformatf("drain chunk %0d output %0d breaks a run", chunk, outputs[k]));
    for (int k = 0; k < outputs.size(); k += 32) bursts.push_back(outputs[k]);
    return bursts;
  endfunction

  // The tile's reissues are counted against retry_limit, none when it is below zero. A
  // drain whose errors pass it fails its last chunks, so only a drain of one chunk may
  // pass it.
  task automatic phase_drain(int tile, chunk_list_t chunks, bit multiply, int retry_limit);
    int h = tile & 1;
    int n = n_points();
    longint start = cycle;
    burst_list_t bursts[16];
    int tile_errors;
    repeat (8) @(posedge clk);
    b_err_count.delete();
    wr_retry_limit = retry_limit;
    foreach (wr_reports[s]) wr_reports[s] = 0;
    tap_tile = tile;
    tap_half = h;
    for (int p = 0; p < TILE; p++) cbuf[h][p] = {mix(p), mix(p + 1), mix(cycle), mix(tile)};
    for (int c = 0; c < 16; c++) drain_allowed[c] = 0;
    foreach (chunks[k]) begin
      int c = chunks[k];
      burst_list_t starts = drain_bursts(tile, c);
      drain_allowed[c] = 1;
      bursts[c] = starts;
      foreach (starts[b]) begin
        int o0 = starts[b];
        taps_expect.push_back(o0);
        if (multiply)
          for (int k = 0; k < 16; k++)
          fct_expect.push_back({
                               element(cfg_cst + 32 * ((o0 + 2 * k + 1) % n)),
                               element(cfg_cst + 32 * ((o0 + 2 * k) % n))
                               });
      end
    end
    drain_check_tile = tile;
    fork
      foreach (chunks[k]) wr_command(tile, chunks[k], h, multiply);
      if (multiply) foreach (chunks[k]) rd_command(2, tile, chunks[k], h);
    join
    wait_wr_dones(chunks.size());
    if (multiply) wait_rd_dones(chunks.size());
    tile_errors = 0;
    foreach (b_err_count[a]) tile_errors += b_err_count[a];
    if (retry_limit >= 0 && tile_errors > retry_limit && chunks.size() > 1)
      fail($sformatf("%0d write errors over the limit of %0d in a drain of several chunks", tile_errors,
                     retry_limit));
    foreach (chunks[k]) begin
      int c = chunks[k];
      burst_list_t starts = bursts[c];
      done_t d = wr_dones.pop_front();
      bit expect_err = retry_limit >= 0 && tile_errors > retry_limit;
      if (d.tile != tile || d.chunk != c || d.slot != h) fail($sformatf("drain done fields"));
      if (d.err != expect_err) fail($sformatf("drain chunk %0d error flag %0d", c, d.err));
      if (multiply) begin
        done_t f = rd_dones.pop_front();
        if (f.kind != 2 || f.chunk != c || f.err) fail($sformatf("drain factor chunk %0d done", c));
      end
      if (!d.err)
        foreach (starts[b])
        for (int o = starts[b]; o < starts[b] + 32; o++)
        if (element(cfg_dst + 32 * (longint'(tile) * TILE + o)) != drained(tile, o, multiply))
          fail($sformatf("destination output %0d of tile %0d wrong", o, tile));
    end
    if (taps_expect.size() != 0 || fct_expect.size() != 0)
      fail($sformatf("drain taps or factors left over"));
    drain_check_tile = -1;
    $display("drain: tile %0d, %0d chunks from %0d, order %0d multiply %0d, %0d cycles", tile,
             chunks.size(), chunks[0], cfg_order, multiply, cycle - start);
  endtask

  task automatic phase_record(bit expect_err);
    bit [511:0] data = {16{$urandom}};
    int responses = cw_responses;
    record_addr = 48'h6000_0000 + 64 * $urandom_range(1000);
    @(negedge clk);
    cw_req_valid = 1'b1;
    cw_req_addr  = record_addr;
    cw_req_data  = data;
    do @(posedge clk); while (!cw_req_ready);
    cw_req_valid <= 1'b0;
    while (cw_responses == responses) @(posedge clk);
    if (cw_last_err != expect_err) fail($sformatf("record response error %0d", cw_last_err));
    if (!expect_err && read_line(record_addr >> 6) != data) fail($sformatf("record not in memory"));
  endtask

  // JOB
  task automatic run_job(int log_n);
    int tiles;
    int rows;
    chunk_list_t list;
    // The job constants change only while the job is not valid, as they do at the top level.
    cfg_valid <= 1'b0;
    @(posedge clk);
    cfg_log_n = 5'(log_n);
    rows = TILE >> cfg_log_n;
    tiles = $urandom_range(2, 1);
    cfg_batch = (tiles == 1) ? $urandom_range(rows, 1) : rows + $urandom_range(rows, 1);
    tiles = (live_count(1) > 0) ? 2 : 1;
    cfg_src = 48'h0001_FFF0_0000 + 64 * $urandom_range(63);
    cfg_twd = 48'h0000_2000_0000 + 64 * $urandom_range(63);
    cfg_cst = 48'h0000_3000_0000 + 64 * $urandom_range(63);
    cfg_dst = 48'h7FFF_0000_0000 + 64 * $urandom_range(63);
    cfg_ninv = {mix(1), mix(2), mix(3), mix(log_n)};
    cfg_order = $urandom_range(1);
    @(posedge clk);
    cfg_valid <= 1'b1;
    $display("job: log n %0d, batch %0d, %0d tiles, order %0d", cfg_log_n, cfg_batch, tiles,
             cfg_order);

    // reads with response errors
    r_err_pct = 2;
    phase_table();
    fork
      phase_descriptor(4);
      phase_fill(0);
    join
    if (tiles > 1) phase_fill(1);
    cfg_dir = 1'b1;
    phase_fill(0);
    cfg_dir   = 1'b0;
    cfg_coset = 1'b1;
    phase_fill(tiles - 1);
    cfg_coset = 1'b0;
    r_err_pct = 0;

    // drains with write errors, reissued
    b_err_pct = 3;
    for (int t = 0; t < tiles; t++) phase_drain(t, drain_chunks(t), 1'b0, -1);
    phase_drain(0, drain_chunks(0), 1'b1, -1);
    cfg_order = ~cfg_order;
    list = drain_chunks(tiles - 1);
    phase_drain(tiles - 1, slice(list, 0, (list.size() - 1) / 2), 1'b0, -1);

    // retries run out
    b_err_pct = 100;
    list = drain_chunks(0);
    phase_drain(0, slice(list, 0, 0), 1'b0, 3);
    phase_drain(0, slice(list, 0, 0), 1'b1, 3);
    phase_record(1'b1);
    b_err_pct = 0;

    // record right behind a drain
    fork
      phase_drain(0, slice(list, (list.size() > 1) ? 1 : 0, 2), 1'b0, -1);
      begin
        repeat (20) @(posedge clk);
        phase_record(1'b0);
      end
    join
  endtask

  // TEST
  // Two jobs a run, the second with the mirrored row size, so every seed covers long and
  // short rows.
  initial begin
    int log_n;
    fork
      begin
        repeat (WATCHDOG) @(posedge clk);
        fail($sformatf("watchdog: no end after %0d cycles", WATCHDOG));
        $finish;
      end
    join_none

    log_n = $urandom_range(14, 5);
    // A quarter of the seeds answer slowly enough to fill all 16 slots of a port.
    if ($urandom_range(3, 0) == 0) latency_max = 600;
    $display("memory latency up to %0d cycles", latency_max);
    // A third of the seeds have memories that take an AW only after a W beat of its burst.
    aw_after_w = ($urandom_range(2, 0) == 0);
    if (aw_after_w) $display("AW taken only after a W beat of its burst");
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    run_job(log_n);
    run_job(19 - log_n);

    // quiet end
    while (!(rd_idle && wr_idle && mem0_empty && mem1_empty)) @(posedge clk);
    repeat (20) @(posedge clk);
    if (!rd_idle || !wr_idle) fail($sformatf("engines not idle"));
    for (int p = 0; p < 2; p++) begin
      if (ar_count[p] != r_last_count[p])
        fail($sformatf("port %0d: %0d reads, %0d answered", p, ar_count[p], r_last_count[p]));
      if (aw_count[p] != b_count[p])
        fail($sformatf("port %0d: %0d writes, %0d answered", p, aw_count[p], b_count[p]));
      if (ar_count[p] == 0 || aw_count[p] == 0) fail($sformatf("port %0d carried no traffic", p));
    end
    if (rd_dones.size() != 0 || wr_dones.size() != 0) fail($sformatf("unexpected done reports"));
    $display("reads %0d + %0d, writes %0d + %0d, interleaved beats %0d, out-of-order picks %0d",
             ar_count[0], ar_count[1], aw_count[0], aw_count[1], r_interleaved, out_of_order);
    $display("W beats ahead of their AW %0d + %0d", w_lead_count[0], w_lead_count[1]);
    if (aw_after_w && (w_lead_count[0] == 0 || w_lead_count[1] == 0))
      fail($sformatf("W-first memories took no W beat ahead of its AW"));
    foreach (b_err_count[a]) reissues += b_err_count[a];
    $display("read chunks with errors %0d, drain chunks with errors %0d", rd_err_dones,
             wr_err_dones);
    $display("cycles %0d", cycle);
    if (errors == 0) $display("PASS");
    $finish;
  end

endmodule
