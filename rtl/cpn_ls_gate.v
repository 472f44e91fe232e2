// Release gate of one AXI port: AR and AW wait until the shadow has made the same request.
module cpn_ls_gate (
    input wire clk,
    input wire rst_n,

    input wire agree,     // the shadow agrees up to the primary's cycle three back
    input wire absorb,    // a mismatch is being quiesced
    input wire ar_match,  // the shadow made the AR offered here three cycles back
    input wire aw_match,  // likewise for the AW

    // AR
    input  wire       eng_arvalid,
    output wire       eng_arready,
    input  wire [3:0] eng_arid,
    input  wire [7:0] eng_arlen,
    output wire       port_arvalid,
    input  wire       port_arready,

    // R
    input  wire         port_rvalid,
    output wire         port_rready,
    input  wire [  3:0] port_rid,
    input  wire [511:0] port_rdata,
    input  wire [  1:0] port_rresp,
    input  wire         port_rlast,
    output wire         eng_rvalid,
    input  wire         eng_rready,
    output wire [  3:0] eng_rid,
    output wire [511:0] eng_rdata,
    output wire [  1:0] eng_rresp,
    output wire         eng_rlast,

    // AW
    input  wire       eng_awvalid,
    output wire       eng_awready,
    input  wire [3:0] eng_awid,
    output wire       port_awvalid,
    input  wire       port_awready,

    // W
    input  wire eng_wvalid,
    output wire eng_wready,
    input  wire eng_wlast,
    output wire port_wvalid,
    input  wire port_wready,

    // B
    input  wire       port_bvalid,
    output wire       port_bready,
    input  wire [3:0] port_bid,
    input  wire [1:0] port_bresp,
    output wire       eng_bvalid,
    input  wire       eng_bready,
    output wire [3:0] eng_bid,
    output wire [1:0] eng_bresp
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] HOLD = 2'd3;  // cycles a new request waits for the shadow

  // READ REQUESTS
  // A request is let out once it has waited three cycles, the lockstep agreed
  // up to the cycle in which it was first offered and the shadow made the
  // same request (ID, address, length, size and burst) in that cycle. Both
  // verdicts are registers of cpn_ls. A request offered at the port stays
  // there until it is taken.
  //
  // A read held when a mismatch came is let out during the quiesce only if the
  // lockstep agreed up to the cycle before it was made and the shadow made the
  // same request, because the read engine can only go idle once its reads are
  // answered. Any other held read is taken here and answered with zero beats,
  // so a corrupt address or length never reaches the port. The restarted job
  // reads every tile again.
  reg [1:0] ar_age_q;
  reg ar_open_q;  // offered at the port, not yet taken
  reg ar_clean_q;  // agreed with when two cycles old
  reg drop_r_q;  // zero beats of a dropped read are being sent
  reg [7:0] drop_left_q;  // beats after the current one
  reg [3:0] drop_rid_q;

  wire ar_held = (ar_age_q == HOLD) & ~ar_open_q;
  wire ar_ok = ar_match & (agree | (absorb & ar_clean_q));
  wire ar_release = ar_open_q | (ar_held & ar_ok);
  wire ar_drop = eng_arvalid & ar_held & absorb & ~ar_ok & ~drop_r_q;
  wire r_dropped = drop_r_q & ~port_rvalid & eng_rready;

  assign port_arvalid = eng_arvalid & ar_release;
  assign eng_arready  = (port_arready & port_arvalid) | ar_drop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_age_q    <= 2'd0;
      ar_open_q   <= 1'b0;
      ar_clean_q  <= 1'b0;
      drop_r_q    <= 1'b0;
      drop_left_q <= 8'd0;
      drop_rid_q  <= 4'd0;
    end else begin
      ar_open_q <= port_arvalid & ~port_arready;
      if (!eng_arvalid || eng_arready) ar_age_q <= 2'd0;
      else if (ar_age_q != HOLD) ar_age_q <= ar_age_q + 2'd1;
      if (!eng_arvalid || eng_arready) ar_clean_q <= 1'b0;
      else if (ar_age_q == HOLD - 2'd1) ar_clean_q <= agree;

      // dropped read
      if (ar_drop) begin
        drop_r_q    <= 1'b1;
        drop_left_q <= eng_arlen;
        drop_rid_q  <= eng_arid;
      end else if (r_dropped) begin
        drop_r_q    <= drop_left_q != 8'd0;
        drop_left_q <= drop_left_q - 8'd1;
      end
    end
  end

  // R
  // Port beats go first, and the zero beats of a dropped read fill the gaps.
  assign port_rready = eng_rready;
  assign eng_rvalid = port_rvalid | drop_r_q;
  assign eng_rid = port_rvalid ? port_rid : drop_rid_q;
  assign eng_rdata = port_rvalid ? port_rdata : 512'd0;
  assign eng_rresp = port_rvalid ? port_rresp : RESP_OKAY;
  assign eng_rlast = port_rvalid ? port_rlast : (drop_left_q == 8'd0);

  // WRITE REQUESTS
  // A write held at a mismatch never reaches the port. During the quiesce it
  // is taken here, its beats are dropped and it is answered OKAY, so the write
  // engine goes idle. The restored job writes every tile again.
  reg [1:0] aw_age_q;
  reg aw_open_q;
  reg [5:0] w_owed_q;  // bursts let out whose last beat has not been sent
  reg drop_w_q;  // beats of a dropped burst are being taken
  reg drop_b_q;  // the dropped burst's response is owed
  reg [3:0] drop_id_q;

  wire aw_release = aw_open_q | ((aw_age_q == HOLD) & agree & aw_match & ~absorb);
  wire drop_take = eng_awvalid & absorb & ~aw_open_q & (w_owed_q == 6'd0) & ~drop_w_q & ~drop_b_q;
  wire aw_sent = port_awvalid & port_awready;
  wire w_sent = port_wvalid & port_wready & eng_wlast;
  wire w_dropped = drop_w_q & eng_wvalid & eng_wlast;
  wire b_made = drop_b_q & ~port_bvalid & eng_bready;

  assign port_awvalid = eng_awvalid & aw_release;
  assign eng_awready  = aw_sent | drop_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_age_q  <= 2'd0;
      aw_open_q <= 1'b0;
      w_owed_q  <= 6'd0;
      drop_w_q  <= 1'b0;
      drop_b_q  <= 1'b0;
      drop_id_q <= 4'd0;
    end else begin
      aw_open_q <= port_awvalid & ~port_awready;
      if (!eng_awvalid || eng_awready) aw_age_q <= 2'd0;
      else if (aw_age_q != HOLD) aw_age_q <= aw_age_q + 2'd1;
      w_owed_q <= w_owed_q + {5'd0, aw_sent} - {5'd0, w_sent};

      // dropped burst
      if (drop_take) begin
        drop_w_q  <= 1'b1;
        drop_id_q <= eng_awid;
      end else if (w_dropped) begin
        drop_w_q <= 1'b0;
        drop_b_q <= 1'b1;
      end else if (b_made) begin
        drop_b_q <= 1'b0;
      end
    end
  end

  // W AND B
  assign port_wvalid = eng_wvalid & ~drop_w_q;
  assign eng_wready = drop_w_q | port_wready;

  assign port_bready = eng_bready;
  assign eng_bvalid = port_bvalid | drop_b_q;
  assign eng_bid = port_bvalid ? port_bid : drop_id_q;
  assign eng_bresp = port_bvalid ? port_bresp : RESP_OKAY;

endmodule
