// Requests let out at the AXI ports against the requests the lockstep shadow made.
module cpn_ls_req_sva (
    input logic clk,
    input logic rst_n,

    input logic [4*66-1:0] shadow_request,  // AR 0, AR 1, AW 0, AW 1 of the shadow
    input logic [     3:0] port_valid,      // AR 0, AR 1, AW 0, AW 1 at the ports
    input logic [     3:0] port_ready,
    input logic [4*65-1:0] port_fields      // ID, address, length, size and burst
);

  localparam int REQ_W = 66;

  // A request is let out three or more cycles after the primary offered it,
  // and the shadow, two cycles behind, makes the same request in the cycle
  // before. A request that waits at a port for ready is checked once, in its
  // first cycle there.
  logic [4*REQ_W-1:0] shadow_last;
  logic [3:0] port_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_last <= '0;
      port_open   <= '0;
    end else begin
      shadow_last <= shadow_request;
      port_open   <= port_valid & ~port_ready;
    end
  end

  generate
    for (genvar k = 0; k < 4; k++) begin : g_port
      a_req_match :
      assert property (@(posedge clk) disable iff (!rst_n)
          port_valid[k] && !port_open[k] |->
          shadow_last[REQ_W*k+:REQ_W] == {1'b1, port_fields[(REQ_W-1)*k+:REQ_W-1]})
      else $error("request %0d let out at a port is not the one the shadow made", k);
    end
  endgenerate

endmodule

bind cpn_ntt cpn_ls_req_sva u_ls_req_sva (
    .clk(clk),
    .rst_n(rst_n),
    .shadow_request(u_ls.shadow_out[4*66-1:0]),
    .port_valid({m1_awvalid, m0_awvalid, m1_arvalid, m0_arvalid}),
    .port_ready({m1_awready, m0_awready, m1_arready, m0_arready}),
    .port_fields({
      m1_awid,
      m1_awaddr,
      m1_awlen,
      m1_awsize,
      m1_awburst,
      m0_awid,
      m0_awaddr,
      m0_awlen,
      m0_awsize,
      m0_awburst,
      m1_arid,
      m1_araddr,
      m1_arlen,
      m1_arsize,
      m1_arburst,
      m0_arid,
      m0_araddr,
      m0_arlen,
      m0_arsize,
      m0_arburst
    })
);
