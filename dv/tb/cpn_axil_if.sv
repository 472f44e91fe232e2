interface cpn_axil_if (
    input logic clk,
    input logic rst_n
);

  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  int unsigned failures;
  logic        check_reset;
  int          writes_open;  // accepted AW without B
  int          reads_open;

  initial begin
    failures = 0;
    check_reset = 1'b0;
  end

  // OPEN REQUESTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open <= 0;
      reads_open <= 0;
    end else begin
      writes_open <= writes_open + (awvalid && awready ? 1 : 0) - (bvalid && bready ? 1 : 0);
      reads_open <= reads_open + (arvalid && arready ? 1 : 0) - (rvalid && rready ? 1 : 0);
    end
  end

  // ENGINE HOLDS RESPONSES
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(bresp))
  else begin
    failures++;
    $error("%m: B dropped or changed before bready");
  end

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable({rdata, rresp}))
  else begin
    failures++;
    $error("%m: R dropped or changed before rready");
  end

  // DRIVER HOLDS REQUESTS
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(awaddr))
  else begin
    failures++;
    $error("%m: driver dropped AW");
  end

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb}))
  else begin
    failures++;
    $error("%m: driver dropped W");
  end

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(araddr))
  else begin
    failures++;
    $error("%m: driver dropped AR");
  end

  // ONE RESPONSE PER REQUEST
  a_b_owed :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> writes_open > 0)
  else begin
    failures++;
    $error("%m: B without an accepted write");
  end

  a_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> reads_open > 0)
  else begin
    failures++;
    $error("%m: R without an accepted read");
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({awready, wready, bvalid, arready, rvalid}))
  else begin
    failures++;
    $error("%m: unknown ready or valid from the register port");
  end

  // QUIET IN RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && check_reset |-> !awready && !wready && !arready && !bvalid && !rvalid)
  else begin
    failures++;
    $error("%m: register port ready or valid while rst_n is low");
  end

endinterface
