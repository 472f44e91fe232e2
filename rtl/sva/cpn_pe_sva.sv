// Bound checker of the processing element array.
module cpn_pe_sva #(
    parameter int LANES  = 16,
    parameter int WORD_W = 256
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [      WORD_W-1:0] ctx_p,
    input logic [        WORD_W:0] ctx_mu,
    input logic [             8:0] ctx_k,
    input logic                    issue_valid,
    input logic [             1:0] issue_src,
    input logic                    issue_op,
    input logic [       LANES-1:0] issue_lane_en,
    input logic [            47:0] issue_tag,
    input logic [LANES*WORD_W-1:0] cmp_u,
    input logic [LANES*WORD_W-1:0] cmp_v,
    input logic [LANES*WORD_W-1:0] cmp_w,
    input logic [LANES*WORD_W-1:0] fill_a,
    input logic [LANES*WORD_W-1:0] fill_b,
    input logic [LANES*WORD_W-1:0] drain_a,
    input logic [LANES*WORD_W-1:0] drain_b,
    input logic                    out_valid,
    input logic [       LANES-1:0] out_lane_en,
    input logic [            47:0] out_tag,
    input logic [LANES*WORD_W-1:0] out_x,
    input logic [LANES*WORD_W-1:0] out_y,
    input logic [       LANES-1:0] out_err_residue,
    input logic [       LANES-1:0] out_err_range
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LAT = CPN_PE_LAT;

  // cycles since reset, saturating at the pipeline depth
  int sva_age;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_age <= 0;
    else if (sva_age < LAT) sva_age <= sva_age + 1;
  end

  // issues still in the pipeline, newest first
  logic [LAT-1:0] sva_flight;
  logic [LANES-1:0] sva_lane_en[LAT];
  logic [47:0] sva_tag[LAT];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sva_flight <= '0;
    else sva_flight <= {sva_flight[LAT-2:0], issue_valid};
  end
  always_ff @(posedge clk) begin
    sva_lane_en[0] <= issue_lane_en;
    sva_tag[0] <= issue_tag;
    for (int i = 1; i < LAT; i++) begin
      sva_lane_en[i] <= sva_lane_en[i-1];
      sva_tag[i] <= sva_tag[i-1];
    end
  end

  // FLAGS ONLY WITH A RESULT
  a_flag_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((out_err_residue | out_err_range) & ~({LANES{out_valid}} & out_lane_en)) == '0)
  else $error("error flag on a lane without a result");

  // FIXED LATENCY AND PASS-THROUGH
  a_valid_delay :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == sva_flight[LAT-1])
  else $error("out_valid is not issue_valid delayed by the pipeline depth");

  a_lane_en_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sva_age >= LAT && out_valid) |-> (out_lane_en == sva_lane_en[LAT-1]))
  else $error("out_lane_en differs from the issue");

  a_tag_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sva_age >= LAT && out_valid) |-> (out_tag == sva_tag[LAT-1]))
  else $error("out_tag differs from the issue");

  // KNOWN OUTPUTS
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_lane_en, out_tag, out_x, out_y, out_err_residue, out_err_range}
  ))
  else $error("unknown output bits with out_valid");

  a_known_valid :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("out_valid unknown");

  // FIELD STATIC WHILE RESULTS ARE PENDING
  // The field may change together with the first issue of a job.
  a_field_static :
  assert property (@(posedge clk) disable iff (!rst_n) (sva_flight[LAT-2:0] != '0) |-> $stable(
      {ctx_p, ctx_mu, ctx_k}
  ))
  else $error("field constants changed with results pending");

  // OPERANDS BELOW P
  // Operands below p come from results below p. A fault injector that forces a
  // lane result at or above p breaks that assumption for every later operand
  // of the same tile, in any lane, until the tile is replayed, so it names the
  // tile's window slot here for that time. Only a fault injector writes
  // fault_waive, by hierarchical reference; the design has no path to it and
  // it stays zero outside fault tests. The range check of the lanes
  // themselves is never waived.
  logic [3:0] fault_waive;
  initial fault_waive = '0;
  wire waived = fault_waive[issue_tag[CPN_PT_SLOT_LSB+:2]];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire live = issue_valid & issue_lane_en[lane] & ~waived;
      wire [WORD_W-1:0] mul_a = (issue_src == CPN_SRC_FILL) ? fill_a[lane*WORD_W+:WORD_W] :
                                (issue_src == CPN_SRC_DRAIN) ? drain_a[lane*WORD_W+:WORD_W] :
                                cmp_v[lane*WORD_W+:WORD_W];
      wire [WORD_W-1:0] mul_b = (issue_src == CPN_SRC_FILL) ? fill_b[lane*WORD_W+:WORD_W] :
                                (issue_src == CPN_SRC_DRAIN) ? drain_b[lane*WORD_W+:WORD_W] :
                                cmp_w[lane*WORD_W+:WORD_W];
      a_operands_below_p :
      assert property (@(posedge clk) disable iff (!rst_n)
          live |-> (mul_a < ctx_p && mul_b < ctx_p &&
                    (issue_op != CPN_OP_BFLY || cmp_u[lane*WORD_W+:WORD_W] < ctx_p)))
      else $error("lane %0d operand not below p", lane);
    end
  endgenerate

endmodule

bind cpn_pe cpn_pe_sva #(
    .LANES (LANES),
    .WORD_W(WORD_W)
) u_cpn_pe_sva (.*);
