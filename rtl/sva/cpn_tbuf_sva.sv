// Bound checker of the twiddle buffer.
module cpn_tbuf_sva #(
    parameter int LANES    = 16,
    parameter int WORD_W   = 256,
    parameter int LOG_TILE = 14
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              tw_valid,
    input logic                              tw_ready,
    input logic [                      13:0] tw_entry,
    input logic                              tw_poison,
    input logic [              2*WORD_W-1:0] tw_data,
    input logic                              tr_valid,
    input logic [              LANES*14-1:0] tr_entry,
    input logic                              xw_valid,
    input logic [              LANES*14-1:0] xw_entry,
    input logic                              xr_valid,
    input logic                              xr_ready,
    input logic [LOG_TILE-$clog2(LANES)-1:0] xr_addr,
    input logic [                      15:0] xr_tag,
    input logic                              xr_issue    // drain read sent to the banks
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

  // Twiddle reads and transpose writes reach the banks a cycle after the port.
  logic                last_tr_valid;
  logic [LANES*14-1:0] last_tr_entry;
  logic                last_xw_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tr_valid <= 1'b0;
      last_xw_valid <= 1'b0;
    end else begin
      last_tr_valid <= tr_valid;
      last_xw_valid <= xw_valid;
    end
  end

  always_ff @(posedge clk) last_tr_entry <= tr_entry;

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_valid && tw_ready |-> !(last_tr_valid && (bank_read(
      last_tr_entry, tw_entry[LOG_BANKS-1:0]
  ) || bank_read(
      last_tr_entry, tw_entry[LOG_BANKS-1:0] | LOG_BANKS'(1)
  ))))
  else $error("table write and twiddle read on one bank in one cycle");

  a_entry_even :
  assert property (@(posedge clk) disable iff (!rst_n) tw_valid |-> !tw_entry[0])
  else $error("table beat at an odd entry");

  function automatic logic distinct_banks(logic [LANES*14-1:0] entry);
    logic [LANES-1:0] seen;
    seen = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (seen[entry[lane*14+:LOG_BANKS]]) return 1'b0;
      seen[entry[lane*14+:LOG_BANKS]] = 1'b1;
    end
    return 1'b1;
  endfunction

  a_move_banks :
  assert property (@(posedge clk) disable iff (!rst_n) xw_valid |-> distinct_banks(xw_entry))
  else $error("transpose write with two lanes in one bank");

  a_move_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(xw_valid && tr_valid))
  else $error("transpose write and twiddle read in one cycle");

  // A table beat lost beside a transpose write shows in its twiddle reads,
  // which cpn_tbuf_table_sva compares with its own copy of the table.

  a_drain_no_table :
  assert property (@(posedge clk) disable iff (!rst_n) xr_issue |-> !(tw_valid && tw_ready))
  else $error("drain read and table beat sent to the banks in one cycle");

  // A move and a drain read in one cycle would leave the tile parity of the drain unclear.
  a_drain_not_move :
  assert property (@(posedge clk) disable iff (!rst_n) xr_issue |-> !xw_valid)
  else $error("drain read sent in the cycle of a transpose write");

  a_drain_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && xr_ready |-> !last_tr_valid && !last_xw_valid)
  else $error("drain read taken in the bank cycle of a twiddle read or transpose write");

  // HANDSHAKE
  a_xr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      xr_valid && !xr_ready |=> xr_valid && $stable(
      {xr_addr, xr_tag}
  ))
  else $error("drain read dropped or changed before ready");

  a_tw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      tw_valid && !tw_ready |=> tw_valid && $stable(
      {tw_entry, tw_poison, tw_data}
  ))
  else $error("table beat dropped or changed before ready");

endmodule

bind cpn_tbuf cpn_tbuf_sva #(
    .LANES   (LANES),
    .WORD_W  (WORD_W),
    .LOG_TILE(LOG_TILE)
) u_tbuf_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .tw_valid (tw_valid),
    .tw_ready (tw_ready),
    .tw_entry (tw_entry),
    .tw_poison(tw_poison),
    .tw_data  (tw_data),
    .tr_valid (tr_valid),
    .tr_entry (tr_entry),
    .xw_valid (xw_valid),
    .xw_entry (xw_entry),
    .xr_valid (xr_valid),
    .xr_ready (xr_ready),
    .xr_addr  (xr_addr),
    .xr_tag   (xr_tag),
    .xr_issue (xr_issue)
);
