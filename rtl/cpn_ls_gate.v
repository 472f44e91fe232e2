// Release gate of one AXI port: AR and AW wait until the shadow has made the same request.
module cpn_ls_gate (
    input wire clk,
    input wire rst_n,

    input wire        agree,      // the shadow agrees up to the primary's cycle three back
    input wire        absorb,     // a mismatch is being quiesced
    input wire        ar_match,   // the shadow made the AR that the primary offered two cycles back
    input wire        aw_match,   // likewise for the AW
    input wire        ar_same,    // the compare of this cycle finds the AR slot alike
    input wire        aw_same,
    input wire [65:0] shadow_ar,  // the shadow's AR and AW in this cycle, valid on top
    input wire [65:0] shadow_aw,

    // AR
    input  wire        eng_arvalid,
    output wire        eng_arready,
    input  wire [ 3:0] eng_arid,
    input  wire [47:0] eng_araddr,
    input  wire [ 7:0] eng_arlen,
    input  wire [ 2:0] eng_arsize,
    input  wire [ 1:0] eng_arburst,
    output wire        port_arvalid,
    input  wire        port_arready,
    output wire [ 3:0] port_arid,
    output wire [47:0] port_araddr,
    output wire [ 7:0] port_arlen,
    output wire [ 2:0] port_arsize,
    output wire [ 1:0] port_arburst,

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
    input  wire        eng_awvalid,
    output wire        eng_awready,
    input  wire [ 3:0] eng_awid,
    input  wire [47:0] eng_awaddr,
    input  wire [ 7:0] eng_awlen,
    input  wire [ 2:0] eng_awsize,
    input  wire [ 1:0] eng_awburst,
    output wire        port_awvalid,
    input  wire        port_awready,
    output wire [ 3:0] port_awid,
    output wire [47:0] port_awaddr,
    output wire [ 7:0] port_awlen,
    output wire [ 2:0] port_awsize,
    output wire [ 1:0] port_awburst,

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
    output wire [1:0] eng_bresp,

    // backstop
    output wire        escape,      // a write left that differs from the shadow's
    output wire [47:0] escape_addr  // its address as it left
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam integer FIELDS_W = 65;

  // READ REQUESTS
  // An AR is captured in the cycle after the engine first offers it and is
  // offered at the port one cycle after the shadow was seen to make the same
  // request, which the shadow does two cycles late. The lockstep must also
  // have agreed up to the cycle before the primary made it, because a request
  // is a register made from that cycle's state. A request offered at the port
  // stays there, unchanged, until it is taken.
  //
  // A read held when a mismatch came is let out during the quiesce only if the
  // lockstep agreed up to the cycle before it was made and the shadow made the
  // same request, because the read engine can only go idle once its reads are
  // answered. Any other held read is taken here and answered with zero beats,
  // so a corrupt address or length never reaches the port. The restored job
  // reads those tiles again.
  wire ar_waiting;
  wire ar_ripe;
  wire ar_clean;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FIELDS_W-1:0] ar_sent;  // the ID alone is used
  /* verilator lint_on UNUSEDSIGNAL */
  wire ar_escape;
  reg drop_r_q;  // zero beats of a dropped read are being sent
  reg [7:0] drop_left_q;  // beats after the current one
  reg [3:0] drop_rid_q;

  wire ar_ok = ar_match & (agree | (absorb & ar_clean));
  wire ar_drop = ar_waiting & ar_ripe & absorb & ~ar_ok & ~drop_r_q;

  cpn_ls_hold #(
      .FIELDS_W(FIELDS_W)
  ) u_ar (
      .clk(clk),
      .rst_n(rst_n),
      .eng_valid(eng_arvalid),
      .eng_ready(eng_arready),
      .eng_fields({eng_arid, eng_araddr, eng_arlen, eng_arsize, eng_arburst}),
      .port_valid(port_arvalid),
      .port_ready(port_arready),
      .port_fields({port_arid, port_araddr, port_arlen, port_arsize, port_arburst}),
      .agree(agree),
      .release_ok(ar_ok),
      .drop(ar_drop),
      .waiting(ar_waiting),
      .ripe(ar_ripe),
      .clean(ar_clean),
      .shadow_req(shadow_ar),
      .req_same(ar_same),
      .sent_fields(ar_sent),
      .escape(ar_escape)
  );

  // READ BACKSTOP
  // A read that left different from the shadow's is answered to the engine as
  // the shadow's read: each beat that the port returns for it is passed on
  // as SLVERR with the shadow's ID, so its tile is flagged and replayed. The
  // engine gets exactly the number of beats it expects, padded with zero
  // SLVERR beats after the port's last or cut short, and its last beat comes
  // no earlier than the port's, so the engine never reuses the ID early. The
  // first beat can come in the cycle of the compare, so the verdict itself
  // opens the path.
  reg bad_q;  // a read that left different is being answered
  reg [3:0] bad_port_id_q;  // its ID at the port
  reg bad_port_open_q;  // the port still owes beats of it
  reg [3:0] bad_eng_id_q;  // the shadow's ID, which the engine expects
  reg bad_eng_open_q;  // the engine still expects beats
  reg [7:0] bad_left_q;  // engine beats after the current one

  wire bad_start = ar_escape & ~bad_q;
  wire [3:0] bad_port_id = bad_q ? bad_port_id_q : ar_sent[FIELDS_W-1-:4];
  wire bad_port_open = bad_q ? bad_port_open_q : 1'b1;
  wire [3:0] bad_eng_id = bad_q ? bad_eng_id_q : shadow_ar[FIELDS_W-1-:4];
  wire bad_eng_open = bad_q ? bad_eng_open_q : shadow_ar[FIELDS_W];
  wire [7:0] bad_left = bad_q ? bad_left_q : shadow_ar[12:5];
  wire bad_active = bad_q | bad_start;
  wire bad_hit = bad_active & bad_port_open & port_rvalid & (port_rid == bad_port_id);
  wire bad_pad = bad_active & ~bad_port_open & bad_eng_open & ~port_rvalid & ~drop_r_q;
  wire bad_port_take = bad_hit & eng_rready;
  wire bad_eng_take = ((bad_hit & bad_eng_open) | bad_pad) & eng_rready;
  wire bad_port_open_next = bad_port_open & ~(bad_port_take & port_rlast);
  wire bad_eng_open_next = bad_eng_open & ~(bad_eng_take & (bad_left == 8'd0));
  wire r_dropped = drop_r_q & ~port_rvalid & eng_rready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_r_q        <= 1'b0;
      drop_left_q     <= 8'd0;
      drop_rid_q      <= 4'd0;
      bad_q           <= 1'b0;
      bad_port_id_q   <= 4'd0;
      bad_port_open_q <= 1'b0;
      bad_eng_id_q    <= 4'd0;
      bad_eng_open_q  <= 1'b0;
      bad_left_q      <= 8'd0;
    end else begin
      // dropped read
      if (ar_drop) begin
        drop_r_q    <= 1'b1;
        drop_left_q <= port_arlen;
        drop_rid_q  <= port_arid;
      end else if (r_dropped) begin
        drop_r_q    <= drop_left_q != 8'd0;
        drop_left_q <= drop_left_q - 8'd1;
      end

      // read that left different
      if (bad_active) begin
        bad_q           <= bad_port_open_next | bad_eng_open_next;
        bad_port_id_q   <= bad_port_id;
        bad_port_open_q <= bad_port_open_next;
        bad_eng_id_q    <= bad_eng_id;
        bad_eng_open_q  <= bad_eng_open_next;
        bad_left_q      <= bad_left - {7'd0, bad_eng_take};
      end
    end
  end

  // R
  // Port beats go first, and the beats of a dropped read, then the padding of
  // a read that left different, fill the gaps.
  assign port_rready = eng_rready;
  assign eng_rvalid = port_rvalid ? (~bad_hit | bad_eng_open) : (drop_r_q | bad_pad);
  assign eng_rid = bad_hit | (~port_rvalid & ~drop_r_q) ? bad_eng_id : port_rvalid ? port_rid : drop_rid_q;
  assign eng_rdata = port_rvalid ? port_rdata : 512'd0;
  assign eng_rresp = bad_hit | (~port_rvalid & ~drop_r_q) ? RESP_SLVERR : port_rvalid ? port_rresp : RESP_OKAY;
  assign eng_rlast = bad_hit | (~port_rvalid & ~drop_r_q) ? bad_left == 8'd0 :
      port_rvalid ? port_rlast : drop_left_q == 8'd0;

  // WRITE REQUESTS
  // A write held at a mismatch never reaches the port. During the quiesce it
  // is taken here once the shadow's copy has had time to be offered, its beats
  // are dropped and it is answered OKAY, so the write engine goes idle. The
  // restored job writes those tiles again. An upset ID must not free another
  // burst's slot: when the held ID is that of a burst still outstanding at
  // the port, the write engine cannot have given it to this burst, and the
  // shadow's ID is answered instead.
  wire aw_waiting;
  wire aw_ripe;
  /* verilator lint_off UNUSEDSIGNAL */
  wire aw_clean;  // writes are never let out during a quiesce
  wire [FIELDS_W-1:0] aw_sent;  // the ID and the address are used
  /* verilator lint_on UNUSEDSIGNAL */
  wire aw_escape;
  wire [5:0] w_owed;  // bursts let out whose last beat has not been sent
  wire aw_counted;  // the AW at the port is in w_owed
  reg drop_w_q;  // beats of a dropped burst are being taken
  reg drop_b_q;  // the dropped burst's response is owed
  reg [3:0] drop_id_q;
  reg [15:0] aw_out_q;  // IDs let out at the port and not yet answered

  wire aw_ok = aw_match & agree & ~absorb;
  wire drop_take = aw_waiting & aw_ripe & absorb & (w_owed == 6'd0) & ~drop_w_q & ~drop_b_q;
  wire aw_sent_now = port_awvalid & port_awready;
  // A burst is owed from its first cycle at the port, because the write engine
  // sends its beats from then on, ahead of AWREADY if the port waits for them.
  wire aw_owed_now = port_awvalid & ~aw_counted;
  wire w_sent = port_wvalid & port_wready & eng_wlast;
  wire w_dropped = drop_w_q & eng_wvalid & eng_wlast;
  wire b_gap = ~port_bvalid & eng_bready;
  wire b_made = drop_b_q & b_gap;
  wire [3:0] shadow_awid = shadow_aw[FIELDS_W-1-:4];
  wire drop_shadow_id = shadow_aw[FIELDS_W] & (shadow_awid != port_awid) & aw_out_q[port_awid];
  wire [15:0] aw_out_set = {15'd0, aw_sent_now} << port_awid;
  wire [15:0] aw_out_clear = {15'd0, port_bvalid & port_bready} << port_bid;

  // OWED BEAT COUNT
  // The owed count and its mark are held in three copies and voted where they are read,
  // because the lockstep compares neither and one upset would leave the count off until
  // reset, so a later quiesce would never drop a held write. Every copy loads the next value
  // made from the vote. The copies carry keep so that synthesis does not join them.
  (* keep *) reg [5:0] w_owed_copy0_q;
  (* keep *) reg [5:0] w_owed_copy1_q;
  (* keep *) reg [5:0] w_owed_copy2_q;
  (* keep *) reg aw_counted_copy0_q;
  (* keep *) reg aw_counted_copy1_q;
  (* keep *) reg aw_counted_copy2_q;

  assign w_owed = (w_owed_copy0_q & w_owed_copy1_q) | (w_owed_copy1_q & w_owed_copy2_q) |
      (w_owed_copy0_q & w_owed_copy2_q);
  assign aw_counted = (aw_counted_copy0_q & aw_counted_copy1_q) |
      (aw_counted_copy1_q & aw_counted_copy2_q) | (aw_counted_copy0_q & aw_counted_copy2_q);

  wire [5:0] w_owed_next = w_owed + {5'd0, aw_owed_now} - {5'd0, w_sent};
  wire aw_counted_next = port_awvalid & ~port_awready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_owed_copy0_q     <= 6'd0;
      w_owed_copy1_q     <= 6'd0;
      w_owed_copy2_q     <= 6'd0;
      aw_counted_copy0_q <= 1'b0;
      aw_counted_copy1_q <= 1'b0;
      aw_counted_copy2_q <= 1'b0;
    end else begin
      w_owed_copy0_q     <= w_owed_next;
      w_owed_copy1_q     <= w_owed_next;
      w_owed_copy2_q     <= w_owed_next;
      aw_counted_copy0_q <= aw_counted_next;
      aw_counted_copy1_q <= aw_counted_next;
      aw_counted_copy2_q <= aw_counted_next;
    end
  end

  cpn_ls_hold #(
      .FIELDS_W(FIELDS_W)
  ) u_aw (
      .clk(clk),
      .rst_n(rst_n),
      .eng_valid(eng_awvalid),
      .eng_ready(eng_awready),
      .eng_fields({eng_awid, eng_awaddr, eng_awlen, eng_awsize, eng_awburst}),
      .port_valid(port_awvalid),
      .port_ready(port_awready),
      .port_fields({port_awid, port_awaddr, port_awlen, port_awsize, port_awburst}),
      .agree(agree),
      .release_ok(aw_ok),
      .drop(drop_take),
      .waiting(aw_waiting),
      .ripe(aw_ripe),
      .clean(aw_clean),
      .shadow_req(shadow_aw),
      .req_same(aw_same),
      .sent_fields(aw_sent),
      .escape(aw_escape)
  );

  // WRITE BACKSTOP
  // A write that left different fails the job. When its ID differs from the
  // shadow's, its B response is passed on with the shadow's ID, so the slot
  // that the write engine gave the burst is the one freed.
  reg remap_q;
  reg [3:0] remap_from_q;
  reg [3:0] remap_to_q;
  wire [3:0] sent_awid = aw_sent[FIELDS_W-1-:4];
  wire remap_new = aw_escape & ~remap_q & shadow_aw[FIELDS_W] & (shadow_awid != sent_awid);
  wire remap_now = remap_q | remap_new;
  wire [3:0] remap_from = remap_q ? remap_from_q : sent_awid;
  wire [3:0] remap_to = remap_q ? remap_to_q : shadow_awid;
  wire remap_hit = remap_now & port_bvalid & (port_bid == remap_from);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_w_q     <= 1'b0;
      drop_b_q     <= 1'b0;
      drop_id_q    <= 4'd0;
      aw_out_q     <= 16'd0;
      remap_q      <= 1'b0;
      remap_from_q <= 4'd0;
      remap_to_q   <= 4'd0;
    end else begin
      aw_out_q <= (aw_out_q & ~aw_out_clear) | aw_out_set;

      // dropped burst
      if (drop_take) begin
        drop_w_q  <= 1'b1;
        drop_id_q <= drop_shadow_id ? shadow_awid : port_awid;
      end else if (w_dropped) begin
        drop_w_q <= 1'b0;
        drop_b_q <= 1'b1;
      end else if (b_made) begin
        drop_b_q <= 1'b0;
      end

      // write that left different
      if (remap_new) begin
        remap_q      <= ~(remap_hit & eng_bready);
        remap_from_q <= sent_awid;
        remap_to_q   <= shadow_awid;
      end else if (remap_hit && eng_bready) begin
        remap_q <= 1'b0;
      end
    end
  end

  // W AND B
  assign port_wvalid = eng_wvalid & ~drop_w_q;
  assign eng_wready = drop_w_q | port_wready;

  assign port_bready = eng_bready;
  assign eng_bvalid = port_bvalid | drop_b_q;
  assign eng_bid = port_bvalid ? (remap_hit ? remap_to : port_bid) : drop_id_q;
  assign eng_bresp = port_bvalid ? port_bresp : RESP_OKAY;

  assign escape = aw_escape;
  assign escape_addr = aw_sent[FIELDS_W-5-:48];

endmodule
