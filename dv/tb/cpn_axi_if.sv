interface cpn_axi_if (
    input logic clk,
    input logic rst_n
);

  logic         awvalid;
  logic         awready;
  logic [  3:0] awid;
  logic [ 47:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic         wvalid;
  logic         wready;
  logic [511:0] wdata;
  logic [ 63:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         arvalid;
  logic         arready;
  logic [  3:0] arid;
  logic [ 47:0] araddr;
  logic [  7:0] arlen;
  logic [  2:0] arsize;
  logic [  1:0] arburst;
  logic         rvalid;
  logic         rready;
  logic [  3:0] rid;
  logic [511:0] rdata;
  logic [  1:0] rresp;
  logic         rlast;

  int unsigned  failures;
  logic         check_reset;  // set once the first edge in reset has passed

  initial begin
    failures = 0;
    check_reset = 1'b0;
  end

  // MANAGER HOLDS VALID AND PAYLOAD
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst}))
  else begin
    failures++;
    $error("%m: AR dropped or changed before arready");
  end

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst}))
  else begin
    failures++;
    $error("%m: AW dropped or changed before awready");
  end

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else begin
    failures++;
    $error("%m: W dropped or changed before wready");
  end

  // SUBORDINATE MODEL HOLDS VALID AND PAYLOAD
  // The memory model clears its channels at the first edge that it sees in
  // reset, which can be the edge that ends a one-cycle reset, so its hold
  // checks also wait for the edge after the release.
  logic model_out_of_reset;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) model_out_of_reset <= 1'b0;
    else model_out_of_reset <= 1'b1;

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !model_out_of_reset)
    rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast}))
  else begin
    failures++;
    $error("%m: memory model dropped R before rready");
  end

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !model_out_of_reset)
    bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else begin
    failures++;
    $error("%m: memory model dropped B before bready");
  end

  // KNOWN CONTROL OUT OF RESET
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({arvalid, awvalid, wvalid, rready, bready}))
  else begin
    failures++;
    $error("%m: unknown valid or ready from the engine");
  end

  a_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    (arvalid |-> !$isunknown({arid, araddr, arlen})) and (awvalid |-> !$isunknown({awid, awaddr, awlen})))
  else begin
    failures++;
    $error("%m: unknown AR or AW payload");
  end

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge clk)
    !rst_n && check_reset |-> !arvalid && !awvalid && !wvalid && !rready && !bready)
  else begin
    failures++;
    $error("%m: valid or ready asserted while rst_n is low");
  end

  // BURST SHAPE
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arsize == 3'd6 && arburst == 2'b01 && araddr[5:0] == 6'd0 && arlen <= 8'd63)
  else begin
    failures++;
    $error("%m: AR size, burst, alignment or length outside the interface rules");
  end

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awsize == 3'd6 && awburst == 2'b01 && awaddr[5:0] == 6'd0 && awlen <= 8'd63)
  else begin
    failures++;
    $error("%m: AW size, burst, alignment or length outside the interface rules");
  end

  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> {1'b0, araddr[11:6]} + {1'b0, arlen[5:0]} <= 7'd63)
  else begin
    failures++;
    $error("%m: AR burst crosses 4 KB (addr %h len %0d)", araddr, arlen);
  end

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> {1'b0, awaddr[11:6]} + {1'b0, awlen[5:0]} <= 7'd63)
  else begin
    failures++;
    $error("%m: AW burst crosses 4 KB (addr %h len %0d)", awaddr, awlen);
  end

  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb == '1)
  else begin
    failures++;
    $error("%m: partial write strobe");
  end

endinterface
