// Write send checker: queue and AW credit bounds, beats only against an AW at the port.
module cpn_wr_send_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [4:0] wq_count0,
    input logic [4:0] wq_count1,
    input logic [4:0] aw_credit0,
    input logic [4:0] aw_credit1,
    input logic [1:0] cur_start,
    input logic [1:0] cur_load,
    input logic [1:0] aw_valid,
    input logic [1:0] aw_ready,
    input logic [1:0] aw_posted,
    input logic [1:0] aw_counted,
    input logic [1:0] aw_counted_copy0,
    input logic [1:0] aw_counted_copy1,
    input logic [1:0] aw_counted_copy2,
    input logic [1:0] credit_add,
    input logic [4:0] aw_credit_copy0_port0,
    input logic [4:0] aw_credit_copy1_port0,
    input logic [4:0] aw_credit_copy2_port0,
    input logic [4:0] aw_credit_copy0_port1,
    input logic [4:0] aw_credit_copy1_port1,
    input logic [4:0] aw_credit_copy2_port1,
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
  // A credit comes once for each AW, in its first cycle at the port or at its
  // handshake, whichever is first.
  credit_at_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      (credit_add[0] |-> aw_valid[0] && (aw_posted[0] || aw_ready[0])) and
      (credit_add[1] |-> aw_valid[1] && (aw_posted[1] || aw_ready[1])));
  credit_by_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_valid[0] && aw_ready[0] |-> aw_counted[0] || credit_add[0]) and
      (aw_valid[1] && aw_ready[1] |-> aw_counted[1] || credit_add[1]));
  credit_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      (aw_counted[0] |-> aw_valid[0] && !credit_add[0]) and
      (aw_counted[1] |-> aw_valid[1] && !credit_add[1]));
  // An upset copy of the mark or the count is written over at the next edge.
  mark_copies_heal :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_counted_copy0 != aw_counted_copy1 || aw_counted_copy1 != aw_counted_copy2 |=>
      aw_counted_copy0 == aw_counted_copy1 && aw_counted_copy1 == aw_counted_copy2);
  credit_copies_heal :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_credit_copy0_port0 != aw_credit_copy1_port0 ||
      aw_credit_copy1_port0 != aw_credit_copy2_port0 ||
      aw_credit_copy0_port1 != aw_credit_copy1_port1 ||
      aw_credit_copy1_port1 != aw_credit_copy2_port1 |=>
      aw_credit_copy0_port0 == aw_credit_copy1_port0 &&
      aw_credit_copy1_port0 == aw_credit_copy2_port0 &&
      aw_credit_copy0_port1 == aw_credit_copy1_port1 &&
      aw_credit_copy1_port1 == aw_credit_copy2_port1);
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
    .aw_valid(aw_valid),
    .aw_ready(aw_ready),
    .aw_posted(aw_posted),
    .aw_counted(aw_counted),
    .aw_counted_copy0(aw_counted_copy0),
    .aw_counted_copy1(aw_counted_copy1),
    .aw_counted_copy2(aw_counted_copy2),
    .credit_add(aw_credit_add),
    .aw_credit_copy0_port0(aw_credit_copy0[0]),
    .aw_credit_copy1_port0(aw_credit_copy1[0]),
    .aw_credit_copy2_port0(aw_credit_copy2[0]),
    .aw_credit_copy0_port1(aw_credit_copy0[1]),
    .aw_credit_copy1_port1(aw_credit_copy1[1]),
    .aw_credit_copy2_port1(aw_credit_copy2[1]),
    .sd_take(send_ready),
    .rec_take(rec_load)
);
