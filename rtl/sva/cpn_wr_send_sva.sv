// Write send checker: queue and AW credit bounds, beats only against an accepted AW.
module cpn_wr_send_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] wq_count0,
    input logic [4:0] wq_count1,
    input logic [4:0] aw_credit0,
    input logic [4:0] aw_credit1,
    input logic [1:0] cur_start,
    input logic [1:0] cur_load,
    input logic       sd_take,
    input logic       rec_take
);

  // BOUNDS
  w_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count0 <= 5'd16 && wq_count1 <= 5'd16);
  aw_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) aw_credit0 <= wq_count0 &&
      aw_credit1 <= wq_count1);

  // ORDER
  burst_start_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cur_load[0] && cur_start[0] |-> aw_credit0 != 5'd0) and
      (cur_load[1] && cur_start[1] |-> aw_credit1 != 5'd0));
  send_or_record :
  assert property (@(posedge clk) disable iff (!rst_n) !(sd_take && rec_take));

endmodule

bind cpn_wr_send cpn_wr_send_sva u_cpn_wr_send_sva (
    .clk(clk),
    .rst_n(rst_n),
    .wq_count0(wq_count[0]),
    .wq_count1(wq_count[1]),
    .aw_credit0(aw_credit[0]),
    .aw_credit1(aw_credit[1]),
    .cur_start(cur_start),
    .cur_load(cur_load),
    .sd_take(send_ready),
    .rec_take(rec_load)
);
