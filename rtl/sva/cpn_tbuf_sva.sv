// Bound checker of the twiddle buffer.
module cpn_tbuf_sva #(
    parameter int LANES    = 16,
    parameter int WORD_W   = 256,
    parameter int LOG_TILE = 14,
    parameter int TQ_DEPTH = 2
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
    input logic                              xr_rvalid,
    input logic [                      15:0] xr_rtag,
    input logic [                 LANES-1:0] queue_busy,    // table word waiting in the queue
    input logic [                 LANES-1:0] scrub_here,    // scrub writes the bank
    input logic                              scrub_pending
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

  // DRAIN QUEUE MODEL
  // A drain read taken at the port waits for the first bank cycle after it
  // that no twiddle read or transpose write takes, takes every bank there,
  // and comes back four cycles later. The checker keeps its own copy of that
  // queue, filled from the xr port.
  localparam int DRAIN_SLOTS = 4;

  logic [LANES*14-1:0] last_tr_entry;
  logic [15:0] drain_tag_model[DRAIN_SLOTS];
  int drain_count_model;
  int drain_head_model;
  logic [3:0] drain_sent;  // drain read sent one to four cycles ago
  logic [15:0] drain_sent_tag[4];
  wire xr_fire = xr_valid && xr_ready;
  wire drain_send = drain_count_model > 0 && !last_tr_valid && !last_xw_valid;

  always_ff @(posedge clk) last_tr_entry <= tr_entry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count_model <= 0;
      drain_head_model  <= 0;
      drain_sent        <= '0;
    end else begin
      drain_count_model <= drain_count_model + int'(xr_fire) - int'(drain_send);
      if (xr_fire) drain_tag_model[(drain_head_model+drain_count_model)%DRAIN_SLOTS] <= xr_tag;
      if (drain_send) drain_head_model <= (drain_head_model + 1) % DRAIN_SLOTS;
      drain_sent <= {drain_sent[2:0], drain_send};
      drain_sent_tag[0] <= drain_tag_model[drain_head_model];
      for (int stage = 1; stage < 4; stage++) drain_sent_tag[stage] <= drain_sent_tag[stage-1];
    end
  end

  // A drain read is answered exactly when the model sent it, with its tag.
  a_drain_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_sent[3] |-> xr_rvalid && xr_rtag == drain_sent_tag[3])
  else $error("drain read not answered four cycles after the first free bank cycle");

  a_drain_free :
  assert property (@(posedge clk) disable iff (!rst_n) xr_rvalid |-> drain_sent[3])
  else $error("drain read answered without a free bank cycle for it");

  a_drain_queue :
  assert property (@(posedge clk) disable iff (!rst_n) drain_count_model <= 2)
  else $error("more than two drain reads taken and not sent");

  // TABLE WRITE QUEUES
  // The model counts the words of every bank taken at the tw port and not yet
  // written, and writes one in each bank cycle that no read, move or scrub
  // takes. tw_ready must then say exactly whether every bank had room for one
  // more word in the cycle before. A queue that writes a taken bank drains
  // early, and one that passes a free cycle drains late, so either shows here.
  logic [LANES-1:0] model_taken;
  logic [LANES-1:0] model_push;
  int model_owed[LANES];
  logic model_ready;
  logic model_room;

  always_comb begin
    model_taken = {LANES{last_xw_valid || drain_send}};
    if (last_tr_valid) begin
      for (int lane = 0; lane < LANES; lane++)
      model_taken[last_tr_entry[lane*14+:LOG_BANKS]] = 1'b1;
    end
    model_room = !xw_valid;
    for (int bank = 0; bank < LANES; bank++) begin
      model_push[bank] = tw_valid && tw_ready && tw_entry[LOG_BANKS-1:1] == bank[LOG_BANKS-1:1];
      if (model_owed[bank] + int'(model_push[bank]) >= TQ_DEPTH) model_room = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < LANES; bank++) model_owed[bank] <= 0;
      model_ready <= 1'b0;
    end else begin
      for (int bank = 0; bank < LANES; bank++) begin
        model_owed[bank] <= model_owed[bank] + int'(model_push[bank]) - int'(model_owed[bank] > 0 &&
            !model_taken[bank] && !scrub_here[bank]);
      end
      model_ready <= model_room;
    end
  end

  a_beat_ready :
  assert property (@(posedge clk) disable iff (!rst_n) tw_ready == model_ready)
  else $error("tw_ready differs from the room the table queues have by the port traffic");

  // A read offered in cycle t is decoded in t + 4 and may be held for a
  // scrub in t + 5, to be written from t + 6. So once no read or move has
  // been offered for eight cycles, no scrub is owed.
  a_scrub_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!tr_valid && !xw_valid && !xr_valid && drain_count_model == 0) [* 8] |-> !scrub_pending)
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
    .LOG_TILE(LOG_TILE),
    .TQ_DEPTH(TQ_DEPTH)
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
    .xr_rvalid    (xr_rvalid),
    .xr_rtag      (xr_rtag),
    .queue_busy   (queue_busy),
    .scrub_here   (scrub_here),
    .scrub_pending(scrub_pending)
);
