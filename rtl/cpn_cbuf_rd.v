// Coefficient buffer read pipeline from the banks to the lanes and the drain.
module cpn_cbuf_rd #(
    parameter integer LANES    = 16,
    parameter integer WORD_W   = 256,
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,

    // accepted read, the cycle the bank commands are registered
    input wire                       op_valid,
    input wire                       op_stream,  // gather for the drain, else a double-cycle
    input wire                       op_half,
    input wire [       LOG_TILE-2:0] op_base,
    input wire [                3:0] op_shift,
    input wire [                2:0] op_span,
    input wire [                4:0] op_step,
    input wire                       op_tile,
    input wire [        2*LANES-1:0] op_mask,
    input wire [               15:0] op_tag,
    input wire [$clog2(2*LANES)-1:0] op_fold,
    input wire [                2:0] op_rot,

    // bank data, two cycles after op_valid
    input wire [2*LANES*(2*WORD_W+WORD_W/4)-1:0] half0_rdata,
    input wire [2*LANES*(2*WORD_W+WORD_W/4)-1:0] half1_rdata,

    // compute operands
    output reg                    cr_rvalid,
    output reg                    cr_rsecond,
    output reg [LANES*WORD_W-1:0] cr_u,
    output reg [LANES*WORD_W-1:0] cr_v,

    // drain gather
    output reg                      sr_rvalid,
    output reg [              15:0] sr_rtag,
    output reg [4*LANES*WORD_W-1:0] sr_data,

    // SECDED results
    output reg                         ecc_corr,
    output reg                         ecc_corr_half,
    output reg                         ecc_uncorr,
    output reg                         ecc_uncorr_half,
    output reg [$clog2(4*LANES+1)-1:0] ecc_corr_count    // corrected words, a cycle after ecc_corr
);

  localparam integer BANKS = 2 * LANES;
  localparam integer LOG_BANKS = $clog2(BANKS);
  localparam integer ELEMS = 2 * BANKS;
  localparam integer WORD_BITS = LOG_TILE - 1;
  localparam integer ELEM_W = WORD_W + WORD_W / 8;
  localparam integer SLOT_W = 2 * ELEM_W;

  integer                 i;

  // CONTROL PIPELINE
  reg                     valid_s1;
  reg                     valid_s2;
  reg                     valid_s3;
  reg                     valid_s4;
  reg                     valid_s5;
  reg                     stream_s1;
  reg                     stream_s2;
  reg                     stream_s3;
  reg                     stream_s4;
  reg                     stream_s5;
  reg                     half_s1;
  reg                     half_s2;
  reg                     half_s3;
  reg                     half_s4;
  reg                     half_s5;
  reg     [WORD_BITS-1:0] base_s1;
  reg     [WORD_BITS-1:0] base_s2;
  reg     [WORD_BITS-1:0] base_s3;
  reg     [          3:0] shift_s1;
  reg     [          3:0] shift_s2;
  reg     [          3:0] shift_s3;
  reg     [          2:0] span_s1;
  reg     [          2:0] span_s2;
  reg     [          2:0] span_s3;
  reg     [          4:0] step_s1;
  reg     [          4:0] step_s2;
  reg     [          4:0] step_s3;
  reg     [          4:0] step_s4;
  reg                     tile_s1;
  reg                     tile_s2;
  reg                     tile_s3;
  reg                     tile_s4;
  reg     [    BANKS-1:0] mask_s1;
  reg     [    BANKS-1:0] mask_s2;
  reg     [    BANKS-1:0] mask_s3;
  reg     [         15:0] tag_s1;
  reg     [         15:0] tag_s2;
  reg     [         15:0] tag_s3;
  reg     [         15:0] tag_s4;
  reg     [         15:0] tag_s5;
  reg     [LOG_BANKS-1:0] fold_s1;
  reg     [LOG_BANKS-1:0] fold_s2;
  reg     [          2:0] rot_s1;
  reg     [          2:0] rot_s2;
  reg     [          2:0] rot_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= op_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  always @(posedge clk) begin
    stream_s1 <= op_stream;
    half_s1   <= op_half;
    base_s1   <= op_base;
    shift_s1  <= op_shift;
    span_s1   <= op_span;
    step_s1   <= op_step;
    tile_s1   <= op_tile;
    mask_s1   <= op_mask;
    tag_s1    <= op_tag;
    fold_s1   <= op_fold;
    rot_s1    <= op_rot;

    stream_s2 <= stream_s1;
    half_s2   <= half_s1;
    base_s2   <= base_s1;
    shift_s2  <= shift_s1;
    span_s2   <= span_s1;
    step_s2   <= step_s1;
    tile_s2   <= tile_s1;
    mask_s2   <= mask_s1;
    tag_s2    <= tag_s1;
    fold_s2   <= fold_s1;
    rot_s2    <= rot_s1;

    stream_s3 <= stream_s2;
    half_s3   <= half_s2;
    base_s3   <= base_s2;
    shift_s3  <= shift_s2;
    span_s3   <= span_s2;
    step_s3   <= step_s2;
    tile_s3   <= tile_s2;
    mask_s3   <= mask_s2;
    tag_s3    <= tag_s2;
    rot_s3    <= rot_s2;

    stream_s4 <= stream_s3;
    half_s4   <= half_s3;
    step_s4   <= step_s3;
    tile_s4   <= tile_s3;
    tag_s4    <= tag_s3;

    stream_s5 <= stream_s4;
    half_s5   <= half_s4;
    tag_s5    <= tag_s4;
  end

  // XOR NETWORK
  wire [BANKS*SLOT_W-1:0] bank_data_s2 = half_s2 ? half1_rdata : half0_rdata;
  wire [BANKS*SLOT_W-1:0] slot_data_s2;
  reg  [BANKS*SLOT_W-1:0] slot_data_s3;

  cpn_cbuf_xnet #(
      .LOG_SLOTS(LOG_BANKS),
      .SLOT_W   (SLOT_W)
  ) u_xnet (
      .sel (fold_s2),
      .din (bank_data_s2),
      .dout(slot_data_s2)
  );

  always @(posedge clk) slot_data_s3 <= slot_data_s2;

  // ROTATION AND SPAN MOVE
  wire [   ELEMS*ELEM_W-1:0] lane_code_s3;
  wire [ ELEMS*LOG_TILE-1:0] lane_pos_s3;
  wire [ELEMS*LOG_BANKS-1:0] lane_index_s3;
  reg  [   ELEMS*ELEM_W-1:0] lane_code_s4;
  reg  [ ELEMS*LOG_TILE-1:0] lane_pos_s4;
  reg  [          ELEMS-1:0] lane_live_s3;
  reg  [          ELEMS-1:0] lane_live_s4;
  reg  [          ELEMS-1:0] lane_live_s5;

  cpn_cbuf_lane_perm #(
      .LOG_BANKS(LOG_BANKS),
      .ELEM_W   (ELEM_W)
  ) u_lane_perm (
      .rot (rot_s3),
      .span(span_s3),
      .din (slot_data_s3),
      .dout(lane_code_s3)
  );

  // Positions come from the request alone, not from the data path, so that
  // the tag check catches a routing fault.
  cpn_cbuf_lane_pos #(
      .LOG_BANKS(LOG_BANKS),
      .WORD_BITS(WORD_BITS)
  ) u_lane_pos (
      .base (base_s3),
      .shift(shift_s3),
      .span (span_s3),
      .pos  (lane_pos_s3),
      .index(lane_index_s3)
  );

  always @* begin
    for (i = 0; i < ELEMS; i = i + 1)
    lane_live_s3[i] = mask_s3[lane_index_s3[i*LOG_BANKS+:LOG_BANKS]];
  end

  always @(posedge clk) begin
    lane_code_s4 <= lane_code_s3;
    lane_pos_s4  <= lane_pos_s3;
    lane_live_s4 <= lane_live_s3;
    lane_live_s5 <= lane_live_s4;
  end

  // SECDED DECODE
  wire [ELEMS*WORD_W-1:0] lane_data_s5;
  wire [       ELEMS-1:0] lane_corr_s5;
  wire [       ELEMS-1:0] lane_uncorr_s5;

  genvar elem;
  generate
    for (elem = 0; elem < ELEMS; elem = elem + 1) begin : g_dec
      wire [13:0] pos_s4 = lane_pos_s4[elem*LOG_TILE+:LOG_TILE];
      cpn_ecc_dec u_dec (
          .clk   (clk),
          .code  (lane_code_s4[elem*ELEM_W+:ELEM_W]),
          .tile  (tile_s4),
          .half  (half_s4),
          .pos   (pos_s4),
          .step  (step_s4),
          .data  (lane_data_s5[elem*WORD_W+:WORD_W]),
          .corr  (lane_corr_s5[elem]),
          .uncorr(lane_uncorr_s5[elem])
      );
    end
  endgenerate

  // Words outside the mask were never read, so their lanes get zero and
  // their flags are dropped. An uncorrectable element is zeroed as well,
  // because its raw bits may exceed p and the PE takes only reduced operands.
  reg [ELEMS*WORD_W-1:0] live_data_s5;

  always @* begin
    for (i = 0; i < ELEMS; i = i + 1)
    live_data_s5[i*WORD_W+:WORD_W] = (lane_live_s5[i] && !lane_uncorr_s5[i]) ?
        lane_data_s5[i*WORD_W+:WORD_W] : {WORD_W{1'b0}};
  end

  // OUTPUT REGISTERS
  reg                    second_pending;
  reg [LANES*WORD_W-1:0] hold_u;
  reg [LANES*WORD_W-1:0] hold_v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_rvalid      <= 1'b0;
      cr_rsecond     <= 1'b0;
      second_pending <= 1'b0;
      sr_rvalid      <= 1'b0;
      ecc_corr       <= 1'b0;
      ecc_uncorr     <= 1'b0;
    end else begin
      cr_rvalid      <= (valid_s5 && !stream_s5) || second_pending;
      cr_rsecond     <= !(valid_s5 && !stream_s5) && second_pending;
      second_pending <= valid_s5 && !stream_s5;
      sr_rvalid      <= valid_s5 && stream_s5;
      ecc_corr       <= valid_s5 && |(lane_corr_s5 & lane_live_s5);
      ecc_uncorr     <= valid_s5 && |(lane_uncorr_s5 & lane_live_s5);
    end
  end

  // CORRECTION COUNT
  // Every corrected word of an access counts. The words are counted a cycle
  // after the decoders to keep the count tree out of their stage.
  reg  [          ELEMS-1:0] corr_words_s6;
  wire [$clog2(ELEMS+1)-1:0] corr_words_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_words_s6  <= {ELEMS{1'b0}};
      ecc_corr_count <= {$clog2(ELEMS + 1) {1'b0}};
    end else begin
      corr_words_s6  <= valid_s5 ? lane_corr_s5 & lane_live_s5 : {ELEMS{1'b0}};
      ecc_corr_count <= corr_words_count;
    end
  end

  cpn_ones #(
      .LOG_W($clog2(ELEMS))
  ) u_corr_ones (
      .bits (corr_words_s6),
      .count(corr_words_count)
  );

  // Lane element {role, cycle, lane}: role 0 is u, role 1 is v. A gather
  // decodes with span 0, where lane element {e, k} is element e of word k.
  always @(posedge clk) begin
    ecc_corr_half   <= half_s5;
    ecc_uncorr_half <= half_s5;
    if (valid_s5 && !stream_s5) begin
      cr_u   <= live_data_s5[0*LANES*WORD_W+:LANES*WORD_W];
      hold_u <= live_data_s5[1*LANES*WORD_W+:LANES*WORD_W];
      cr_v   <= live_data_s5[2*LANES*WORD_W+:LANES*WORD_W];
      hold_v <= live_data_s5[3*LANES*WORD_W+:LANES*WORD_W];
    end else if (second_pending) begin
      cr_u <= hold_u;
      cr_v <= hold_v;
    end
    if (valid_s5 && stream_s5) begin
      sr_rtag <= tag_s5;
      for (i = 0; i < BANKS; i = i + 1) begin
        sr_data[(2*i)*WORD_W+:WORD_W]   <= live_data_s5[i*WORD_W+:WORD_W];
        sr_data[(2*i+1)*WORD_W+:WORD_W] <= live_data_s5[(BANKS+i)*WORD_W+:WORD_W];
      end
    end
  end

endmodule
