// Bound checker of the top-level wiring between units.
module cpn_ntt_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        pe_issue_valid,
    input logic [ 1:0] pe_issue_src,
    input logic [47:0] pe_issue_tag,
    input logic        cr_rvalid,
    input logic        cr_rsecond,
    input logic        tr_rvalid
);

  localparam logic [1:0] SRC_COMPUTE = 2'd0;
  localparam int PT_SECOND = 2;

  // COMPUTE OPERANDS MEET THEIR ISSUE
  property p_compute_has_operands;
    @(posedge clk) disable iff (!rst_n)
      (pe_issue_valid && pe_issue_src == SRC_COMPUTE) |-> (cr_rvalid && tr_rvalid);
  endproperty
  a_compute_has_operands :
  assert property (p_compute_has_operands);

  property p_compute_half_matches;
    @(posedge clk) disable iff (!rst_n)
      (pe_issue_valid && pe_issue_src == SRC_COMPUTE) |-> (cr_rsecond == pe_issue_tag[PT_SECOND]);
  endproperty
  a_compute_half_matches :
  assert property (p_compute_half_matches);

  property p_operands_are_used;
    @(posedge clk) disable iff (!rst_n)
      cr_rvalid |-> (pe_issue_valid && pe_issue_src == SRC_COMPUTE);
  endproperty
  a_operands_are_used :
  assert property (p_operands_are_used);


endmodule

bind cpn_ntt cpn_ntt_sva u_cpn_ntt_sva (
    .clk(clk),
    .rst_n(rst_n),
    .pe_issue_valid(pe_issue_valid),
    .pe_issue_src(pe_issue_src),
    .pe_issue_tag(pe_issue_tag),
    .cr_rvalid(cr_rvalid),
    .cr_rsecond(cr_rsecond),
    .tr_rvalid(tr_rvalid)
);
