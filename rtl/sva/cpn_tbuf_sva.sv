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
    input logic                              xr_issue,       // drain read sent to the banks
    input logic                              drain_held,     // drain read waiting in its queue
    input logic [                 LANES-1:0] bank_taken,     // move or read in the bank cycle
    input logic [                 LANES-1:0] queue_busy,     // table word waiting in the queue
    input logic [                 LANES-1:0] queue_write,    // queue writes the bank
    input logic [                 LANES-1:0] scrub_here,     // scrub writes the bank
    input logic                              scrub_pending,
    input logic [         $clog2(LANES)-1:0] scrub_bank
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

  // BANK ACCESS
  a_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> one_entry_per_bank(tr_entry))
  else $error("two entries of one bank read in one cycle");

  // Twiddle reads and transpose writes reach the banks a cycle after the port.
  logic last_tr_valid;
  logic last_xw_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_tr_valid <= 1'b0;
      last_xw_valid <= 1'b0;
    end else begin
      last_tr_valid <= tr_valid;
      last_xw_valid <= xw_valid;
    end
  end

  // TABLE AND SCRUB WRITES
  // Table beats wait in the bank queues, and a queue or the scrub writes only
  // a bank that no move or read takes in that cycle.
  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) ((queue_write | scrub_here) & bank_taken) == '0)
  else $error("table or scrub write and a read or move on one bank in one cycle");

  a_write_one :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_write & scrub_here) == '0)
  else $error("table and scrub write on one bank in one cycle");

  // BOUNDS
  // A queued table word is written in the first cycle its bank is free of
  // moves, reads and the scrub, and a held scrub in the first cycle its bank
  // is free of moves and reads. So neither waits longer than the reads keep
  // its bank.
  a_queue_first_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_busy & ~bank_taken & ~scrub_here & ~queue_write) == '0)
  else $error("table word left waiting with its bank free");

  a_scrub_first_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_pending && !bank_taken[scrub_bank] |->
      scrub_here[scrub_bank])
  else $error("scrub left waiting with its bank free");

  a_scrub_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_pending && !bank_taken[scrub_bank] |=> !scrub_pending)
  else $error("scrub still held after its write");

  // A read offered in cycle t is decoded in t + 4 and may be held for a
  // scrub in t + 5, to be written from t + 6. So once no read or move has
  // been offered for eight cycles, no scrub is owed.
  a_scrub_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tr_valid && !xw_valid && !xr_valid && !drain_held) [* 8] |-> !scrub_pending)
  else $error("scrub still owed eight cycles after the last read");

  // A transpose tile never meets a table word in flight, which would land on it.
  a_move_no_queue :
  assert property (@(posedge clk) disable iff (!rst_n) xw_valid |-> queue_busy == '0)
  else $error("transpose write with table words still queued");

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

  // A drain read waits in its queue only while a twiddle read or move holds the banks.
  a_drain_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_held && !last_tr_valid && !last_xw_valid |-> xr_issue)
  else $error("drain read left waiting with the banks free");

  a_drain_free :
  assert property (@(posedge clk) disable iff (!rst_n) xr_issue |-> !last_tr_valid && !last_xw_valid)
  else $error("drain read sent in the bank cycle of a twiddle read or transpose write");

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
    .clk          (clk),
    .rst_n        (rst_n),
    .tw_valid     (tw_valid),
    .tw_ready     (tw_ready),
    .tw_entry     (tw_entry),
    .tw_poison    (tw_poison),
    .tw_data      (tw_data),
    .tr_valid     (tr_valid),
    .tr_entry     (tr_entry),
    .xw_valid     (xw_valid),
    .xw_entry     (xw_entry),
    .xr_valid     (xr_valid),
    .xr_ready     (xr_ready),
    .xr_addr      (xr_addr),
    .xr_tag       (xr_tag),
    .xr_issue     (xr_issue),
    .drain_held   (drain_held),
    .bank_taken   (bank_taken),
    .queue_busy   (queue_busy),
    .queue_write  (queue_write),
    .scrub_here   (scrub_here),
    .scrub_pending(scrub_pending),
    .scrub_bank   (scrub_entry[$clog2(LANES)-1:0])
);
