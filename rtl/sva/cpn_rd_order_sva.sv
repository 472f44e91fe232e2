// Read row queue checker: queue bounds and pops from non-empty queues.
module cpn_rd_order_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] queue_pop,
    input logic [6:0] rf_count0,
    input logic [6:0] rf_count1,
    input logic [6:0] rf_count2,
    input logic [6:0] rf_count3,
    input logic [6:0] fo_count,
    input logic [4:0] fq_count0,
    input logic [4:0] fq_count1,
    input logic       fct_pop
);

  // BOUNDS
  ready_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      rf_count0 <= 7'd64 && rf_count1 <= 7'd64 && rf_count2 <= 7'd16 && rf_count3 <= 7'd16);
  factor_row_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fq_count0 <= 5'd16 && fq_count1 <= 5'd16);
  factor_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fo_count <= 7'd34);

  // POPS
  ready_pop_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_pop[0] |-> rf_count0 != 7'd0) and (queue_pop[1] |-> rf_count1 != 7'd0) and
      (queue_pop[2] |-> rf_count2 != 7'd0) and (queue_pop[3] |-> rf_count3 != 7'd0));
  factor_pop_present :
  assert property (@(posedge clk) disable iff (!rst_n) fct_pop |-> fo_count != 7'd0);

endmodule

bind cpn_rd_order cpn_rd_order_sva u_cpn_rd_order_sva (
    .clk(clk),
    .rst_n(rst_n),
    .queue_pop(queue_pop),
    .rf_count0(rf_count[0]),
    .rf_count1(rf_count[1]),
    .rf_count2(rf_count[2]),
    .rf_count3(rf_count[3]),
    .fo_count(fo_count),
    .fq_count0(fq_count[0]),
    .fq_count1(fq_count[1]),
    .fct_pop(fct_pop)
);
