// Lane issue arbiter: compute first, stream multiplies in the free cycles.
module cpn_seq_arb #(
    parameter integer LANES = 16
) (
    input wire clk,
    input wire rst_n,
    input wire clear,

    // compute of the next cycle, fixed once its read is issued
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
  localparam [47:0] SECOND_BIT = 48'd1 << CPN_PT_SECOND;

  // ISSUE REGISTERS
  reg issue_valid_q;
  reg [1:0] issue_src_q;
  reg issue_op_q;
  reg [LANES-1:0] issue_lane_en_q;
  reg [47:0] issue_tag_q;
  reg fill_q;  // fill multiply issued in this cycle
  reg drain_q;  // drain multiply issued in this cycle

  // GRANT
  // The issue of the next cycle is worked out here and registered, so that it
  // reaches cpn_pe with the operands, and cpn_agen offers its compute a cycle
  // ahead for that. A multiply request is held until it is granted, so a
  // request seen now is still there when its grant goes out. Compute reads
  // leave cpn_agen on even cycles after reset, so compute pairs take the lanes
  // on even and odd cycles in that order. A multiply pair may only begin on an
  // even cycle and then keeps the odd one, so the two halves of a pair are
  // never split by a compute pair or by the other stream.
  reg pair_phase;  // phase of this cycle, matches the read phase in cpn_agen
  reg fill_first;  // round robin between the two streams
  wire fill_owed = fill_q & ~fm_tag[CPN_PT_SECOND];
  wire drain_owed = drain_q & ~dm_tag[CPN_PT_SECOND];
  wire fill_waiting = fm_req & ~fill_q;  // a request taken now is not a new one
  wire drain_waiting = dm_req & ~drain_q;
  wire pair_start = ~ag_pe_valid & pair_phase & ~fill_owed & ~drain_owed;
  wire grant_fill = fill_owed | pair_start & fill_waiting & (fill_first | ~drain_waiting);
  wire grant_drain = drain_owed | pair_start & drain_waiting & ~grant_fill;

  // The requester shows its second half with the tag of the first and the
  // second-cycle bit set, so that tag is made here a cycle early.
  wire [47:0] fill_tag = fill_owed ? (fm_tag | SECOND_BIT) : fm_tag;
  wire [47:0] drain_tag = drain_owed ? (dm_tag | SECOND_BIT) : dm_tag;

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
    end else if (clear) begin
      fill_first <= 1'b1;
    end else if (grant_fill & ~fill_owed) begin
      fill_first <= 1'b0;
    end else if (grant_drain & ~drain_owed) begin
      fill_first <= 1'b1;
    end
  end

  // The issue registers are a pipeline stage and are not cleared with the
  // engine, so that an issue decided in the cycle of a clear still goes out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q          <= 1'b0;
      drain_q         <= 1'b0;
      issue_valid_q   <= 1'b0;
      issue_src_q     <= CPN_SRC_COMPUTE;
      issue_op_q      <= CPN_OP_BFLY;
      issue_lane_en_q <= {LANES{1'b0}};
      issue_tag_q     <= 48'd0;
    end else begin
      fill_q <= grant_fill;
      drain_q <= grant_drain;
      issue_valid_q <= ag_pe_valid | grant_fill | grant_drain;
      issue_src_q <= ag_pe_valid ? CPN_SRC_COMPUTE : (grant_fill ? CPN_SRC_FILL : CPN_SRC_DRAIN);
      issue_op_q <= ag_pe_valid ? CPN_OP_BFLY : CPN_OP_MUL;
      issue_lane_en_q <= ag_pe_valid ? ag_pe_lane_en : (grant_fill ? fm_lane_en : dm_lane_en);
      issue_tag_q <= ag_pe_valid ? ag_pe_tag : (grant_fill ? fill_tag : drain_tag);
    end
  end

  assign fm_grant = fill_q;
  assign dm_grant = drain_q;

  assign pe_issue_valid = issue_valid_q;
  assign pe_issue_src = issue_src_q;
  assign pe_issue_op = issue_op_q;
  assign pe_issue_lane_en = issue_lane_en_q;
  assign pe_issue_tag = issue_tag_q;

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
