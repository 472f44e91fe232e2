`ifdef CPN_FAULT_HOOKS
// UPSETS IN THE WRITE ENGINE
// W DATA REGISTERS
// Flips one data bit of the beat that drives the W pins of a port, once
// its burst has begun, so that the flipped beat is the next to leave. The
// design checks the code of every beat at the pins.
module cpn_wr_hook (
    input logic clk,
    input logic rst_n
);

  localparam int CodeW = 288;

  bit in_burst[2];
  int port;
  int position;

  // A port is in a data burst from the beat after its first until WLAST.
  always @(posedge clk) begin
    if (!rst_n) begin
      in_burst = '{0, 0};
    end else begin
      if (cpn_wr.m0_wvalid && cpn_wr.m0_wready) in_burst[0] = !cpn_wr.m0_wlast;
      if (cpn_wr.m1_wvalid && cpn_wr.m1_wready) in_burst[1] = !cpn_wr.m1_wlast;
    end
  end

  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::cpn_tests::wdata_armed &&
        cpn_tb_pkg::cycle >= cpn_tb_pkg::cpn_tests::wdata_after) begin
      port = $urandom_range(1);
      if (in_burst[port] && cpn_wr.u_send.out_valid[port] &&
          !cpn_wr.u_send.head_record[port]) begin
        // a data bit of one of the four codes of either element
        position = CodeW * $urandom_range(1) + 72 * $urandom_range(3) + $urandom_range(63);
        if (port == 0) cpn_wr.u_send.out_code0[cpn_wr.u_send.out_rp[0]][position] ^= 1'b1;
        else cpn_wr.u_send.out_code1[cpn_wr.u_send.out_rp[1]][position] ^= 1'b1;
        cpn_tb_pkg::cpn_tests::wdata_armed = 0;
        cpn_tb_pkg::cpn_tests::wdata_flips++;
        cpn_tb_pkg::cpn_tests::wdata_slot = cpn_wr.u_send.head_tslot[port];
        $display("[%0d] fault: W data register of port %0d, bit %0d of the beat at the pins flipped under %m",
                 cpn_tb_pkg::cycle, port, position);
      end
    end
  end

  // W BEATS AGAINST THEIR BURSTS
  // Case 0 flips a bit of the buffer select of a beat read in its decode
  // cycle, so that one beat of a data burst comes from another buffer. Case 1
  // sets the buffer at the send pointer ready while its gather is still under
  // way, so that its burst is sent before it is gathered.
  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::cpn_tests::wbeat_armed &&
        cpn_tb_pkg::cycle >= cpn_tb_pkg::cpn_tests::wbeat_after) begin
      if (cpn_tb_pkg::cpn_tests::wbeat_case == 0) begin
        port = $urandom_range(1);
        if (cpn_wr.u_send.decode_valid[port] && !cpn_wr.u_send.decode_record[port]) begin
          position = $urandom_range(1);
          cpn_wr.u_buf.beat_buf_q[port][position] ^= 1'b1;
          cpn_tb_pkg::cpn_tests::wbeat_armed = 0;
          cpn_tb_pkg::cpn_tests::wbeat_flips++;
          $display("[%0d] fault: buffer select of a beat read on port %0d, bit %0d flipped under %m",
                   cpn_tb_pkg::cycle, port, position);
        end
      end else if (cpn_wr.b_state[cpn_wr.send_ptr] == 3'd1 && !cpn_wr.u_send.burst_valid &&
                   !cpn_wr.b_multiply[cpn_wr.send_ptr]) begin
        cpn_wr.b_state[cpn_wr.send_ptr] = 3'd4;
        cpn_tb_pkg::cpn_tests::wbeat_armed = 0;
        cpn_tb_pkg::cpn_tests::wbeat_flips++;
        $display("[%0d] fault: buffer %0d set ready while it gathers under %m", cpn_tb_pkg::cycle,
                 cpn_wr.send_ptr);
      end
    end
  end

  // SLOT STATE
  // Marks the lowest free write slot of a port busy in the primary's slot
  // table, so that its next burst takes another ID than the shadow's.
  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::cpn_tests::wr_slot_armed &&
        cpn_tb_pkg::cycle >= cpn_tb_pkg::cpn_tests::wr_slot_after) begin
      port = $urandom_range(1);
      position = -1;
      for (int slot = 15; slot >= 0; slot--) if (cpn_wr.u_slot.free_map[port][slot]) position = slot;
      if (position >= 0) begin
        cpn_wr.u_slot.free_map[port][position] = 1'b0;
        cpn_tb_pkg::cpn_tests::wr_slot_armed = 0;
        cpn_tb_pkg::cpn_tests::wr_slot_flips++;
        $display("[%0d] fault: free write slot %0d of port %0d marked busy under %m", cpn_tb_pkg::cycle,
                 position, port);
      end
    end
  end

  // AW CREDIT MARK
  // Case 0 clears one copy of the mark of an AW that stands at the port and
  // has had its credit, for one edge, so that a single mark would give the
  // credit twice. Case 1 sets one copy while the release gate still holds
  // the AW, so that a single mark would never give it.
  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::cpn_tests::credit_armed && cpn_tb_pkg::cpn_tests::credit_case < 2 &&
        cpn_tb_pkg::cycle >= cpn_tb_pkg::cpn_tests::credit_after) begin
      port = $urandom_range(1);
      if (cpn_wr.u_send.aw_valid[port] && !cpn_wr.u_send.aw_ready[port] &&
          cpn_wr.u_send.aw_posted[port] == (cpn_tb_pkg::cpn_tests::credit_case == 0) &&
          cpn_wr.u_send.aw_counted[port] == (cpn_tb_pkg::cpn_tests::credit_case == 0)) begin
        position = $urandom_range(2);
        case (position)
          0: cpn_wr.u_send.aw_counted_copy0[port] ^= 1'b1;
          1: cpn_wr.u_send.aw_counted_copy1[port] ^= 1'b1;
          default: cpn_wr.u_send.aw_counted_copy2[port] ^= 1'b1;
        endcase
        cpn_tb_pkg::cpn_tests::credit_armed = 0;
        cpn_tb_pkg::cpn_tests::credit_flips++;
        $display("[%0d] fault: W credit mark copy %0d of port %0d flipped to %0d while its AW waits under %m",
                 cpn_tb_pkg::cycle, position, port, cpn_tb_pkg::cpn_tests::credit_case);
      end
    end
  end

  // AW CREDIT COUNT
  // Case 2 flips the low bit of one copy of the credit count of a port with
  // a burst queued, so that a single count would release one burst's beats
  // early or hold them for good.
  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::cpn_tests::credit_armed && cpn_tb_pkg::cpn_tests::credit_case == 2 &&
        cpn_tb_pkg::cycle >= cpn_tb_pkg::cpn_tests::credit_after) begin
      port = $urandom_range(1);
      if (cpn_wr.u_send.wq_count[port] != 5'd0) begin
        position = $urandom_range(2);
        case (position)
          0: cpn_wr.u_send.aw_credit_copy0[port][0] ^= 1'b1;
          1: cpn_wr.u_send.aw_credit_copy1[port][0] ^= 1'b1;
          default: cpn_wr.u_send.aw_credit_copy2[port][0] ^= 1'b1;
        endcase
        cpn_tb_pkg::cpn_tests::credit_armed = 0;
        cpn_tb_pkg::cpn_tests::credit_flips++;
        $display("[%0d] fault: W credit count copy %0d of port %0d flipped from %0d with %0d bursts queued under %m",
                 cpn_tb_pkg::cycle, position, port, cpn_wr.u_send.aw_credit[port],
                 cpn_wr.u_send.wq_count[port]);
      end
    end
  end

endmodule

bind cpn_wr cpn_wr_hook u_wr_hook (
    .clk  (clk),
    .rst_n(rst_n)
);
`endif
