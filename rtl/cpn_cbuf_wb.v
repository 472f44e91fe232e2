// Coefficient buffer write-back of butterfly results and fill products.
module cpn_cbuf_wb #(
    parameter integer LANES    = 16,
    parameter integer WORD_W   = 256,
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,

    // results from cpn_pe
    input wire                    pe_valid,
    input wire [            47:0] pe_tag,
    input wire                    pe_tile,
    input wire [       LANES-1:0] pe_lane_en,
    input wire [LANES*WORD_W-1:0] pe_x,
    input wire [LANES*WORD_W-1:0] pe_y,

    // bank write, held until taken
    output reg                                             wb_valid,
    output reg                                             wb_half,
    input  wire                                            wb_take,
    output wire                                            wb_valid_next,
    output wire                                            wb_half_next,
    output wire                                            pair_valid,     // a pair completes now
    output wire                                            pair_half,
    output wire [                             2*LANES-1:0] wb_bank_en,
    output reg  [2*LANES*(LOG_TILE-1-$clog2(2*LANES))-1:0] wb_bank_addr,
    output wire [         2*LANES*(2*WORD_W+WORD_W/4)-1:0] wb_bank_data,

    // fill products as written, one cycle before the bank write
    output wire                      fill_valid,
    output wire                      fill_half,
    output wire                      fill_stage,
    output wire [      LOG_TILE-2:0] fill_word,
    output wire [         LANES-1:0] fill_wmask,
    output wire [2*LANES*WORD_W-1:0] fill_data
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer BANKS = 2 * LANES;
  localparam integer LOG_BANKS = $clog2(BANKS);
  localparam integer ELEMS = 2 * BANKS;
  localparam integer WORD_BITS = LOG_TILE - 1;
  localparam integer ADDR_W = WORD_BITS - LOG_BANKS;
  localparam integer ELEM_W = WORD_W + WORD_W / 8;
  localparam integer LANE_W = ELEM_W + 1;  // element code and its write enable
  localparam integer SLOT_W = 2 * LANE_W;
  localparam integer CODE_W = 2 * ELEM_W;

  integer i;

  // RESULT TAG
  wire [1:0] tag_dest = pe_tag[CPN_PT_DEST_LSB+:2];
  wire tag_second = pe_tag[CPN_PT_SECOND];
  wire tag_stage = (tag_dest == CPN_DEST_STAGE);
  wire tag_fill = (tag_dest == CPN_DEST_FILL) || tag_stage;
  wire arrive_a = pe_valid && (tag_dest == CPN_DEST_CBUF || tag_fill);
  wire half_a = pe_tag[CPN_PT_HALF];
  wire [WORD_BITS-1:0] base_a = pe_tag[CPN_PT_WORD_LSB+:WORD_BITS];

  // A fill burst is 16 consecutive words, which is a double-cycle with shift
  // 0 whose span bit is the top of the local index, u lanes only.
  wire [3:0] shift_a = tag_fill ? 4'd0 : pe_tag[CPN_PT_SHIFT_LSB+:4];
  wire [2:0] span_a = tag_fill ? LOG_BANKS[2:0] : pe_tag[CPN_PT_SPAN_LSB+:3];
  wire [4:0] step_a = tag_stage ? CPN_STEP_STAGING : (tag_fill ? CPN_STEP_FILL : pe_tag[CPN_PT_STEP_LSB+:5]);

  // ENCODE AT THE LANES
  wire [ELEMS*LOG_TILE-1:0] lane_pos_a;
  /* verilator lint_off UNUSEDSIGNAL */
  // Word enables travel with the data, so the word indices are not needed.
  wire [ELEMS*LOG_BANKS-1:0] lane_index_a;
  wire [(LOG_BANKS<<LOG_BANKS)-1:0] index_w1;
  /* verilator lint_on UNUSEDSIGNAL */

  cpn_cbuf_lane_pos #(
      .LOG_BANKS(LOG_BANKS),
      .WORD_BITS(WORD_BITS)
  ) u_lane_pos (
      .base (base_a),
      .shift(shift_a),
      .span (span_a),
      .pos  (lane_pos_a),
      .index(lane_index_a)
  );

  wire [2*LANES*LANE_W-1:0] cycle_code_a;  // {role, lane} of this cycle

  genvar role;
  genvar lane;
  generate
    for (role = 0; role < 2; role = role + 1) begin : g_role
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam integer FIRST = role * BANKS + lane;
        localparam integer SECOND = FIRST + LANES;
        wire [LOG_TILE-1:0] pos = tag_second ? lane_pos_a[SECOND*LOG_TILE+:LOG_TILE] :
            lane_pos_a[FIRST*LOG_TILE+:LOG_TILE];
        wire [WORD_W-1:0] data = (role == 0) ? pe_x[lane*WORD_W+:WORD_W] : pe_y[lane*WORD_W+:WORD_W];
        wire [ELEM_W-1:0] code;
        cpn_ecc_enc u_enc (
            .data(data),
            .tile(pe_tile),
            .half(half_a),
            .pos (pos),
            .step(step_a),
            .code(code)
        );
        assign cycle_code_a[(role*LANES+lane)*LANE_W+:LANE_W] = {
          pe_lane_en[lane] && !(tag_fill && role == 1), code
        };
      end
    end
  endgenerate

  // COLLECT THE DOUBLE-CYCLE
  // Both cycles of a result pair arrive back to back, so one register holds
  // the pair and is read in the cycle after the second one.
  reg [ELEMS*LANE_W-1:0] lane_code_w1;
  reg                    valid_w1;
  reg                    fill_w1;
  reg                    stage_w1;
  reg                    half_w1;
  reg [   WORD_BITS-1:0] base_w1;
  reg [             3:0] shift_w1;
  reg [             2:0] span_w1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_w1 <= 1'b0;
    else valid_w1 <= pair_valid;
  end

  always @(posedge clk) begin
    if (arrive_a) begin
      for (i = 0; i < 2 * LANES; i = i + 1) begin
        if (tag_second)
          lane_code_w1[((i/LANES)*BANKS+LANES+(i%LANES))*LANE_W+:LANE_W] <= cycle_code_a[i*LANE_W+:LANE_W];
        else
          lane_code_w1[((i/LANES)*BANKS+(i%LANES))*LANE_W+:LANE_W] <= cycle_code_a[i*LANE_W+:LANE_W];
      end
    end
    if (arrive_a && tag_second) begin
      fill_w1  <= tag_fill;
      stage_w1 <= tag_stage;
      half_w1  <= half_a;
      base_w1  <= base_a;
      shift_w1 <= shift_a;
      span_w1  <= span_a;
    end
  end

  // FILL TAP
  assign fill_valid = valid_w1 && fill_w1;
  assign fill_half  = half_w1;
  assign fill_stage = stage_w1;
  assign fill_word  = base_w1;

  genvar elem;
  genvar part;
  generate
    for (elem = 0; elem < 2 * LANES; elem = elem + 1) begin : g_tap
      for (part = 0; part < WORD_W / 64; part = part + 1) begin : g_part
        assign fill_data[elem*WORD_W+64*part+:64] = lane_code_w1[elem*LANE_W+72*part+:64];
      end
    end
    for (elem = 0; elem < LANES; elem = elem + 1) begin : g_tap_mask
      assign fill_wmask[elem] = lane_code_w1[(2*elem)*LANE_W+ELEM_W] && lane_code_w1[(2*elem+1)*LANE_W+ELEM_W];
    end
  endgenerate

  // SPAN MOVE AND ROTATION BACK
  wire [ELEMS*LANE_W-1:0] slot_code_w1;
  wire [   LOG_BANKS-1:0] fold_w1;
  wire [             2:0] rot_w1;
  wire [BANKS*ADDR_W-1:0] addr_w1;
  reg  [ELEMS*LANE_W-1:0] slot_code_w2;
  reg  [   LOG_BANKS-1:0] fold_w2;

  cpn_cbuf_bank_addr #(
      .LOG_BANKS(LOG_BANKS),
      .WORD_BITS(WORD_BITS)
  ) u_bank_addr (
      .base (base_w1),
      .shift(shift_w1),
      .fold (fold_w1),
      .rot  (rot_w1),
      .index(index_w1),
      .addr (addr_w1)
  );

  cpn_cbuf_bank_perm #(
      .LOG_BANKS(LOG_BANKS),
      .ELEM_W   (LANE_W)
  ) u_bank_perm (
      .rot (rot_w1),
      .span(span_w1),
      .din (lane_code_w1),
      .dout(slot_code_w1)
  );

  assign pair_valid    = arrive_a && tag_second;
  assign pair_half     = half_a;
  assign wb_valid_next = valid_w1 || (wb_valid && !wb_take);
  assign wb_half_next  = valid_w1 ? half_w1 : wb_half;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_valid <= 1'b0;
    else wb_valid <= wb_valid_next;
  end

  always @(posedge clk) begin
    if (valid_w1) begin
      slot_code_w2 <= slot_code_w1;
      fold_w2      <= fold_w1;
      wb_half      <= half_w1;
      wb_bank_addr <= addr_w1;
    end
  end

  // XOR NETWORK TO THE BANKS
  wire [BANKS*SLOT_W-1:0] bank_code_w2;

  cpn_cbuf_xnet #(
      .LOG_SLOTS(LOG_BANKS),
      .SLOT_W   (SLOT_W)
  ) u_xnet (
      .sel (fold_w2),
      .din (slot_code_w2),
      .dout(bank_code_w2)
  );

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [LANE_W-1:0] even = bank_code_w2[bank*SLOT_W+:LANE_W];
      wire [LANE_W-1:0] odd = bank_code_w2[bank*SLOT_W+LANE_W+:LANE_W];
      assign wb_bank_en[bank] = even[ELEM_W] && odd[ELEM_W];
      assign wb_bank_data[bank*CODE_W+:CODE_W] = {odd[ELEM_W-1:0], even[ELEM_W-1:0]};
    end
  endgenerate

endmodule
