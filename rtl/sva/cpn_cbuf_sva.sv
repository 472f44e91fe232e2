// Bound checker of the coefficient buffer.
module cpn_cbuf_sva #(
    parameter int LANES    = 16,
    parameter int WORD_W   = 256,
    parameter int LOG_TILE = 14
) (
    input logic clk,
    input logic rst_n,

    input logic                cr_valid,
    input logic                cr_half,
    input logic [LOG_TILE-2:0] cr_word,
    input logic [         3:0] cr_shift,
    input logic [         2:0] cr_span,

    input logic             pe_valid,
    input logic [     47:0] pe_tag,
    input logic [LANES-1:0] pe_lane_en,

    input logic                      sw_valid,
    input logic                      sw_ready,
    input logic                      sw_half,
    input logic [      LOG_TILE-2:0] sw_word,
    input logic [               4:0] sw_step,
    input logic [         LANES-1:0] sw_wmask,
    input logic [2*LANES*WORD_W-1:0] sw_data,

    input logic                sr_valid,
    input logic                sr_ready,
    input logic                sr_half,
    input logic [LOG_TILE-2:0] sr_word,
    input logic [         3:0] sr_shift,
    input logic [ 2*LANES-1:0] sr_mask,
    input logic [         4:0] sr_step,
    input logic [        15:0] sr_tag,

    // internal
    input logic                          op_valid,
    input logic [          LOG_TILE-2:0] op_base,
    input logic [                   3:0] op_shift,
    input logic [                   1:0] read_here,
    input logic [                   1:0] wb_here,
    input logic [                   1:0] sw_here,
    input logic                          xc_bank_valid,  // transpose read phase, from cpn_cbuf_xr
    input logic                          xc_bank_half,
    input logic [                   1:0] xc_here,
    input logic                          wb_valid,
    input logic                          wb_take,
    input logic                          wb_next,
    input logic                          lane_valid,
    input logic                          lane_stream,
    input logic [                   3:0] lane_shift,
    input logic [                   2:0] lane_span,
    input logic [(4*LANES*LOG_TILE)-1:0] lane_pos
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int BANKS = 2 * LANES;
  localparam int LOG_BANKS = $clog2(BANKS);
  localparam int WORD_BITS = LOG_TILE - 1;

  function automatic logic [LOG_BANKS-1:0] bank_of(logic [WORD_BITS-1:0] word);
    logic [LOG_BANKS-1:0] bank = '0;
    for (int i = 0; i < WORD_BITS; i++) bank[i%LOG_BANKS] ^= word[i];
    return bank;
  endfunction

  // Every word of a double-cycle or gather in its own bank.
  function automatic logic gather_spread(logic [WORD_BITS-1:0] base, logic [3:0] shift);
    logic [BANKS-1:0] seen = '0;
    for (int k = 0; k < BANKS; k++) seen[bank_of(base|WORD_BITS'(k<<shift))] = 1'b1;
    return &seen;
  endfunction

  function automatic logic burst_spread(logic [WORD_BITS-1:0] base);
    logic [BANKS-1:0] seen = '0;
    int count = 0;
    for (int k = 0; k < LANES; k++) begin
      if (!seen[bank_of(base|WORD_BITS'(k))]) count++;
      seen[bank_of(base|WORD_BITS'(k))] = 1'b1;
    end
    return count == LANES;
  endfunction

  // BANK ACCESS
  a_gather_banks :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> gather_spread(
      op_base, op_shift
  ))
  else $error("two words of one read in one bank");

  a_burst_banks :
  assert property (@(posedge clk) disable iff (!rst_n) sw_valid && sw_ready |-> burst_spread(
      sw_word
  ))
  else $error("two words of one burst in one bank");

  // The stream write and the transpose read are admitted a cycle ahead, by
  // a prediction of the compute reads and write-backs of the cycle in which
  // they reach the banks.
  for (genvar half = 0; half < 2; half++) begin : g_half
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {read_here[half], wb_here[half], sw_here[half], xc_here[half]}
    ))
    else $error("two accesses to the banks of half %0d in one cycle", half);

    // A transpose read phase takes the bank commands of its half ahead of
    // everything else, so any other access of that cycle would be lost. The
    // phase is the output of cpn_cbuf_xr, which issues it when the half_free
    // of this unit says so: a fault on either side shows here.
    a_xc_alone :
    assert property (@(posedge clk) disable iff (!rst_n)
        xc_bank_valid && xc_bank_half == half |-> !read_here[half] && !wb_here[half]
        && !sw_here[half])
    else $error("transpose read phase beside another access to the banks of half %0d", half);
  end

  // SEQUENCER RULES
  a_read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cr_valid |=> !(cr_valid && cr_half == $past(
      cr_half
  )))
  else $error("compute reads on one half in consecutive cycles");

  a_read_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_valid |-> int'(cr_shift) <= WORD_BITS - LOG_BANKS && int'(cr_span) <= LOG_BANKS
      && (cr_word & (WORD_BITS'(BANKS - 1) << cr_shift)) == '0)
  else $error("compute read with a bad shift, span or base");

  a_gather_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_valid |-> int'(sr_shift) <= WORD_BITS - LOG_BANKS
      && (sr_word & (WORD_BITS'(BANKS - 1) << sr_shift)) == '0)
  else $error("gather with a bad shift or base");

  a_burst_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_valid |-> (sw_word & WORD_BITS'(LANES - 1)) == '0)
  else $error("stream write not aligned to a burst");

  // RESULT PAIRS
  wire       pe_dest_here = pe_valid && (pe_tag[CPN_PT_DEST_LSB+:2] == CPN_DEST_CBUF
      || pe_tag[CPN_PT_DEST_LSB+:2] == CPN_DEST_FILL);
  wire pe_second = pe_tag[CPN_PT_SECOND];
  wire [47:0] pe_pair_tag = pe_tag & ~(48'd1 << CPN_PT_SECOND);

  a_pair_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_dest_here && !pe_second |=> pe_dest_here && pe_second
      && pe_pair_tag == $past(
      pe_pair_tag
  ))
  else $error("first result cycle not followed by its second");

  a_pair_first :
  assert property (@(posedge clk) disable iff (!rst_n) pe_dest_here && pe_second |-> $past(
      pe_dest_here && !pe_second
  ))
  else $error("second result cycle without its first");

  // Both elements of a word are written together, so their lanes agree.
  for (genvar pair = 0; pair < LANES / 2; pair++) begin : g_pair
    a_word_lanes :
    assert property (@(posedge clk) disable iff (!rst_n)
        pe_dest_here && (pe_tag[CPN_PT_DEST_LSB+:2] == CPN_DEST_FILL
        || pe_tag[CPN_PT_SPAN_LSB+:3] != 3'd0)
        |-> pe_lane_en[2*pair] == pe_lane_en[2*pair+1])
    else $error("lanes %0d and %0d share a word but not an enable", 2 * pair, 2 * pair + 1);
  end

  // WRITE-BACK SKID
  a_skid_once :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && !wb_take |=> wb_take)
  else $error("write-back held for a second cycle");

  a_skid_free :
  assert property (@(posedge clk) disable iff (!rst_n) wb_next |-> !(wb_valid && !wb_take))
  else $error("write-back overrun while one is held");

  // BUTTERFLY PARTNERS
  for (genvar lane = 0; lane < 2 * LANES; lane++) begin : g_lane
    wire [LOG_TILE-1:0] pos_u = lane_pos[lane*LOG_TILE+:LOG_TILE];
    wire [LOG_TILE-1:0] pos_v = lane_pos[(2*LANES+lane)*LOG_TILE+:LOG_TILE];
    wire [3:0] span_bit = (lane_span == 3'd0) ? 4'd0 : lane_shift + 4'(lane_span);
    a_partner :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_valid && !lane_stream |-> !pos_u[span_bit] && pos_v == (pos_u | (LOG_TILE'(1) << span_bit)))
    else $error("lane %0d does not hold a butterfly pair", lane);
  end

  // HANDSHAKES
  a_sw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_valid && !sw_ready |=> sw_valid && $stable(
      {sw_half, sw_word, sw_step, sw_wmask, sw_data}
  ))
  else $error("stream write dropped or changed before ready");

  a_sr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_valid && !sr_ready |=> sr_valid && $stable(
      {sr_half, sr_word, sr_shift, sr_mask, sr_step, sr_tag}
  ))
  else $error("stream read dropped or changed before ready");

endmodule

bind cpn_cbuf cpn_cbuf_sva #(
    .LANES   (LANES),
    .WORD_W  (WORD_W),
    .LOG_TILE(LOG_TILE)
) u_cbuf_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .cr_valid     (cr_valid),
    .cr_half      (cr_half),
    .cr_word      (cr_word),
    .cr_shift     (cr_shift),
    .cr_span      (cr_span),
    .pe_valid     (pe_valid),
    .pe_tag       (pe_tag),
    .pe_lane_en   (pe_lane_en),
    .sw_valid     (sw_valid),
    .sw_ready     (sw_ready),
    .sw_half      (sw_half),
    .sw_word      (sw_word),
    .sw_step      (sw_step),
    .sw_wmask     (sw_wmask),
    .sw_data      (sw_data),
    .sr_valid     (sr_valid),
    .sr_ready     (sr_ready),
    .sr_half      (sr_half),
    .sr_word      (sr_word),
    .sr_shift     (sr_shift),
    .sr_mask      (sr_mask),
    .sr_step      (sr_step),
    .sr_tag       (sr_tag),
    .op_valid     (op_valid),
    .op_base      (op_base),
    .op_shift     (op_shift),
    .read_here    ({g_half[1].read_here, g_half[0].read_here}),
    .wb_here      ({g_half[1].wb_here, g_half[0].wb_here}),
    .sw_here      ({g_half[1].sw_here, g_half[0].sw_here}),
    .xc_here      ({g_half[1].xc_here, g_half[0].xc_here}),
    .xc_bank_valid(u_xr.bank_valid),
    .xc_bank_half (u_xr.bank_half),
    .wb_valid     (wb_valid),
    .wb_take      (wb_take),
    .wb_next      (u_wb.valid_w1),
    .lane_valid   (u_rd.valid_s3),
    .lane_stream  (u_rd.stream_s3),
    .lane_shift   (u_rd.shift_s3),
    .lane_span    (u_rd.span_s3),
    .lane_pos     (u_rd.lane_pos_s3)
);
