// Lane issue arbiter: compute first, stream multiplies in the free cycles.
module cpn_seq_arb #(
    parameter integer LANES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // compute, fixed once its read is issued
    input wire             ag_pe_valid,
    input wire [LANES-1:0] ag_pe_lane_en,
    input wire [     47:0] ag_pe_tag,

    // fill-path multiply
    input  wire             fm_req,
    output wire             fm_grant,
    input  wire [     47:0] fm_tag,
    input  wire [LANES-1:0] fm_lane_en,

    // drain-path multiply
    input  wire             dm_req,
    output wire             dm_grant,
    input  wire [     47:0] dm_tag,
    input  wire [LANES-1:0] dm_lane_en,

    // to cpn_pe
    output wire             pe_issue_valid,
    output wire [      1:0] pe_issue_src,
    output wire             pe_issue_op,
    output wire [LANES-1:0] pe_issue_lane_en,
    output wire [     47:0] pe_issue_tag,

    // skip a compute read so that a waiting multiply gets its cycle
    output wire ag_hold
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // A held read frees two lane cycles CPN_CB_RD_LAT cycles later, so the
  // hold lasts two cycles (one read slot) and then waits for that gap.
  localparam integer HOLD_CYCLES = 2;
  localparam integer COOL_CYCLES = CPN_CB_RD_LAT + 3;

  // GRANT
  // Compute reads leave cpn_agen on even cycles after reset, so compute pairs
  // take the lanes on even and odd cycles in that order. A multiply pair may
  // only begin on an even cycle and then keeps the odd one, so the two halves
  // of a pair are never split by a compute pair or by the other stream.
  reg  pair_phase;  // matches the read phase in cpn_agen
  reg  fill_first;  // round robin between the two streams
  reg  fill_owed;  // second cycle of a fill pair
  reg  drain_owed;  // second cycle of a drain pair
  wire pair_start = ~ag_pe_valid & ~pair_phase & ~fill_owed & ~drain_owed;
  wire grant_fill = fill_owed ? fm_req : pair_start & fm_req & (fill_first | ~dm_req);
  wire grant_drain = drain_owed ? dm_req : pair_start & dm_req & ~grant_fill;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_phase <= 1'b0;
    end else begin
      pair_phase <= ~pair_phase;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_first <= 1'b1;
      fill_owed  <= 1'b0;
      drain_owed <= 1'b0;
    end else if (clear) begin
      fill_first <= 1'b1;
      fill_owed  <= 1'b0;
      drain_owed <= 1'b0;
    end else begin
      fill_owed  <= grant_fill & ~fill_owed;
      drain_owed <= grant_drain & ~drain_owed;
      if (grant_fill & ~fill_owed) begin
        fill_first <= 1'b0;
      end else if (grant_drain & ~drain_owed) begin
        fill_first <= 1'b1;
      end
    end
  end

  assign fm_grant = grant_fill;
  assign dm_grant = grant_drain;

  assign pe_issue_valid = ag_pe_valid | grant_fill | grant_drain;
  assign pe_issue_src = ag_pe_valid ? CPN_SRC_COMPUTE : (grant_fill ? CPN_SRC_FILL : CPN_SRC_DRAIN);
  assign pe_issue_op = ag_pe_valid ? CPN_OP_BFLY : CPN_OP_MUL;
  assign pe_issue_lane_en = ag_pe_valid ? ag_pe_lane_en : (grant_fill ? fm_lane_en : dm_lane_en);
  assign pe_issue_tag = ag_pe_valid ? ag_pe_tag : (grant_fill ? fm_tag : dm_tag);

  // HOLD
  reg [2:0] hold_count;
  reg [3:0] cool_count;
  wire waiting = (fm_req | dm_req) & ag_pe_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count <= 3'd0;
      cool_count <= 4'd0;
    end else if (clear) begin
      hold_count <= 3'd0;
      cool_count <= 4'd0;
    end else if (hold_count != 3'd0) begin
      hold_count <= hold_count - 3'd1;
    end else if (cool_count != 4'd0) begin
      cool_count <= cool_count - 4'd1;
    end else if (waiting) begin
      hold_count <= HOLD_CYCLES[2:0];
      cool_count <= COOL_CYCLES[3:0];
    end
  end

  assign ag_hold = hold_count != 3'd0;

endmodule
