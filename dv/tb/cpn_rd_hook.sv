`ifdef CPN_FAULT_HOOKS
// STAGED CONSTANTS OF THE READ ENGINE
// Flips one bit of the staged N^-1 (ninv_q) or of a staged factor row
// (fs_factor) in cpn_rd_dlv, at a falling edge where a fill multiply is
// waiting, so that the flipped value is used by a multiply after it. The
// design keeps a parity bit with each and checks it when the value is used.
module cpn_rd_hook #(
    parameter int WORD_W = 256
) (
    input logic clk,
    input logic rst_n
);

  int word;
  int ones[$];

  // A one of the value is cleared, so the flipped value stays below p: the
  // parity check must see it, and the operand check of cpn_pe_sva, which
  // assumes operands below p, holds as it is.
  function automatic int pick_one(logic [WORD_W-1:0] value);
    ones.delete();
    for (int i = 0; i < WORD_W; i++) if (value[i]) ones.push_back(i);
    return ones.size() == 0 ? -1 : ones[$urandom_range(ones.size() - 1)];
  endfunction

  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::staged_armed && cpn_tb_pkg::cycle >= cpn_tb_pkg::staged_after &&
        cpn_rd_dlv.fs_fm && !cpn_rd_dlv.fs_second) begin
      if (cpn_tb_pkg::staged_kind == 1) begin
        cpn_tb_pkg::staged_bit = pick_one(cpn_rd_dlv.ninv_q);
        if (cpn_tb_pkg::staged_bit >= 0) begin
          cpn_rd_dlv.ninv_q[cpn_tb_pkg::staged_bit] = 1'b0;
          $display("[%0d] fault: staged N^-1 bit %0d cleared under %m", cpn_tb_pkg::cycle,
                   cpn_tb_pkg::staged_bit);
        end
      end else begin
        // one factor of the 32 of the row, which the two multiplies of the row share
        word = $urandom_range(31);
        cpn_tb_pkg::staged_bit = pick_one(cpn_rd_dlv.fs_factor[WORD_W*word+:WORD_W]);
        if (cpn_tb_pkg::staged_bit >= 0) begin
          cpn_tb_pkg::staged_bit += WORD_W * word;
          cpn_rd_dlv.fs_factor[cpn_tb_pkg::staged_bit] = 1'b0;
          $display("[%0d] fault: staged factor row bit %0d (factor %0d) cleared under %m",
                   cpn_tb_pkg::cycle, cpn_tb_pkg::staged_bit, word);
        end
      end
      if (cpn_tb_pkg::staged_bit >= 0) begin
        cpn_tb_pkg::staged_armed = 0;
        cpn_tb_pkg::staged_flips++;
        cpn_tb_pkg::staged_cycle = cpn_tb_pkg::cycle;
      end
    end
  end

endmodule

bind cpn_rd_dlv cpn_rd_hook #(
    .WORD_W(WORD_W)
) u_fault_hook (
    .clk  (clk),
    .rst_n(rst_n)
);
`endif
`ifdef CPN_FAULT_HOOKS
// R DATA REGISTERS
// Flips data or check bits of a registered R beat of a fill row or of its
// coset factors, in the input registers (in_data, in_check) or the beat
// registers (beat_q, check_q) of cpn_rd_beat. A pair stays inside one
// 72-bit code, so the landing decoder cannot correct it.
module cpn_rd_port_hook (
    input logic clk,
    input logic rst_n
);

  localparam logic [2:0] RowFill = 3'd0;
  localparam logic [2:0] RowFactor = 3'd4;

  int port;
  int code;
  int first;
  logic [2:0] kind;

  function automatic bit wanted(logic [2:0] row_kind);
    return row_kind == RowFill || row_kind == RowFactor;
  endfunction

  // Bit i of a code: data bits 0 to 63, then the eight check bits.
  task automatic flip(int stage, int beat_port, int code_index, int position);
    if (position < 64) begin
      if (stage == 1) cpn_rd.u_beat.beat_q[512*beat_port+64*code_index+position] ^= 1'b1;
      else if (beat_port == 1) cpn_rd.u_beat.in_data1[64*code_index+position] ^= 1'b1;
      else cpn_rd.u_beat.in_data0[64*code_index+position] ^= 1'b1;
    end else begin
      if (stage == 1) cpn_rd.u_beat.check_q[64*beat_port+8*code_index+position-64] ^= 1'b1;
      else if (beat_port == 1) cpn_rd.u_beat.in_check1[8*code_index+position-64] ^= 1'b1;
      else cpn_rd.u_beat.in_check0[8*code_index+position-64] ^= 1'b1;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::rdata_armed && cpn_tb_pkg::cycle >= cpn_tb_pkg::rdata_after) begin
      port = $urandom_range(1);
      if (cpn_tb_pkg::rdata_stage == 1) begin
        if (!cpn_rd.u_beat.r_valid[port]) port = 1 - port;
        kind = port == 1 ? cpn_rd.u_beat.row_kind1 : cpn_rd.u_beat.row_kind0;
        if (!cpn_rd.u_beat.r_valid[port]) kind = 3'd7;
      end else begin
        if (!cpn_rd.u_beat.in_valid[port]) port = 1 - port;
        kind = cpn_rd.hd_kind[{port[0], cpn_rd.sc_row[{port[0], port == 1 ? cpn_rd.u_beat.in_id1 : cpn_rd.u_beat.in_id0}]}];
        if (!cpn_rd.u_beat.in_valid[port]) kind = 3'd7;
      end
      if (wanted(kind)) begin
        code = $urandom_range(7);
        first = $urandom_range(cpn_tb_pkg::rdata_pair ? 70 : 71);
        flip(cpn_tb_pkg::rdata_stage, port, code, first);
        if (cpn_tb_pkg::rdata_pair) flip(cpn_tb_pkg::rdata_stage, port, code, first + 1);
        cpn_tb_pkg::rdata_armed = 0;
        cpn_tb_pkg::rdata_flips++;
        cpn_tb_pkg::rdata_cycle = cpn_tb_pkg::cycle;
        $display("[%0d] fault: %s of code %0d flipped in the %s registers of port %0d (%s row) under %m",
                 cpn_tb_pkg::cycle, cpn_tb_pkg::rdata_pair ? $sformatf("bits %0d and %0d", first, first + 1) :
                 $sformatf("bit %0d", first), code, cpn_tb_pkg::rdata_stage == 1 ? "beat" : "input", port,
                 kind == RowFill ? "fill" : "factor");
      end
    end
  end

endmodule

bind cpn_rd cpn_rd_port_hook u_port_hook (
    .clk  (clk),
    .rst_n(rst_n)
);
`endif
`ifdef CPN_FAULT_HOOKS
// FREE LANDING SLOTS
// Flips one bit of a free slot map, a sticky upset of slot state: in the
// primary (free_map of cpn_rd) or in the shadow (rd_free_map of
// cpn_ls_addr).
package cpn_rd_slot_pick;
  // The slot to flip for the case, or -1 where the map does not allow it.
  function automatic int target(logic [15:0] map, int slot_case);
    int lowest_free;
    lowest_free = 16;
    for (int s = 15; s >= 0; s--) if (map[s]) lowest_free = s;
    if (slot_case == 1) return lowest_free < 16 ? lowest_free : -1;
    for (int s = lowest_free - 1; s >= 0; s--) if (!map[s]) return s;
    return -1;
  endfunction
endpackage

module cpn_rd_slot_hook (
    input logic clk,
    input logic rst_n
);

  int port;
  int target;

  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::slot_armed && cpn_tb_pkg::slot_copy == 0 &&
        cpn_tb_pkg::cycle >= cpn_tb_pkg::slot_after) begin
      port = $urandom_range(1);
      target = cpn_rd_slot_pick::target(cpn_rd.free_map[port], cpn_tb_pkg::slot_case);
      if (target < 0) begin
        port = 1 - port;
        target = cpn_rd_slot_pick::target(cpn_rd.free_map[port], cpn_tb_pkg::slot_case);
      end
      if (target >= 0) begin
        cpn_rd.free_map[port][target] = ~cpn_rd.free_map[port][target];
        cpn_tb_pkg::slot_armed = 0;
        cpn_tb_pkg::slot_flips++;
        cpn_tb_pkg::slot_cycle = cpn_tb_pkg::cycle;
        $display("[%0d] fault: free slot bit %0d of port %0d set %s in the primary under %m",
                 cpn_tb_pkg::cycle, target, port,
                 cpn_tb_pkg::slot_case == 0 ? "free while busy" : "busy while free");
      end
    end
  end

endmodule

module cpn_ls_slot_hook (
    input logic clk,
    input logic rst_n
);

  int port;
  int target;

  always @(negedge clk) begin
    if (rst_n && cpn_tb_pkg::slot_armed && cpn_tb_pkg::slot_copy == 1 &&
        cpn_tb_pkg::cycle >= cpn_tb_pkg::slot_after) begin
      port = $urandom_range(1);
      target = cpn_rd_slot_pick::target(cpn_ls_addr.rd_free_map[port], cpn_tb_pkg::slot_case);
      if (target < 0) begin
        port = 1 - port;
        target = cpn_rd_slot_pick::target(cpn_ls_addr.rd_free_map[port], cpn_tb_pkg::slot_case);
      end
      if (target >= 0) begin
        cpn_ls_addr.rd_free_map[port][target] = ~cpn_ls_addr.rd_free_map[port][target];
        cpn_tb_pkg::slot_armed = 0;
        cpn_tb_pkg::slot_flips++;
        cpn_tb_pkg::slot_cycle = cpn_tb_pkg::cycle;
        $display("[%0d] fault: free slot bit %0d of port %0d set %s in the shadow under %m",
                 cpn_tb_pkg::cycle, target, port,
                 cpn_tb_pkg::slot_case == 0 ? "free while busy" : "busy while free");
      end
    end
  end

endmodule

bind cpn_rd cpn_rd_slot_hook u_slot_hook (
    .clk  (clk),
    .rst_n(rst_n)
);

bind cpn_ls_addr cpn_ls_slot_hook u_slot_hook (
    .clk  (clk),
    .rst_n(rst_n)
);
`endif
