// Unit test of the coefficient and twiddle buffers against a position model.
module tb_cbuf;

  /* verilator lint_off UNUSEDPARAM */
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LANES = 16;
  localparam int WORD_W = 256;
  localparam int LOG_TILE = 14;
  localparam int BANKS = 2 * LANES;
  localparam int POSITIONS = 1 << LOG_TILE;
  localparam int ELEM_W = 288;
  localparam int UNWRITTEN = 31;  // model step of a position holding start-up garbage
  localparam int CYCLE_LIMIT = 400000;
  localparam int ERROR_LIMIT = 10;

  typedef logic [WORD_W-1:0] elem_t;

  `include "tb_clock.svh"

  // DUT PORTS
  logic                      cr_valid = 1'b0;
  logic                      cr_half = 1'b0;
  logic [      LOG_TILE-2:0] cr_word = '0;
  logic [               3:0] cr_shift = '0;
  logic [               2:0] cr_span = '0;
  logic [               4:0] cr_step = '0;
  logic [         BANKS-1:0] cr_mask = '0;
  wire                       cr_rvalid;
  wire                       cr_rsecond;
  wire  [  LANES*WORD_W-1:0] cr_u;
  wire  [  LANES*WORD_W-1:0] cr_v;

  logic                      pe_valid = 1'b0;
  logic [              47:0] pe_tag = '0;
  logic [         LANES-1:0] pe_lane_en = '0;
  logic [  LANES*WORD_W-1:0] pe_x = '0;
  logic [  LANES*WORD_W-1:0] pe_y = '0;

  logic                      sw_valid = 1'b0;
  wire                       sw_ready;
  logic                      sw_half = 1'b0;
  logic [      LOG_TILE-2:0] sw_word = '0;
  logic [               4:0] sw_step = '0;
  logic [         LANES-1:0] sw_wmask = '0;
  logic [2*LANES*WORD_W-1:0] sw_data = '0;

  logic                      sr_valid = 1'b0;
  wire                       sr_ready;
  logic                      sr_half = 1'b0;
  logic [      LOG_TILE-2:0] sr_word = '0;
  logic [               3:0] sr_shift = '0;
  logic [         BANKS-1:0] sr_mask = '1;
  logic [               4:0] sr_step = '0;
  logic [              15:0] sr_tag = '0;
  wire                       sr_rvalid;
  wire  [              15:0] sr_rtag;
  wire  [4*LANES*WORD_W-1:0] sr_data;

  wire                       tap_fill_valid;
  wire                       tap_fill_half;
  wire  [      LOG_TILE-2:0] tap_fill_word;
  wire  [         LANES-1:0] tap_fill_wmask;
  wire  [2*LANES*WORD_W-1:0] tap_fill_data;

  wire                       ecc_corr;
  wire                       ecc_corr_half;
  wire                       ecc_uncorr;
  wire                       ecc_uncorr_half;

  // tile parity that each half is on, as the sequencer would give it
  bit                        half_tile[2] = '{1'b0, 1'b0};
  wire                       cr_tile = half_tile[cr_half];
  wire                       sw_tile = half_tile[sw_half];
  wire                       sr_tile = half_tile[sr_half];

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
      .cr_tile        (cr_tile),
      .cr_word        (cr_word),
      .cr_shift       (cr_shift),
      .cr_span        (cr_span),
      .cr_step        (cr_step),
      .cr_mask        (cr_mask),
      .cr_rvalid      (cr_rvalid),
      .cr_rsecond     (cr_rsecond),
      .cr_u           (cr_u),
      .cr_v           (cr_v),
      .pe_valid       (pe_valid),
      .pe_tag         (pe_tag),
      .pe_lane_en     (pe_lane_en),
      .pe_x           (pe_x),
      .pe_y           (pe_y),
      .sw_valid       (sw_valid),
      .sw_ready       (sw_ready),
      .sw_half        (sw_half),
      .sw_tile        (sw_tile),
      .sw_word        (sw_word),
      .sw_step        (sw_step),
      .sw_wmask       (sw_wmask),
      .sw_data        (sw_data),
      .sr_valid       (sr_valid),
      .sr_ready       (sr_ready),
      .sr_half        (sr_half),
      .sr_tile        (sr_tile),
      .sr_word        (sr_word),
      .sr_shift       (sr_shift),
      .sr_mask        (sr_mask),
      .sr_step        (sr_step),
      .sr_tag         (sr_tag),
      .sr_rvalid      (sr_rvalid),
      .sr_rtag        (sr_rtag),
      .sr_data        (sr_data),
      .xc_valid       (1'b0),
      .xc_ready       (),
      .xc_half        (1'b0),
      .xc_last        (1'b0),
      .xc_pos         ('0),
      .xc_entry       ('0),
      .xw_valid       (),
      .xw_last        (),
      .xw_entry       (),
      .xw_poison      (),
      .xw_data        (),
      .tap_fill_valid (tap_fill_valid),
      .tap_fill_half  (tap_fill_half),
      .tap_fill_step  (),
      .tap_fill_word  (tap_fill_word),
      .tap_fill_wmask (tap_fill_wmask),
      .tap_fill_data  (tap_fill_data),
      .ecc_corr       (ecc_corr),
      .ecc_corr_half  (ecc_corr_half),
      .ecc_uncorr     (ecc_uncorr),
      .ecc_uncorr_half(ecc_uncorr_half),
      .xc_ecc_corr    (),
      .xc_ecc_uncorr  (),
      .xc_ecc_half    ()
  );

  // The transpose ports of tbuf stay idle.
  wire                       xw_valid = 1'b0;
  wire  [      LANES*14-1:0] xw_entry = '0;
  wire  [         LANES-1:0] xw_poison = '0;
  wire  [  LANES*WORD_W-1:0] xw_data = '0;
  wire                       xr_valid = 1'b0;
  wire                       xr_ready;
  wire  [      LOG_TILE-5:0] xr_addr = '0;
  wire  [              15:0] xr_tag = '0;
  wire                       xr_rvalid;
  wire  [              15:0] xr_rtag;
  wire  [  LANES*WORD_W-1:0] xr_data;

  `include "tb_tbuf.svh"

  // REFERENCE MODEL
  // Positions follow the lead's definition directly: the local index {k, e},
  // the lane index with the span bit moved to the top, position 2w + e.
  elem_t model[2][POSITIONS];
  int    model_step[2][POSITIONS];
  bit    model_tile[2][POSITIONS];
  elem_t table_model[POSITIONS];
  bit    table_poison[POSITIONS];

  function automatic elem_t random_elem();
    elem_t value;
    for (int i = 0; i < WORD_W / 32; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic void stage_shape(int stage, output int shift, output int span);
    int s = LOG_TILE - 1 - stage;
    if (stage <= 4) shift = 8;
    else if (stage == 5) shift = 7;
    else if (stage <= 7) shift = s - 5;
    else shift = 0;
    span = (s == 0) ? 0 : s - shift;
  endfunction

  function automatic int local_of_lane(int lane_index, int span);
    int local_index = 0;
    int next = 0;
    for (int bit_pos = 0; bit_pos < 6; bit_pos++) begin
      if (bit_pos == span) local_index |= ((lane_index >> 5) & 1) << bit_pos;
      else begin
        local_index |= ((lane_index >> next) & 1) << bit_pos;
        next++;
      end
    end
    return local_index;
  endfunction

  function automatic int position_of(int base, int shift, int local_index);
    return 2 * (base | ((local_index >> 1) << shift)) + (local_index & 1);
  endfunction

  function automatic int base_of(int count, int shift);
    return (count & ((1 << shift) - 1)) | ((count >> shift) << (shift + 5));
  endfunction

  function automatic int bank_of(int word);
    return (word & 31) ^ ((word >> 5) & 31) ^ ((word >> 10) & 7);
  endfunction

  // RECORDS
  class read_rec;
    int    due;
    bit    stream;
    bit    half;
    int    pos[64];
    bit    live[64];
    elem_t expect_data[64];
    bit    check_data;
    logic  [15:0] tag;
    int    base;
    int    shift;
    int    span;
    int    wb_step;
    bit    tile;
  endclass

  // a gather as taken at the port, recorded when it reaches the banks
  class gather_req;
    bit               half;
    bit               tile;
    int               word;
    int               shift;
    logic [BANKS-1:0] mask;
    int               step;
    logic [     15:0] tag;
    bit               fault_corr;
    bit               fault_uncorr;
    int               taken;
  endclass

  class flag_rec;
    int due;
    bit corr;
    bit uncorr;
    bit half;
  endclass

  class result_rec;
    int                      due;
    logic [            47:0] tag;
    logic [       LANES-1:0] lane_en;
    logic [LANES*WORD_W-1:0] x;
    logic [LANES*WORD_W-1:0] y;
  endclass

  class tap_rec;
    bit                        half;
    int                        word;
    logic [         LANES-1:0] wmask;
    logic [2*LANES*WORD_W-1:0] data;
  endclass

  class twiddle_rec;
    int    due;
    elem_t expect_data[LANES];
    bit    check_data;
  endclass

  read_rec    compute_reads           [$];
  read_rec    gathers                 [$];
  flag_rec    cbuf_flags              [$];
  flag_rec    tbuf_flags              [$];
  result_rec  results                 [$];
  tap_rec     sw_taps                 [$];
  tap_rec     fill_taps               [$];
  twiddle_rec twiddles                [$];
  gather_req  gathers_taken           [$];

  // Per-operation side information and fault expectations, set by the test
  // with the request.
  int         cr_wb_step = -1;
  bit         fault_corr = 1'b0;
  bit         fault_uncorr = 1'b0;
  bit         table_fault_corr = 1'b0;
  int         pe_latency = 10;
  int         skid_count = 0;
  int         write_backs = 0;
  int         tile_only_flags = 0;  // reads flagged by the tile parity alone
  int         held_gathers = 0;
  int         last_second_due = 0;
  bit         sw_fired = 1'b0;
  bit         sr_fired = 1'b0;
  bit         tw_fired = 1'b0;
  bit         abort_traffic = 1'b0;

  task automatic fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= ERROR_LIMIT) $fatal(1, "stopped at %0d errors", errors);
  endtask

  // REQUEST MONITOR
  // Runs at the clock edge before the DUT registers change, so it sees
  // exactly the handshakes the DUT takes.
  function automatic void take_gather();
    gather_req req = new();
    req.half         = sr_half;
    req.tile         = sr_tile;
    req.word         = sr_word;
    req.shift        = sr_shift;
    req.mask         = sr_mask;
    req.step         = sr_step;
    req.tag          = sr_tag;
    req.fault_corr   = fault_corr;
    req.fault_uncorr = fault_uncorr;
    req.taken        = cycle;
    gathers_taken.push_back(req);
  endfunction

  function automatic void record_read(bit stream);
    read_rec rec = new();
    flag_rec flags = new();
    gather_req req;
    bit stale = 1'b0;
    bit other_tile = 1'b0;
    bit read_corr = fault_corr;
    bit read_uncorr = fault_uncorr;
    int step;
    if (stream) begin
      if (gathers_taken.size() == 0) begin
        errors++;
        $error("gather reached the banks without being taken");
        return;
      end
      req = gathers_taken.pop_front();
      if (cycle > req.taken + 2) held_gathers++;
      read_corr = req.fault_corr;
      read_uncorr = req.fault_uncorr;
    end
    rec.stream = stream;
    // A gather is recorded as it leaves its slot, at the earliest two cycles
    // after the port.
    rec.due = cycle + (stream ? CPN_CB_SR_LAT - 2 : CPN_CB_RD_LAT);
    rec.half = stream ? req.half : cr_half;
    rec.base = stream ? req.word : cr_word;
    rec.shift = stream ? req.shift : cr_shift;
    rec.span = stream ? 0 : cr_span;
    rec.tag = stream ? req.tag : '0;
    rec.wb_step = stream ? -1 : cr_wb_step;
    rec.tile = stream ? req.tile : cr_tile;
    step = stream ? req.step : cr_step;
    for (int i = 0; i < 64; i++) begin
      int local_index = stream ? i : local_of_lane(i, rec.span);
      rec.pos[i] = position_of(rec.base, rec.shift, local_index);
      rec.live[i] = stream ? req.mask[local_index>>1] : cr_mask[local_index>>1];
      rec.expect_data[i] = rec.live[i] ? model[rec.half][rec.pos[i]] : '0;
      if (rec.live[i] && model_step[rec.half][rec.pos[i]] != step) stale = 1'b1;
      if (rec.live[i] && model_tile[rec.half][rec.pos[i]] != rec.tile) other_tile = 1'b1;
    end
    if (other_tile && !stale && !read_uncorr) tile_only_flags++;
    stale = stale || other_tile;
    flags.due = rec.due;
    flags.half = rec.half;
    flags.uncorr = stale || read_uncorr;
    flags.corr = read_corr && !flags.uncorr;
    rec.check_data = !flags.uncorr;
    if (stream) gathers.push_back(rec);
    else compute_reads.push_back(rec);
    // A gather leaves its slot a cycle after the port, so its flags can be
    // due before those of a compute read recorded in the same cycle.
    begin
      int index = cbuf_flags.size();
      while (index > 0 && cbuf_flags[index-1].due > flags.due) index--;
      cbuf_flags.insert(index, flags);
    end
  endfunction

  function automatic void record_stream_write();
    tap_rec tap = new();
    for (int word = 0; word < LANES; word++) begin
      if (sw_wmask[word]) begin
        for (int e = 0; e < 2; e++) begin
          model[sw_half][2*(sw_word+word)+e] = sw_data[(2*word+e)*WORD_W+:WORD_W];
          model_step[sw_half][2*(sw_word+word)+e] = sw_step;
          model_tile[sw_half][2*(sw_word+word)+e] = sw_tile;
        end
      end
    end
    tap.half  = sw_half;
    tap.word  = sw_word;
    tap.wmask = sw_wmask;
    tap.data  = sw_data;
    sw_taps.push_back(tap);
  endfunction

  function automatic void record_twiddle_read();
    twiddle_rec rec = new();
    flag_rec flags = new();
    bit poisoned = 1'b0;
    rec.due = cycle + CPN_TB_RD_LAT;
    for (int lane = 0; lane < LANES; lane++) begin
      int entry = tr_entry[lane*14+:14];
      rec.expect_data[lane] = table_model[entry];
      if (table_poison[entry]) poisoned = 1'b1;
    end
    rec.check_data = !poisoned;
    flags.due = rec.due;
    flags.uncorr = poisoned;
    flags.corr = table_fault_corr && !poisoned;
    twiddles.push_back(rec);
    tbuf_flags.push_back(flags);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // A gather that leaves its slot now reads the banks before a stream
      // write taken now, and a compute read taken now reads them after it.
      if (sr_valid && sr_ready) begin
        take_gather();
        sr_fired <= 1'b1;
      end
      if (u_cbuf.gather_fire) record_read(1'b1);
      if (sw_valid && sw_ready) begin
        record_stream_write();
        sw_fired <= 1'b1;
      end
      if (cr_valid) record_read(1'b0);
      if (tw_valid && tw_ready) begin
        for (int e = 0; e < 2; e++) begin
          table_model[tw_entry+e]  = tw_data[e*WORD_W+:WORD_W];
          table_poison[tw_entry+e] = tw_poison;
        end
        tw_fired <= 1'b1;
      end
      if (tr_valid) record_twiddle_read();
      if (u_cbuf.wb_valid && !u_cbuf.wb_take) skid_count++;
      if (u_cbuf.wb_valid && u_cbuf.wb_take) write_backs++;
    end
  end

  // TABLE WRITE QUEUES
  // Table beats wait in per-bank queues and are written in cycles that the
  // twiddle reads leave free. The ready, a register, leaves out the writes of
  // its own cycle, so it may only be low when a twiddle read up to three
  // cycles before, or a scrub up to two cycles before, kept a queue from
  // writing.
  bit out_of_reset;
  logic [2:0] last_tr_valid;
  logic [1:0] last_scrub;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset  <= 1'b0;
      last_tr_valid <= '0;
      last_scrub    <= '0;
    end else begin
      out_of_reset  <= 1'b1;
      last_tr_valid <= {last_tr_valid[1:0], tr_valid};
      last_scrub    <= {last_scrub[0], u_tbuf.scrub_pending};
    end
  end

  always @(negedge clk) begin
    if (out_of_reset && !tw_ready && last_tr_valid == '0 && last_scrub == '0)
      fail("tw_ready low with no twiddle read or scrub before it");
  end

  // Twiddle reads served from a queue
  int forwards = 0;
  for (genvar bank = 0; bank < LANES; bank++) begin : g_forward_count
    always @(posedge clk) if (u_tbuf.g_bank[bank].forward_hit_s2) forwards++;
  end

  // RESULT DRIVER
  // Stands in for the lanes: every compute read with a write-back step comes
  // back pe_latency cycles after its operands, as x = u + v and y = u - v.
  function automatic void queue_results(read_rec rec, bit second);
    result_rec result = new();
    result.due = cycle + pe_latency;
    result.tag = '0;
    result.tag[CPN_PT_DEST_LSB+:2] = CPN_DEST_CBUF;
    result.tag[CPN_PT_SECOND] = second;
    result.tag[CPN_PT_HALF] = rec.half;
    result.tag[CPN_PT_WORD_LSB+:13] = 13'(rec.base);
    result.tag[CPN_PT_SHIFT_LSB+:4] = 4'(rec.shift);
    result.tag[CPN_PT_SPAN_LSB+:3] = 3'(rec.span);
    result.tag[CPN_PT_STEP_LSB+:5] = 5'(rec.wb_step);
    result.tag[CPN_PT_SLOT_LSB+:2] = {rec.tile, rec.half};
    for (int lane = 0; lane < LANES; lane++) begin
      int u_index = 16 * second + lane;
      int v_index = 32 + u_index;
      elem_t u = rec.expect_data[u_index];
      elem_t v = rec.expect_data[v_index];
      result.lane_en[lane] = rec.live[u_index];
      result.x[lane*WORD_W+:WORD_W] = u + v;
      result.y[lane*WORD_W+:WORD_W] = u - v;
      if (rec.live[u_index]) begin
        model[rec.half][rec.pos[u_index]] = u + v;
        model[rec.half][rec.pos[v_index]] = u - v;
        model_step[rec.half][rec.pos[u_index]] = rec.wb_step;
        model_step[rec.half][rec.pos[v_index]] = rec.wb_step;
        model_tile[rec.half][rec.pos[u_index]] = rec.tile;
        model_tile[rec.half][rec.pos[v_index]] = rec.tile;
      end
    end
    if (second) last_second_due = result.due;
    results.push_back(result);
  endfunction

  always @(negedge clk) begin
    pe_valid <= 1'b0;
    if (results.size() > 0 && results[0].due == cycle) begin
      automatic result_rec result = results.pop_front();
      pe_valid   <= 1'b1;
      pe_tag     <= result.tag;
      pe_lane_en <= result.lane_en;
      pe_x       <= result.x;
      pe_y       <= result.y;
    end else if (results.size() > 0 && results[0].due < cycle) begin
      fail("result slot missed");
      void'(results.pop_front());
    end
  end

  // OUTPUT CHECKERS
  read_rec current_read;

  always @(negedge clk) begin
    if (rst_n) begin
      // compute operands
      if (cr_rvalid) begin
        int second;
        if (!cr_rsecond) begin
          if (compute_reads.size() == 0 || compute_reads[0].due != cycle) begin
            fail($sformatf("cr_rvalid at cycle %0d without a read due", cycle));
            current_read = null;
          end else current_read = compute_reads.pop_front();
        end
        second = cr_rsecond;
        if (current_read != null) begin
          checks++;
          if (cr_rsecond && current_read.due != cycle - 1)
            fail("second operand cycle out of place");
          if (current_read.check_data) begin
            for (int lane = 0; lane < LANES; lane++) begin
              automatic int u_index = 16 * second + lane;
              automatic int v_index = 32 + u_index;
              if (cr_u[lane*WORD_W+:WORD_W] !== current_read.expect_data[u_index])
                fail($sformatf(
                     "cr_u lane %0d cycle %0d: position %0d wrong",
                     lane,
                     second,
                     current_read.pos[u_index]
                     ));
              if (cr_v[lane*WORD_W+:WORD_W] !== current_read.expect_data[v_index])
                fail($sformatf(
                     "cr_v lane %0d cycle %0d: position %0d wrong",
                     lane,
                     second,
                     current_read.pos[v_index]
                     ));
            end
          end
          if (current_read.wb_step >= 0) queue_results(current_read, 1'(second));
          if (second) current_read = null;
        end
      end else if (current_read != null && current_read.due == cycle - 1) begin
        fail("second operand cycle missing");
        current_read = null;
      end

      // gathers
      if (sr_rvalid) begin
        if (gathers.size() == 0 || gathers[0].due != cycle) fail("sr_rvalid without a gather due");
        else begin
          automatic read_rec rec = gathers.pop_front();
          checks++;
          if (sr_rtag !== rec.tag) fail("sr_rtag wrong");
          if (rec.check_data) begin
            for (int i = 0; i < 64; i++) begin
              if (sr_data[i*WORD_W+:WORD_W] !== rec.expect_data[i])
                fail($sformatf("gather element %0d: position %0d wrong", i, rec.pos[i]));
            end
          end
        end
      end
      if (gathers.size() > 0 && gathers[0].due < cycle) begin
        fail("gather result missing");
        void'(gathers.pop_front());
      end
      if (compute_reads.size() > 0 && compute_reads[0].due < cycle) begin
        fail("compute operands missing");
        void'(compute_reads.pop_front());
      end

      // SECDED flags
      if (cbuf_flags.size() > 0 && cbuf_flags[0].due == cycle) begin
        automatic flag_rec flags = cbuf_flags.pop_front();
        if (ecc_corr !== flags.corr || ecc_uncorr !== flags.uncorr)
          fail($sformatf(
               "cbuf flags corr %b uncorr %b, expected %b %b",
               ecc_corr,
               ecc_uncorr,
               flags.corr,
               flags.uncorr
               ));
        if (flags.corr && ecc_corr_half !== flags.half) fail("ecc_corr_half wrong");
        if (flags.uncorr && ecc_uncorr_half !== flags.half) fail("ecc_uncorr_half wrong");
      end else if (ecc_corr || ecc_uncorr) fail("cbuf SECDED flag without a read");

      // twiddles
      if (tr_rvalid) begin
        if (twiddles.size() == 0 || twiddles[0].due != cycle) fail("tr_rvalid without a read due");
        else begin
          automatic twiddle_rec rec = twiddles.pop_front();
          checks++;
          if (rec.check_data) begin
            for (int lane = 0; lane < LANES; lane++) begin
              if (tr_w[lane*WORD_W+:WORD_W] !== rec.expect_data[lane])
                fail($sformatf("twiddle lane %0d wrong", lane));
            end
          end
        end
      end
      if (tbuf_flags.size() > 0 && tbuf_flags[0].due == cycle) begin
        automatic flag_rec flags = tbuf_flags.pop_front();
        if (tb_ecc_corr !== flags.corr || tb_ecc_uncorr !== flags.uncorr)
          fail($sformatf(
               "tbuf flags corr %b uncorr %b, expected %b %b",
               tb_ecc_corr,
               tb_ecc_uncorr,
               flags.corr,
               flags.uncorr
               ));
      end else if (tb_ecc_corr || tb_ecc_uncorr) fail("tbuf SECDED flag without a read");

      // fill tap
      if (tap_fill_valid) begin
        automatic bit matched = 1'b0;
        for (int source = 0; source < 2 && !matched; source++) begin
          if (source == 0 && sw_taps.size() > 0) begin
            if (sw_taps[0].half === tap_fill_half && sw_taps[0].word == tap_fill_word
                && sw_taps[0].wmask === tap_fill_wmask && sw_taps[0].data === tap_fill_data) begin
              matched = 1'b1;
              void'(sw_taps.pop_front());
            end
          end
          if (source == 1 && fill_taps.size() > 0) begin
            automatic
            bit
            same = fill_taps[0].half === tap_fill_half && fill_taps[0].word == tap_fill_word
                && fill_taps[0].wmask === tap_fill_wmask;
            for (int i = 0; i < 2 * LANES; i++) begin
              if (fill_taps[0].wmask[i/2] && fill_taps[0].data[i*WORD_W+:WORD_W]
                  !== tap_fill_data[i*WORD_W+:WORD_W])
                same = 1'b0;
            end
            if (same) begin
              matched = 1'b1;
              void'(fill_taps.pop_front());
            end
          end
        end
        checks++;
        if (!matched) fail($sformatf("fill tap for word %0d matches no write", tap_fill_word));
      end
    end
  end

  // BACKDOOR
  int    backdoor_half;
  int    backdoor_bank;
  int    backdoor_addr;
  int    backdoor_bit;
  int    backdoor_op;  // 0 flip, 1 peek, 2 poke
  logic [2*ELEM_W-1:0] backdoor_word;
  event  backdoor_go;

  for (genvar half = 0; half < 2; half++) begin : g_bd_half
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bd_bank
      always @(backdoor_go) begin
        if (backdoor_half == half && backdoor_bank == bank) begin
          case (backdoor_op)
            0:
            u_cbuf.g_half[half].g_bank[bank].u_ram.u_model.flip_bit(8'(backdoor_addr),
                                                                    10'(backdoor_bit));
            1:
            backdoor_word = u_cbuf.g_half[half].g_bank[bank].u_ram.u_model.peek(8'(backdoor_addr));
            default:
            u_cbuf.g_half[half].g_bank[bank].u_ram.u_model.poke(8'(backdoor_addr), backdoor_word);
          endcase
        end
      end
    end
  end

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bd_table
    always @(backdoor_go) begin
      if (backdoor_half == 2 && backdoor_bank == bank)
        u_tbuf.g_bank[bank].u_ram.u_model.flip_bit(10'(backdoor_addr), 9'(backdoor_bit));
    end
  end

  task automatic backdoor(int op, int half, int bank, int addr, int bit_index);
    backdoor_op   = op;
    backdoor_half = half;
    backdoor_bank = bank;
    backdoor_addr = addr;
    backdoor_bit  = bit_index;
    ->backdoor_go;
    #1;
  endtask

  // Bit b of element e, code q of word w.
  task automatic flip_position_bit(int half, int pos, int code_index, int bit_index);
    int word = pos >> 1;
    backdoor(0, half, bank_of(word), word >> 5, (pos & 1) * ELEM_W + 72 * code_index + bit_index);
  endtask

  // DRIVERS
  task automatic idle(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic compute_read(bit half, int base, int shift, int span, int step,
                              logic [BANKS-1:0] mask, int wb_step);
    cr_valid = 1'b1;
    cr_half = half;
    cr_word = 13'(base);
    cr_shift = 4'(shift);
    cr_span = 3'(span);
    cr_step = 5'(step);
    cr_mask = mask;
    cr_wb_step = wb_step;
    @(negedge clk);
    cr_valid = 1'b0;
  endtask

  task automatic stream_write(bit half, int word, int step, logic [LANES-1:0] wmask,
                              logic [2*LANES*WORD_W-1:0] data);
    sw_valid = 1'b1;
    sw_half  = half;
    sw_word  = 13'(word);
    sw_step  = 5'(step);
    sw_wmask = wmask;
    sw_data  = data;
    sw_fired = 1'b0;
    do @(negedge clk); while (!sw_fired && !abort_traffic);
    sw_fired = 1'b0;
    sw_valid = 1'b0;
  endtask

  task automatic gather(bit half, int base, int shift, int step, int tag,
                        logic [BANKS-1:0] mask = '1);
    sr_valid = 1'b1;
    sr_half  = half;
    sr_word  = 13'(base);
    sr_shift = 4'(shift);
    sr_mask  = mask;
    sr_step  = 5'(step);
    sr_tag   = 16'(tag);
    sr_fired = 1'b0;
    do @(negedge clk); while (!sr_fired && !abort_traffic);
    sr_fired = 1'b0;
    sr_valid = 1'b0;
  endtask

  task automatic table_write(int entry, bit poison, elem_t even, elem_t odd);
    tw_valid  = 1'b1;
    tw_entry  = 14'(entry);
    tw_poison = poison;
    tw_data   = {odd, even};
    tw_fired  = 1'b0;
    do @(negedge clk); while (!tw_fired);
    tw_fired = 1'b0;
    tw_valid = 1'b0;
  endtask

  function automatic logic [2*LANES*WORD_W-1:0] random_burst();
    logic [2*LANES*WORD_W-1:0] data;
    for (int i = 0; i < 2 * LANES; i++) data[i*WORD_W+:WORD_W] = random_elem();
    return data;
  endfunction

  task automatic fill_half(bit half, int step);
    for (int burst = 0; burst < POSITIONS / (2 * LANES); burst++)
      stream_write(half, burst * LANES, step, '1, random_burst());
  endtask

  task automatic wait_drained();
    while (results.size() > 0 || compute_reads.size() > 0 || current_read != null
           || gathers.size() > 0)
      @(negedge clk);
    idle(CPN_CB_WB_LAT + 2);
  endtask

  // TESTS
  // Every stage of a full tile: each lane pair must hold the butterfly pair
  // of the position model, and the stage must cover every position once.
  task automatic test_lane_pairs(bit half, int step);
    for (int stage = 0; stage < LOG_TILE; stage++) begin
      int shift;
      int span;
      bit seen  [POSITIONS];
      stage_shape(stage, shift, span);
      foreach (seen[i]) seen[i] = 1'b0;
      for (int count = 0; count < 256; count++) begin
        int base = base_of(count, shift);
        for (int butterfly = 0; butterfly < 32; butterfly++) begin
          int pos_u = position_of(base, shift, local_of_lane(butterfly, span));
          int pos_v = position_of(base, shift, local_of_lane(butterfly + 32, span));
          int s = LOG_TILE - 1 - stage;
          if (pos_v - pos_u != (1 << s) || ((pos_u >> s) & 1) != 0)
            fail($sformatf("model: stage %0d pair %0d/%0d is no butterfly", stage, pos_u, pos_v));
          if (seen[pos_u] || seen[pos_v])
            fail($sformatf("model: stage %0d repeats a position", stage));
          seen[pos_u] = 1'b1;
          seen[pos_v] = 1'b1;
        end
        compute_read(half, base, shift, span, step, '1, -1);
        idle(1);
      end
      foreach (seen[i])
      if (!seen[i]) fail($sformatf("model: stage %0d misses position %0d", stage, i));
    end
    wait_drained();
  endtask

  task automatic test_gathers(bit half, int step);
    for (int shift = 0; shift <= 8; shift++) begin
      for (int count = 0; count < 256; count++)
      gather(half, base_of(count, shift), shift, step, count);
    end
    wait_drained();
  endtask

  // A whole tile of stages with write-back, from the fill step onward.
  task automatic test_stages(bit half, int first_stage, int read_step, logic [31:0] live_count,
                             bit background);
    for (int stage = first_stage; stage < LOG_TILE; stage++) begin
      int shift;
      int span;
      stage_shape(stage, shift, span);
      for (int count = 0; count < 256; count++) begin
        int base = base_of(count, shift);
        logic [BANKS-1:0] mask;
        for (int k = 0; k < BANKS; k++) mask[k] = (2 * (base | (k << shift))) < live_count;
        if (mask != '0 && !abort_traffic) begin
          compute_read(half, base, shift, span, (stage == first_stage) ? read_step : stage - 1,
                       mask, stage);
          idle(1);
        end
      end
      wait_drained();
    end
  endtask

  task automatic background_streams(bit half, int bursts);
    for (int burst = 0; burst < bursts && !abort_traffic; burst++) begin
      int word = $urandom_range(POSITIONS / (2 * LANES) - 1) * LANES;
      stream_write(half, word, CPN_STEP_FILL, 16'($urandom), random_burst());
      idle($urandom_range(3));
      gather(half, base_of($urandom_range(255), 0), 0, CPN_STEP_FILL, $urandom);
      idle($urandom_range(2));
    end
  endtask

  task automatic fill_product(bit half, int word, logic [LANES-1:0] en_first,
                              logic [LANES-1:0] en_second);
    tap_rec tap = new();
    logic [4:0] step = 5'($urandom);
    for (int second = 0; second < 2; second++) begin
      result_rec result = new();
      result.due = cycle + 1 + second;
      result.tag = '0;
      result.tag[CPN_PT_DEST_LSB+:2] = CPN_DEST_FILL;
      result.tag[CPN_PT_SECOND] = 1'(second);
      result.tag[CPN_PT_HALF] = half;
      result.tag[CPN_PT_WORD_LSB+:13] = 13'(word);
      result.tag[CPN_PT_STEP_LSB+:5] = step;
      result.tag[CPN_PT_SLOT_LSB+:2] = {half_tile[half], half};
      result.lane_en = second ? en_second : en_first;
      for (int lane = 0; lane < LANES; lane++) begin
        elem_t value = random_elem();
        int element = 16 * second + lane;
        result.x[lane*WORD_W+:WORD_W] = value;
        result.y[lane*WORD_W+:WORD_W] = random_elem();
        tap.data[element*WORD_W+:WORD_W] = value;
        if (result.lane_en[lane]) begin
          model[half][2*word+element] = value;
          model_step[half][2*word+element] = CPN_STEP_FILL;
          model_tile[half][2*word+element] = half_tile[half];
        end
      end
      results.push_back(result);
    end
    tap.half = half;
    tap.word = word;
    for (int j = 0; j < LANES; j++) begin
      logic [2*LANES-1:0] enables = {en_second, en_first};
      tap.wmask[j] = enables[2*j] && enables[2*j+1];
    end
    fill_taps.push_back(tap);
    idle(2);
  endtask

  // Single and double flips, stale steps and misplaced words.
  task automatic test_faults(bit half);
    for (int trial = 0; trial < 200; trial++) begin
      int count = $urandom_range(255);
      int base = base_of(count, 0);
      int k = $urandom_range(31);
      int e = $urandom_range(1);
      int pos = 2 * (base | k) + e;
      int code_index = $urandom_range(3);
      int first = $urandom_range(71);
      int second = (first + 1 + $urandom_range(70)) % 72;
      bit by_compute = $urandom_range(1);

      // single flip, corrected
      flip_position_bit(half, pos, code_index, first);
      fault_corr = 1'b1;
      if (by_compute) compute_read(half, base, 0, 0, CPN_STEP_FILL, '1, -1);
      else gather(half, base, 0, CPN_STEP_FILL, trial);
      fault_corr = 1'b0;
      wait_drained();

      // second flip in the same code, uncorrectable
      flip_position_bit(half, pos, code_index, second);
      fault_uncorr = 1'b1;
      if (by_compute) compute_read(half, base, 0, 0, CPN_STEP_FILL, '1, -1);
      else gather(half, base, 0, CPN_STEP_FILL, trial);
      fault_uncorr = 1'b0;
      wait_drained();
      flip_position_bit(half, pos, code_index, first);
      flip_position_bit(half, pos, code_index, second);
    end

    // stale step: the reader expects a later writer
    for (int trial = 0; trial < 20; trial++) begin
      int base = base_of($urandom_range(255), 0);
      compute_read(half, base, 0, 0, 5'($urandom_range(13)), '1, -1);
      gather(half, base, 0, CPN_STEP_STAGE0 + 3, trial);
      wait_drained();
    end

    // misplaced words: another address, another bank, the other half
    for (int trial = 0; trial < 60; trial++) begin
      int base = base_of($urandom_range(255), 0);
      int k = $urandom_range(31);
      int word = base | k;
      int bank = bank_of(word);
      int addr = word >> 5;
      int kind = trial % 3;
      logic [2*ELEM_W-1:0] saved;
      logic [2*ELEM_W-1:0] foreign;
      backdoor(1, half, bank, addr, 0);
      saved = backdoor_word;
      if (kind == 0) backdoor(1, half, bank, (addr + 1 + $urandom_range(254)) % 256, 0);
      else if (kind == 1) backdoor(1, half, (bank + 1 + $urandom_range(30)) % 32, addr, 0);
      else backdoor(1, !half, bank, addr, 0);
      foreign = backdoor_word;
      backdoor_word = foreign;
      backdoor(2, half, bank, addr, 0);
      fault_uncorr = 1'b1;
      gather(half, base, 0, CPN_STEP_FILL, trial);
      fault_uncorr = 1'b0;
      wait_drained();
      backdoor_word = saved;
      backdoor(2, half, bank, addr, 0);
    end
    gather(half, base_of(0, 0), 0, CPN_STEP_FILL, 0);
    wait_drained();
  endtask

  // The next tile of a half refills all but a few bursts, so the words left
  // from the earlier tile match in position and step and fail on the tile
  // parity alone, in gathers and in compute reads with write-back.
  task automatic test_stale_tile(bit half);
    int skipped[4];
    for (int i = 0; i < 4; i++) skipped[i] = $urandom_range(POSITIONS / (2 * LANES) - 1);
    fill_half(half, CPN_STEP_FILL);
    half_tile[half] = !half_tile[half];
    for (int burst = 0; burst < POSITIONS / (2 * LANES); burst++) begin
      if (!(burst inside {skipped}))
        stream_write(half, burst * LANES, CPN_STEP_FILL, '1, random_burst());
    end
    for (int count = 0; count < 256; count++)
    gather(half, base_of(count, 0), 0, CPN_STEP_FILL, count);
    wait_drained();
    test_stages(half, 0, CPN_STEP_FILL, POSITIONS, 1'b0);
    fill_half(half, CPN_STEP_FILL);
    for (int count = 0; count < 256; count++)
    gather(half, base_of(count, 0), 0, CPN_STEP_FILL, count);
    wait_drained();
  endtask

  // Exact write-back latency, with and without the skid.
  task automatic test_write_back_latency(bit half);
    for (int variant = 0; variant < 2; variant++) begin
      int base_a = base_of(2 * variant, 0);
      int base_b = base_of(2 * variant + 1, 0);
      int second_cycle;
      pe_latency = 3;
      compute_read(half, base_a, 0, 0, CPN_STEP_FILL, '1, 9);
      while (compute_reads.size() > 0 || current_read != null) @(negedge clk);
      second_cycle = last_second_due;
      if (variant == 1) begin
        // a read in the write-back's slot pushes it into the skid
        while (cycle < second_cycle + 2) @(negedge clk);
        compute_read(half, base_b, 0, 0, CPN_STEP_FILL, '1, -1);
        idle(1);
      end else begin
        while (cycle < second_cycle + CPN_CB_WB_LAT) @(negedge clk);
      end
      compute_read(half, base_a, 0, 0, 9, '1, -1);
      wait_drained();
    end
    pe_latency = 10;
  endtask

  task automatic test_table();
    int load_start;
    int load_cycles;
    // Load entries in order while a twiddle read of a loaded entry goes on
    // in every cycle: the queues take the beats at full rate.
    load_start = cycle;
    fork
      begin
        for (int entry = 0; entry < 8192; entry += 2)
        table_write(entry, 1'b0, random_elem(), random_elem());
        load_cycles = cycle - load_start;
      end
      begin
        for (int burst = 0; burst < 3000; burst++) begin
          int loaded = tw_entry;
          if (loaded >= 32) begin
            int pick = $urandom_range(loaded - 16);
            tr_valid = 1'b1;
            for (int lane = 0; lane < LANES; lane++) tr_entry[lane*14+:14] = 14'(pick);
          end
          @(negedge clk);
          tr_valid = 1'b0;
        end
      end
    join
    $display("4096 table beats beside 3000 twiddle reads took %0d cycles", load_cycles);
    if (load_cycles > 4096 + 128) fail($sformatf("4096 table beats took %0d cycles", load_cycles));

    // Reads of words that are still queued take them from the queue: a read
    // of another word of the bank goes with each beat, so the beat waits,
    // and the next read names the new pair.
    begin
      int forwards_before = forwards;
      for (int entry = 0; entry < 1024; entry += 2) begin
        fork
          table_write(entry, 1'b0, random_elem(), random_elem());
          begin
            tr_valid = 1'b1;
            for (int lane = 0; lane < LANES; lane++) tr_entry[lane*14+:14] = 14'(entry + 4096);
            @(negedge clk);
            for (int lane = 0; lane < LANES; lane++)
            tr_entry[lane*14+:14] = 14'(lane < 8 ? entry : entry + 1);
            @(negedge clk);
            tr_valid = 1'b0;
          end
        join
      end
      idle(8);
      $display("%0d twiddle reads took their words from a queue", forwards - forwards_before);
      if (forwards - forwards_before < 512) fail("queued table words were not read from the queue");
    end

    // broadcast, consecutive entries, small stages and random legal patterns
    for (int trial = 0; trial < 2000; trial++) begin
      int pattern = trial % 4;
      int entry_of_bank[LANES];
      for (int bank = 0; bank < LANES; bank++)
      entry_of_bank[bank] = 16 * $urandom_range(511) + bank;
      tr_valid = 1'b1;
      for (int lane = 0; lane < LANES; lane++) begin
        int entry;
        case (pattern)
          0: entry = entry_of_bank[trial%LANES];
          1: entry = 16 * (trial % 512) + lane;
          2: entry = lane % (1 << (trial % 5));
          default: entry = entry_of_bank[$urandom_range(LANES-1)];
        endcase
        tr_entry[lane*14+:14] = 14'(entry);
      end
      @(negedge clk);
    end
    tr_valid = 1'b0;
    idle(8);

    // A single flip is corrected and counted once, then written back: the
    // reads right behind the first, whose copies left the bank before the
    // write, are corrected without a count, and a read after it is clean.
    for (int trial = 0; trial < 100; trial++) begin
      int entry = $urandom_range(8191);
      int bit_index = $urandom_range(287);
      int repeats = $urandom_range(1, 6);
      backdoor(0, 2, entry % 16, entry / 16, bit_index);
      for (int read = 0; read < repeats; read++) begin
        table_fault_corr = (read == 0);
        tr_valid = 1'b1;
        for (int lane = 0; lane < LANES; lane++) tr_entry[lane*14+:14] = 14'(entry);
        @(negedge clk);
      end
      tr_valid = 1'b0;
      table_fault_corr = 1'b0;
      idle(CPN_TB_RD_LAT + 4);
      if (u_tbuf.scrub_pending) fail($sformatf("scrub of entry %0d still owed", entry));
      tr_valid = 1'b1;
      for (int lane = 0; lane < LANES; lane++) tr_entry[lane*14+:14] = 14'(entry);
      @(negedge clk);
      tr_valid = 1'b0;
      idle(CPN_TB_RD_LAT + 1);
    end

    // Two words flipped and read in one cycle: the cycle counts once, the
    // lower lane's word is written back, and the other counts again at its
    // next read and is then written back too.
    for (int trial = 0; trial < 20; trial++) begin
      int base = 16 * $urandom_range(511);
      backdoor(0, 2, 3, base / 16, $urandom_range(287));
      backdoor(0, 2, 9, base / 16, $urandom_range(287));
      for (int read = 0; read < 3; read++) begin
        table_fault_corr = (read < 2);
        tr_valid = 1'b1;
        for (int lane = 0; lane < LANES; lane++) tr_entry[lane*14+:14] = 14'(read == 1 ? base + 9 : base + lane);
        @(negedge clk);
        tr_valid = 1'b0;
        table_fault_corr = 1'b0;
        idle(CPN_TB_RD_LAT + 4);
      end
    end

    // poisoned beats flag every reader
    for (int trial = 0; trial < 50; trial++) begin
      int entry = 2 * $urandom_range(4095);
      table_write(entry, 1'b1, random_elem(), random_elem());
      for (int reader = 0; reader < 2; reader++) begin
        tr_valid = 1'b1;
        for (int lane = 0; lane < LANES; lane++)
        tr_entry[lane*14+:14] = 14'((lane == 5) ? entry + reader : 16 * $urandom_range(511) + lane);
        if ((entry + reader) % 16 != 5) tr_entry[((entry+reader)%16)*14+:14] = 14'(entry + reader);
        @(negedge clk);
      end
      tr_valid = 1'b0;
      table_write(entry, 1'b0, random_elem(), random_elem());
    end
    idle(8);
  endtask

  // Reset in the middle of compute, write-backs and streams, then a stream
  // write waiting from the reset onward and a clean tile afterwards.
  task automatic test_reset();
    fill_half(1'b0, CPN_STEP_FILL);
    fill_half(1'b1, CPN_STEP_FILL);
    fork
      test_stages(1'b0, 0, CPN_STEP_FILL, POSITIONS, 1'b0);
      background_streams(1'b1, 100000);
      begin
        idle(1500);
        abort_traffic = 1'b1;
        rst_n = 1'b0;
        cr_valid = 1'b0;
        sr_valid = 1'b0;
        tr_valid = 1'b0;
        results.delete();
        compute_reads.delete();
        gathers.delete();
        gathers_taken.delete();
        cbuf_flags.delete();
        sw_taps.delete();
        fill_taps.delete();
        current_read = null;
      end
    join
    sw_valid  = 1'b1;
    sw_half   = 1'b0;
    sw_word   = '0;
    sw_step   = CPN_STEP_FILL;
    sw_wmask  = '1;
    sw_data   = random_burst();
    sw_fired  = 1'b0;
    tw_valid  = 1'b1;
    tw_entry  = '0;
    tw_poison = 1'b0;
    repeat (3) begin
      @(negedge clk);
      if (sw_ready !== 1'b0 || tw_ready !== 1'b0) fail("stream port ready in reset");
    end
    rst_n = 1'b1;
    abort_traffic = 1'b0;
    if (sw_ready !== 1'b0 || tw_ready !== 1'b0) fail("stream port ready as reset ends");
    @(negedge clk);
    if (sw_ready !== 1'b1 || tw_ready !== 1'b1) fail("stream port not ready after reset");
    @(negedge clk);
    if (!sw_fired || !tw_fired) fail("stream ports took nothing in the second cycle after reset");
    sw_fired = 1'b0;
    sw_valid = 1'b0;
    tw_fired = 1'b0;
    tw_valid = 1'b0;
    idle(10);

    fill_half(1'b1, CPN_STEP_FILL);
    test_stages(1'b1, 10, CPN_STEP_FILL, POSITIONS, 1'b0);
    for (int count = 0; count < 256; count++)
      gather(1'b1, base_of(count, 0), 0, LOG_TILE - 1, count);
    wait_drained();
  endtask

  // MAIN
  initial begin
    for (int half = 0; half < 2; half++) begin
      for (int pos = 0; pos < POSITIONS; pos++) model_step[half][pos] = UNWRITTEN;
    end
    foreach (table_poison[i]) table_poison[i] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    $display("fill both halves");
    fill_half(1'b0, CPN_STEP_FILL);
    fill_half(1'b1, CPN_STEP_FILL);

    $display("lane pairs of every stage, streams on the other half");
    fork
      test_lane_pairs(1'b0, CPN_STEP_FILL);
      background_streams(1'b1, 200);
    join
    wait_drained();

    $display("gathers at every shift");
    test_gathers(1'b0, CPN_STEP_FILL);
    test_gathers(1'b1, CPN_STEP_FILL);

    $display("write-back latency");
    fill_half(1'b0, CPN_STEP_FILL);
    test_write_back_latency(1'b0);

    $display("full tile of stages, even result latency");
    fill_half(1'b0, CPN_STEP_FILL);
    pe_latency = 10;
    fork
      test_stages(1'b0, 0, CPN_STEP_FILL, POSITIONS, 1'b1);
      background_streams(1'b1, 300);
    join
    for (int count = 0; count < 256; count++)
    gather(1'b0, base_of(count, 0), 0, LOG_TILE - 1, count);
    wait_drained();

    $display("full tile of stages, odd result latency");
    fill_half(1'b1, CPN_STEP_FILL);
    pe_latency = 11;
    test_stages(1'b1, 0, CPN_STEP_FILL, POSITIONS, 1'b0);
    for (int count = 0; count < 256; count++)
    gather(1'b1, base_of(count, 3), 3, LOG_TILE - 1, count);
    wait_drained();
    pe_latency = 10;

    $display("partial tile of 2^10 rows with masked words");
    fill_half(1'b0, CPN_STEP_FILL);
    for (int word = 6144; word < 8192; word += 16) stream_write(1'b0, word, 30, '1, random_burst());
    test_stages(1'b0, 4, CPN_STEP_FILL, 12288, 1'b0);
    for (int count = 0; count < 192; count++)
    gather(1'b0, base_of(count, 0), 0, LOG_TILE - 1, count);
    for (int count = 192; count < 256; count++) gather(1'b0, base_of(count, 0), 0, 30, count);
    wait_drained();

    $display("gathers of a partial tile with masked words");
    for (int word = 0; word < 512; word += 32) begin
      stream_write(1'b1, word, CPN_STEP_FILL, '1, random_burst());
      stream_write(1'b1, word + 16, 30, '1, random_burst());
    end
    for (int count = 0; count < 16; count++) begin
      gather(1'b1, count * 32, 0, CPN_STEP_FILL, count, 32'h0000_FFFF);
      gather(1'b1, count * 32, 0, CPN_STEP_FILL, count);
    end
    wait_drained();

    $display("fill products");
    for (int burst = 0; burst < 1024; burst++) begin
      automatic logic [LANES-1:0] first = '1;
      if (burst % 7 == 0) begin
        for (int j = 0; j < LANES / 2; j++) begin
          first[2*j]   = 1'($urandom_range(1));
          first[2*j+1] = first[2*j];
        end
      end
      fill_product(1'(burst / 512), (burst % 512) * LANES, first, '1);
      if (burst % 3 == 0) idle(1);
    end
    wait_drained();
    for (int count = 0; count < 256; count++) begin
      gather(1'b0, base_of(count, 0), 0, CPN_STEP_FILL, count);
      gather(1'b1, base_of(count, 0), 0, CPN_STEP_FILL, count);
    end
    wait_drained();

    $display("stream writes with word masks");
    for (int burst = 0; burst < 256; burst++)
    stream_write(burst[0], $urandom_range(511) * LANES, CPN_STEP_FILL, 16'($urandom),
                 random_burst());
    for (int count = 0; count < 256; count++)
    gather(1'b0, base_of(count, 0), 0, CPN_STEP_FILL, count);
    wait_drained();

    $display("SECDED faults");
    fill_half(1'b0, CPN_STEP_FILL);
    fill_half(1'b1, CPN_STEP_FILL);
    test_faults(1'b0);
    test_faults(1'b1);

    $display("stale words of the previous tile");
    test_stale_tile(1'b0);
    test_stale_tile(1'b1);

    $display("twiddle buffer");
    test_table();
    wait_drained();
    idle(10);

    $display("reset under traffic");
    test_reset();
    idle(10);

    if (skid_count == 0) fail("no write-back ever waited in the skid");
    if (tile_only_flags == 0) fail("no read was flagged by the tile parity alone");
    if (held_gathers == 0) fail("no gather ever waited in its slot");
    if (write_backs == 0) fail("no write-back");
    if (sw_taps.size() != 0 || fill_taps.size() != 0) fail("fill taps missing");
    $display("%0d cycles", cycle);
    if (errors == 0 && checks > 0)
      $display(
          "PASS: %0d checks, %0d write-backs, %0d through the skid", checks, write_backs, skid_count
      );
    else $error("FAIL: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
