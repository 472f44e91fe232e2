// Checks that every control output of cpn_ntt is known once reset is released.
module cpn_known_outputs (
    input logic        clk,
    input logic        rst_n,
    input logic [16:0] controls,
    input logic [ 1:0] wvalid,
    input logic [ 1:0] wlast
);

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(controls))
  else $error("%m: unknown control output %b", controls);

  // WLAST is read with WVALID only, so it may be unknown between beats.
  for (genvar port = 0; port < 2; port++) begin : g_port
    a_wlast_known :
    assert property (@(posedge clk) disable iff (!rst_n) !wvalid[port] || !$isunknown(wlast[port]))
    else $error("%m: unknown WLAST on a beat of port %0d", port);
  end

endmodule

bind cpn_ntt cpn_known_outputs u_known_outputs (
    .clk(clk),
    .rst_n(rst_n),
    .controls({
      s_axil_awready,
      s_axil_wready,
      s_axil_bvalid,
      s_axil_arready,
      s_axil_rvalid,
      m0_awvalid,
      m0_wvalid,
      m0_bready,
      m0_arvalid,
      m0_rready,
      m1_awvalid,
      m1_wvalid,
      m1_bready,
      m1_arvalid,
      m1_rready,
      irq_done,
      irq_error
    }),
    .wvalid({m1_wvalid, m0_wvalid}),
    .wlast({m1_wlast, m0_wlast})
);
