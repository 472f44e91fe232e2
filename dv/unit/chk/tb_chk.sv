module tb_chk;

  `include "cpn_defs.vh"

  localparam int W = 256;
  localparam int LOG_TILE = 14;
  localparam int WATCHDOG = 2000000;
  localparam string TB_NAME = "tb_chk";
  localparam int ERROR_LIMIT = 10;

  `include "tb_common.svh"

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("tb_chk: watchdog expired");
    $finish;
  end

  // DUT PORTS
  logic cfg_valid = 0;
  logic [4:0] cfg_log_n = 5;
  logic [3:0] pass_kind = CPN_PASS_NTT;
  logic [4:0] tap_fill_step = CPN_STEP_FILL;
  logic tap_drain_xpose = 0;
  logic xc_ecc_corr = 0, xc_ecc_uncorr = 0, xc_ecc_half = 0;
  wire res_restage;
  logic [W-1:0] cfg_p = 0;
  logic open_valid = 0, open_half = 0, close_valid = 0;
  logic [1:0] open_slot = 0, close_slot = 0;
  logic tap_fill_valid = 0, tap_fill_half = 0;
  logic [LOG_TILE-2:0] tap_fill_word = 0;
  logic [15:0] tap_fill_wmask = 0;
  logic [32*W-1:0] tap_fill_data = '0;
  logic tap_drain_valid = 0;
  logic [1:0] tap_drain_slot = 0;
  logic [31:0] tap_drain_emask = 0, tap_drain_first = 0;
  logic [32*W-1:0] tap_drain_data = '0;
  logic [1:0] tap_beat_valid = 0;
  logic [3:0] tap_beat_kind = 0, tap_beat_slot = 0;
  logic [1023:0] tap_beat_data = '0;
  logic pe_valid = 0;
  logic [47:0] pe_tag = 0;
  logic [15:0] pe_err_residue = 0, pe_err_range = 0;
  logic pe_err_const = 0;
  logic cb_ecc_corr = 0, cb_ecc_corr_half = 0, cb_ecc_uncorr = 0, cb_ecc_uncorr_half = 0;
  logic tb_ecc_corr = 0, tb_ecc_uncorr = 0, tb_ecc_drain = 0, ls_mismatch = 0;
  logic [1:0] tb_ecc_slot = 0;
  logic [6:0] cb_ecc_corr_count = 0;
  logic [4:0] xc_ecc_corr_count = 0, tb_ecc_corr_count = 0;
  logic clear = 0;
  logic rd_ev_resp = 0, rd_ev_corr = 0, rd_ev_uncorr = 0, rd_ecc_corr = 0;
  logic [1:0] rd_ev_slot = 0;
  logic [3:0] wr_ecc_corr_slot = 0, wr_ecc_uncorr_slot = 0;
  logic [2:0] wr_ecc_corr_count = 0;
  logic wr_done_valid = 0, wr_done_err = 0;
  logic [1:0] wr_done_slot = 0;
  wire res_valid, res_pass, sw_err_valid, corr_inc;
  wire [1:0] res_slot;
  wire [15:0] res_flags, sw_err_flags;

  cpn_chk #(
      .WORD_W  (W),
      .LOG_TILE(LOG_TILE)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_valid(cfg_valid),
      .clear(clear),
      .cfg_log_n(cfg_log_n),
      .cfg_p(cfg_p),
      .pass_kind(pass_kind),
      .open_valid(open_valid),
      .open_slot(open_slot),
      .open_half(open_half),
      .open_keep(1'b0),
      .close_valid(close_valid),
      .close_slot(close_slot),
      .tap_fill_valid(tap_fill_valid),
      .tap_fill_half(tap_fill_half),
      .tap_fill_step(tap_fill_step),
      .tap_fill_word(tap_fill_word),
      .tap_fill_wmask(tap_fill_wmask),
      .tap_fill_data(tap_fill_data),
      .tap_drain_valid(tap_drain_valid),
      .tap_drain_slot(tap_drain_slot),
      .tap_drain_emask(tap_drain_emask),
      .tap_drain_first(tap_drain_first),
      .tap_drain_xpose(tap_drain_xpose),
      .tap_drain_data(tap_drain_data),
      .tap_beat_valid(tap_beat_valid),
      .tap_beat_kind(tap_beat_kind),
      .tap_beat_slot(tap_beat_slot),
      .tap_beat_data(tap_beat_data),
      .pe_valid(pe_valid),
      .pe_tag(pe_tag),
      .pe_err_residue(pe_err_residue),
      .pe_err_range(pe_err_range),
      .pe_err_const(pe_err_const),
      .cb_ecc_corr(cb_ecc_corr),
      .cb_ecc_corr_half(cb_ecc_corr_half),
      .cb_ecc_uncorr(cb_ecc_uncorr),
      .cb_ecc_uncorr_half(cb_ecc_uncorr_half),
      .xc_ecc_corr(xc_ecc_corr),
      .xc_ecc_uncorr(xc_ecc_uncorr),
      .xc_ecc_half(xc_ecc_half),
      .tb_ecc_corr(tb_ecc_corr),
      .tb_ecc_uncorr(tb_ecc_uncorr),
      .tb_ecc_drain(tb_ecc_drain),
      .tb_ecc_slot(tb_ecc_slot),
      .cb_ecc_corr_count(cb_ecc_corr_count),
      .xc_ecc_corr_count(xc_ecc_corr_count),
      .tb_ecc_corr_count(tb_ecc_corr_count),
      .ls_mismatch(ls_mismatch),
      .rd_ev_slot(rd_ev_slot),
      .rd_ev_resp(rd_ev_resp),
      .rd_ev_corr(rd_ev_corr),
      .rd_ev_uncorr(rd_ev_uncorr),
      .rd_ecc_corr(rd_ecc_corr),
      .wr_ecc_corr_slot(wr_ecc_corr_slot),
      .wr_ecc_uncorr_slot(wr_ecc_uncorr_slot),
      .wr_ecc_corr_count(wr_ecc_corr_count),
      .wr_done_valid(wr_done_valid),
      .wr_done_slot(wr_done_slot),
      .wr_done_err(wr_done_err),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_pass(res_pass),
      .res_flags(res_flags),
      .res_restage(res_restage),
      .stage_clean(),
      .sw_err_valid(sw_err_valid),
      .sw_err_flags(sw_err_flags),
      .corr_inc(corr_inc)
  );


  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // FIELD ARITHMETIC MODEL
  function automatic logic [W-1:0] random_word();
    logic [W-1:0] v;
    for (int i = 0; i < W / 32; i++) v[32*i+:32] = $urandom;
    return v;
  endfunction

  function automatic logic [W-1:0] random_below(input logic [W-1:0] p);
    logic [W+31:0] v = {$urandom, random_word()};
    return W'(v % {32'd0, p});
  endfunction

  function automatic logic [W-1:0] add_mod(input logic [W-1:0] a, input logic [W-1:0] b,
                                           input logic [W-1:0] p);
    logic [W:0] s = {1'b0, a} + {1'b0, b};
    if (s >= {1'b0, p}) s = s - {1'b0, p};
    return s[W-1:0];
  endfunction

  function automatic logic [W-1:0] sub_mod(input logic [W-1:0] a, input logic [W-1:0] b,
                                           input logic [W-1:0] p);
    return (a >= b) ? a - b : a + (p - b);
  endfunction

  function automatic logic [W-1:0] times_pow2(input logic [W-1:0] a, input int log_n,
                                              input logic [W-1:0] p);
    logic [W-1:0] r = a;
    for (int i = 0; i < log_n; i++) r = add_mod(r, r, p);
    return r;
  endfunction

  // PORT LOCKS
  // Tiles run in parallel threads and share each tap and event port.
  bit fill_busy = 0, drain_busy = 0, open_busy = 0, close_busy = 0, event_busy = 0;
  bit half_filling[2] = '{0, 0};  // a half takes a new tile once the last fill is over

  // RESULTS BY SLOT
  logic [17:0] results[4][$];  // {restage, pass, flags}
  always @(posedge clk) begin
    if (res_valid && rst_n) results[res_slot].push_back({res_restage, res_pass, res_flags});
  end

  // Flag events for one open tile, one kind per requested flag bit.
  task automatic inject_events(input logic [1:0] slot, input bit half, input logic [15:0] inject);
    if (inject == 0) return;
    while (event_busy) @(posedge clk);
    event_busy = 1;
    if (inject[CPN_EF_RESIDUE]) begin
      pe_valid <= 1'b1;
      pe_tag <= (48'($urandom) & ~(48'h3 << CPN_PT_SLOT_LSB)) | (48'(slot) << CPN_PT_SLOT_LSB);
      pe_err_residue <= 16'd1 << $urandom_range(0, 15);
      @(posedge clk);
      pe_valid <= 1'b0;
      pe_err_residue <= 16'd0;
      @(posedge clk);
    end
    if (inject[CPN_EF_RANGE]) begin
      pe_valid <= 1'b1;
      pe_tag <= 48'(slot) << CPN_PT_SLOT_LSB;
      pe_err_range <= 16'd1 << $urandom_range(0, 15);
      @(posedge clk);
      pe_valid <= 1'b0;
      pe_err_range <= 16'd0;
      @(posedge clk);
    end
    // ECC events come from cbuf by half, or from a landing row or a write engine store by
    // tile slot.
    if (inject[CPN_EF_ECC_UNCORR]) begin
      case ($urandom_range(0, 2))
        0: begin
          cb_ecc_uncorr <= 1'b1;
          cb_ecc_uncorr_half <= half;
        end
        1: begin
          rd_ev_uncorr <= 1'b1;
          rd_ev_slot   <= slot;
        end
        default: wr_ecc_uncorr_slot <= 4'd1 << slot;
      endcase
      @(posedge clk);
      cb_ecc_uncorr <= 1'b0;
      rd_ev_uncorr <= 1'b0;
      wr_ecc_uncorr_slot <= 4'd0;
    end
    if (inject[CPN_EF_ECC_CORR]) begin
      case ($urandom_range(0, 2))
        0: begin
          cb_ecc_corr <= 1'b1;
          cb_ecc_corr_half <= half;
        end
        1: begin
          rd_ev_corr  <= 1'b1;
          rd_ecc_corr <= 1'b1;
          rd_ev_slot  <= slot;
        end
        default: begin
          wr_ecc_corr_slot  <= 4'd1 << slot;
          wr_ecc_corr_count <= 3'd1;
        end
      endcase
      @(posedge clk);
      cb_ecc_corr <= 1'b0;
      rd_ev_corr <= 1'b0;
      rd_ecc_corr <= 1'b0;
      wr_ecc_corr_slot <= 4'd0;
      wr_ecc_corr_count <= 3'd0;
    end
    if (inject[CPN_EF_RRESP]) begin
      rd_ev_resp <= 1'b1;
      rd_ev_slot <= slot;
      @(posedge clk);
      rd_ev_resp <= 1'b0;
      @(posedge clk);
    end
    if (inject[CPN_EF_BRESP]) begin
      wr_done_valid <= 1'b1;
      wr_done_slot  <= slot;
      wr_done_err   <= 1'b1;
      @(posedge clk);
      wr_done_valid <= 1'b0;
      wr_done_err   <= 1'b0;
      @(posedge clk);
    end
    event_busy = 0;
  endtask

  // OPEN AND CLOSE
  task automatic open_tile(input logic [1:0] slot, input bit half);
    while (open_busy || half_filling[half]) @(posedge clk);
    open_busy = 1;
    half_filling[half] = 1;
    open_valid <= 1'b1;
    open_slot  <= slot;
    open_half  <= half;
    @(posedge clk);
    open_valid <= 1'b0;
    @(posedge clk);
    open_busy = 0;
  endtask

  // A replay opens its slot again while the last beat of the old attempt may still be on its
  // way through the fill tree. That beat must not reach the new attempt's sums.
  task automatic stale_open(input logic [1:0] slot, input bit half);
    int lead = $urandom_range(0, 3);  // cycles from the stale beat to the open
    open_tile(slot, half);
    while (open_busy || fill_busy) @(posedge clk);
    open_busy = 1;
    fill_busy = 1;
    for (int c = 0; c <= lead; c++) begin
      if (c == 0) begin
        tap_fill_valid <= 1'b1;
        tap_fill_half  <= half;
        tap_fill_word  <= 13'(16 * $urandom_range(0, 15));
        tap_fill_wmask <= 16'hFFFF;
        for (int e = 0; e < 32; e++) tap_fill_data[W*e+:W] <= random_below(cfg_p);
      end
      if (c == lead) begin
        open_valid <= 1'b1;
        open_slot  <= slot;
        open_half  <= half;
      end
      @(posedge clk);
      tap_fill_valid <= 1'b0;
      open_valid <= 1'b0;
    end
    @(posedge clk);
    open_busy = 0;
    fill_busy = 0;
  endtask

  // The result comes back as {restage, pass, flags}, or all x when none came.
  task automatic close_tile(input logic [1:0] slot, output logic [17:0] got);
    while (close_busy) @(posedge clk);
    close_busy = 1;
    close_valid <= 1'b1;
    close_slot  <= slot;
    @(posedge clk);
    close_valid <= 1'b0;
    @(posedge clk);
    close_busy = 0;
    for (int t = 0; t < 4000 && results[slot].size() == 0; t++) @(posedge clk);
    got = 'x;
    if (results[slot].size() == 0) fail($sformatf("no result for slot %0d", slot));
    else got = results[slot].pop_front();
  endtask

  // One tile on one slot and half: open, fill, drain, close and the result.
  // corrupt: 0 none, 1 an input, 2 an output, 3 a lost fill beat, 4 a lost drain beat, 5 a
  // beat of the old attempt tapped just before the open, which must not count
  task automatic run_tile(input logic [1:0] slot, input bit half, input int rows, input int corrupt,
                          input bit near_p, input logic [15:0] inject);
    int n = 1 << cfg_log_n;
    int log_n = cfg_log_n;
    int live = rows * n;
    logic [W-1:0] p = cfg_p;
    logic [W-1:0] x[] = new[live];
    logic [W-1:0] y[] = new[live];
    int beats = live / 32;
    int order[$];
    int victim;
    logic [17:0] got;
    bit expect_pass;
    logic [15:0] expect_flags;

    // inputs, and outputs that meet both identities row by row
    for (int r = 0; r < rows; r++) begin
      logic [W-1:0] row_sum = 0;
      logic [W-1:0] out_sum = 0;
      for (int i = 0; i < n; i++) begin
        x[r*n+i] = near_p ? p - W'($urandom_range(1, 3)) : random_below(p);
        row_sum  = add_mod(row_sum, x[r*n+i], p);
      end
      y[r*n]  = row_sum;
      out_sum = row_sum;
      for (int j = 1; j < n - 1; j++) begin
        y[r*n+j] = near_p ? p - W'($urandom_range(1, 3)) : random_below(p);
        out_sum  = add_mod(out_sum, y[r*n+j], p);
      end
      y[r*n+n-1] = sub_mod(times_pow2(x[r*n], log_n, p), out_sum, p);
    end

    victim = $urandom_range(0, live - 1);
    if (corrupt == 1) x[victim] = add_mod(x[victim], 1, p);
    if (corrupt == 2) y[victim] = add_mod(y[victim], W'($urandom_range(1, 1000)), p);

    if (corrupt == 5) stale_open(slot, half);
    else open_tile(slot, half);

    // fill, bursts in random order, some split in two taps
    // Each signal gets one assignment per time step, and the port is held for
    // the whole fill.
    for (int b = 0; b < beats; b++) order.push_back(b);
    order.shuffle();
    while (fill_busy) @(posedge clk);
    fill_busy = 1;
    foreach (order[k]) begin
      int b = order[k];
      logic [15:0] first_mask = 16'hFFFF;
      if (corrupt == 3 && b == victim / 32) continue;
      if ($urandom_range(0, 3) == 0) first_mask = 16'($urandom);
      for (int part = 0; part < 2; part++) begin
        logic [15:0] mask = part ? ~first_mask : first_mask;
        if (mask == 0) continue;
        tap_fill_valid <= 1'b1;
        tap_fill_half  <= half;
        tap_fill_word  <= 13'(16 * b);
        tap_fill_wmask <= mask;
        for (int e = 0; e < 32; e++) tap_fill_data[W*e+:W] <= mask[e/2] ? x[32*b+e] : random_word();
        @(posedge clk);
        if ($urandom_range(0, 2) == 0) begin
          tap_fill_valid <= 1'b0;
          @(posedge clk);
        end
      end
    end
    tap_fill_valid <= 1'b0;
    @(posedge clk);
    fill_busy = 0;

    half_filling[half] = 0;

    // flag events while the tile is open
    inject_events(slot, half, inject);

    // drain, outputs in row order with output 0 of each row marked
    order.shuffle();
    while (drain_busy) @(posedge clk);
    drain_busy = 1;
    foreach (order[k]) begin
      int b = order[k];
      logic [31:0] first_mask = 32'hFFFF_FFFF;
      if (corrupt == 4 && b == victim / 32) continue;
      if ($urandom_range(0, 3) == 0) first_mask = $urandom;
      for (int part = 0; part < 2; part++) begin
        logic [31:0] mask = part ? ~first_mask : first_mask;
        logic [31:0] first = 0;
        if (mask == 0) continue;
        for (int e = 0; e < 32; e++) first[e] = ((32 * b + e) % n == 0);
        tap_drain_valid <= 1'b1;
        tap_drain_slot  <= slot;
        tap_drain_emask <= mask;
        tap_drain_first <= first & mask;
        for (int e = 0; e < 32; e++) tap_drain_data[W*e+:W] <= mask[e] ? y[32*b+e] : random_word();
        @(posedge clk);
        if ($urandom_range(0, 2) == 0) begin
          tap_drain_valid <= 1'b0;
          @(posedge clk);
        end
      end
    end
    tap_drain_valid <= 1'b0;
    @(posedge clk);
    drain_busy = 0;

    close_tile(slot, got);
    if (got === 'x) return;
    expect_flags = inject | ((corrupt != 0 && corrupt != 5) ? 16'd1 << CPN_EF_NTT_CHECK : 16'd0);
    expect_pass = (expect_flags & ~(16'd1 << CPN_EF_ECC_CORR)) == 0;
    if (got[17]) fail($sformatf("slot %0d of an NTT pass asks for a restage", slot));
    if (got[16] != expect_pass || got[15:0] != expect_flags)
      fail($sformatf(
           "slot %0d log n %0d rows %0d corrupt %0d: pass %0b flags %04h, expected %0b %04h",
           slot,
           log_n,
           rows,
           corrupt,
           got[16],
           got[15:0],
           expect_pass,
           expect_flags
           ));
  endtask

  task automatic set_field(input int bits, input int log_n);
    logic [W-1:0] p = random_word();
    if (bits < W) p = p & ((W'(1) << bits) - 1);
    p[bits-1] = 1'b1;
    p[0] = 1'b1;
    cfg_p <= p;
    cfg_log_n <= 5'(log_n);
    cfg_valid <= 1'b1;
    @(posedge clk);
  endtask

  // RANGE CHECK OF READ BEATS
  int sw_due_q[$];  // the cycle each beat's answer is due
  logic [15:0] sw_flags_q[$];

  task automatic range_beats(input int count);
    for (int i = 0; i < count; i++) begin
      logic [15:0] flags = 0;
      for (int port = 0; port < 2; port++) begin
        automatic bit valid = $urandom_range(0, 1);
        automatic logic [1:0] kind = 2'($urandom_range(0, 3));
        tap_beat_valid[port] <= valid;
        tap_beat_kind[2*port+:2] <= kind;
        tap_beat_slot[2*port+:2] <= 2'($urandom);
        for (int e = 0; e < 2; e++) begin
          logic [W-1:0] v;
          case ($urandom_range(
              0, 5
          ))
            0: v = cfg_p;
            1: v = cfg_p - 1;
            2: v = cfg_p + W'($urandom_range(1, 5));
            3: v = ~W'(0);
            default: v = random_below(cfg_p);
          endcase
          tap_beat_data[512*port+W*e+:W] <= v;
          if (valid && v >= cfg_p && (kind == 0 || kind == 2)) flags[CPN_EF_INPUT] = 1'b1;
          if (valid && v >= cfg_p && kind == 1) flags[CPN_EF_TABLE] = 1'b1;
        end
      end
      sw_due_q.push_back(cycle + 3);
      sw_flags_q.push_back(flags);
      @(posedge clk);
    end
    tap_beat_valid <= 2'b00;
  endtask

  // Constant check failures from the lanes, one register to the output.
  task automatic const_errors(input int count);
    for (int i = 0; i < count; i++) begin
      logic bad = ($urandom_range(0, 3) == 0);
      pe_err_const <= bad;
      if (bad) begin
        sw_due_q.push_back(cycle + 2);
        sw_flags_q.push_back(16'd1 << CPN_EF_CONST);
      end
      @(posedge clk);
    end
    pe_err_const <= 1'b0;
  endtask

  int sw_seen = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      automatic logic [15:0] want = 0;
      if (sw_due_q.size() != 0 && sw_due_q[0] == cycle) begin
        void'(sw_due_q.pop_front());
        want = sw_flags_q.pop_front();
      end
      if (sw_err_valid != (want != 0) || (sw_err_valid && sw_err_flags != want))
        fail($sformatf("sw_err %0b flags %04h, expected %04h", sw_err_valid, sw_err_flags, want));
      if (sw_err_valid) sw_seen++;
    end
  end

  // CORRECTED ERROR COUNT
  int corr_pulses = 0;
  always @(posedge clk) if (corr_inc && rst_n) corr_pulses++;

  // Counts of corrected words, mostly of one word a source, or the most that each
  // source can give in a cycle when full is set.
  task automatic corrected_burst(input int cycles, output int events, input bit full = 0);
    events = 0;
    for (int i = 0; i < cycles; i++) begin
      automatic int a = full ? 64 : ($urandom_range(0, 7) == 0) ? $urandom_range(2, 64) : $urandom_range(0, 1);
      automatic int b = full ? 16 : ($urandom_range(0, 2) == 0) ? $urandom_range(1, 2) : 0;
      automatic int c = full ? 16 : ($urandom_range(0, 3) == 0) ? $urandom_range(1, 16) : 0;
      automatic bit d = full || $urandom_range(0, 3) == 0;
      automatic int e = full ? 7 : ($urandom_range(0, 2) == 0) ? $urandom_range(1, 4) : 0;
      cb_ecc_corr_count <= 7'(a);
      tb_ecc_corr_count <= 5'(b);
      xc_ecc_corr_count <= 5'(c);
      rd_ecc_corr <= d;
      wr_ecc_corr_count <= 3'(e);
      events += a + b + c + d + e;
      @(posedge clk);
    end
    cb_ecc_corr_count <= 7'd0;
    tb_ecc_corr_count <= 5'd0;
    xc_ecc_corr_count <= 5'd0;
    rd_ecc_corr <= 1'b0;
    wr_ecc_corr_count <= 3'd0;
  endtask

  // TRANSPOSE CHECKSUM MODEL
  // Both sums are written from the definition: staged position i = 128 r + c
  // and tbuf entry e = 128 c + r holding it, weights i + 1, residues mod
  // 2^32 - 1.
  localparam int SIDE = 128;
  localparam int XTILE = SIDE * SIDE;
  localparam longint M32 = 64'hFFFF_FFFF;

  function automatic longint residue(input logic [W-1:0] v);
    longint r = 0;
    for (int k = 0; k < W / 32; k++) r = (r + longint'(v[32*k+:32])) % M32;
    return r;
  endfunction

  function automatic int source_of(input int entry);
    return SIDE * (entry % SIDE) + entry / SIDE;
  endfunction

  // corrupt: 0 none, 1 a swapped pair, 2 a lost element, 3 a changed value
  // inject: 0 none, 1 cbuf flag on the half, 2 transpose read flag on the
  // half, 3 RRESP of a staging burst, 4 tbuf flag, 5 input out of range
  task automatic run_xtile(input logic [1:0] slot, input bit half, input int corrupt,
                           input int inject);
    logic [W-1:0] x[] = new[XTILE];
    logic [W-1:0] drained[] = new[XTILE];
    bit lost[] = new[XTILE];
    longint stage_sum = 0;
    longint drain_sum = 0;
    int first_entry;
    int second_entry;
    logic [17:0] got;
    logic [15:0] expect_flags = 0;
    bit expect_restage;
    bit mismatch;

    for (int i = 0; i < XTILE; i++) x[i] = random_word();
    for (int e = 0; e < XTILE; e++) begin
      drained[e] = x[source_of(e)];
      lost[e] = 1'b0;
    end
    first_entry = $urandom_range(0, XTILE - 1);
    case (corrupt)
      1: begin
        do second_entry = $urandom_range(0, XTILE - 1);
        while (residue(drained[second_entry]) == residue(drained[first_entry]));
        drained[first_entry] = x[source_of(second_entry)];
        drained[second_entry] = x[source_of(first_entry)];
      end
      2: lost[first_entry] = 1'b1;
      3: drained[first_entry][$urandom_range(0, W - 1)] ^= 1'b1;
      default: ;
    endcase

    for (int i = 0; i < XTILE; i++) stage_sum = (stage_sum + (i + 1) * residue(x[i])) % M32;
    for (int e = 0; e < XTILE; e++)
    if (!lost[e]) drain_sum = (drain_sum + (source_of(e) + 1) * residue(drained[e])) % M32;
    mismatch = stage_sum != drain_sum;
    if ((corrupt != 0) != mismatch) fail($sformatf("checksum model: corrupt %0d mismatch %0b", corrupt, mismatch));

    open_tile(slot, half);

    // staging, some bursts split and some fill writes of another step between
    while (fill_busy) @(posedge clk);
    fill_busy = 1;
    for (int b = 0; b < XTILE / 32; b++) begin
      logic [15:0] first_mask = ($urandom_range(0, 7) == 0) ? 16'($urandom) : 16'hFFFF;
      for (int part = 0; part < 2; part++) begin
        logic [15:0] mask = part ? ~first_mask : first_mask;
        if (mask == 0) continue;
        tap_fill_valid <= 1'b1;
        tap_fill_half  <= half;
        tap_fill_step  <= CPN_STEP_STAGING;
        tap_fill_word  <= 13'(16 * b);
        tap_fill_wmask <= mask;
        for (int e = 0; e < 32; e++) tap_fill_data[W*e+:W] <= mask[e/2] ? x[32*b+e] : random_word();
        @(posedge clk);
      end
      if ($urandom_range(0, 31) == 0) begin
        tap_fill_step  <= CPN_STEP_FILL;
        tap_fill_wmask <= 16'hFFFF;
        for (int e = 0; e < 32; e++) tap_fill_data[W*e+:W] <= random_word();
        @(posedge clk);
      end
    end
    tap_fill_valid <= 1'b0;
    tap_fill_step  <= CPN_STEP_FILL;
    @(posedge clk);
    fill_busy = 0;
    half_filling[half] = 0;

    // flag events
    while (event_busy) @(posedge clk);
    event_busy = 1;
    case (inject)
      1: begin
        cb_ecc_uncorr <= 1'b1;
        cb_ecc_uncorr_half <= half;
        expect_flags[CPN_EF_ECC_UNCORR] = 1'b1;
      end
      2: begin
        xc_ecc_corr <= 1'b1;
        xc_ecc_half <= half;
        expect_flags[CPN_EF_ECC_CORR] = 1'b1;
      end
      3: begin
        rd_ev_resp <= 1'b1;
        rd_ev_slot <= slot;
        expect_flags[CPN_EF_RRESP] = 1'b1;
      end
      4: begin
        tb_ecc_uncorr <= 1'b1;
        tb_ecc_drain  <= 1'b1;
        tb_ecc_slot   <= slot;
        expect_flags[CPN_EF_ECC_UNCORR] = 1'b1;
      end
      5: begin
        tap_beat_valid <= 2'b01;
        tap_beat_kind  <= 4'd0;
        tap_beat_slot  <= {2'd0, slot};
        tap_beat_data  <= {768'd0, cfg_p};
        sw_due_q.push_back(cycle + 3);
        sw_flags_q.push_back(16'd1 << CPN_EF_INPUT);
      end
      // an uncorrectable landing word of a staged row, and one of a drain burst buffer,
      // which needs only the move and the drain repeated
      6: begin
        rd_ev_uncorr <= 1'b1;
        rd_ev_slot   <= slot;
        expect_flags[CPN_EF_ECC_UNCORR] = 1'b1;
      end
      7: begin
        wr_ecc_uncorr_slot <= 4'd1 << slot;
        expect_flags[CPN_EF_ECC_UNCORR] = 1'b1;
      end
      default: ;
    endcase
    @(posedge clk);
    {cb_ecc_uncorr, xc_ecc_corr, rd_ev_resp, rd_ev_uncorr, tb_ecc_uncorr, tb_ecc_drain} <= '0;
    wr_ecc_uncorr_slot <= 4'd0;
    tap_beat_valid <= 2'b00;
    @(posedge clk);
    event_busy = 0;
    expect_restage = inject != 0 && inject != 4 && inject != 7;

    // transposed drain, entries in order, 32 a beat
    while (drain_busy) @(posedge clk);
    drain_busy = 1;
    for (int b = 0; b < XTILE / 32; b++) begin
      logic [31:0] mask = 32'hFFFF_FFFF;
      for (int e = 0; e < 32; e++) if (lost[32*b+e]) mask[e] = 1'b0;
      tap_drain_valid <= 1'b1;
      tap_drain_xpose <= 1'b1;
      tap_drain_slot  <= slot;
      tap_drain_emask <= mask;
      tap_drain_first <= 32'(32 * b);
      for (int e = 0; e < 32; e++) tap_drain_data[W*e+:W] <= mask[e] ? drained[32*b+e] : random_word();
      @(posedge clk);
      if ($urandom_range(0, 5) == 0) begin
        tap_drain_valid <= 1'b0;
        @(posedge clk);
      end
    end
    tap_drain_valid <= 1'b0;
    tap_drain_xpose <= 1'b0;
    @(posedge clk);
    drain_busy = 0;

    close_tile(slot, got);
    if (got === 'x) return;
    if (mismatch) expect_flags[CPN_EF_XPOSE_CHECK] = 1'b1;
    if (got[15:0] != expect_flags || got[16] != ((expect_flags & ~(16'd1 << CPN_EF_ECC_CORR)) == 0)
        || got[17] != expect_restage)
      fail($sformatf(
           "transpose slot %0d corrupt %0d inject %0d: restage %0b pass %0b flags %04h, expected %0b %04h",
           slot,
           corrupt,
           inject,
           got[17],
           got[16],
           got[15:0],
           expect_restage,
           expect_flags
           ));
    xtiles++;
  endtask

  int xtiles = 0;

  // MAIN
  initial begin
    int events;
    int pulses;
    static logic [3:0] xkinds[] = '{CPN_PASS_T0, CPN_PASS_S2, CPN_PASS_T3};
    static
    int
    kinds[] = '{
        CPN_EF_RESIDUE,
        CPN_EF_RANGE,
        CPN_EF_ECC_UNCORR,
        CPN_EF_ECC_CORR,
        CPN_EF_RRESP,
        CPN_EF_BRESP
    };
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    // clean tiles over every row length, one slot at a time
    for (int log_n = 5; log_n <= LOG_TILE; log_n++) begin
      set_field($urandom_range(64, 256), log_n);
      run_tile(2'($urandom), 1'($urandom), (log_n <= 10) ? (1 << (10 - log_n)) : 1, 0, 0, 0);
    end

    // corrupted inputs, outputs and lost beats
    for (int i = 0; i < 12; i++) begin
      set_field($urandom_range(64, 256), $urandom_range(5, 10));
      run_tile(2'($urandom), 1'($urandom), $urandom_range(1, 4), 1 + i % 4, 0, 0);
    end

    // a replay that opens its slot again just after a beat of the old attempt
    for (int i = 0; i < 8; i++) begin
      set_field($urandom_range(64, 256), $urandom_range(5, 10));
      run_tile(2'($urandom), 1'($urandom), $urandom_range(1, 4), 5, 0, 0);
    end

    // flags, a tile passes with a corrected error alone
    foreach (kinds[k]) begin
      set_field(256, 6);
      run_tile(2'($urandom), 1'($urandom), 2, 0, 0, 16'd1 << kinds[k]);
    end

    // a lockstep mismatch flags every open slot
    set_field(200, 7);
    ls_mismatch <= 1'b1;
    run_tile(2'd1, 1'b0, 1, 0, 0, 16'd1 << CPN_EF_LOCKSTEP);
    ls_mismatch <= 1'b0;
    @(posedge clk);

    // full tiles with a modulus just under 2^256 and inputs near p
    cfg_p <= ~W'(0) - W'(188);
    cfg_log_n <= 5'd14;
    @(posedge clk);
    run_tile(2'd3, 1'b1, 1, 0, 1, 0);
    cfg_log_n <= 5'd5;
    @(posedge clk);
    run_tile(2'd0, 1'b0, 512, 0, 1, 0);

    // tiles in parallel on both halves, one filling while another drains
    for (int round = 0; round < 6; round++) begin
      set_field($urandom_range(64, 256), $urandom_range(5, 9));
      fork
        run_tile(2'd0, 1'b0, 2, (round == 2) ? 1 : 0, 0, 0);
        begin
          wait_cycles($urandom_range(0, 40));
          run_tile(2'd1, 1'b1, 3, (round == 3) ? 2 : 0, 0, 0);
        end
        begin
          wait_cycles($urandom_range(20, 80));
          run_tile(2'd2, 1'b0, 1, 0, 0, 0);
        end
      join
    end

    // transpose tiles: clean, corrupted, with flags, two at once
    set_field(255, 14);
    foreach (xkinds[k]) begin
      pass_kind <= xkinds[k];
      @(posedge clk);
      run_xtile(2'($urandom), 1'($urandom), 0, 0);
    end
    for (int corrupt = 1; corrupt <= 3; corrupt++) run_xtile(2'($urandom), 1'($urandom), corrupt, 0);
    for (int inject = 1; inject <= 7; inject++) run_xtile(2'($urandom), 1'($urandom), 0, inject);
    run_xtile(2'd1, 1'b0, 1, 4);
    fork
      run_xtile(2'd2, 1'b0, 0, 0);
      begin
        wait_cycles($urandom_range(0, 200));
        run_xtile(2'd3, 1'b1, 2, 1);
      end
    join
    // a tbuf drain read error flags its own tile only
    fork
      run_xtile(2'd0, 1'b0, 0, 0);
      begin
        wait_cycles($urandom_range(0, 200));
        run_xtile(2'd1, 1'b1, 0, 4);
      end
    join
    pass_kind <= CPN_PASS_NTT;
    @(posedge clk);
    if (xtiles != 18) fail($sformatf("%0d transpose tiles checked", xtiles));

    // A sequencer halted for a lockstep resync has no job but can still close a tile whose
    // drain was answered. The window holds the tile until the clear, and no verdict comes
    // while no job runs.
    set_field(200, 6);
    open_tile(2'd2, 1'b0);
    half_filling[0] = 0;
    wait_cycles(3);
    cfg_valid <= 1'b0;
    wait_cycles(2);
    close_valid <= 1'b1;
    close_slot  <= 2'd2;
    @(posedge clk);
    close_valid <= 1'b0;
    wait_cycles(60);
    if (results[2].size() != 0) fail("a verdict came while no job ran");
    if (dut.open_q != 4'b0100) fail($sformatf("window %b before the clear, expected 0100", dut.open_q));
    clear <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
    if (dut.open_q != 4'b0000) fail($sformatf("window %b after the clear", dut.open_q));
    set_field(200, 6);
    run_tile(2'd2, 1'b0, 2, 0, 0, 0);

    // range checks of read beats
    set_field(255, 8);
    range_beats(400);
    wait_cycles(5);
    if (sw_seen == 0) fail("no range violation seen");

    // held constants that failed their check
    pulses = sw_seen;
    const_errors(100);
    wait_cycles(5);
    if (sw_seen == pulses) fail("no constant error seen");

    // corrected error pulses, several sources at once
    pulses = corr_pulses;
    corrected_burst(20, events);
    wait_cycles(events + 50);
    if (corr_pulses - pulses != events)
      fail($sformatf("%0d corrected pulses, expected %0d", corr_pulses - pulses, events));

    // a burst long enough that the backlog spills past 287
    pulses = corr_pulses;
    corrected_burst(300, events);
    if (dut.corr_spill_q == 0) fail("the backlog did not spill");
    wait_cycles(events + 50);
    if (corr_pulses - pulses != events)
      fail($sformatf("%0d corrected pulses after a spill, expected %0d", corr_pulses - pulses, events));

    // every source at its most, in a short burst and in one that spills
    for (int cycles = 1; cycles <= 60; cycles += 59) begin
      pulses = corr_pulses;
      corrected_burst(cycles, events, 1);
      wait_cycles(events + 50);
      if (corr_pulses - pulses != events)
        fail($sformatf("%0d corrected pulses after %0d full cycles, expected %0d", corr_pulses - pulses,
                       cycles, events));
    end

    wait_cycles(10);
    if (errors == 0) $display("PASS");
    else $error("tb_chk: %0d errors", errors);
    $finish;
  end

endmodule
