// Formal harness for the AR and AW release gate of one port.

// The lockstep verdict, the request compares, the shadow's requests, the
// quiesce, both engines and the fabric are free. The engines keep a request,
// unchanged, until it is taken, as AXI requires. The harness keeps its own
// record of how long the request now offered has waited and whether the
// lockstep agreed with it and the shadow made it alike once it had waited two
// cycles.
module formal_ls_gate (
    input logic        clk,
    input logic        rst_n,
    input logic        agree,
    input logic        absorb,
    input logic        ar_match,
    input logic        aw_match,
    input logic        ar_same,
    input logic        aw_same,
    input logic [65:0] shadow_ar,
    input logic [65:0] shadow_aw,
    input logic        eng_arvalid,
    input logic [64:0] eng_ar,
    input logic        port_arready,
    input logic        port_rvalid,
    input logic [ 3:0] port_rid,
    input logic [ 1:0] port_rresp,
    input logic        port_rlast,
    input logic        eng_rready,
    input logic        eng_awvalid,
    input logic [64:0] eng_aw,
    input logic        port_awready,
    input logic        eng_wvalid,
    input logic        eng_wlast,
    input logic        port_wready,
    input logic        port_bvalid,
    input logic [ 3:0] port_bid,
    input logic [ 1:0] port_bresp,
    input logic        eng_bready
);

  wire        eng_arready;
  wire        port_arvalid;
  wire [64:0] port_ar;
  wire        port_rready;
  wire        eng_rvalid;
  wire [ 3:0] eng_rid;
  wire [ 1:0] eng_rresp;
  wire        eng_rlast;
  wire        eng_awready;
  wire        port_awvalid;
  wire [64:0] port_aw;
  wire        eng_wready;
  wire        port_wvalid;
  wire        port_bready;
  wire        eng_bvalid;
  wire [ 3:0] eng_bid;
  wire [ 1:0] eng_bresp;
  wire        escape;
  wire [47:0] escape_addr;

  cpn_ls_gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .agree       (agree),
      .absorb      (absorb),
      .ar_match    (ar_match),
      .aw_match    (aw_match),
      .ar_same     (ar_same),
      .aw_same     (aw_same),
      .shadow_ar   (shadow_ar),
      .shadow_aw   (shadow_aw),
      .eng_arvalid (eng_arvalid),
      .eng_arready (eng_arready),
      .eng_arid    (eng_ar[64:61]),
      .eng_araddr  (eng_ar[60:13]),
      .eng_arlen   (eng_ar[12:5]),
      .eng_arsize  (eng_ar[4:2]),
      .eng_arburst (eng_ar[1:0]),
      .port_arvalid(port_arvalid),
      .port_arready(port_arready),
      .port_arid   (port_ar[64:61]),
      .port_araddr (port_ar[60:13]),
      .port_arlen  (port_ar[12:5]),
      .port_arsize (port_ar[4:2]),
      .port_arburst(port_ar[1:0]),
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
      .eng_awid    (eng_aw[64:61]),
      .eng_awaddr  (eng_aw[60:13]),
      .eng_awlen   (eng_aw[12:5]),
      .eng_awsize  (eng_aw[4:2]),
      .eng_awburst (eng_aw[1:0]),
      .port_awvalid(port_awvalid),
      .port_awready(port_awready),
      .port_awid   (port_aw[64:61]),
      .port_awaddr (port_aw[60:13]),
      .port_awlen  (port_aw[12:5]),
      .port_awsize (port_aw[4:2]),
      .port_awburst(port_aw[1:0]),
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
      .eng_bresp   (eng_bresp),
      .escape      (escape),
      .escape_addr (escape_addr)
  );

  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  u_reset :
  assume property (@(posedge clk) started || !rst_n);

  // ENGINES
  logic ar_wait_h1;
  logic aw_wait_h1;
  logic [64:0] ar_h1;
  logic [64:0] aw_h1;
  logic port_ar_open_h1;
  logic port_aw_open_h1;
  logic [64:0] port_ar_h1;
  logic [64:0] port_aw_h1;
  always @(posedge clk) begin
    ar_wait_h1 <= rst_n && eng_arvalid && !eng_arready;
    aw_wait_h1 <= rst_n && eng_awvalid && !eng_awready;
    ar_h1 <= eng_ar;
    aw_h1 <= eng_aw;
    port_ar_open_h1 <= rst_n && port_arvalid && !port_arready;
    port_aw_open_h1 <= rst_n && port_awvalid && !port_awready;
    port_ar_h1 <= port_ar;
    port_aw_h1 <= port_aw;
  end
  u_ar_held :
  assume property (@(posedge clk) !rst_n || !ar_wait_h1 || (eng_arvalid && eng_ar == ar_h1));
  u_aw_held :
  assume property (@(posedge clk) !rst_n || !aw_wait_h1 || (eng_awvalid && eng_aw == aw_h1));

  // The write engine may send the beats of a burst from the first cycle that
  // its AW stands at the port, or from its handshake with the gate, and sends
  // them in AW order.
  logic aw_released;  // the AW the engine offers has released its beats
  logic [5:0] w_open;  // bursts released whose last beat the engine has not sent
  wire w_release = eng_awvalid && !aw_released && (port_awvalid || eng_awready);
  wire w_finish = eng_wvalid && eng_wready && eng_wlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_released <= 1'b0;
      w_open <= 6'd0;
    end else begin
      aw_released <= eng_awvalid && !eng_awready && (aw_released || port_awvalid);
      w_open <= w_open + 6'(w_release) - 6'(w_finish);
    end
  end
  u_w_released :
  assume property (@(posedge clk) !rst_n || !eng_wvalid || w_open != 6'd0);

  // REFERENCE RECORD
  // Cycles the current request has waited, and whether it was agreed with
  // once it had waited two. During a quiesce a read may also leave if the
  // lockstep agreed when it had waited two.
  logic [1:0] ar_age;
  logic [1:0] aw_age;
  logic       ar_early;
  logic       ar_agreed_h1;
  logic       aw_agreed_h1;
  wire        ar_early_now = (ar_age == 2'd2) ? agree : ar_early;
  wire        ar_agree_now = eng_arvalid && ar_age[1] && ar_match && (agree || (absorb && ar_early_now));
  wire        aw_agree_now = eng_awvalid && aw_age[1] && aw_match && agree && !absorb;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_age       <= 2'd0;
      aw_age       <= 2'd0;
      ar_early     <= 1'b0;
      ar_agreed_h1 <= 1'b0;
      aw_agreed_h1 <= 1'b0;
    end else begin
      ar_agreed_h1 <= ar_agree_now;
      aw_agreed_h1 <= aw_agree_now;
      if (!eng_arvalid || eng_arready) begin
        ar_age   <= 2'd0;
        ar_early <= 1'b0;
      end else begin
        if (ar_age != 2'd3) ar_age <= ar_age + 2'd1;
        if (ar_age == 2'd2) ar_early <= agree;
      end
      if (!eng_awvalid || eng_awready) aw_age <= 2'd0;
      else if (aw_age != 2'd3) aw_age <= aw_age + 2'd1;
    end
  end

  // PROPERTIES
  // VALID rises only in the cycle after the request was agreed with, never
  // drops before ready, and the payload offered is the request the engine
  // made, unchanged while it waits.
  a_gate_ar :
  assert property (@(posedge clk) !rst_n || !port_arvalid || port_ar_open_h1 || ar_agreed_h1);
  a_gate_aw :
  assert property (@(posedge clk) !rst_n || !port_awvalid || port_aw_open_h1 || aw_agreed_h1);
  a_gate_ar_stable :
  assert property (@(posedge clk) !rst_n || !port_ar_open_h1 || (port_arvalid && port_ar == port_ar_h1));
  a_gate_aw_stable :
  assert property (@(posedge clk) !rst_n || !port_aw_open_h1 || (port_awvalid && port_aw == port_aw_h1));
  a_gate_ar_payload :
  assert property (@(posedge clk) !rst_n || !port_arvalid || (eng_arvalid && port_ar == eng_ar));
  a_gate_aw_payload :
  assert property (@(posedge clk) !rst_n || !port_awvalid || (eng_awvalid && port_aw == eng_aw));
  a_gate_ar_drop :
  assert property (@(posedge clk) !rst_n || !u_gate.ar_drop || (absorb && !ar_agree_now));
  a_gate_aw_drop :
  assert property (@(posedge clk) !rst_n || !u_gate.drop_take || absorb);
  a_gate_drop_quiet :
  assert property (@(posedge clk) !rst_n || !u_gate.drop_w_q || !port_wvalid);
  // The gate's own count of owed bursts, with the burst it drops, is the
  // engine's, also when beats lead their AW.
  a_gate_w_owed :
  assert property (@(posedge clk) !rst_n || w_open == u_gate.w_owed + 6'(u_gate.drop_w_q));
  a_gate_w_posted :
  assert property (@(posedge clk) !rst_n || (aw_released == u_gate.aw_counted &&
      (!u_gate.aw_counted || port_awvalid)));
  a_gate_drop_r_pass :
  assert property (@(posedge clk) !rst_n || !port_rvalid || u_gate.bad_hit ||
      (eng_rvalid && eng_rid == port_rid && eng_rresp == port_rresp && eng_rlast == port_rlast));

  // STATE INVARIANTS
  // With no upset the three copies agree, and the held request follows the
  // engine's.
  a_gate_copies :
  assert property (@(posedge clk) !rst_n || (u_gate.u_ar.copy0_q == u_gate.u_ar.copy1_q &&
      u_gate.u_ar.copy1_q == u_gate.u_ar.copy2_q && u_gate.u_aw.copy0_q == u_gate.u_aw.copy1_q &&
      u_gate.u_aw.copy1_q == u_gate.u_aw.copy2_q));
  a_gate_owed_copies :
  assert property (@(posedge clk) !rst_n || (u_gate.w_owed_copy0_q == u_gate.w_owed_copy1_q &&
      u_gate.w_owed_copy1_q == u_gate.w_owed_copy2_q &&
      u_gate.aw_counted_copy0_q == u_gate.aw_counted_copy1_q &&
      u_gate.aw_counted_copy1_q == u_gate.aw_counted_copy2_q));
  a_gate_ar_held :
  assert property (@(posedge clk) !rst_n || (u_gate.u_ar.v_held ?
      (eng_arvalid && u_gate.u_ar.v_fields == eng_ar && u_gate.u_ar.v_age == ar_age &&
       ar_age != 2'd0 && u_gate.u_ar.clean == ar_early_now) :
      (!u_gate.u_ar.v_valid && (!eng_arvalid || ar_age == 2'd0))));
  a_gate_aw_held :
  assert property (@(posedge clk) !rst_n || (u_gate.u_aw.v_held ?
      (eng_awvalid && u_gate.u_aw.v_fields == eng_aw && u_gate.u_aw.v_age == aw_age && aw_age != 2'd0) :
      (!u_gate.u_aw.v_valid && (!eng_awvalid || aw_age == 2'd0))));

`ifndef FORMAL
  // SIMULATION FORMS
  a_sim_gate_aw :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(port_awvalid) |-> aw_agreed_h1);
  a_sim_gate_ar :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(port_arvalid) |-> ar_agreed_h1);
  a_sim_gate_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) port_arvalid && !port_arready |=>
      port_arvalid && $stable(port_ar));
  a_sim_gate_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) port_awvalid && !port_awready |=>
      port_awvalid && $stable(port_aw));
  a_sim_gate_aw_payload :
  assert property (@(posedge clk) disable iff (!rst_n) port_awvalid |-> eng_awvalid && port_aw == eng_aw);
  a_sim_gate_drop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) u_gate.drop_w_q |-> !port_wvalid);
`endif

endmodule
