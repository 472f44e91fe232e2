// Bound checker of the twiddle buffer.
module cpn_tbuf_sva #(
    parameter int LANES  = 16,
    parameter int WORD_W = 256
) (
    input logic                clk,
    input logic                rst_n,
    input logic                tw_valid,
    input logic                tw_ready,
    input logic [        13:0] tw_entry,
    input logic                tw_poison,
    input logic [2*WORD_W-1:0] tw_data,
    input logic                tr_valid,
    input logic [LANES*14-1:0] tr_entry
);

  localparam int LOG_BANKS = $clog2(LANES);

  function automatic logic one_entry_per_bank(logic [LANES*14-1:0] entry);
    for (int first = 0; first < LANES; first++) begin
      for (int second = first + 1; second < LANES; second++) begin
        if (entry[first*14+:LOG_BANKS] == entry[second*14+:LOG_BANKS]
            && entry[first*14+:14] != entry[second*14+:14])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic bank_read(logic [LANES*14-1:0] entry, logic [LOG_BANKS-1:0] bank);
    for (int lane = 0; lane < LANES; lane++) begin
      if (entry[lane*14+:LOG_BANKS] == bank) return 1'b1;
    end
    return 1'b0;
  endfunction

  // BANK ACCESS
  a_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> one_entry_per_bank(tr_entry))
  else $error("two entries of one bank read in one cycle");

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_valid && tw_ready |-> !(tr_valid && (bank_read(
      tr_entry, tw_entry[LOG_BANKS-1:0]
  ) || bank_read(
      tr_entry, tw_entry[LOG_BANKS-1:0] | LOG_BANKS'(1)
  ))))
  else $error("table write and read on one bank in one cycle");

  a_entry_even :
  assert property (@(posedge clk) disable iff (!rst_n) tw_valid |-> !tw_entry[0])
  else $error("table beat at an odd entry");

  // HANDSHAKE
  a_tw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_valid && !tw_ready |=> tw_valid && $stable(
      {tw_entry, tw_poison, tw_data}
  ))
  else $error("table beat dropped or changed before ready");

endmodule

bind cpn_tbuf cpn_tbuf_sva #(
    .LANES (LANES),
    .WORD_W(WORD_W)
) u_tbuf_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .tw_valid (tw_valid),
    .tw_ready (tw_ready),
    .tw_entry (tw_entry),
    .tw_poison(tw_poison),
    .tw_data  (tw_data),
    .tr_valid (tr_valid),
    .tr_entry (tr_entry)
);
