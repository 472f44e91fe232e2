// R channel input registers of both read ports, the operand range screen and the beat tap.
module cpn_rd_beat #(
    parameter integer BEAT_W = 512
) (
    input wire clk,
    input wire rst_n,

    // modulus of the running job, and the slots that carry descriptor rows
    input wire [BEAT_W/2-1:0] cfg_p,
    input wire [        15:0] raw_map0,
    input wire [        15:0] raw_map1,

    // AXI4 R channels
    input  wire              m0_rvalid,
    output wire              m0_rready,
    input  wire [       3:0] m0_rid,
    input  wire [BEAT_W-1:0] m0_rdata,
    input  wire [       1:0] m0_rresp,
    input  wire              m0_rlast,
    input  wire              m1_rvalid,
    output wire              m1_rready,
    input  wire [       3:0] m1_rid,
    input  wire [BEAT_W-1:0] m1_rdata,
    input  wire [       1:0] m1_rresp,
    input  wire              m1_rlast,

    // registered beats, a port each, with every element not below p replaced by zero
    output reg  [       1:0] r_valid,
    output reg  [       1:0] r_last,
    output reg  [       3:0] r_id0,
    output reg  [       3:0] r_id1,
    output reg  [       1:0] r_resp0,
    output reg  [       1:0] r_resp1,
    output wire [BEAT_W-1:0] r_data0,
    output wire [BEAT_W-1:0] r_data1,
    output wire [       1:0] r_parity0,  // a parity bit for each element
    output wire [       1:0] r_parity1,

    // landing row kind and tile slot of each registered beat
    input wire [2:0] row_kind0,
    input wire [2:0] row_kind1,
    input wire [1:0] row_slot0,
    input wire [1:0] row_slot1,

    // beats as received, to cpn_chk
    output reg  [         1:0] tap_valid,
    output wire [         3:0] tap_kind,
    output wire [         3:0] tap_slot,
    output wire [2*BEAT_W-1:0] tap_data
);

  // The shared include declares far more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] RK_FILL = 3'd0;
  localparam [2:0] RK_TABLE = 3'd1;
  localparam [2:0] RK_DF = 3'd3;
  localparam integer WORD_W = BEAT_W / 2;
  localparam integer CHUNKS = WORD_W / 32;

  // INPUT REGISTERS
  reg [       1:0] rready_q;
  reg [       1:0] in_valid;
  reg [       1:0] in_last;
  reg [       3:0] in_id0;
  reg [       3:0] in_id1;
  reg [       1:0] in_resp0;
  reg [       1:0] in_resp1;
  reg [BEAT_W-1:0] in_data0;
  reg [BEAT_W-1:0] in_data1;

  assign m0_rready = rready_q[0];
  assign m1_rready = rready_q[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 2'b00;
      in_valid <= 2'b00;
      in_last  <= 2'b00;
      in_id0   <= 4'd0;
      in_id1   <= 4'd0;
      in_resp0 <= CPN_RESP_OKAY;
      in_resp1 <= CPN_RESP_OKAY;
    end else begin
      rready_q <= 2'b11;
      in_valid <= {m1_rvalid & rready_q[1], m0_rvalid & rready_q[0]};
      in_last  <= {m1_rlast, m0_rlast};
      in_id0   <= m0_rid;
      in_id1   <= m1_rid;
      in_resp0 <= m0_rresp;
      in_resp1 <= m1_rresp;
    end
  end

  always @(posedge clk) begin
    in_data0 <= m0_rdata;
    in_data1 <= m1_rdata;
  end

  // RANGE SCREEN
  // The compare is cut into 32-bit chunks registered with the beat, and the verdict of each
  // element is taken a cycle later. An element not below p is landed as zero so that it never
  // reaches a lane, while the tap keeps the beat as received for the job verdict.
  wire    [2*BEAT_W-1:0] in_data = {in_data1, in_data0};
  reg     [4*CHUNKS-1:0] chunk_lt_q;
  reg     [4*CHUNKS-1:0] chunk_eq_q;
  reg     [         1:0] raw_q;
  reg     [2*BEAT_W-1:0] beat_q;
  reg     [         3:0] below_p;
  reg     [2*BEAT_W-1:0] screened;
  reg     [         3:0] parity;

  integer                e;
  integer                c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_lt_q <= {4 * CHUNKS{1'b0}};
      chunk_eq_q <= {4 * CHUNKS{1'b0}};
      raw_q <= 2'b00;
    end else begin
      for (e = 0; e < 4; e = e + 1) begin
        for (c = 0; c < CHUNKS; c = c + 1) begin
          chunk_lt_q[CHUNKS*e+c] <= in_data[WORD_W*e+32*c+:32] < cfg_p[32*c+:32];
          chunk_eq_q[CHUNKS*e+c] <= in_data[WORD_W*e+32*c+:32] == cfg_p[32*c+:32];
        end
      end
      raw_q <= {raw_map1[in_id1], raw_map0[in_id0]};
    end
  end

  always @(*) begin
    for (e = 0; e < 4; e = e + 1) begin
      below_p[e] = 1'b0;
      for (c = 0; c < CHUNKS; c = c + 1) begin
        if (!chunk_eq_q[CHUNKS*e+c]) below_p[e] = chunk_lt_q[CHUNKS*e+c];
      end
      screened[WORD_W*e+:WORD_W] = beat_q[WORD_W*e+:WORD_W] & {WORD_W{below_p[e] | raw_q[e/2]}};
      parity[e] = (^beat_q[WORD_W*e+:WORD_W]) & (below_p[e] | raw_q[e/2]);
    end
  end

  // BEAT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 2'b00;
      r_last  <= 2'b00;
      r_id0   <= 4'd0;
      r_id1   <= 4'd0;
      r_resp0 <= CPN_RESP_OKAY;
      r_resp1 <= CPN_RESP_OKAY;
    end else begin
      r_valid <= in_valid;
      r_last  <= in_last;
      r_id0   <= in_id0;
      r_id1   <= in_id1;
      r_resp0 <= in_resp0;
      r_resp1 <= in_resp1;
    end
  end

  always @(posedge clk) begin
    beat_q <= in_data;
  end

  assign r_data0   = screened[BEAT_W-1:0];
  assign r_data1   = screened[2*BEAT_W-1:BEAT_W];
  assign r_parity0 = parity[1:0];
  assign r_parity1 = parity[3:2];

  // BEAT TAP
  function automatic [1:0] tap_kind_of;
    input [2:0] row_kind;
    begin
      case (row_kind)
        RK_FILL:  tap_kind_of = 2'd0;
        RK_TABLE: tap_kind_of = 2'd1;
        default:  tap_kind_of = 2'd2;
      endcase
    end
  endfunction

  reg [1:0] tap_kind_q[0:1];
  reg [1:0] tap_slot_q[0:1];
  reg [BEAT_W-1:0] tap_data_q[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid <= 2'b00;
      tap_kind_q[0] <= 2'd0;
      tap_kind_q[1] <= 2'd0;
      tap_slot_q[0] <= 2'd0;
      tap_slot_q[1] <= 2'd0;
    end else begin
      tap_valid <= {
        r_valid[1] & (row_kind1 != RK_DF) & (r_resp1 == CPN_RESP_OKAY),
        r_valid[0] & (row_kind0 != RK_DF) & (r_resp0 == CPN_RESP_OKAY)
      };
      tap_kind_q[0] <= tap_kind_of(row_kind0);
      tap_kind_q[1] <= tap_kind_of(row_kind1);
      tap_slot_q[0] <= row_slot0;
      tap_slot_q[1] <= row_slot1;
    end
  end

  always @(posedge clk) begin
    tap_data_q[0] <= beat_q[BEAT_W-1:0];
    tap_data_q[1] <= beat_q[2*BEAT_W-1:BEAT_W];
  end

  assign tap_kind = {tap_kind_q[1], tap_kind_q[0]};
  assign tap_slot = {tap_slot_q[1], tap_slot_q[0]};
  assign tap_data = {tap_data_q[1], tap_data_q[0]};

endmodule
