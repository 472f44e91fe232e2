// Write slot table: burst context per AXI ID, B responses and reissue picks.
module cpn_wr_slot #(
    parameter integer LOG_TILE   = 14,
    parameter integer STORE_BITS = 3
) (
    input wire clk,
    input wire rst_n,
    input wire issue_clear,  // every register back to its reset value
    input wire clear,  // every slot free, at the end of a quiesce with nothing outstanding

    // free slots and registered picks of each port
    output wire [15:0] free_map0,
    output wire [15:0] free_map1,
    output reg         pick_valid,    // no slot taken in the cycle before
    output reg  [ 1:0] pick_one,      // a port has a free slot
    output reg  [ 1:0] pick_two,      // a port has two
    output reg  [ 3:0] pick_first0,
    output reg  [ 3:0] pick_second0,
    output reg  [ 3:0] pick_first1,
    output reg  [ 3:0] pick_second1,

    // new burst, one slot or two for a split
    input wire                  take,
    input wire                  take_port,
    input wire [           3:0] take_slot0,
    input wire [           3:0] take_slot1,
    input wire                  take_split,
    input wire                  take_multiply,
    input wire                  take_xpose,
    input wire [STORE_BITS-1:0] take_store,
    input wire [           1:0] take_id,
    input wire [           1:0] take_tslot,
    input wire [          47:0] take_addr,
    input wire [          47:0] take_addr_next,
    input wire [           4:0] take_beats,
    input wire [  LOG_TILE-2:0] take_word,
    input wire [           3:0] take_shift,
    input wire                  take_narrow,
    input wire [           1:0] take_mode,
    input wire                  take_select,
    input wire                  take_half,
    input wire [           1:0] take_buf,        // burst buffer, and its new generation
    input wire                  take_gen,

    // completion record
    input wire       record_take,
    input wire       record_port,
    input wire [3:0] record_slot,

    // reissue pick, as of the cycle before
    output reg                   re_valid,
    output reg  [           4:0] re_index,
    input  wire                  re_take,
    input  wire [           1:0] re_buf,
    input  wire                  re_gen,
    output wire                  re_multiply,
    output wire [           1:0] re_tslot,
    output wire                  re_xpose,
    output wire [STORE_BITS-1:0] re_store,
    output wire [          47:0] re_addr,
    output wire [           3:0] re_offset,
    output wire [           4:0] re_beats,
    output wire [  LOG_TILE-2:0] re_word,
    output wire [           3:0] re_shift,
    output wire                  re_narrow,
    output wire [           1:0] re_mode,
    output wire                  re_select,
    output wire                  re_half,

    // context of the burst at the W pins of each port, {record, buffer, generation, tile slot,
    // first beat, beats}
    input  wire [           3:0] pin_id0,
    input  wire [           3:0] pin_id1,
    output wire [          14:0] pin_ctx0,
    output wire [          14:0] pin_ctx1,
    // B responses, a port each
    output reg  [           1:0] b_valid,
    output reg  [           1:0] b_ok,
    output reg  [           1:0] b_error,     // a data burst answered SLVERR or DECERR
    input  wire [           1:0] b_allow,     // the tile of that burst has a retry left
    output reg  [           1:0] b_record,    // answer to the completion record
    output reg  [           1:0] b_answer,    // final answer to a data burst
    output reg  [           1:0] b_fail,
    output reg  [           1:0] b_retry,
    output wire [           1:0] b_tslot0,
    output wire [           1:0] b_tslot1,
    output wire [           1:0] b_id0,
    output wire [           1:0] b_id1,
    output wire [           1:0] b_multiply,
    output wire [STORE_BITS-1:0] b_store0,
    output wire [STORE_BITS-1:0] b_store1,

    // AXI4 B channels
    input  wire       m0_bvalid,
    output wire       m0_bready,
    input  wire [3:0] m0_bid,
    input  wire [1:0] m0_bresp,
    input  wire       m1_bvalid,
    output wire       m1_bready,
    input  wire [3:0] m1_bid,
    input  wire [1:0] m1_bresp
);

  // The shared include declares far more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SLOTS = CPN_AXI_SLOTS;
  localparam integer CW = LOG_TILE - 1;

  integer i;

  function automatic [3:0] lowest_set;
    input [SLOTS-1:0] map;
    integer k;
    begin
      lowest_set = 4'd0;
      for (k = SLOTS - 1; k >= 0; k = k - 1) if (map[k]) lowest_set = k[3:0];
    end
  endfunction

  function automatic [4:0] lowest_set32;
    input [2*SLOTS-1:0] map;
    integer k;
    begin
      lowest_set32 = 5'd0;
      for (k = 2 * SLOTS - 1; k >= 0; k = k - 1) if (map[k]) lowest_set32 = k[4:0];
    end
  endfunction

  // SLOT CONTEXT, INDEXED BY {PORT, SLOT}
  // A slot keeps what a reissue needs until its B response is OKAY or its tile has no retry
  // left.
  reg [     SLOTS-1:0] free_map    [        0:1];
  reg [   2*SLOTS-1:0] reissue_map;
  reg [   2*SLOTS-1:0] sc_record;
  reg [   2*SLOTS-1:0] sc_multiply;
  reg [   2*SLOTS-1:0] sc_xpose;
  reg [           1:0] sc_id       [0:2*SLOTS-1];
  reg [           1:0] sc_tslot    [0:2*SLOTS-1];  // tile slot of the burst
  reg [          47:0] sc_addr     [0:2*SLOTS-1];
  reg [           3:0] sc_offset   [0:2*SLOTS-1];
  reg [           4:0] sc_beats    [0:2*SLOTS-1];
  reg [        CW-1:0] sc_word     [0:2*SLOTS-1];
  reg [           3:0] sc_shift    [0:2*SLOTS-1];
  reg [   2*SLOTS-1:0] sc_narrow;
  reg [           1:0] sc_mode     [0:2*SLOTS-1];
  reg                  sc_select   [0:2*SLOTS-1];
  reg                  sc_half     [0:2*SLOTS-1];
  reg [STORE_BITS-1:0] sc_store    [0:2*SLOTS-1];  // factor store of a multiply burst
  reg [           1:0] sc_buf      [0:2*SLOTS-1];  // burst buffer that the W beats come from
  reg [   2*SLOTS-1:0] sc_gen;

  assign free_map0 = free_map[0];
  assign free_map1 = free_map[1];

  // SLOT AND REISSUE PICKS
  // Picks are registered to keep the priority search off the context write enables. A pick
  // is stale for the one cycle after a slot was taken.
  wire [SLOTS-1:0] free_rest0 = free_map[0] & (free_map[0] - 1'b1);
  wire [SLOTS-1:0] free_rest1 = free_map[1] & (free_map[1] - 1'b1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid   <= 1'b0;
      pick_one     <= 2'b00;
      pick_two     <= 2'b00;
      pick_first0  <= 4'd0;
      pick_second0 <= 4'd0;
      pick_first1  <= 4'd0;
      pick_second1 <= 4'd0;
      re_valid     <= 1'b0;
      re_index     <= 5'd0;
    end else if (issue_clear) begin
      pick_valid   <= 1'b0;
      pick_one     <= 2'b00;
      pick_two     <= 2'b00;
      pick_first0  <= 4'd0;
      pick_second0 <= 4'd0;
      pick_first1  <= 4'd0;
      pick_second1 <= 4'd0;
      re_valid     <= 1'b0;
      re_index     <= 5'd0;
    end else begin
      pick_valid   <= ~take & ~record_take & ~clear;
      pick_one     <= {|free_map[1], |free_map[0]};
      pick_two     <= {|free_rest1, |free_rest0};
      pick_first0  <= lowest_set(free_map[0]);
      pick_second0 <= lowest_set(free_rest0);
      pick_first1  <= lowest_set(free_map[1]);
      pick_second1 <= lowest_set(free_rest1);
      re_valid     <= (|reissue_map) & ~re_take & ~clear;
      re_index     <= lowest_set32(reissue_map);
    end
  end

  assign re_multiply = sc_multiply[re_index];
  assign re_tslot    = sc_tslot[re_index];
  assign re_xpose    = sc_xpose[re_index];
  assign re_store    = sc_store[re_index];
  assign re_addr     = sc_addr[re_index];
  assign re_offset   = sc_offset[re_index];
  assign re_beats    = sc_beats[re_index];
  assign re_word     = sc_word[re_index];
  assign re_shift    = sc_shift[re_index];
  assign re_narrow   = sc_narrow[re_index];
  assign re_mode     = sc_mode[re_index];
  assign re_select   = sc_select[re_index];
  assign re_half     = sc_half[re_index];

  wire [4:0] pin_index0 = {1'b0, pin_id0};
  wire [4:0] pin_index1 = {1'b1, pin_id1};

  assign pin_ctx0 = {
    sc_record[pin_index0],
    sc_buf[pin_index0],
    sc_gen[pin_index0],
    sc_tslot[pin_index0],
    sc_offset[pin_index0],
    sc_beats[pin_index0]
  };
  assign pin_ctx1 = {
    sc_record[pin_index1],
    sc_buf[pin_index1],
    sc_gen[pin_index1],
    sc_tslot[pin_index1],
    sc_offset[pin_index1],
    sc_beats[pin_index1]
  };

  // B CHANNEL INPUT REGISTERS
  reg [1:0] bready_q;
  reg [3:0] b_id     [0:1];
  reg [1:0] b_resp   [0:1];

  assign m0_bready = bready_q[0];
  assign m1_bready = bready_q[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bready_q <= 2'b00;
      b_valid  <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        b_id[i]   <= 4'd0;
        b_resp[i] <= CPN_RESP_OKAY;
      end
    end else if (issue_clear) begin
      bready_q <= 2'b00;
      b_valid  <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        b_id[i]   <= 4'd0;
        b_resp[i] <= CPN_RESP_OKAY;
      end
    end else begin
      bready_q  <= 2'b11;
      b_valid   <= {m1_bvalid & bready_q[1], m0_bvalid & bready_q[0]};
      b_id[0]   <= m0_bid;
      b_id[1]   <= m1_bid;
      b_resp[0] <= m0_bresp;
      b_resp[1] <= m1_bresp;
    end
  end

  // B RESPONSES
  // The retry decision comes back from outside, on the tile slot of the burst, so the
  // index is kept apart from it.
  reg [4:0] b_index[0:1];

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) b_index[i] = {i[0], b_id[i]};
  end

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      b_ok[i] = b_resp[i] == CPN_RESP_OKAY;
      b_record[i] = b_valid[i] & sc_record[b_index[i]];
      b_error[i] = b_valid[i] & ~sc_record[b_index[i]] & ~b_ok[i];
      b_fail[i] = b_error[i] & ~b_allow[i];
      b_answer[i] = b_valid[i] & ~sc_record[b_index[i]] & (b_ok[i] | b_fail[i]);
      b_retry[i] = b_error[i] & b_allow[i];
    end
  end

  assign b_tslot0 = sc_tslot[b_index[0]];
  assign b_tslot1 = sc_tslot[b_index[1]];
  assign b_id0 = sc_id[b_index[0]];
  assign b_id1 = sc_id[b_index[1]];
  assign b_multiply = {sc_multiply[b_index[1]], sc_multiply[b_index[0]]};
  assign b_store0 = sc_store[b_index[0]];
  assign b_store1 = sc_store[b_index[1]];

  // CONTEXT UPDATE
  // A new burst claims its slots at once and writes their context a cycle later, to keep the
  // slot choice off the context write enables. No response or reissue reaches a slot that
  // early. The second segment of a split burst starts on the next page.
  reg [           1:0] seg_take;
  reg [           4:0] seg_index    [0:1];
  reg [          47:0] seg_addr     [0:1];
  reg [           3:0] seg_offset   [0:1];
  reg [           4:0] seg_beats    [0:1];
  reg                  ctx_multiply;
  reg                  ctx_xpose;
  reg [STORE_BITS-1:0] ctx_store;
  reg [           1:0] ctx_id;
  reg [           1:0] ctx_tslot;
  reg [        CW-1:0] ctx_word;
  reg [           3:0] ctx_shift;
  reg                  ctx_narrow;
  reg [           1:0] ctx_mode;
  reg                  ctx_select;
  reg                  ctx_half;
  reg [           1:0] ctx_buf;
  reg                  ctx_gen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seg_take <= 2'b00;
    else if (issue_clear) seg_take <= 2'b00;
    else seg_take <= {take & take_split, take};
  end

  always @(posedge clk) begin
    seg_index[0]  <= {take_port, take_slot0};
    seg_index[1]  <= {take_port, take_slot1};
    seg_addr[0]   <= take_addr;
    seg_addr[1]   <= take_addr_next;
    seg_offset[0] <= 4'd0;
    seg_offset[1] <= take_beats[3:0];
    seg_beats[0]  <= take_beats;
    seg_beats[1]  <= 5'd16 - take_beats;
    ctx_multiply  <= take_multiply;
    ctx_xpose     <= take_xpose;
    ctx_store     <= take_store;
    ctx_id        <= take_id;
    ctx_tslot     <= take_tslot;
    ctx_word      <= take_word;
    ctx_shift     <= take_shift;
    ctx_narrow    <= take_narrow;
    ctx_mode      <= take_mode;
    ctx_select    <= take_select;
    ctx_half      <= take_half;
    ctx_buf       <= take_buf;
    ctx_gen       <= take_gen;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map[0] <= {SLOTS{1'b1}};
      free_map[1] <= {SLOTS{1'b1}};
      reissue_map <= {2 * SLOTS{1'b0}};
      sc_record   <= {2 * SLOTS{1'b0}};
      sc_multiply <= {2 * SLOTS{1'b0}};
      sc_xpose    <= {2 * SLOTS{1'b0}};
      sc_narrow   <= {2 * SLOTS{1'b0}};
      sc_gen      <= {2 * SLOTS{1'b0}};
      for (i = 0; i < 2 * SLOTS; i = i + 1) begin
        sc_id[i] <= 2'd0;
        sc_tslot[i] <= 2'd0;
        sc_addr[i] <= 48'd0;
        sc_offset[i] <= 4'd0;
        sc_beats[i] <= 5'd16;
        sc_word[i] <= {CW{1'b0}};
        sc_shift[i] <= 4'd0;
        sc_mode[i] <= 2'd0;
        sc_select[i] <= 1'b0;
        sc_half[i] <= 1'b0;
        sc_store[i] <= {STORE_BITS{1'b0}};
        sc_buf[i] <= 2'd0;
      end
    end else if (issue_clear) begin
      free_map[0] <= {SLOTS{1'b1}};
      free_map[1] <= {SLOTS{1'b1}};
      reissue_map <= {2 * SLOTS{1'b0}};
      sc_record   <= {2 * SLOTS{1'b0}};
      sc_multiply <= {2 * SLOTS{1'b0}};
      sc_xpose    <= {2 * SLOTS{1'b0}};
      sc_narrow   <= {2 * SLOTS{1'b0}};
      sc_gen      <= {2 * SLOTS{1'b0}};
      for (i = 0; i < 2 * SLOTS; i = i + 1) begin
        sc_id[i] <= 2'd0;
        sc_tslot[i] <= 2'd0;
        sc_addr[i] <= 48'd0;
        sc_offset[i] <= 4'd0;
        sc_beats[i] <= 5'd16;
        sc_word[i] <= {CW{1'b0}};
        sc_shift[i] <= 4'd0;
        sc_mode[i] <= 2'd0;
        sc_select[i] <= 1'b0;
        sc_half[i] <= 1'b0;
        sc_store[i] <= {STORE_BITS{1'b0}};
        sc_buf[i] <= 2'd0;
      end
    end else begin
      if (re_take) begin
        reissue_map[re_index] <= 1'b0;
        sc_buf[re_index] <= re_buf;
        sc_gen[re_index] <= re_gen;
      end

      // new burst
      if (take) begin
        free_map[take_port][take_slot0] <= 1'b0;
        if (take_split) free_map[take_port][take_slot1] <= 1'b0;
      end
      for (i = 0; i < 2; i = i + 1) begin
        if (seg_take[i]) begin
          sc_record[seg_index[i]] <= 1'b0;
          sc_multiply[seg_index[i]] <= ctx_multiply;
          sc_xpose[seg_index[i]] <= ctx_xpose;
          sc_store[seg_index[i]] <= ctx_store;
          sc_id[seg_index[i]] <= ctx_id;
          sc_tslot[seg_index[i]] <= ctx_tslot;
          sc_addr[seg_index[i]] <= seg_addr[i];
          sc_offset[seg_index[i]] <= seg_offset[i];
          sc_beats[seg_index[i]] <= seg_beats[i];
          sc_word[seg_index[i]] <= ctx_word;
          sc_shift[seg_index[i]] <= ctx_shift;
          sc_narrow[seg_index[i]] <= ctx_narrow;
          sc_mode[seg_index[i]] <= ctx_mode;
          sc_select[seg_index[i]] <= ctx_select;
          sc_half[seg_index[i]] <= ctx_half;
          sc_buf[seg_index[i]] <= ctx_buf;
          sc_gen[seg_index[i]] <= ctx_gen;
        end
      end

      // completion record
      if (record_take) begin
        free_map[record_port][record_slot] <= 1'b0;
        sc_record[{record_port, record_slot}] <= 1'b1;
      end

      // B responses
      for (i = 0; i < 2; i = i + 1) begin
        if (b_record[i] || b_answer[i]) free_map[i][b_id[i]] <= 1'b1;
        if (b_retry[i]) reissue_map[b_index[i]] <= 1'b1;
      end

      // slot and ID state reset
      if (clear) begin
        free_map[0] <= {SLOTS{1'b1}};
        free_map[1] <= {SLOTS{1'b1}};
        reissue_map <= {2 * SLOTS{1'b0}};
        sc_record   <= {2 * SLOTS{1'b0}};
      end
    end
  end

endmodule
