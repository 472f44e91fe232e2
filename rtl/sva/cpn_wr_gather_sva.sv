// Drain gather checker: one gather at a time and one row a cycle on the tap.
module cpn_wr_gather_sva (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic issuing,
    input logic tap_cbuf,
    input logic tap_line
);

  // ISSUE
  take_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> !issuing);

  // TAP
  // The drain tap carries one row a cycle, so cbuf and tbuf rows never meet there.
  tap_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(tap_cbuf && tap_line));

endmodule

bind cpn_wr_gather cpn_wr_gather_sva u_cpn_wr_gather_sva (
    .clk(clk),
    .rst_n(rst_n),
    .take(take),
    .issuing(issuing),
    .tap_cbuf(tap_valid_q),
    .tap_line(xt_valid)
);
