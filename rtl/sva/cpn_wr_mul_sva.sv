// Drain multiply checker: factor staging and factor store ownership.
module cpn_wr_mul_sva #(
    parameter int STORE_BITS = 2
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic [                4:0] fct_count,
    input logic                       discard_q,
    input logic                       dm_req,
    input logic                       dm_grant,
    input logic                       dm_second,
    input logic                       proc_reissue,
    input logic [     STORE_BITS-1:0] proc_store,
    input logic                       alloc_take,
    input logic                       alloc_ok,
    input logic [(1<<STORE_BITS)-1:0] st_free,
    input logic                       release0,
    input logic [     STORE_BITS-1:0] release_store0,
    input logic                       release1,
    input logic [     STORE_BITS-1:0] release_store1
);

  // STAGING
  staging_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fct_count <= 5'd16);
  // While writes are discarded a new burst issues without its factors, and none are kept.
  new_burst_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_req && !proc_reissue && !discard_q |-> fct_count == 5'd16);
  discard_empty :
  assert property (@(posedge clk) disable iff (!rst_n) discard_q |=> fct_count == 5'd0);
  halves_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dm_req && dm_grant && !dm_second |=> dm_req && dm_second);

  // STORES
  alloc_from_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> alloc_ok);
  reissue_store_held :
  assert property (@(posedge clk) disable iff (!rst_n) dm_req && proc_reissue |->
      !st_free[proc_store]);
  release_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (release0 |-> !st_free[release_store0]) and (release1 |-> !st_free[release_store1]));

endmodule

bind cpn_wr_mul cpn_wr_mul_sva #(
    .STORE_BITS(STORE_BITS)
) u_cpn_wr_mul_sva (
    .clk(clk),
    .rst_n(rst_n),
    .fct_count(fct_count),
    .discard_q(discard_q),
    .dm_req(dm_req),
    .dm_grant(dm_grant),
    .dm_second(dm_second),
    .proc_reissue(proc_reissue),
    .proc_store(proc_store),
    .alloc_take(alloc_take),
    .alloc_ok(alloc_ok),
    .st_free(st_free),
    .release0(release0),
    .release_store0(release_store0),
    .release1(release1),
    .release_store1(release_store1)
);
