// Bound checker of the twiddle table words in tbuf.
//
// The checker keeps its own copy of every table entry, written from the beats
// taken at the tw port, and compares each twiddle read at the tr port with
// it. It reads only the ports, so a beat that the banks lose, for example in
// the bank cycle of a transpose write, or a word read from the wrong bank or
// address, shows as a wrong twiddle, whatever the bank scheduling inside.
//
// A word that fails its code goes out as zero with ecc_uncorr. That is right
// for a poisoned beat, and for a word whose RAM bits a fault injector upset
// (note_upset), and wrong for any other table word.
module cpn_tbuf_table_sva #(
    parameter int LANES  = 16,
    parameter int WORD_W = 256
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tw_valid,
    input logic                    tw_ready,
    input logic [            13:0] tw_entry,
    input logic                    tw_poison,
    input logic [    2*WORD_W-1:0] tw_data,
    input logic                    xw_valid,
    input logic [    LANES*14-1:0] xw_entry,
    input logic                    tr_valid,
    input logic [    LANES*14-1:0] tr_entry,
    input logic                    tr_rvalid,
    input logic [LANES*WORD_W-1:0] tr_w,
    input logic                    ecc_uncorr
);

  localparam int ENTRIES = 1 << 14;
  localparam int PENDING = 16;  // twiddle reads in flight, far above the read latency

  // MODEL
  // An entry is known once a clean beat wrote it at the port, and unknown
  // again after a transpose write or a reset. The banks keep their words
  // across a reset, but the model starts afresh.
  logic [WORD_W-1:0] model_word[ENTRIES];
  logic model_known[ENTRIES];
  logic model_poison[ENTRIES];
  logic model_upset[ENTRIES];

  // Called by a fault injector that flipped bits of word addr of a bank.
  function automatic void note_upset(int bank, int addr);
    model_upset[(addr*LANES+bank)%ENTRIES] = 1'b1;
  endfunction

  // Reads in flight, oldest first: the words expected in each lane, and the
  // lanes to compare. A lane whose entry is unknown, or is written by a beat
  // taken in the cycle of the read, is not compared.
  logic [LANES*WORD_W-1:0] read_word[PENDING];
  logic [LANES-1:0] read_check[PENDING];
  logic [LANES-1:0] read_poison[PENDING];
  logic [LANES-1:0] read_upset[PENDING];
  logic [LANES*14-1:0] read_entry[PENDING];
  int read_count;
  logic read_overflow;
  logic read_orphan;

  wire tw_fire = tw_valid && tw_ready;

  function automatic logic beat_writes(logic [13:0] entry);
    return tw_fire && (entry | 14'd1) == (tw_entry | 14'd1);
  endfunction

  // A plain always, because note_upset writes the model as well.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        model_known[entry] <= 1'b0;
        model_upset[entry] <= 1'b0;
      end
      read_count    <= 0;
      read_overflow <= 1'b0;
      read_orphan   <= 1'b0;
    end else begin
      int count;
      count = read_count;
      read_overflow <= 1'b0;
      read_orphan   <= 1'b0;

      // the oldest read answered
      if (tr_rvalid) begin
        if (count == 0) read_orphan <= 1'b1;
        else begin
          for (int k = 0; k + 1 < PENDING; k++) begin
            read_word[k]   <= read_word[k+1];
            read_check[k]  <= read_check[k+1];
            read_poison[k] <= read_poison[k+1];
            read_upset[k]  <= read_upset[k+1];
            read_entry[k]  <= read_entry[k+1];
          end
          count--;
        end
      end

      // a new read, from the model as it stands before this cycle's beat
      if (tr_valid) begin
        if (count == PENDING) read_overflow <= 1'b1;
        else begin
          for (int lane = 0; lane < LANES; lane++) begin
            logic [13:0] entry;
            entry = tr_entry[lane*14+:14];
            read_word[count][lane*WORD_W+:WORD_W] <= model_word[entry];
            read_check[count][lane] <= model_known[entry] && !beat_writes(entry);
            read_poison[count][lane] <= model_poison[entry];
            read_upset[count][lane] <= model_upset[entry];
          end
          read_entry[count] <= tr_entry;
          count++;
        end
      end
      read_count <= count;

      // beats and moves at the port
      if (tw_fire) begin
        for (int half = 0; half < 2; half++) begin
          model_word[tw_entry|14'(half)]   <= tw_data[half*WORD_W+:WORD_W];
          model_known[tw_entry|14'(half)]  <= 1'b1;
          model_poison[tw_entry|14'(half)] <= tw_poison;
          model_upset[tw_entry|14'(half)]  <= 1'b0;
        end
      end
      if (xw_valid) begin
        for (int lane = 0; lane < LANES; lane++) model_known[xw_entry[lane*14+:14]] <= 1'b0;
      end
    end
  end

  // A lane holds the word of the last beat at its entry. A poisoned beat
  // must fail its code, and an upset word may: a word that fails goes out as
  // zero with ecc_uncorr.
  function automatic logic lanes_match(logic [LANES*WORD_W-1:0] data, logic uncorr,
                                       logic [LANES*WORD_W-1:0] word, logic [LANES-1:0] check,
                                       logic [LANES-1:0] poison, logic [LANES-1:0] upset);
    for (int lane = 0; lane < LANES; lane++) begin
      logic [WORD_W-1:0] got;
      logic flagged_zero;
      got = data[lane*WORD_W+:WORD_W];
      flagged_zero = uncorr && got == '0;
      if (check[lane] && !(got === word[lane*WORD_W+:WORD_W] && !poison[lane] ||
                           flagged_zero && (poison[lane] || upset[lane])))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // Words upset since their read was taken may fail as well.
  logic [LANES-1:0] upset_now;
  always_comb begin
    for (int lane = 0; lane < LANES; lane++)
    upset_now[lane] = model_upset[read_entry[0][lane*14+:14]];
  end

  a_table_word :
  assert property (@(posedge clk) disable iff (!rst_n) tr_rvalid && read_count > 0 |-> lanes_match(
      tr_w, ecc_uncorr, read_word[0], read_check[0], read_poison[0], read_upset[0] | upset_now
  ))
  else $error("twiddle read differs from the table word last taken at its entry");

  a_table_read_order :
  assert property (@(posedge clk) disable iff (!rst_n) !read_orphan && !read_overflow)
  else $error("twiddle data without a read, or more than %0d reads in flight", PENDING);

endmodule

bind cpn_tbuf cpn_tbuf_table_sva #(
    .LANES (LANES),
    .WORD_W(WORD_W)
) u_tbuf_table_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .tw_valid  (tw_valid),
    .tw_ready  (tw_ready),
    .tw_entry  (tw_entry),
    .tw_poison (tw_poison),
    .tw_data   (tw_data),
    .xw_valid  (xw_valid),
    .xw_entry  (xw_entry),
    .tr_valid  (tr_valid),
    .tr_entry  (tr_entry),
    .tr_rvalid (tr_rvalid),
    .tr_w      (tr_w),
    .ecc_uncorr(ecc_uncorr)
);
