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

  // W BURSTS AGAINST AW ORDER
  // W beats may lead their AW. The n-th W burst belongs to the n-th AW, so
  // lengths are matched in order, and a B needs both its AW and its last beat.
  int unsigned aw_open_len[$];  // AWs whose W burst has not ended, in order
  logic [3:0] aw_open_id[$];
  int unsigned w_early_len[$];  // W bursts ended ahead of their AW
  int unsigned w_beats;  // beats of the W burst under way
  int unsigned b_owed[16];  // bursts per ID with AW and last beat seen and no B

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open_len.delete();
      aw_open_id.delete();
      w_early_len.delete();
      w_beats = 0;
      foreach (b_owed[i]) b_owed[i] = 0;
    end else begin
      if (awvalid && awready) begin
        if (w_early_len.size() > 0) begin
          if (w_early_len[0] != awlen + 1) begin
            failures++;
            $error("%m: AW of %0d beats (ID %0d) met a W burst of %0d beats sent ahead of it", awlen + 1, awid,
                   w_early_len[0]);
          end
          void'(w_early_len.pop_front());
          b_owed[awid]++;
        end else begin
          aw_open_len.push_back(awlen + 1);
          aw_open_id.push_back(awid);
        end
      end

      if (wvalid && wready) begin
        w_beats++;
        if (aw_open_len.size() > 0) begin
          if (wlast != (w_beats == aw_open_len[0])) begin
            failures++;
            $error("%m: WLAST %0d on beat %0d of a %0d-beat burst (ID %0d)", wlast, w_beats, aw_open_len[0],
                   aw_open_id[0]);
          end
          if (wlast || w_beats == aw_open_len[0]) begin
            b_owed[aw_open_id[0]]++;
            void'(aw_open_len.pop_front());
            void'(aw_open_id.pop_front());
            w_beats = 0;
          end
        end else if (wlast) begin
          w_early_len.push_back(w_beats);
          w_beats = 0;
        end else if (w_beats >= 64) begin
          failures++;
          $error("%m: %0d W beats without WLAST ahead of their AW", w_beats);
          w_beats = 0;
        end
      end

      if (bvalid && bready) begin
        if (b_owed[bid] == 0) begin
          failures++;
          $error("%m: B on ID %0d before its AW and last W beat", bid);
        end else b_owed[bid]--;
      end
    end
  end

endinterface
