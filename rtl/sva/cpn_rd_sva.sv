// Read engine checker: handshakes, slot ownership and queue bounds.
module cpn_rd_sva #(
    parameter int WORD_W   = 256,
    parameter int LOG_TILE = 14
) (
    input logic clk,
    input logic rst_n,
    input logic idle,

    input logic        cmd_valid,
    input logic        cmd_ready,
    input logic [25:0] cmd_payload,
    input logic        done_valid,
    input logic        df_req_valid,
    input logic        df_req_ready,
    input logic [47:0] df_req_addr,
    input logic        df_rsp_valid,
    input logic        df_rsp_last,

    input logic                 sw_valid,
    input logic                 sw_ready,
    input logic [ LOG_TILE-2:0] sw_word,
    input logic [32*WORD_W-1:0] sw_data,
    input logic                 fm_req,
    input logic                 fm_grant,
    input logic [         47:0] fm_tag,
    input logic [16*WORD_W-1:0] fill_a,
    input logic [16*WORD_W-1:0] fill_b,
    input logic                 tw_valid,
    input logic                 tw_ready,
    input logic [         13:0] tw_entry,
    input logic [ 2*WORD_W-1:0] tw_data,
    input logic                 fct_valid,
    input logic                 fct_ready,
    input logic [ 2*WORD_W-1:0] fct_data,

    input logic [ 1:0] fire,
    input logic [ 3:0] fire_slot0,
    input logic [ 3:0] fire_slot1,
    input logic [15:0] free_map0,
    input logic [15:0] free_map1,
    input logic [31:0] owed_none_a,  // no burst owed on the slot, by each count
    input logic [31:0] owed_none_b,
    input logic        fl_valid,
    input logic        fl_ready,
    input logic        bl_valid,
    input logic        bl_ready,
    input logic        lq_fill,
    input logic        lq_beat,
    input logic        land_read,
    input logic        land_port,
    input logic [ 1:0] land_settled
);

  // INPUT HANDSHAKES
  cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_payload
  ));
  // A descriptor fetch not yet taken may be withdrawn, but never moves.
  df_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      df_req_valid && !df_req_ready |=> !df_req_valid || $stable(
      df_req_addr
  ));

  // OUTPUT HANDSHAKES
  sw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sw_valid && !sw_ready |=> sw_valid && $stable(
      {sw_word, sw_data}
  ));
  fm_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fm_req && !fm_grant |=> fm_req && $stable(
      {fm_tag, fill_a, fill_b}
  ));
  tw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_valid && !tw_ready |=> tw_valid && $stable(
      {tw_entry, tw_data}
  ));
  fct_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fct_valid && !fct_ready |=> fct_valid && $stable(
      fct_data
  ));
  df_beats_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      df_rsp_valid && !df_rsp_last |=> df_rsp_valid && df_rsp_last);
  done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(done_valid));

  // SLOTS AND QUEUES
  alloc_free_slot0 :
  assert property (@(posedge clk) disable iff (!rst_n) fire[0] |-> free_map0[fire_slot0]);
  alloc_free_slot1 :
  assert property (@(posedge clk) disable iff (!rst_n) fire[1] |-> free_map1[fire_slot1]);
  launch_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(fl_valid && bl_valid));
  launch_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lq_fill |-> fl_ready) and (lq_beat |-> bl_ready));
  land_read_settled :
  assert property (@(posedge clk) disable iff (!rst_n) land_read |-> land_settled[land_port]);
  // A free slot bit may be upset on purpose, so idle is checked against the owed counts.
  idle_slots_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> &({free_map1, free_map0} | (owed_none_a & owed_none_b)));
  owed_counts_agree :
  assert property (@(posedge clk) disable iff (!rst_n) owed_none_a == owed_none_b);

endmodule

bind cpn_rd cpn_rd_sva #(
    .WORD_W  (WORD_W),
    .LOG_TILE(LOG_TILE)
) u_cpn_rd_sva (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_payload({cmd_kind, cmd_tile, cmd_chunk, cmd_half, cmd_slot}),
    .done_valid(done_valid),
    .df_req_valid(df_req_valid),
    .df_req_ready(df_req_ready),
    .df_req_addr(df_req_addr),
    .df_rsp_valid(df_rsp_valid),
    .df_rsp_last(df_rsp_last),
    .sw_valid(sw_valid),
    .sw_ready(sw_ready),
    .sw_word(sw_word),
    .sw_data(sw_data),
    .fm_req(fm_req),
    .fm_grant(fm_grant),
    .fm_tag(fm_tag),
    .fill_a(fill_a),
    .fill_b(fill_b),
    .tw_valid(tw_valid),
    .tw_ready(tw_ready),
    .tw_entry(tw_entry),
    .tw_data(tw_data),
    .fct_valid(fct_valid),
    .fct_ready(fct_ready),
    .fct_data(fct_data),
    .fire(fire),
    .fire_slot0(fire_slot[0]),
    .fire_slot1(fire_slot[1]),
    .free_map0(free_map[0]),
    .free_map1(free_map[1]),
    .owed_none_a(owed_none_a),
    .owed_none_b(owed_none_b),
    .fl_valid(fl_valid),
    .fl_ready(fl_ready),
    .bl_valid(bl_valid),
    .bl_ready(bl_ready),
    .lq_fill(lq_fill),
    .lq_beat(lq_beat),
    .land_read(launch_free),
    .land_port(launch_index[6]),
    .land_settled(land_settled)
);

bind cpn_rd cpn_axi_sva #(
    .WRITE(1'b0)
) u_m0_axi_sva (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .arvalid(m0_arvalid),
    .arready(m0_arready),
    .arid(m0_arid),
    .araddr(m0_araddr),
    .arlen(m0_arlen),
    .arsize(m0_arsize),
    .arburst(m0_arburst),
    .rvalid(m0_rvalid),
    .rready(m0_rready),
    .rid(m0_rid),
    .rlast(m0_rlast),
    .awvalid(1'b0),
    .awready(1'b0),
    .awid(4'd0),
    .awaddr(48'd0),
    .awlen(8'd0),
    .awsize(3'd6),
    .awburst(2'b01),
    .wvalid(1'b0),
    .wready(1'b0),
    .wdata(512'd0),
    .wstrb({64{1'b1}}),
    .wlast(1'b0),
    .bvalid(1'b0),
    .bready(1'b0),
    .bid(4'd0)
);

bind cpn_rd cpn_axi_sva #(
    .WRITE(1'b0)
) u_m1_axi_sva (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .arvalid(m1_arvalid),
    .arready(m1_arready),
    .arid(m1_arid),
    .araddr(m1_araddr),
    .arlen(m1_arlen),
    .arsize(m1_arsize),
    .arburst(m1_arburst),
    .rvalid(m1_rvalid),
    .rready(m1_rready),
    .rid(m1_rid),
    .rlast(m1_rlast),
    .awvalid(1'b0),
    .awready(1'b0),
    .awid(4'd0),
    .awaddr(48'd0),
    .awlen(8'd0),
    .awsize(3'd6),
    .awburst(2'b01),
    .wvalid(1'b0),
    .wready(1'b0),
    .wdata(512'd0),
    .wstrb({64{1'b1}}),
    .wlast(1'b0),
    .bvalid(1'b0),
    .bready(1'b0),
    .bid(4'd0)
);
