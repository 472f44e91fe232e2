// Write engine checker: handshakes, buffer and slot ownership, record ordering.
module cpn_wr_sva #(
    parameter int WORD_W   = 256,
    parameter int LOG_TILE = 14
) (
    input logic clk,
    input logic rst_n,
    input logic idle,

    input logic        cmd_valid,
    input logic        cmd_ready,
    input logic [24:0] cmd_payload,
    input logic        done_valid,

    input logic                 sr_valid,
    input logic                 sr_ready,
    input logic [ LOG_TILE-2:0] sr_word,
    input logic [          3:0] sr_shift,
    input logic [         31:0] sr_mask,
    input logic [         15:0] sr_tag,
    input logic                 dm_req,
    input logic                 dm_grant,
    input logic [         47:0] dm_tag,
    input logic [16*WORD_W-1:0] drain_a,
    input logic [16*WORD_W-1:0] drain_b,
    input logic                 cw_req_valid,
    input logic                 cw_req_ready,
    input logic [         47:0] cw_req_addr,
    input logic                 cw_rsp_valid,

    input logic        take_new,
    input logic        take_reissue,
    input logic [ 2:0] alloc_state,
    input logic        record_take,
    input logic        quiet,
    input logic [15:0] free_map0,
    input logic        slot_clear,
    input logic [15:0] free_map1,
    input logic        record_busy,
    input logic [ 1:0] b_retry,
    input logic        retry_valid,

    input logic        xr_valid,
    input logic        xr_ready,
    input logic [ 9:0] xr_addr,
    input logic [15:0] xr_tag
);

  localparam logic [2:0] BS_FREE = 3'd0;

  // INPUT HANDSHAKES
  cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd_payload
  ));
  cw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cw_req_valid && !cw_req_ready |=> cw_req_valid && $stable(
      cw_req_addr
  ));

  // OUTPUT HANDSHAKES
  sr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_valid && !sr_ready |=> sr_valid && $stable(
      {sr_word, sr_shift, sr_mask, sr_tag}
  ));
  xr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && !xr_ready |=> xr_valid && $stable(
      {xr_addr, xr_tag}
  ));
  dm_hold :
  assert property (@(posedge clk) disable iff (!rst_n) dm_req && !dm_grant |=> dm_req && $stable(
      {dm_tag, drain_a, drain_b}
  ));
  done_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({done_valid, cw_rsp_valid}));

  // REISSUE REPORTS
  logic [6:0] reports;  // reissues not yet reported

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reports <= 7'd0;
    else reports <= reports + 7'(b_retry[0]) + 7'(b_retry[1]) - 7'(retry_valid);
  end

  retry_report_owed :
  assert property (@(posedge clk) disable iff (!rst_n) retry_valid |-> reports != 7'd0);
  retry_reported_by_idle :
  assert property (@(posedge clk) disable iff (!rst_n) idle |-> reports == 7'd0);

  // BUFFERS, SLOTS AND THE RECORD
  alloc_free_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_new || take_reissue |-> alloc_state == BS_FREE);
  alloc_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(take_new && take_reissue));
  record_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) record_take |-> quiet);
  record_single :
  assert property (@(posedge clk) disable iff (!rst_n) record_take |-> !record_busy);
  // An upset slot bit may leave a slot busy with nothing outstanding, until the next clear.
  clear_slots_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle && slot_clear |=> &free_map0 && &free_map1);


endmodule

bind cpn_wr cpn_wr_sva #(
    .WORD_W  (WORD_W),
    .LOG_TILE(LOG_TILE)
) u_cpn_wr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .cmd_valid(cmd_valid),
    .cmd_ready(cmd_ready),
    .cmd_payload({cmd_tile, cmd_chunk, cmd_half, cmd_slot, cmd_multiply, cmd_xpose}),
    .done_valid(done_valid),
    .sr_valid(sr_valid),
    .sr_ready(sr_ready),
    .sr_word(sr_word),
    .sr_shift(sr_shift),
    .sr_mask(sr_mask),
    .sr_tag(sr_tag),
    .dm_req(dm_req),
    .dm_grant(dm_grant),
    .dm_tag(dm_tag),
    .drain_a(drain_a),
    .drain_b(drain_b),
    .cw_req_valid(cw_req_valid),
    .cw_req_ready(cw_req_ready),
    .cw_req_addr(cw_req_addr),
    .cw_rsp_valid(cw_rsp_valid),
    .take_new(take_new),
    .take_reissue(take_reissue),
    .alloc_state(b_state[alloc_ptr]),
    .record_take(record_take),
    .quiet(quiet),
    .free_map0(u_slot.free_map0),
    .free_map1(u_slot.free_map1),
    .slot_clear(slot_clear),
    .record_busy(record_busy),
    .b_retry(b_retry),
    .retry_valid(retry_valid),
    .xr_valid(xr_valid),
    .xr_ready(xr_ready),
    .xr_addr(xr_addr),
    .xr_tag(xr_tag)
);

bind cpn_wr cpn_axi_sva #(
    .READ(1'b0)
) u_m0_axi_sva (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .arvalid(1'b0),
    .arready(1'b0),
    .arid(4'd0),
    .araddr(48'd0),
    .arlen(8'd0),
    .arsize(3'd6),
    .arburst(2'b01),
    .rvalid(1'b0),
    .rready(1'b0),
    .rid(4'd0),
    .rlast(1'b0),
    .awvalid(m0_awvalid),
    .awready(m0_awready),
    .awid(m0_awid),
    .awaddr(m0_awaddr),
    .awlen(m0_awlen),
    .awsize(m0_awsize),
    .awburst(m0_awburst),
    .wvalid(m0_wvalid),
    .wready(m0_wready),
    .wdata(m0_wdata),
    .wstrb(m0_wstrb),
    .wlast(m0_wlast),
    .bvalid(m0_bvalid),
    .bready(m0_bready),
    .bid(m0_bid)
);

bind cpn_wr cpn_axi_sva #(
    .READ(1'b0)
) u_m1_axi_sva (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .arvalid(1'b0),
    .arready(1'b0),
    .arid(4'd0),
    .araddr(48'd0),
    .arlen(8'd0),
    .arsize(3'd6),
    .arburst(2'b01),
    .rvalid(1'b0),
    .rready(1'b0),
    .rid(4'd0),
    .rlast(1'b0),
    .awvalid(m1_awvalid),
    .awready(m1_awready),
    .awid(m1_awid),
    .awaddr(m1_awaddr),
    .awlen(m1_awlen),
    .awsize(m1_awsize),
    .awburst(m1_awburst),
    .wvalid(m1_wvalid),
    .wready(m1_wready),
    .wdata(m1_wdata),
    .wstrb(m1_wstrb),
    .wlast(m1_wlast),
    .bvalid(m1_bvalid),
    .bready(m1_bready),
    .bid(m1_bid)
);
