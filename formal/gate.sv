// Formal harness for the AR and AW release gate of one port.

// The lockstep verdict, the request compares, the quiesce, both engines and
// the fabric are free. The engines keep a request until it is taken, as AXI
// requires. The harness keeps its own record of whether the request now
// offered has been agreed with by the lockstep, and made alike by the shadow,
// after three cycles.
module formal_ls_gate (
    input logic       clk,
    input logic       rst_n,
    input logic       agree,
    input logic       absorb,
    input logic       ar_match,
    input logic       aw_match,
    input logic       eng_arvalid,
    input logic [3:0] eng_arid,
    input logic [7:0] eng_arlen,
    input logic       port_arready,
    input logic       port_rvalid,
    input logic [3:0] port_rid,
    input logic [1:0] port_rresp,
    input logic       port_rlast,
    input logic       eng_rready,
    input logic       eng_awvalid,
    input logic [3:0] eng_awid,
    input logic       port_awready,
    input logic       eng_wvalid,
    input logic       eng_wlast,
    input logic       port_wready,
    input logic       port_bvalid,
    input logic [3:0] port_bid,
    input logic [1:0] port_bresp,
    input logic       eng_bready
);

  wire       eng_arready;
  wire       port_arvalid;
  wire       port_rready;
  wire       eng_rvalid;
  wire [3:0] eng_rid;
  wire [1:0] eng_rresp;
  wire       eng_rlast;
  wire       eng_awready;
  wire       port_awvalid;
  wire       eng_wready;
  wire       port_wvalid;
  wire       port_bready;
  wire       eng_bvalid;
  wire [3:0] eng_bid;
  wire [1:0] eng_bresp;

  cpn_ls_gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .agree       (agree),
      .absorb      (absorb),
      .ar_match    (ar_match),
      .aw_match    (aw_match),
      .eng_arvalid (eng_arvalid),
      .eng_arready (eng_arready),
      .eng_arid    (eng_arid),
      .eng_arlen   (eng_arlen),
      .port_arvalid(port_arvalid),
      .port_arready(port_arready),
      .port_rvalid (port_rvalid),
      .port_rready (port_rready),
      .port_rid    (port_rid),
      .port_rdata  (512'd0),
      .port_rresp  (port_rresp),
      .port_rlast  (port_rlast),
      .eng_rvalid  (eng_rvalid),
      .eng_rready  (eng_rready),
      .eng_rid     (eng_rid),
      .eng_rdata   (),
      .eng_rresp   (eng_rresp),
      .eng_rlast   (eng_rlast),
      .eng_awvalid (eng_awvalid),
      .eng_awready (eng_awready),
      .eng_awid    (eng_awid),
      .port_awvalid(port_awvalid),
      .port_awready(port_awready),
      .eng_wvalid  (eng_wvalid),
      .eng_wready  (eng_wready),
      .eng_wlast   (eng_wlast),
      .port_wvalid (port_wvalid),
      .port_wready (port_wready),
      .port_bvalid (port_bvalid),
      .port_bready (port_bready),
      .port_bid    (port_bid),
      .port_bresp  (port_bresp),
      .eng_bvalid  (eng_bvalid),
      .eng_bready  (eng_bready),
      .eng_bid     (eng_bid),
      .eng_bresp   (eng_bresp)
  );

  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  u_reset :
  assume property (@(posedge clk) started || !rst_n);

  // ENGINES
  logic ar_wait_h1;
  logic aw_wait_h1;
  logic [3:0] awid_h1;
  always @(posedge clk) begin
    ar_wait_h1 <= rst_n && eng_arvalid && !eng_arready;
    aw_wait_h1 <= rst_n && eng_awvalid && !eng_awready;
    awid_h1    <= eng_awid;
  end
  u_ar_held :
  assume property (@(posedge clk) !rst_n || !ar_wait_h1 || eng_arvalid);
  u_aw_held :
  assume property (@(posedge clk) !rst_n || !aw_wait_h1 || (eng_awvalid && eng_awid == awid_h1));

  // REFERENCE RECORD
  // Cycles the current request has waited, and whether the lockstep agreed
  // and the shadow's request matched once it had waited three. During a
  // quiesce a read whose request matched may also leave if the lockstep agreed
  // when it had waited two.
  logic [1:0] ar_age;
  logic [1:0] aw_age;
  logic       ar_agreed;
  logic       aw_agreed;
  logic       ar_early;
  wire        ar_agree_now = eng_arvalid && ar_age == 2'd3 && ar_match &&
      (agree || (absorb && ar_early));
  wire        aw_agree_now = eng_awvalid && aw_age == 2'd3 && aw_match && agree && !absorb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_age    <= 2'd0;
      aw_age    <= 2'd0;
      ar_agreed <= 1'b0;
      aw_agreed <= 1'b0;
      ar_early  <= 1'b0;
    end else begin
      if (!eng_arvalid || eng_arready) begin
        ar_age    <= 2'd0;
        ar_agreed <= 1'b0;
        ar_early  <= 1'b0;
      end else begin
        if (ar_age != 2'd3) ar_age <= ar_age + 2'd1;
        if (ar_agree_now) ar_agreed <= 1'b1;
        if (ar_age == 2'd2) ar_early <= agree;
      end
      if (!eng_awvalid || eng_awready) begin
        aw_age    <= 2'd0;
        aw_agreed <= 1'b0;
      end else begin
        if (aw_age != 2'd3) aw_age <= aw_age + 2'd1;
        if (aw_agree_now) aw_agreed <= 1'b1;
      end
    end
  end

  // PROPERTIES
  // A request reaches the port only after the lockstep agreed with it and the
  // shadow made the same request. A write held through a mismatch never
  // reaches it, and a read that the shadow did not make is answered here.
  a_gate_aw :
  assert property (@(posedge clk) !rst_n || !port_awvalid || aw_agreed || aw_agree_now);
  a_gate_ar :
  assert property (@(posedge clk) !rst_n || !port_arvalid || ar_agreed || ar_agree_now);
  a_gate_aw_stable :
  assert property (@(posedge clk) !rst_n || !aw_wait_h1 || !u_gate.aw_open_q || port_awvalid);
  a_gate_ar_stable :
  assert property (@(posedge clk) !rst_n || !ar_wait_h1 || !u_gate.ar_open_q || port_arvalid);
  a_gate_ar_drop :
  assert property (@(posedge clk) !rst_n || !u_gate.ar_drop || (absorb && !ar_agree_now));
  a_gate_drop_quiet :
  assert property (@(posedge clk) !rst_n || !u_gate.drop_w_q || !port_wvalid);
  a_gate_drop_r_pass :
  assert property (@(posedge clk) !rst_n || !port_rvalid || (eng_rvalid && eng_rid == port_rid &&
                                                             eng_rresp == port_rresp && eng_rlast == port_rlast));

  // STATE INVARIANTS
  a_gate_ar_age :
  assert property (@(posedge clk) !rst_n || u_gate.ar_age_q == ar_age);
  a_gate_aw_age :
  assert property (@(posedge clk) !rst_n || u_gate.aw_age_q == aw_age);
  a_gate_ar_clean :
  assert property (@(posedge clk) !rst_n || u_gate.ar_clean_q == ar_early);
  a_gate_ar_open :
  assert property (@(posedge clk) !rst_n || !u_gate.ar_open_q || ar_agreed);
  a_gate_aw_open :
  assert property (@(posedge clk) !rst_n || !u_gate.aw_open_q || aw_agreed);

`ifndef FORMAL
  // SIMULATION FORMS
  a_sim_gate_aw :
  assert property (@(posedge clk) disable iff (!rst_n) port_awvalid |-> aw_agreed || aw_agree_now);
  a_sim_gate_ar :
  assert property (@(posedge clk) disable iff (!rst_n) port_arvalid |-> ar_agreed || ar_agree_now);
  a_sim_gate_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) port_awvalid && !port_awready |=> port_awvalid);
  a_sim_gate_drop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) u_gate.drop_w_q |-> !port_wvalid);
`endif

endmodule
