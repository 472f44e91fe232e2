// Write slot table checker: slots taken free, responses on busy slots.
module cpn_wr_slot_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] free_map0,
    input logic [15:0] free_map1,
    input logic [31:0] reissue_map,
    input logic        take,
    input logic        take_port,
    input logic [ 3:0] take_slot0,
    input logic [ 3:0] take_slot1,
    input logic        take_split,
    input logic        record_take,
    input logic        record_port,
    input logic [ 3:0] record_slot,
    input logic [ 1:0] b_valid,
    input logic [ 3:0] b_id0,
    input logic [ 3:0] b_id1
);

  wire [15:0] take_map = take_port ? free_map1 : free_map0;
  wire [15:0] record_map = record_port ? free_map1 : free_map0;

  // SLOTS
  take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> take_map[take_slot0] &&
      (!take_split || (take_map[take_slot1] && take_slot1 != take_slot0)));
  record_free :
  assert property (@(posedge clk) disable iff (!rst_n) record_take |-> record_map[record_slot]);
  b_on_busy_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      (b_valid[0] |-> !free_map0[b_id0]) and (b_valid[1] |-> !free_map1[b_id1]));
  // A burst left to reissue keeps its slot until its reissue is answered.
  reissue_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (reissue_map & {free_map1, free_map0}) == '0);

endmodule

bind cpn_wr_slot cpn_wr_slot_sva u_cpn_wr_slot_sva (
    .clk(clk),
    .rst_n(rst_n),
    .free_map0(free_map[0]),
    .free_map1(free_map[1]),
    .reissue_map(reissue_map),
    .take(take),
    .take_port(take_port),
    .take_slot0(take_slot0),
    .take_slot1(take_slot1),
    .take_split(take_split),
    .record_take(record_take),
    .record_port(record_port),
    .record_slot(record_slot),
    .b_valid(b_valid),
    .b_id0(b_id[0]),
    .b_id1(b_id[1])
);
