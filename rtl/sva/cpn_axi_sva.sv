// AXI4 manager protocol checker for one port, read and write halves.
// A checker bound to one direction only leaves the other direction's ports and state unread.
/* verilator lint_off UNUSEDSIGNAL */
module cpn_axi_sva #(
    parameter bit READ   = 1'b1,
    parameter bit WRITE  = 1'b1,
    // In the top the release gate stands between the engine and the port, and a
    // diverged request that the gate never lets out is no protocol error. There
    // AR and AW payloads are judged at the ports (cpn_port_sva) instead.
`ifdef CPN_PORT_SVA
    parameter bit SHAPE  = 1'b0,
`else
    parameter bit SHAPE  = 1'b1,
`endif
    parameter int ID_W   = 4,
    parameter int ADDR_W = 48,
    parameter int DATA_W = 512
) (
    input logic clk,
    input logic rst_n,
    input logic idle,

    input logic              arvalid,
    input logic              arready,
    input logic [  ID_W-1:0] arid,
    input logic [ADDR_W-1:0] araddr,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              rvalid,
    input logic              rready,
    input logic [  ID_W-1:0] rid,
    input logic              rlast,

    input logic                awvalid,
    input logic                awready,
    input logic [    ID_W-1:0] awid,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                bvalid,
    input logic                bready,
    input logic [    ID_W-1:0] bid
);

  localparam int IDS = 1 << ID_W;
  localparam logic [2:0] SIZE_FULL = 3'($clog2(DATA_W / 8));

  wire ar_take = arvalid & arready;
  wire r_take = rvalid & rready;
  wire aw_take = awvalid & awready;
  wire w_take = wvalid & wready;
  wire b_take = bvalid & bready;

  // OUTSTANDING BURSTS PER ID
  // The engines use one slot per ID, so at most one burst is outstanding on each ID.
  // W beats may lead their AW, and a whole burst of them may be sent before it is taken.
  logic [1:0] ar_out[IDS];
  logic [8:0] r_left[IDS];
  logic [1:0] aw_out[IDS];
  logic [IDS-1:0] w_done;
  logic [ID_W-1:0] wq_id[$];  // AWs taken whose last beat has not been sent
  logic [7:0] wq_len[$];
  logic [8:0] lead_beats[$];  // whole bursts of beats sent ahead of their AW
  logic [8:0] w_count;  // beats of the burst now at the W channel
  int total_read;
  int total_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < IDS; k++) begin
        ar_out[k] <= '0;
        r_left[k] <= '0;
        aw_out[k] <= '0;
      end
      w_done  <= '0;
      w_count <= '0;
      wq_id.delete();
      wq_len.delete();
      lead_beats.delete();
      total_read  <= 0;
      total_write <= 0;
    end else begin
      if (READ) begin
        if (ar_take) begin
          ar_out[arid] <= ar_out[arid] + 2'd1;
          r_left[arid] <= {1'b0, arlen} + 9'd1;
        end
        if (r_take && !(ar_take && arid == rid)) begin
          r_left[rid] <= r_left[rid] - 9'd1;
          if (rlast) ar_out[rid] <= ar_out[rid] - 2'd1;
        end
        total_read <= total_read + int'(ar_take) - int'(r_take && rlast);
      end
      if (WRITE) begin
        // an AW first takes the oldest burst of beats that went ahead of it
        if (aw_take) begin
          aw_out[awid] <= aw_out[awid] + 2'd1;
          if (lead_beats.size() != 0) begin
            w_done[awid] <= 1'b1;
            void'(lead_beats.pop_front());
          end else begin
            w_done[awid] <= 1'b0;
            wq_id.push_back(awid);
            wq_len.push_back(awlen);
          end
        end
        if (w_take) begin
          if (wlast && wq_id.size() != 0) begin
            w_done[wq_id[0]] <= 1'b1;
            void'(wq_id.pop_front());
            void'(wq_len.pop_front());
          end else if (wlast) begin
            lead_beats.push_back(w_count + 9'd1);
          end
          w_count <= wlast ? 9'd0 : w_count + 9'd1;
        end
        if (b_take && !(aw_take && awid == bid)) aw_out[bid] <= aw_out[bid] - 2'd1;
        total_write <= total_write + int'(aw_take) - int'(b_take);
      end
    end
  end

  // READ CHANNELS
  if (READ && SHAPE) begin : g_read_shape
    ar_hold :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
        {arid, araddr, arlen, arsize, arburst}
    ));
    ar_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        arvalid |-> arsize == SIZE_FULL && arburst == 2'b01 &&
        ({1'b0, araddr[11:0]} + (({5'd0, arlen} + 13'd1) << SIZE_FULL)) <= 13'd4096);
    ar_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[$clog2(
        DATA_W/8
    )-1:0] == '0);
  end

  if (READ) begin : g_read
    ar_one_per_id :
    assert property (@(posedge clk) disable iff (!rst_n) ar_take |-> ar_out[arid] == 2'd0);
    r_requested :
    assert property (@(posedge clk) disable iff (!rst_n) r_take |-> ar_out[rid] != 2'd0);
    r_last_beat :
    assert property (@(posedge clk) disable iff (!rst_n) r_take |-> rlast == (r_left[rid] == 9'd1));
  end

  // WRITE CHANNELS
  if (WRITE && SHAPE) begin : g_write_shape
    aw_hold :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
        {awid, awaddr, awlen, awsize, awburst}
    ));
    aw_shape :
    assert property (@(posedge clk) disable iff (!rst_n)
        awvalid |-> awsize == SIZE_FULL && awburst == 2'b01 &&
        ({1'b0, awaddr[11:0]} + (({5'd0, awlen} + 13'd1) << SIZE_FULL)) <= 13'd4096);
    aw_aligned :
    assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr[$clog2(
        DATA_W/8
    )-1:0] == '0);
  end

  if (WRITE) begin : g_write
    w_hold :
    assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
        {wdata, wstrb, wlast}
    ));
    w_full_strobes :
    assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> &wstrb);
    aw_one_per_id :
    assert property (@(posedge clk) disable iff (!rst_n) aw_take |-> aw_out[awid] == 2'd0);
    // A beat belongs to an AW taken earlier, or to one taken in the same cycle
    // when no whole burst went ahead of it. Any other beat leads its AW, which
    // must then be offered, so a write that never reaches the port sends no
    // beat and at most one burst leads.
    w_ahead_offered :
    assert property (@(posedge clk) disable iff (!rst_n)
        w_take && wq_id.size() == 0 && !(aw_take && lead_beats.size() == 0) |->
        awvalid && lead_beats.size() == 0);
    w_last_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        w_take && wq_id.size() != 0 |-> wlast == (w_count == {1'b0, wq_len[0]}));
    w_last_beat_now :
    assert property (@(posedge clk) disable iff (!rst_n)
        w_take && wq_id.size() == 0 && aw_take && lead_beats.size() == 0 |->
        wlast == (w_count == {1'b0, awlen}));
    aw_lead_length :
    assert property (@(posedge clk) disable iff (!rst_n)
        aw_take && lead_beats.size() != 0 |-> lead_beats[0] == {1'b0, awlen} + 9'd1);
    aw_lead_part :
    assert property (@(posedge clk) disable iff (!rst_n)
        aw_take && lead_beats.size() == 0 && wq_id.size() == 0 |-> w_count <= {1'b0, awlen});
    b_requested :
    assert property (@(posedge clk) disable iff (!rst_n)
        b_take |-> aw_out[bid] != 2'd0 && w_done[bid]);
  end

  // EVERY REQUEST ANSWERED BY IDLE
  idle_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> total_read == 0 && total_write == 0 && wq_id.size() == 0 && lead_beats.size() == 0 &&
      w_count == 9'd0);

endmodule
/* verilator lint_on UNUSEDSIGNAL */
