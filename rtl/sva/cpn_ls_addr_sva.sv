// Reset pins of the shadow's issue path copies.
module cpn_ls_addr_sva (
    input logic clk,
    input logic rst_n,
    input logic read_rst_n,  // reset pin of the read issue copy
    input logic write_rst_n  // reset pin of the write issue copy
);

  // ASYNCHRONOUS RESETS
  // Static timing does not time the clear arcs of the flops, so a reset pin
  // of the copies may fall only with the unit's own rst_n.
  a_read_reset_falls :
  assert property (@(posedge clk) $past(read_rst_n) && !read_rst_n |-> !rst_n)
  else $error("the read issue copy was reset while rst_n was high");
  a_write_reset_falls :
  assert property (@(posedge clk) $past(write_rst_n) && !write_rst_n |-> !rst_n)
  else $error("the write issue copy was reset while rst_n was high");

endmodule

bind cpn_ls_addr cpn_ls_addr_sva u_ls_addr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .read_rst_n(u_rd_issue.rst_n),
    .write_rst_n(u_wr_issue.rst_n)
);
