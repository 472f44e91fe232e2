// R channel input registers of both read ports and the beat tap for range checks.
module cpn_rd_beat #(
    parameter integer BEAT_W = 512
) (
    input wire clk,
    input wire rst_n,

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

    // registered beats, a port each
    output reg [       1:0] r_valid,
    output reg [       1:0] r_last,
    output reg [       3:0] r_id0,
    output reg [       3:0] r_id1,
    output reg [       1:0] r_resp0,
    output reg [       1:0] r_resp1,
    output reg [BEAT_W-1:0] r_data0,
    output reg [BEAT_W-1:0] r_data1,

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

  // INPUT REGISTERS
  reg [1:0] rready_q;

  assign m0_rready = rready_q[0];
  assign m1_rready = rready_q[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 2'b00;
      r_valid  <= 2'b00;
      r_last   <= 2'b00;
      r_id0    <= 4'd0;
      r_id1    <= 4'd0;
      r_resp0  <= CPN_RESP_OKAY;
      r_resp1  <= CPN_RESP_OKAY;
    end else begin
      rready_q <= 2'b11;
      r_valid  <= {m1_rvalid & rready_q[1], m0_rvalid & rready_q[0]};
      r_last   <= {m1_rlast, m0_rlast};
      r_id0    <= m0_rid;
      r_id1    <= m1_rid;
      r_resp0  <= m0_rresp;
      r_resp1  <= m1_rresp;
    end
  end

  always @(posedge clk) begin
    r_data0 <= m0_rdata;
    r_data1 <= m1_rdata;
  end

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
    tap_data_q[0] <= r_data0;
    tap_data_q[1] <= r_data1;
  end

  assign tap_kind = {tap_kind_q[1], tap_kind_q[0]};
  assign tap_slot = {tap_slot_q[1], tap_slot_q[0]};
  assign tap_data = {tap_data_q[1], tap_data_q[0]};

endmodule
