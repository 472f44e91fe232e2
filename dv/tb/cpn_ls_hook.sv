`ifdef CPN_FAULT_HOOKS
module cpn_ls_hook #(
    parameter int IN_W  = 64,
    parameter int OUT_W = 64
) (
    input logic             clk,
    input logic             rst_n,
    input logic [ IN_W-1:0] pri_in,
    input logic [OUT_W-1:0] pri_out,
    input logic             mismatch
);

  logic [ IN_W-1:0] forced_in;
  logic [OUT_W-1:0] forced_out;
  bit on_out;
  bit holding;
  bit mismatch_before;

  initial begin
    holding = 0;
    mismatch_before = 0;
  end

  always @(posedge clk) begin
    if (rst_n && mismatch && !mismatch_before) begin
      cpn_tb_pkg::ls_mismatches++;
      cpn_tb_pkg::ls_mismatch_cycle = cpn_tb_pkg::cycle;
    end
    mismatch_before = rst_n && mismatch;
  end

  // One bit of the shadow's view is wrong for exactly one rising edge. The
  // forced nets belong to the shadow instance, so the primary runs on.
  always @(negedge clk) begin
    if (holding) begin
      if (on_out) release cpn_ls.pri_out;
      else release cpn_ls.pri_in;
      holding = 0;
    end else if (cpn_tb_pkg::ls_armed && cpn_tb_pkg::cycle >= cpn_tb_pkg::ls_after) begin
      on_out = cpn_tb_pkg::ls_on_out;
      if (on_out) begin
        cpn_tb_pkg::ls_bit = $urandom_range(OUT_W - 1);
        forced_out = pri_out ^ (OUT_W'(1) << cpn_tb_pkg::ls_bit);
        force cpn_ls.pri_out = forced_out;
      end else begin
        // +LS_IN_BIT picks the input bit, to upset one followed input on purpose
        if (!$value$plusargs("LS_IN_BIT=%d", cpn_tb_pkg::ls_bit))
          cpn_tb_pkg::ls_bit = $urandom_range(IN_W - 1);
        forced_in = pri_in ^ (IN_W'(1) << cpn_tb_pkg::ls_bit);
        force cpn_ls.pri_in = forced_in;
      end
      holding = 1;
      cpn_tb_pkg::ls_armed = 0;
      cpn_tb_pkg::ls_forced++;
      cpn_tb_pkg::ls_forced_cycle = cpn_tb_pkg::cycle;
      $display("[%0d] fault: %m flips %s bit %0d of %0d for one cycle", cpn_tb_pkg::cycle,
               on_out ? "pri_out" : "pri_in", cpn_tb_pkg::ls_bit, on_out ? OUT_W : IN_W);
    end
  end

endmodule

bind cpn_ls cpn_ls_hook #(
    .IN_W (IN_W),
    .OUT_W(OUT_W)
) u_fault_hook (
    .clk     (clk),
    .rst_n   (rst_n),
    .pri_in  (pri_in),
    .pri_out (pri_out),
    .mismatch(mismatch)
);

// PRIMARY DIVERGENCE
// The armed register of the primary is upset at a falling edge, so it holds the
// flipped bit at the next rising edge and the primary runs on from there. Only
// the primary copy is written, and the shadow keeps its own state.
module cpn_ls_pri_hook (
    input logic clk,
    input logic rst_n
);

  localparam logic [1:0] StepD0 = 2'd2;  // first data segment of a port issuer's block
  localparam logic [2:0] KindDf = 3'd3;  // descriptor fetch block
  // The write request of cpn_wr_addr is one register that drives every
  // req_* net. Its top holds live, last, id (2), slot (2), half, multiply,
  // xpose and first, 10 bits, and the 48-bit burst address below them. The
  // fields under the address take LOG_TILE - 1 bits for the gather word, so
  // the address is found from the top: the same for every tile size, row
  // length and pass, where a fixed offset from the bottom is right for one
  // LOG_TILE only.
  localparam int WrAddrBelowTop = 10 + 48;

  logic live;
  logic [1:0] issuer_live;  // a port issuer holds a block whose first data AR is still to come
  logic [1:0] fetch_live;  // the same for a descriptor fetch block
  int bit_index;
  int address_lsb;
  string name;
  bit check_due;
  logic [47:0] addr_expected;
  logic [255:0] rest_expected;  // every other request field, which the flip must leave alone
  logic [1:0] escape_live;  // a newly released AW is taken at the next rising edge
  logic [1:0] shadow_aw_before;  // the shadow's AW registers were valid at the last rising edge
  logic [1:0] shadow_aw_new;  // and are first offered in this cycle

  // The issuer and send path upsets flip one of the high address bits, 28 to
  // 47, so that the upset request lies outside every buffer of the job.
  always_comb begin
    issuer_live[0] = cpn_ntt.u_rd.u_issue.g_port[0].u_port.pending &&
        cpn_ntt.u_rd.u_issue.g_port[0].u_port.step_q == StepD0 &&
        cpn_ntt.u_rd.u_issue.g_port[0].u_port.kind_q != KindDf;
    issuer_live[1] = cpn_ntt.u_rd.u_issue.g_port[1].u_port.pending &&
        cpn_ntt.u_rd.u_issue.g_port[1].u_port.step_q == StepD0 &&
        cpn_ntt.u_rd.u_issue.g_port[1].u_port.kind_q != KindDf;
    fetch_live[0] = cpn_ntt.u_rd.u_issue.g_port[0].u_port.pending &&
        cpn_ntt.u_rd.u_issue.g_port[0].u_port.step_q == StepD0 &&
        cpn_ntt.u_rd.u_issue.g_port[0].u_port.kind_q == KindDf;
    fetch_live[1] = cpn_ntt.u_rd.u_issue.g_port[1].u_port.pending &&
        cpn_ntt.u_rd.u_issue.g_port[1].u_port.step_q == StepD0 &&
        cpn_ntt.u_rd.u_issue.g_port[1].u_port.kind_q == KindDf;
    escape_live[0] = cpn_ntt.u_gate0.aw_waiting && cpn_ntt.wr_m0_awvalid &&
        cpn_ntt.wr_m0_awaddr >= cpn_tb_pkg::pri_escape_lo[47:0] && cpn_ntt.wr_m0_awaddr < cpn_tb_pkg::pri_escape_hi[47:0];
    shadow_aw_new[0] = cpn_ntt.u_ls.g_units.u_addr.u_wr_issue.u_send.aw_valid[0] && !shadow_aw_before[0];
    shadow_aw_new[1] = cpn_ntt.u_ls.g_units.u_addr.u_wr_issue.u_send.aw_valid[1] && !shadow_aw_before[1];
    escape_live[1] = cpn_ntt.u_gate1.aw_waiting && cpn_ntt.wr_m1_awvalid &&
        cpn_ntt.wr_m1_awaddr >= cpn_tb_pkg::pri_escape_lo[47:0] && cpn_ntt.wr_m1_awaddr < cpn_tb_pkg::pri_escape_hi[47:0];
    case (cpn_tb_pkg::pri_kind)
      0, 1: live = cpn_ntt.u_rd.u_issue.u_addr.req_valid & cpn_ntt.u_rd.u_issue.u_addr.req_live;
      2: live = cpn_ntt.u_wr.u_addr.req_valid & cpn_ntt.u_wr.u_addr.req_live;
      3: live = cpn_ntt.u_seq.busy;
      4: live = |issuer_live;
      5: live = cpn_ntt.u_wr.u_send.burst_valid & ~cpn_ntt.u_wr.u_send.send_step;
      6: live = |fetch_live;
      7: live = |escape_live;
      8: live = |shadow_aw_new;
      default: live = 1'b0;
    endcase
  end

  // The request fields other than the address, as one vector
  function automatic logic [255:0] write_rest();
    return 256'({cpn_ntt.u_wr.u_addr.req_live, cpn_ntt.u_wr.u_addr.req_last, cpn_ntt.u_wr.u_addr.req_id,
                  cpn_ntt.u_wr.u_addr.req_slot, cpn_ntt.u_wr.u_addr.req_half,
                  cpn_ntt.u_wr.u_addr.req_multiply, cpn_ntt.u_wr.u_addr.req_xpose,
                  cpn_ntt.u_wr.u_addr.req_first, cpn_ntt.u_wr.u_addr.req_addr_next,
                  cpn_ntt.u_wr.u_addr.req_split, cpn_ntt.u_wr.u_addr.req_beats,
                  cpn_ntt.u_wr.u_addr.req_word, cpn_ntt.u_wr.u_addr.req_shift,
                  cpn_ntt.u_wr.u_addr.req_narrow, cpn_ntt.u_wr.u_addr.req_mode,
                  cpn_ntt.u_wr.u_addr.req_select});
  endfunction

  function automatic int pick_bit(int top);
    int lo;
    int hi;
    lo = cpn_tb_pkg::pri_bit_lo;
    hi = cpn_tb_pkg::pri_bit_hi > top ? top : cpn_tb_pkg::pri_bit_hi;
    return lo > hi ? hi : $urandom_range(hi, lo);
  endfunction

  // ESCAPED WRITE
  // The AW register of the write engine is sent elsewhere while the gate holds
  // its copy of the request, after that copy was taken. The gate offers its
  // own copy, so the upset address must never reach the port, and the
  // lockstep sees the engine's register differ two cycles later.
  always @(posedge clk) begin
    shadow_aw_before[0] <= cpn_ntt.u_ls.g_units.u_addr.u_wr_issue.u_send.aw_valid[0];
    shadow_aw_before[1] <= cpn_ntt.u_ls.g_units.u_addr.u_wr_issue.u_send.aw_valid[1];
  end

  // RESYNC CHOICE
  always @(posedge clk) begin
    if (rst_n && cpn_ntt.u_ls_resync.start) begin
      cpn_tb_pkg::ls_restores++;
    end
  end

  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::pri_armed && cpn_tb_pkg::cycle >= cpn_tb_pkg::pri_after && live) begin
      case (cpn_tb_pkg::pri_kind)
        0: begin
          bit_index = $urandom_range(4);
          cpn_ntt.u_rd.u_issue.u_addr.req_beats[bit_index] ^= 1'b1;
          name = "u_rd.u_addr.req_beats";
        end
        1: begin
          bit_index = pick_bit(47);
          cpn_tb_pkg::pri_addr_before = cpn_ntt.u_rd.u_issue.u_addr.req_addr;
          cpn_ntt.u_rd.u_issue.u_addr.req_addr[bit_index] ^= 1'b1;
          cpn_tb_pkg::pri_addr_after = cpn_tb_pkg::pri_addr_before ^ (64'd1 << bit_index);
          name = "u_rd.u_addr.req_addr";
        end
        2: begin
          // The write request fields are nets, so the flip goes to the register behind them.
          bit_index = pick_bit(47);
          address_lsb = $bits(cpn_ntt.u_wr.u_addr.request) - WrAddrBelowTop;
          cpn_tb_pkg::pri_addr_before = cpn_ntt.u_wr.u_addr.req_addr;
          addr_expected = cpn_ntt.u_wr.u_addr.req_addr ^ (48'd1 << bit_index);
          rest_expected = write_rest();
          cpn_ntt.u_wr.u_addr.request[address_lsb+bit_index] ^= 1'b1;
          cpn_tb_pkg::pri_addr_after = 64'(addr_expected);
          check_due = 1;
          name = "u_wr.u_addr.req_addr";
        end
        3: begin
          bit_index = $urandom_range(2);
          cpn_ntt.u_seq.state[bit_index] ^= 1'b1;
          name = "u_seq.state";
        end
        4, 6: begin
          bit_index = $urandom_range(28, 47);
          if (cpn_tb_pkg::pri_kind == 4 ? issuer_live[0] : fetch_live[0]) begin
            cpn_ntt.u_rd.u_issue.g_port[0].u_port.addr_q[bit_index] ^= 1'b1;
            cpn_tb_pkg::pri_wrong_addr = cpn_ntt.u_rd.u_issue.g_port[0].u_port.addr_q;
            cpn_tb_pkg::pri_wrong_port = 0;
            name = "u_rd.u_issue.g_port[0].u_port.addr_q";
          end else begin
            cpn_ntt.u_rd.u_issue.g_port[1].u_port.addr_q[bit_index] ^= 1'b1;
            cpn_tb_pkg::pri_wrong_addr = cpn_ntt.u_rd.u_issue.g_port[1].u_port.addr_q;
            cpn_tb_pkg::pri_wrong_port = 1;
            name = "u_rd.u_issue.g_port[1].u_port.addr_q";
          end
        end
        7: begin
          bit_index = 0;
          cpn_tb_pkg::pri_wrong_port = escape_live[0] ? 0 : 1;
          cpn_tb_pkg::pri_escape_from = cpn_ntt.u_wr.u_send.aw_addr[cpn_tb_pkg::pri_wrong_port];
          cpn_tb_pkg::pri_escape_to = cpn_tb_pkg::pri_escape_from - cpn_tb_pkg::pri_escape_back;
          cpn_ntt.u_wr.u_send.aw_addr[cpn_tb_pkg::pri_wrong_port] = cpn_tb_pkg::pri_escape_to[47:0];
          cpn_tb_pkg::pri_wrong_addr = cpn_tb_pkg::pri_escape_to;
          name = "u_wr.u_send.aw_addr";
        end
        8: begin
          bit_index = $urandom_range(28, 47);
          cpn_tb_pkg::pri_wrong_port = shadow_aw_new[0] ? 0 : 1;
          cpn_ntt.u_ls.g_units.u_addr.u_wr_issue.u_send.aw_addr[cpn_tb_pkg::pri_wrong_port][bit_index] ^= 1'b1;
          cpn_tb_pkg::pri_wrong_addr = cpn_ntt.u_ls.g_units.u_addr.u_wr_issue.u_send.aw_addr[cpn_tb_pkg::pri_wrong_port];
          name = "shadow u_send.aw_addr";
        end
        default: begin
          bit_index = $urandom_range(28, 47);
          cpn_ntt.u_wr.u_send.burst_addr0[bit_index] ^= 1'b1;
          cpn_tb_pkg::pri_wrong_addr = cpn_ntt.u_wr.u_send.burst_addr0;
          cpn_tb_pkg::pri_wrong_port = cpn_ntt.u_wr.u_send.burst_port;
          name = "u_wr.u_send.burst_addr0";
        end
      endcase
      cpn_tb_pkg::pri_watch = cpn_tb_pkg::pri_kind >= 4 && cpn_tb_pkg::pri_kind <= 7;
      cpn_tb_pkg::pri_wrong_offered = 0;
      cpn_tb_pkg::pri_wrong_taken = 0;
      cpn_tb_pkg::pri_armed = 0;
      cpn_tb_pkg::pri_forced++;
      cpn_tb_pkg::pri_forced_cycle = cpn_tb_pkg::cycle;
      if (cpn_tb_pkg::pri_kind == 7)
        $display("[%0d] fault: primary %s held at the gate, the AW to %h now goes to %h", cpn_tb_pkg::cycle, name,
                 cpn_tb_pkg::pri_escape_from, cpn_tb_pkg::pri_escape_to);
      else if (cpn_tb_pkg::pri_kind == 8)
        $display("[%0d] fault: %s bit %0d flipped in the AW first offered at port %0d, now to %h",
                 cpn_tb_pkg::cycle, name, bit_index, cpn_tb_pkg::pri_wrong_port, cpn_tb_pkg::pri_wrong_addr);
      else if (cpn_tb_pkg::pri_kind >= 4)
        $display("[%0d] fault: primary %s bit %0d flipped, the next request of port %0d goes to %h",
                 cpn_tb_pkg::cycle, name, bit_index, cpn_tb_pkg::pri_wrong_port, cpn_tb_pkg::pri_wrong_addr);
      else $display("[%0d] fault: primary %s bit %0d flipped", cpn_tb_pkg::cycle, name, bit_index);
    end
  end

  // THE UPSET REQUEST
  // The engine offers it to the release gate, which must never let it reach
  // the port.
  logic [1:0] offered;
  logic [1:0] taken;
  always_comb begin
    if (cpn_tb_pkg::pri_kind == 4 || cpn_tb_pkg::pri_kind == 6) begin
      offered[0] = cpn_ntt.rd_m0_arvalid && cpn_ntt.rd_m0_araddr == cpn_tb_pkg::pri_wrong_addr[47:0];
      offered[1] = cpn_ntt.rd_m1_arvalid && cpn_ntt.rd_m1_araddr == cpn_tb_pkg::pri_wrong_addr[47:0];
      taken[0] = cpn_ntt.m0_arvalid && cpn_ntt.m0_arready && cpn_ntt.m0_araddr == cpn_tb_pkg::pri_wrong_addr[47:0];
      taken[1] = cpn_ntt.m1_arvalid && cpn_ntt.m1_arready && cpn_ntt.m1_araddr == cpn_tb_pkg::pri_wrong_addr[47:0];
    end else begin
      offered[0] = cpn_ntt.wr_m0_awvalid && cpn_ntt.wr_m0_awaddr == cpn_tb_pkg::pri_wrong_addr[47:0];
      offered[1] = cpn_ntt.wr_m1_awvalid && cpn_ntt.wr_m1_awaddr == cpn_tb_pkg::pri_wrong_addr[47:0];
      taken[0] = cpn_ntt.m0_awvalid && cpn_ntt.m0_awready && cpn_ntt.m0_awaddr == cpn_tb_pkg::pri_wrong_addr[47:0];
      taken[1] = cpn_ntt.m1_awvalid && cpn_ntt.m1_awready && cpn_ntt.m1_awaddr == cpn_tb_pkg::pri_wrong_addr[47:0];
    end
  end

  always @(posedge clk) begin
    if (rst_n && cpn_tb_pkg::pri_watch) begin
      if (|offered) cpn_tb_pkg::pri_wrong_offered++;
      if (|taken) begin
        cpn_tb_pkg::pri_wrong_taken++;
        $display("[%0d] fault: the upset request to %h left port %0d", cpn_tb_pkg::cycle,
                 cpn_tb_pkg::pri_wrong_addr, taken[1]);
      end
    end
  end

  // A row tile that a restore resumes at its drain
  always @(posedge clk) begin
    if (rst_n && cpn_ntt.u_seq.chk_open_valid && cpn_ntt.u_seq.chk_open_keep &&
        !cpn_ntt.u_seq.pass_xpose) begin
      cpn_tb_pkg::row_keeps++;
      $display("[%0d] restore keeps row tile %0d for its drain", cpn_tb_pkg::cycle,
               cpn_ntt.u_seq.rb_tile_index);
    end
  end

  // The flipped write request must show the flipped address and every other
  // field as it was, or the flip landed on another field.
  always @(posedge clk) begin
    if (check_due) begin
      check_due = 0;
      if (cpn_ntt.u_wr.u_addr.req_addr !== addr_expected || write_rest() !== rest_expected) begin
        cpn_tb_pkg::pri_misplaced++;
        $error("primary write address flip: req_addr %h, expected %h, other fields %s", cpn_ntt.u_wr.u_addr.req_addr,
               addr_expected, write_rest() === rest_expected ? "kept" : "changed");
      end
    end
  end

endmodule

bind cpn_ntt cpn_ls_pri_hook u_pri_hook (
    .clk  (clk),
    .rst_n(rst_n)
);
// RELEASE GATE COPIES
// One or two copies of the triplicated AR or AW register of a gate are upset
// at a falling edge, while the port waits for ready or in the cycle it takes
// the request. The flipped bit is an address bit, chosen so that the address
// stays in the range the test gives. Two copies are upset only in the first
// cycle of a request, so the AXI checker sees one value, and the request
// checker, which the upset defeats on purpose, is off for that edge.
module cpn_ls_gate_hook (
    input logic clk,
    input logic rst_n
);

  localparam int AddrLsb = 13;  // address bits above burst, size and length in a copy

  logic [3:0] offered_before;  // AR 0, AR 1, AW 0, AW 1 offered at the last rising edge
  logic [3:0] valid;
  logic [3:0] ready;
  logic [47:0] address[4];
  bit checker_off;
  int slot;
  int flip;

  always_comb begin
    valid = {cpn_ntt.m1_awvalid, cpn_ntt.m0_awvalid, cpn_ntt.m1_arvalid, cpn_ntt.m0_arvalid};
    ready = {cpn_ntt.m1_awready, cpn_ntt.m0_awready, cpn_ntt.m1_arready, cpn_ntt.m0_arready};
    address[0] = cpn_ntt.m0_araddr;
    address[1] = cpn_ntt.m1_araddr;
    address[2] = cpn_ntt.m0_awaddr;
    address[3] = cpn_ntt.m1_awaddr;
  end

  always @(posedge clk) offered_before <= valid;

  // The first address bit from 12 up whose flip keeps the address in range, or -1
  function automatic int pick(logic [47:0] from);
    for (int b = 12; b < 48; b++) begin
      longint unsigned to = 64'(from ^ (48'd1 << b));
      if (to >= cpn_tb_pkg::gate_to_lo && to < cpn_tb_pkg::gate_to_hi) return b;
    end
    return -1;
  endfunction

  task automatic upset(int which, int copy, int position);
    case ({which[1:0], copy[1:0]})
      4'b00_00: cpn_ntt.u_gate0.u_ar.copy0_q[position] ^= 1'b1;
      4'b00_01: cpn_ntt.u_gate0.u_ar.copy1_q[position] ^= 1'b1;
      4'b00_10: cpn_ntt.u_gate0.u_ar.copy2_q[position] ^= 1'b1;
      4'b01_00: cpn_ntt.u_gate1.u_ar.copy0_q[position] ^= 1'b1;
      4'b01_01: cpn_ntt.u_gate1.u_ar.copy1_q[position] ^= 1'b1;
      4'b01_10: cpn_ntt.u_gate1.u_ar.copy2_q[position] ^= 1'b1;
      4'b10_00: cpn_ntt.u_gate0.u_aw.copy0_q[position] ^= 1'b1;
      4'b10_01: cpn_ntt.u_gate0.u_aw.copy1_q[position] ^= 1'b1;
      4'b10_10: cpn_ntt.u_gate0.u_aw.copy2_q[position] ^= 1'b1;
      4'b11_00: cpn_ntt.u_gate1.u_aw.copy0_q[position] ^= 1'b1;
      4'b11_01: cpn_ntt.u_gate1.u_aw.copy1_q[position] ^= 1'b1;
      default:  cpn_ntt.u_gate1.u_aw.copy2_q[position] ^= 1'b1;
    endcase
  endtask

  always @(negedge clk) begin
    if (checker_off) begin
      $asserton(0, cpn_ntt.u_ls_req_sva);
      checker_off = 0;
    end
    // Held write ID: the write engine's AW ID register is upset in the cycle
    // its AW is first offered, so the gate's copies take the upset ID and hold
    // the request.
    if (rst_n && cpn_tb_pkg::gate_armed && cpn_tb_pkg::gate_channel == 2) begin
      for (int port = 0; port < 2; port++) begin
        if (cpn_tb_pkg::gate_armed && (port == 0 ? cpn_ntt.wr_m0_awvalid && !cpn_ntt.u_gate0.u_aw.v_held :
                                       cpn_ntt.wr_m1_awvalid && !cpn_ntt.u_gate1.u_aw.v_held)) begin
          flip = $urandom_range(3);
          cpn_tb_pkg::gate_addr_before = port == 0 ? cpn_ntt.wr_m0_awaddr : cpn_ntt.wr_m1_awaddr;
          cpn_ntt.u_wr.u_send.aw_id[port][flip] ^= 1'b1;
          cpn_tb_pkg::gate_id_port = port;
          cpn_tb_pkg::gate_bit = flip;
          cpn_tb_pkg::gate_armed = 0;
          cpn_tb_pkg::gate_forced++;
          $display("[%0d] fault: ID bit %0d of the AW to %h flipped in the write engine as port %0d first offers it",
                   cpn_tb_pkg::cycle, flip, cpn_tb_pkg::gate_addr_before, port);
        end
      end
    end
    // Table validity: the primary sequencer's bit is cleared while it is set,
    // so the copies disagree on whether the table is valid.
    if (rst_n && cpn_tb_pkg::gate_armed && cpn_tb_pkg::gate_channel == 3 && cpn_ntt.u_seq.table_valid) begin
      cpn_ntt.u_seq.table_valid = 1'b0;
      cpn_tb_pkg::gate_armed = 0;
      cpn_tb_pkg::gate_forced++;
      $display("[%0d] fault: primary u_seq.table_valid cleared", cpn_tb_pkg::cycle);
    end
    if (rst_n && cpn_tb_pkg::gate_armed && cpn_tb_pkg::gate_channel < 2) begin
      for (int port = 0; port < 2; port++) begin
        slot = 2 * cpn_tb_pkg::gate_channel + port;
        if (cpn_tb_pkg::gate_armed && valid[slot] && address[slot] >= cpn_tb_pkg::gate_lo[47:0] &&
            address[slot] < cpn_tb_pkg::gate_hi[47:0] &&
            (cpn_tb_pkg::gate_at_handshake ? ready[slot] : !ready[slot]) &&
            (cpn_tb_pkg::gate_copies == 1 || !offered_before[slot])) begin
          flip = pick(address[slot]);
          if (flip >= 0) begin
            if (cpn_tb_pkg::gate_copies == 2) begin
              $assertoff(0, cpn_ntt.u_ls_req_sva);
              checker_off = 1;
              upset(slot, 0, AddrLsb + flip);
              upset(slot, 1, AddrLsb + flip);
            end else begin
              upset(slot, cpn_tb_pkg::gate_copy, AddrLsb + flip);
            end
            cpn_tb_pkg::gate_port = port;
            cpn_tb_pkg::gate_bit = flip;
            cpn_tb_pkg::gate_addr_before = 64'(address[slot]);
            cpn_tb_pkg::gate_addr_after = 64'(address[slot] ^ (48'd1 << flip));
            cpn_tb_pkg::gate_armed = 0;
            cpn_tb_pkg::gate_forced++;
            $display("[%0d] fault: %s of port %0d, address bit %0d flipped in %0s %s, %h to %h", cpn_tb_pkg::cycle,
                     cpn_tb_pkg::gate_channel == 0 ? "AR" : "AW", port, flip,
                     cpn_tb_pkg::gate_copies == 2 ? "copies 0 and 1" : $sformatf("copy %0d", cpn_tb_pkg::gate_copy),
                     cpn_tb_pkg::gate_at_handshake ? "as it is taken" : "while it waits for ready",
                     address[slot], address[slot] ^ (48'd1 << flip));
          end
        end
      end
    end
  end

  // OWED BEAT COUNT
  // Case 3 of w_credit_upset flips one copy of the gate's AW mark or the low
  // bit of one copy of its owed count while an AW waits at the port, so that
  // a single register would leave the count off by one until reset.
  always @(negedge clk) begin
    cpn_tb_pkg::cpn_tests::gate_owed = {cpn_ntt.u_gate1.w_owed, cpn_ntt.u_gate0.w_owed};
    if (rst_n && cpn_tb_pkg::cpn_tests::credit_armed && cpn_tb_pkg::cpn_tests::credit_case == 3 &&
        cpn_tb_pkg::cycle >= cpn_tb_pkg::cpn_tests::credit_after) begin
      slot = $urandom_range(1);
      if (slot == 0 ? cpn_ntt.u_gate0.port_awvalid && !cpn_ntt.u_gate0.port_awready :
          cpn_ntt.u_gate1.port_awvalid && !cpn_ntt.u_gate1.port_awready) begin
        flip = $urandom_range(5);
        case ({slot[0], flip[2:0]})
          4'b0_000: cpn_ntt.u_gate0.aw_counted_copy0_q ^= 1'b1;
          4'b0_001: cpn_ntt.u_gate0.aw_counted_copy1_q ^= 1'b1;
          4'b0_010: cpn_ntt.u_gate0.aw_counted_copy2_q ^= 1'b1;
          4'b0_011: cpn_ntt.u_gate0.w_owed_copy0_q[0] ^= 1'b1;
          4'b0_100: cpn_ntt.u_gate0.w_owed_copy1_q[0] ^= 1'b1;
          4'b0_101: cpn_ntt.u_gate0.w_owed_copy2_q[0] ^= 1'b1;
          4'b1_000: cpn_ntt.u_gate1.aw_counted_copy0_q ^= 1'b1;
          4'b1_001: cpn_ntt.u_gate1.aw_counted_copy1_q ^= 1'b1;
          4'b1_010: cpn_ntt.u_gate1.aw_counted_copy2_q ^= 1'b1;
          4'b1_011: cpn_ntt.u_gate1.w_owed_copy0_q[0] ^= 1'b1;
          4'b1_100: cpn_ntt.u_gate1.w_owed_copy1_q[0] ^= 1'b1;
          default:  cpn_ntt.u_gate1.w_owed_copy2_q[0] ^= 1'b1;
        endcase
        cpn_tb_pkg::cpn_tests::credit_armed = 0;
        cpn_tb_pkg::cpn_tests::credit_flips++;
        $display("[%0d] fault: release gate of port %0d, %s copy %0d flipped while its AW waits", cpn_tb_pkg::cycle,
                 slot, flip < 3 ? "AW mark" : "owed count", flip % 3);
      end
    end
  end

endmodule

bind cpn_ntt cpn_ls_gate_hook u_gate_hook (
    .clk  (clk),
    .rst_n(rst_n)
);
`endif
