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
