// Twiddle buffer: 16 SECDED banks, entry e in bank e mod 16.
module cpn_tbuf #(
    parameter integer LANES    = 16,
    parameter integer WORD_W   = 256,
    parameter integer LOG_TILE = 14,
    parameter integer TQ_DEPTH = 2,   // table write queue entries a bank, a power of two
    parameter integer TABLE_GEN = 0   // 1: table codes carry the load generation
) (
    input wire clk,
    input wire rst_n,

    // table load, one beat of two entries, from cpn_rd
    input  wire                tw_load,    // a table load begins, ahead of its beats
    input  wire                tw_valid,
    output wire                tw_ready,
    input  wire [        13:0] tw_entry,   // even entry index
    input  wire                tw_poison,  // beat had an error response
    input  wire [2*WORD_W-1:0] tw_data,

    // twiddle read, one entry index a lane, from cpn_agen
    input  wire                    tr_valid,
    input  wire [    LANES*14-1:0] tr_entry,
    output reg                     tr_rvalid,
    output wire [LANES*WORD_W-1:0] tr_w,

    // transpose write, one move in distinct banks, from cpn_cbuf
    input wire                    xw_valid,
    input wire [    LANES*14-1:0] xw_entry,
    input wire [       LANES-1:0] xw_poison,  // element failed its staging code
    input wire [LANES*WORD_W-1:0] xw_data,

    // transposed drain read of LANES consecutive entries, from cpn_wr
    input  wire                              xr_valid,
    output wire                              xr_ready,
    input  wire [LOG_TILE-$clog2(LANES)-1:0] xr_addr,    // entries 16 xr_addr to 16 xr_addr + 15
    input  wire [                      15:0] xr_tag,
    output reg                               xr_rvalid,
    output reg  [                      15:0] xr_rtag,
    output wire [          LANES*WORD_W-1:0] xr_data,

    // SECDED results
    output reg ecc_corr,
    output reg ecc_uncorr,
    output reg [$clog2(LANES+1)-1:0] ecc_corr_count  // corrections to count, a cycle after ecc_corr
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOG_BANKS = $clog2(LANES);
  localparam integer ADDR_W = LOG_TILE - LOG_BANKS;
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer ELEM_W = WORD_W + WORD_W / 8;

  // The poison pattern gives every code a weight-7 syndrome, which is no
  // column, and stays uncorrectable with any one more bit error.
  localparam [71:0] POISON = {8'h7F, 64'd0};

  integer lane;
  integer bank_index;

  // PORT ORDER
  // Twiddle reads and transpose writes are registered at the port and reach
  // the banks a cycle later. A transpose write cannot wait and never meets a
  // twiddle read. A drain read takes the first bank cycle without either,
  // scrubs the next one, and table writes what is left. Both readies come
  // from registers, which reset holds low, so that reads and beats are
  // refused in reset and in the cycle after it.
  reg tr_valid_q;
  reg [LANES*14-1:0] tr_entry_q;
  reg xw_valid_q;
  reg [LANES*14-1:0] xw_entry_q;
  reg [LANES*ELEM_W-1:0] xw_code_q;
  wire [LANES*ELEM_W-1:0] move_code;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_valid_q <= 1'b0;
      xw_valid_q <= 1'b0;
    end else begin
      tr_valid_q <= tr_valid;
      xw_valid_q <= xw_valid;
    end
  end

  always @(posedge clk) begin
    tr_entry_q <= tr_entry;
    xw_entry_q <= xw_entry;
    xw_code_q  <= move_code;
  end

  // DRAIN QUEUE
  // A drain read is taken into a queue of two and reaches the banks from
  // there, in the first cycle after it is taken that no twiddle read or
  // transpose write holds them. Nothing that reaches the banks then depends
  // on a port valid of the same cycle. Its data come with xr_rvalid and its
  // tag.
  localparam integer XR_ADDR_W = LOG_TILE - $clog2(LANES);

  reg                  xr_ready_q;
  reg  [          1:0] drain_count;
  reg                  drain_head;
  reg  [XR_ADDR_W-1:0] drain_addr_q                                                        [0:1];
  reg  [         15:0] drain_tag_q                                                         [0:1];
  wire                 xr_fire = xr_valid && xr_ready_q;
  wire                 banks_free = !xw_valid_q && !tr_valid_q;
  wire                 drain_held = (drain_count != 2'd0);
  wire [XR_ADDR_W-1:0] drain_addr = drain_addr_q[drain_head];
  wire [         15:0] drain_tag = drain_tag_q[drain_head];
  wire                 xr_issue = drain_held && banks_free;
  wire [          1:0] drain_count_next = drain_count + {1'b0, xr_fire} - {1'b0, xr_issue};
  wire                 drain_tail = drain_head ^ drain_count[0];

  assign xr_ready = xr_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_count <= 2'd0;
      drain_head  <= 1'b0;
      xr_ready_q  <= 1'b0;
    end else begin
      drain_count <= drain_count_next;
      if (xr_issue) drain_head <= !drain_head;
      xr_ready_q <= (drain_count_next != 2'd2);
    end
  end

  always @(posedge clk) begin
    if (xr_fire) begin
      drain_addr_q[drain_tail] <= xr_addr;
      drain_tag_q[drain_tail]  <= xr_tag;
    end
  end

  // READ BANK SELECTION
  // Lanes that ask for one bank ask for the same entry, so the address is
  // an OR over the lanes that hit the bank. A drain read takes every bank at
  // one address.
  reg [       LANES-1:0] read_en_s0;
  reg [LANES*ADDR_W-1:0] read_addr_s0;
  reg [    LANES*14-1:0] read_entry_s0;

  always @* begin
    read_en_s0   = {LANES{xr_issue}};
    read_addr_s0 = {LANES{drain_addr}};
    if (!xr_issue) begin
      read_addr_s0 = {(LANES * ADDR_W) {1'b0}};
      for (bank_index = 0; bank_index < LANES; bank_index = bank_index + 1) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (tr_entry_q[lane*14+:LOG_BANKS] == bank_index[LOG_BANKS-1:0]) begin
            read_en_s0[bank_index] = read_en_s0[bank_index] | tr_valid_q;
            read_addr_s0[bank_index*ADDR_W+:ADDR_W] = read_addr_s0[bank_index*ADDR_W+:ADDR_W] |
                tr_entry_q[lane*14+LOG_BANKS+:ADDR_W];
          end
        end
      end
    end
  end

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      read_entry_s0[lane*14+:14] = tr_entry_q[lane*14+:14];
      if (xr_issue) begin
        read_entry_s0[lane*14+:14] = 14'd0;
        read_entry_s0[lane*14+:LOG_TILE] = {drain_addr, lane[LOG_BANKS-1:0]};
      end
    end
  end

  // TABLE WRITE QUEUES
  // A beat is coded and taken into the write queues of its bank pair at full
  // rate, and each queue writes its oldest word in a cycle that no transpose
  // write, twiddle read, drain read or scrub takes its bank. tw_ready is a
  // register, set when every queue has room for one more word. A twiddle
  // read of a word still queued takes it from the queue (QUEUE FORWARD), so
  // a read offered at the port sees every beat taken up to its own cycle and
  // none after, as the sequencer assumes when it counts a chunk present from
  // the handshakes of its beats. Beats start at even entries and take a bank
  // pair.
  wire [ELEM_W-1:0] even_code;
  wire [ELEM_W-1:0] odd_code;
  reg               tw_ready_q;
  wire              tw_fire = tw_valid && tw_ready_q;
  wire [ LANES-1:0] queue_full_next;  // full with this cycle's beat, before its writes
  wire [ LANES-1:0] queue_busy;  // a word waits
  wire [ LANES-1:0] bank_taken;  // transpose write or read in the bank cycle
  wire [ LANES-1:0] queue_write;
  wire [ LANES-1:0] scrub_here;

  assign tw_ready = tw_ready_q;

  // TABLE GENERATION
  // Every table load flips the bit, which enters the code of each table word
  // as its tile parity, so a word left by the previous load fails its code.
  // It is kept while no load begins, also across jobs and restores.
  reg  table_gen;
  wire use_gen = (TABLE_GEN != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_gen <= 1'b0;
    else if (use_gen && tw_load) table_gen <= !table_gen;
  end

  // A beat never follows a transpose write, whose tile the table would overwrite.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tw_ready_q <= 1'b0;
    else tw_ready_q <= !(|queue_full_next) && !xw_valid;
  end

  cpn_ecc_enc u_enc_even (
      .data(tw_data[0+:WORD_W]),
      .tile(table_gen),
      .half(1'b0),
      .pos (tw_entry),
      .step(CPN_STEP_TABLE),
      .code(even_code)
  );

  cpn_ecc_enc u_enc_odd (
      .data(tw_data[WORD_W+:WORD_W]),
      .tile(table_gen),
      .half(1'b0),
      .pos (tw_entry | 14'd1),
      .step(CPN_STEP_TABLE),
      .code(odd_code)
  );

  // SCRUB
  // The first corrected table word of a twiddle read is held by entry and
  // written back, coded again from its corrected data, in the first cycle
  // its bank is free. While the write is owed, and for the cycles after it
  // in which reads sent before it still reach the decoders, corrections of
  // that same word are not counted: CORRECTED grows once for the upset. A
  // table beat for the word, or any transpose write, drops the scrub, and a
  // beat for it that the read did not see keeps it from being held.
  reg               scrub_pending;  // word held, write owed
  reg  [      13:0] scrub_entry;
  reg  [WORD_W-1:0] scrub_data;
  reg  [       1:0] scrub_tail;  // cycles in which old copies may still be decoded
  reg               scrub_gen;  // generation the word was read with
  wire              scrub_busy = scrub_pending || (scrub_tail != 2'd0);
  wire [ELEM_W-1:0] scrub_code;
  wire              scrub_write = |scrub_here;

  cpn_ecc_enc u_enc_scrub (
      .data(scrub_data),
      .tile(scrub_gen),
      .half(1'b0),
      .pos (scrub_entry),
      .step(CPN_STEP_TABLE),
      .code(scrub_code)
  );

  // TRANSPOSE WRITE
  // Every lane is coded with its own entry ahead of the port register and
  // steered to the bank of that entry after it. A tile is drained before the
  // next one is moved in, so the tile parity flips with the first move after
  // a drain read, and drain reads expect the parity of the tile moved last.
  reg  [LANES*ELEM_W-1:0] move_bank_code;
  reg  [LANES*ADDR_W-1:0] move_bank_addr;
  reg                     xpose_tile;
  reg                     xpose_drained;  // a drain read came after the last move
  // A drain read sent beside the first move of the next tile still reads the
  // old tile, so that move flips the parity too.
  wire                    move_tile = (xpose_drained || xr_issue) ? !xpose_tile : xpose_tile;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xpose_tile    <= 1'b0;
      xpose_drained <= 1'b0;
    end else if (xw_valid) begin
      xpose_tile    <= move_tile;
      xpose_drained <= 1'b0;
    end else if (xr_issue) begin
      xpose_drained <= 1'b1;
    end
  end

  genvar move_lane;
  generate
    for (move_lane = 0; move_lane < LANES; move_lane = move_lane + 1) begin : g_move_enc
      wire [ELEM_W-1:0] clean_code;

      cpn_ecc_enc u_enc (
          .data(xw_data[move_lane*WORD_W+:WORD_W]),
          .tile(move_tile),
          .half(1'b0),
          .pos (xw_entry[move_lane*14+:14]),
          .step(CPN_STEP_XPOSE),
          .code(clean_code)
      );

      assign move_code[move_lane*ELEM_W+:ELEM_W] = clean_code ^
          (xw_poison[move_lane] ? {4{POISON}} : {ELEM_W{1'b0}});
    end
  endgenerate

  always @* begin
    move_bank_code = {(LANES * ELEM_W) {1'b0}};
    move_bank_addr = {(LANES * ADDR_W) {1'b0}};
    for (bank_index = 0; bank_index < LANES; bank_index = bank_index + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (xw_entry_q[lane*14+:LOG_BANKS] == bank_index[LOG_BANKS-1:0]) begin
          move_bank_code[bank_index*ELEM_W+:ELEM_W] = move_bank_code[bank_index*ELEM_W+:ELEM_W] |
              xw_code_q[lane*ELEM_W+:ELEM_W];
          move_bank_addr[bank_index*ADDR_W+:ADDR_W] = move_bank_addr[bank_index*ADDR_W+:ADDR_W] |
              xw_entry_q[lane*14+LOG_BANKS+:ADDR_W];
        end
      end
    end
  end

  // BANKS
  reg  [    LANES*14-1:0] entry_s1;
  reg  [    LANES*14-1:0] entry_s2;
  reg  [    LANES*14-1:0] entry_s3;
  wire [LANES*ELEM_W-1:0] bank_rdata_s2;
  wire [LANES*ELEM_W-1:0] bank_code_s2;

  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      localparam integer QA_W = (TQ_DEPTH > 1) ? $clog2(TQ_DEPTH) : 1;
      localparam integer QC_W = $clog2(TQ_DEPTH + 1);
      localparam [LOG_BANKS-1:0] BANK_ID = bank;
      // Slot indices wrap at the depth. A queue of one keeps its head at slot 0.
      localparam [QA_W-1:0] SLOT_LAST = TQ_DEPTH[QA_W-1:0] - 1'b1;

      reg [ELEM_W-1:0] queue_code[0:TQ_DEPTH-1];
      reg [ADDR_W-1:0] queue_addr[0:TQ_DEPTH-1];
      reg [TQ_DEPTH-1:0] queue_poison;  // the beat had an error response
      reg [QA_W-1:0] queue_head;
      reg [QC_W-1:0] queue_count;
      wire [QA_W-1:0] queue_tail = (queue_head + queue_count[QA_W-1:0]) & SLOT_LAST;
      wire queue_push = tw_fire && (tw_entry[LOG_BANKS-1:1] == BANK_ID[LOG_BANKS-1:1]);
      wire [  QC_W-1:0] queue_count_next = queue_count + {{(QC_W - 1) {1'b0}}, queue_push} -
          {{(QC_W - 1) {1'b0}}, queue_write[bank]};
      wire [QC_W-1:0] queue_count_pushed = queue_count + {{(QC_W - 1) {1'b0}}, queue_push};

      assign queue_busy[bank] = (queue_count != {QC_W{1'b0}});
      // The write of this cycle is left out, which keeps the read and drain
      // valids off tw_ready.
      assign queue_full_next[bank] = (queue_count_pushed == TQ_DEPTH[QC_W-1:0]);
      assign bank_taken[bank] = xw_valid_q || read_en_s0[bank];
      assign scrub_here[bank] = scrub_pending &&
          (scrub_entry[LOG_BANKS-1:0] == BANK_ID) && !bank_taken[bank];
      assign queue_write[bank] = queue_busy[bank] && !bank_taken[bank] && !scrub_here[bank];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          queue_head  <= {QA_W{1'b0}};
          queue_count <= {QC_W{1'b0}};
        end else begin
          queue_count <= queue_count_next;
          if (queue_write[bank])
            queue_head <= (queue_head + {{(QA_W - 1) {1'b0}}, 1'b1}) & SLOT_LAST;
        end
      end

      always @(posedge clk) begin
        if (queue_push) begin
          queue_code[queue_tail]   <= (bank % 2) == 1 ? odd_code : even_code;
          queue_addr[queue_tail]   <= tw_entry[LOG_BANKS+:ADDR_W];
          queue_poison[queue_tail] <= tw_poison;
        end
      end

      // The poison pattern of a beat with an error response is applied as
      // the word leaves the queue, to keep it off the path from tw_data.
      wire [TQ_DEPTH*ELEM_W-1:0] queue_word;
      genvar slot;
      for (slot = 0; slot < TQ_DEPTH; slot = slot + 1) begin : g_slot
        assign queue_word[slot*ELEM_W+:ELEM_W] = queue_code[slot] ^
            (queue_poison[slot] ? {4{POISON}} : {ELEM_W{1'b0}});
      end

      reg              cmd_en;
      reg              cmd_we;
      reg [ADDR_W-1:0] cmd_addr;
      reg [ELEM_W-1:0] cmd_wdata;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmd_en <= 1'b0;
          cmd_we <= 1'b0;
        end else begin
          cmd_en <= bank_taken[bank] || scrub_here[bank] || queue_write[bank];
          cmd_we <= xw_valid_q || scrub_here[bank] || queue_write[bank];
        end
      end

      always @(posedge clk) begin
        cmd_addr <= xw_valid_q ? move_bank_addr[bank*ADDR_W+:ADDR_W] :
            read_en_s0[bank] ? read_addr_s0[bank*ADDR_W+:ADDR_W] :
            scrub_here[bank] ? scrub_entry[LOG_BANKS+:ADDR_W] : queue_addr[queue_head];
        cmd_wdata <= xw_valid_q ? move_bank_code[bank*ELEM_W+:ELEM_W] :
            scrub_here[bank] ? scrub_code : queue_word[queue_head*ELEM_W+:ELEM_W];
      end

      cpn_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(ELEM_W)
      ) u_ram (
          .clk  (clk),
          .en   (cmd_en),
          .we   (cmd_we),
          .addr (cmd_addr),
          .wdata(cmd_wdata),
          .rdata(bank_rdata_s2[bank*ELEM_W+:ELEM_W])
      );

      // QUEUE FORWARD
      // When a read is sent to the bank, the queue holds exactly the words
      // of the beats taken up to the cycle it was offered that the bank has
      // not written, and no word leaves the queue before the bank cycle of
      // the read. The youngest of them at the read address stands in for the
      // bank's data. Its slot is not written again before the data are used.
      reg                forward_hit;
      reg     [QA_W-1:0] forward_slot;
      reg                forward_hit_s1;
      reg                forward_hit_s2;
      reg     [QA_W-1:0] forward_slot_s1;
      reg     [QA_W-1:0] forward_slot_s2;
      integer            age;

      always @* begin
        forward_hit  = 1'b0;
        forward_slot = queue_head;
        for (age = 0; age < TQ_DEPTH; age = age + 1) begin
          if (age < queue_count &&
              queue_addr[(queue_head+age[QA_W-1:0])&SLOT_LAST] == read_addr_s0[bank*ADDR_W+:ADDR_W]) begin
            forward_hit  = 1'b1;
            forward_slot = (queue_head + age[QA_W-1:0]) & SLOT_LAST;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          forward_hit_s1 <= 1'b0;
          forward_hit_s2 <= 1'b0;
        end else begin
          forward_hit_s1 <= read_en_s0[bank] && forward_hit;
          forward_hit_s2 <= forward_hit_s1;
        end
      end

      always @(posedge clk) begin
        forward_slot_s1 <= forward_slot;
        forward_slot_s2 <= forward_slot_s1;
      end

      assign bank_code_s2[bank*ELEM_W+:ELEM_W] = forward_hit_s2 ?
          queue_word[forward_slot_s2*ELEM_W+:ELEM_W] :
          bank_rdata_s2[bank*ELEM_W+:ELEM_W];
    end
  endgenerate

  // LANE SELECTION
  // The lane select feeds the decoder, which registers its syndrome, in the
  // cycle the bank data arrive.
  reg                    valid_s1;
  reg                    valid_s2;
  reg                    valid_s3;
  reg                    drain_s1;
  reg                    drain_s2;
  reg                    drain_s3;
  reg                    tile_s1;
  reg                    tile_s2;
  reg                    tile_s3;
  reg [            15:0] tag_s1;
  reg [            15:0] tag_s2;
  reg [            15:0] tag_s3;
  reg [LANES*ELEM_W-1:0] lane_code_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      drain_s1 <= 1'b0;
      drain_s2 <= 1'b0;
      drain_s3 <= 1'b0;
    end else begin
      valid_s1 <= tr_valid_q || xr_issue;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      drain_s1 <= xr_issue;
      drain_s2 <= drain_s1;
      drain_s3 <= drain_s2;
    end
  end

  always @(posedge clk) begin
    entry_s1 <= read_entry_s0;
    entry_s2 <= entry_s1;
    entry_s3 <= entry_s2;
    tile_s1  <= xr_issue ? xpose_tile : table_gen;
    tile_s2  <= tile_s1;
    tile_s3  <= tile_s2;
    tag_s1   <= drain_tag;
    tag_s2   <= tag_s1;
    tag_s3   <= tag_s2;
  end

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1)
    lane_code_s2[lane*ELEM_W+:ELEM_W] = bank_code_s2[entry_s2[lane*14+:LOG_BANKS]*ELEM_W+:ELEM_W];
  end

  // SECDED DECODE
  // Each lane checks its own entry index, the step of the port and the tile
  // parity or table generation, so a wrong bank, a wrong address, a table
  // word read as a tile or a word of the previous load shows.
  wire [  CPN_STEP_W-1:0] step_s2 = drain_s2 ? CPN_STEP_XPOSE : CPN_STEP_TABLE;
  wire [LANES*WORD_W-1:0] lane_data_s3;
  wire [       LANES-1:0] lane_corr_s3;
  wire [       LANES-1:0] lane_uncorr_s3;

  genvar lane_id;
  generate
    for (lane_id = 0; lane_id < LANES; lane_id = lane_id + 1) begin : g_dec
      cpn_ecc_dec u_dec (
          .clk   (clk),
          .code  (lane_code_s2[lane_id*ELEM_W+:ELEM_W]),
          .tile  (tile_s2),
          .half  (1'b0),
          .pos   (entry_s2[lane_id*14+:14]),
          .step  (step_s2),
          .data  (lane_data_s3[lane_id*WORD_W+:WORD_W]),
          .corr  (lane_corr_s3[lane_id]),
          .uncorr(lane_uncorr_s3[lane_id])
      );
    end
  endgenerate

  // SCRUB CAPTURE AND COUNT
  // The lowest corrected lane of a twiddle read names a candidate word,
  // which is held a cycle later if no scrub is busy then. Its data are in
  // lane_data_s4 in that cycle. A correction counts unless it is an old copy
  // of the held word or of the candidate.
  wire table_s3 = valid_s3 && !drain_s3;
  reg [LANES*WORD_W-1:0] lane_data_s4;
  reg [LANES-1:0] lane_counted_s3;
  reg corr_found;
  reg [LOG_BANKS-1:0] corr_lane;
  reg [13:0] corr_entry;
  reg candidate_valid;
  reg [LOG_BANKS-1:0] candidate_lane;
  reg [13:0] candidate_entry;
  reg candidate_gen;
  reg [3:0] beat_hist_valid;
  reg [12:0] beat_hist[0:3];  // bank pair entries of the last four beats

  always @* begin
    corr_found = 1'b0;
    corr_lane  = {LOG_BANKS{1'b0}};
    corr_entry = 14'd0;
    for (lane = LANES - 1; lane >= 0; lane = lane - 1) begin
      lane_counted_s3[lane] = lane_corr_s3[lane] && !(table_s3 &&
          ((scrub_busy && entry_s3[lane*14+:14] == scrub_entry) ||
           (candidate_valid && !scrub_busy && entry_s3[lane*14+:14] == candidate_entry)));
      if (lane_corr_s3[lane]) begin
        corr_found = 1'b1;
        corr_lane  = lane[LOG_BANKS-1:0];
        corr_entry = entry_s3[lane*14+:14];
      end
    end
  end

  // The candidate's read was sent to the banks four cycles ago and saw the
  // beats taken before that cycle. A beat for the word taken since is newer
  // than the corrected data, which must then not overwrite it.
  reg beat_recent;
  integer beat_age;
  integer hist_age;

  always @* begin
    beat_recent = tw_fire && tw_entry[13:1] == candidate_entry[13:1];
    for (beat_age = 0; beat_age < 4; beat_age = beat_age + 1) begin
      if (beat_hist_valid[beat_age] && beat_hist[beat_age] == candidate_entry[13:1])
        beat_recent = 1'b1;
    end
  end

  wire scrub_take = candidate_valid && !scrub_busy && !beat_recent && !xw_valid;
  wire scrub_drop = scrub_pending && (xw_valid || (tw_fire && tw_entry[13:1] == scrub_entry[13:1]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_valid <= 1'b0;
      scrub_pending   <= 1'b0;
      scrub_tail      <= 2'd0;
      beat_hist_valid <= 4'd0;
    end else begin
      candidate_valid <= table_s3 && corr_found;
      beat_hist_valid <= {beat_hist_valid[2:0], tw_fire};
      if (scrub_tail != 2'd0) scrub_tail <= scrub_tail - 2'd1;
      if (scrub_take) scrub_pending <= 1'b1;
      // Reads sent to the bank before its write reach the decoders up to two
      // cycles after the write leaves, and reads sent before a dropping beat
      // or move up to three cycles after it.
      if (scrub_write || scrub_drop) begin
        scrub_pending <= 1'b0;
        scrub_tail    <= scrub_drop ? 2'd3 : 2'd2;
      end
    end
  end

  always @(posedge clk) begin
    candidate_lane  <= corr_lane;
    candidate_entry <= corr_entry;
    candidate_gen   <= tile_s3;
    beat_hist[0]    <= tw_entry[13:1];
    for (hist_age = 1; hist_age < 4; hist_age = hist_age + 1) begin
      beat_hist[hist_age] <= beat_hist[hist_age-1];
    end
    if (scrub_take) begin
      scrub_entry <= candidate_entry;
      scrub_data  <= lane_data_s4[candidate_lane*WORD_W+:WORD_W];
      scrub_gen   <= candidate_gen;
    end
  end

  // OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_rvalid  <= 1'b0;
      xr_rvalid  <= 1'b0;
      ecc_corr   <= 1'b0;
      ecc_uncorr <= 1'b0;
    end else begin
      tr_rvalid  <= valid_s3 && !drain_s3;
      xr_rvalid  <= valid_s3 && drain_s3;
      ecc_corr   <= valid_s3 && |lane_counted_s3;
      ecc_uncorr <= valid_s3 && |lane_uncorr_s3;
    end
  end

  // Every corrected word of a drain read counts, and a twiddle read counts
  // once. The words are counted a cycle after the decoders.
  reg  [          LANES-1:0] corr_words_s4;
  reg                        corr_table_s4;
  wire [$clog2(LANES+1)-1:0] corr_words_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_words_s4  <= {LANES{1'b0}};
      corr_table_s4  <= 1'b0;
      ecc_corr_count <= {$clog2(LANES + 1) {1'b0}};
    end else begin
      corr_words_s4  <= (valid_s3 && drain_s3) ? lane_counted_s3 : {LANES{1'b0}};
      corr_table_s4  <= table_s3 && |lane_counted_s3;
      ecc_corr_count <= corr_words_count | {{($clog2(LANES + 1) - 1) {1'b0}}, corr_table_s4};
    end
  end

  cpn_ones #(
      .LOG_W(LOG_BANKS)
  ) u_corr_ones (
      .bits (corr_words_s4),
      .count(corr_words_count)
  );

  // A word that failed its code goes out as zero to keep the PE operands
  // below p, and the flag replays the tile.
  reg [LANES*WORD_W-1:0] safe_data_s3;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1)
    safe_data_s3[lane*WORD_W+:WORD_W] = lane_uncorr_s3[lane] ? {WORD_W{1'b0}} :
        lane_data_s3[lane*WORD_W+:WORD_W];
  end

  always @(posedge clk) begin
    if (valid_s3) lane_data_s4 <= safe_data_s3;
    if (valid_s3 && drain_s3) xr_rtag <= tag_s3;
  end

  assign tr_w    = lane_data_s4;
  assign xr_data = lane_data_s4;

endmodule
