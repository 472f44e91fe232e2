// Stage walk of one tile, with the edge stages chunk by chunk for whole 2^14 rows.
module cpn_seq_stage #(
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,
    input wire clear,    // drop the walk and its command
    input wire restart,  // drop the walk, keep a command cpn_agen still runs
    input wire flush,    // cpn_agen drops its stage, withdraw the command

    // tile to compute
    input  wire              tile_begin,
    input  wire              fill_chunked,     // stages 0 to 5 per fill chunk while it arrives
    input  wire              drain_chunked,    // stages 8 to 13 per drain chunk
    input  wire              tile_half,
    input  wire [       1:0] tile_slot,
    input  wire [LOG_TILE:0] tile_count,
    input  wire [       4:0] log_n,
    input  wire              run,
    input  wire [       7:0] chunk_present,    // fill chunks settled in the half
    input  wire              chunk_all,        // every live fill chunk settled
    input  wire              table_active,
    input  wire [       2:0] table_prefix,     // table chunks present from chunk 0 on
    input  wire              fill_streaming,   // fill chunks of this tile still arriving
    input  wire              drain_streaming,  // drain of the computing half under way
    output wire              active,
    output wire              consume,          // settled chunks no longer needed
    output wire              finish,           // final command of the tile loaded
    output wire              final_done,       // final command of a tile issued
    output wire              final_half,
    output wire [       3:0] drain_ready,      // drain chunks whose stage 13 has landed
    output wire              hold,             // give a read slot to a stream
    output wire [       1:0] agen_slot,        // tile slot of the last command taken

    // stages, to cpn_agen
    output wire                ag_cmd_valid,
    input  wire                ag_cmd_ready,
    output wire                ag_cmd_half,
    output wire [         3:0] ag_cmd_stage,
    output wire [  LOG_TILE:0] ag_cmd_count,
    output wire [         1:0] ag_cmd_slot,
    output wire [LOG_TILE-2:0] ag_cmd_fix_mask,
    output wire [LOG_TILE-2:0] ag_cmd_fix_word,
    input  wire                ag_done,

    // compute results leaving the lanes
    input wire        pe_out_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the destination, second-cycle bit, half, step and slot are read.
    input wire [47:0] pe_out_tag
    /* verilator lint_on UNUSEDSIGNAL */
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CW = LOG_TILE - 1;
  localparam [3:0] EDGE_LAST = 4'd5;  // last stage on fill chunks
  localparam [3:0] MIDDLE_LAST = 4'd7;  // last stage over the whole tile
  localparam [3:0] FINAL_STAGE = LOG_TILE[3:0] - 4'd1;
  localparam [CW-1:0] FILL_MASK = 13'h0070;  // word bits 6 to 4, position bits 7 to 5
  localparam [CW-1:0] DRAIN_MASK = 13'h00E0;  // word bits 7 to 5, position bits 8 to 6
  localparam integer STREAM_PERIOD_LOG = 4;  // one read slot in eight

  // Drain order of bits 8 to 6: 0, 4, 1, 5, 2, 6, 3, 7.
  function [2:0] drain_chunk;
    input [2:0] index;
    begin
      drain_chunk = {index[0], index[2:1]};
    end
  endfunction

  // WALK STATE
  reg                  walk_active;
  reg                  walk_started;  // first command loaded, chunk mode fixed
  reg                  walk_fill;
  reg                  walk_drain;
  reg                  walk_half;
  reg     [       1:0] walk_slot;
  reg     [LOG_TILE:0] walk_count;
  reg     [       3:0] walk_stage;
  reg     [       2:0] walk_chunk;  // fill chunk, or drain index past stage 7
  reg     [       7:0] walk_done;  // fill chunks through stage 5

  // The tile runs whole stages if every chunk has settled by its first command.
  wire                 fill_mode = walk_fill & (walk_started | ~chunk_all);
  wire                 in_fill = fill_mode & (walk_stage <= EDGE_LAST);
  wire                 in_drain = walk_drain & (walk_stage > MIDDLE_LAST);
  wire                 chunk_start = in_fill & ({1'b0, walk_stage} == LOG_TILE[4:0] - log_n);

  // Lowest settled fill chunk not yet computed.
  wire    [       7:0] chunk_open = chunk_present & ~walk_done;
  reg     [       2:0] pick_chunk;
  integer              c;
  always @(*) begin
    pick_chunk = 3'd0;
    for (c = 7; c >= 0; c = c - 1) begin
      if (chunk_open[c]) pick_chunk = c[2:0];
    end
  end
  wire [2:0] cur_chunk = chunk_start ? pick_chunk : walk_chunk;
  wire chunk_ok = ~chunk_start | (chunk_open != 8'd0);
  wire [7:0] done_next = walk_done | (8'd1 << walk_chunk);

  // Stage r needs table entries below 2^(r - LOG_TILE + L).
  wire [4:0] entry_log = {1'b0, walk_stage} + log_n - LOG_TILE[4:0];
  wire [2:0] table_need = (entry_log <= 5'd8) ? 3'd1 : entry_log[2:0] + 3'd1;
  wire stage_ready = ~table_active | (table_prefix >= table_need);

  wire [CW-1:0] fix_mask = in_fill ? FILL_MASK : (in_drain ? DRAIN_MASK : {CW{1'b0}});
  wire [2:0] drain_bits = drain_chunk(walk_chunk);
  wire [CW-1:0] fix_word = in_fill ? {6'd0, cur_chunk, 4'd0} :
      (in_drain ? {5'd0, drain_bits, 5'd0} : {CW{1'b0}});
  wire is_final = (walk_stage == FINAL_STAGE) & (~in_drain | (walk_chunk == 3'd7));

  // COMMAND REGISTER
  reg ag_valid_q;
  reg ag_half_q;
  reg [3:0] ag_stage_q;
  reg [LOG_TILE:0] ag_count_q;
  reg [1:0] ag_slot_q;
  reg [CW-1:0] ag_fix_mask_q;
  reg [CW-1:0] ag_fix_word_q;
  reg ag_final_q;
  reg rec_final;  // command in cpn_agen is the final one of its tile
  reg rec_half;
  reg [1:0] rec_slot;
  reg clear_q;  // the clear was in the cycle before
  wire ag_free = ~ag_valid_q | ag_cmd_ready;
  wire load = ag_free & run & ~restart & walk_active & stage_ready & chunk_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active   <= 1'b0;
      walk_started  <= 1'b0;
      walk_fill     <= 1'b0;
      walk_drain    <= 1'b0;
      walk_half     <= 1'b0;
      walk_slot     <= 2'd0;
      walk_count    <= {(LOG_TILE + 1) {1'b0}};
      walk_stage    <= 4'd0;
      walk_chunk    <= 3'd0;
      walk_done     <= 8'd0;
      ag_valid_q    <= 1'b0;
      ag_half_q     <= 1'b0;
      ag_stage_q    <= 4'd0;
      ag_count_q    <= {(LOG_TILE + 1) {1'b0}};
      ag_slot_q     <= 2'd0;
      ag_fix_mask_q <= {CW{1'b0}};
      ag_fix_word_q <= {CW{1'b0}};
      ag_final_q    <= 1'b0;
      rec_final     <= 1'b0;
      rec_half      <= 1'b0;
      rec_slot      <= 2'd0;
      clear_q       <= 1'b0;
    end else if (clear) begin
      // The command fields are cleared too. The lockstep compare sees them
      // while no command is offered, and the copies differ in them after a
      // restore, because cpn_agen takes and drops commands while it is
      // flushed. The slot and half of the taken command are zeroed a cycle
      // later, because clearing them here cost the flush decode of a rewind
      // its margin at 533 MHz.
      clear_q       <= 1'b1;
      walk_active   <= 1'b0;
      ag_valid_q    <= 1'b0;
      ag_half_q     <= 1'b0;
      ag_stage_q    <= 4'd0;
      ag_count_q    <= {(LOG_TILE + 1) {1'b0}};
      ag_slot_q     <= 2'd0;
      ag_fix_mask_q <= {CW{1'b0}};
      ag_fix_word_q <= {CW{1'b0}};
      ag_final_q    <= 1'b0;
      rec_final     <= 1'b0;
    end else begin
      clear_q <= 1'b0;
      if (clear_q) begin
        rec_half <= 1'b0;
        rec_slot <= 2'd0;
      end

      if (tile_begin) begin
        walk_active  <= 1'b1;
        walk_started <= 1'b0;
        walk_fill    <= fill_chunked;
        walk_drain  <= drain_chunked;
        walk_half   <= tile_half;
        walk_slot   <= tile_slot;
        walk_count  <= tile_count;
        walk_stage  <= LOG_TILE[3:0] - log_n[3:0];
        walk_chunk  <= 3'd0;
        walk_done   <= 8'd0;
      end

      // A command left over from a stop is withdrawn while cpn_agen is
      // flushed, so that it cannot start when the rewound job resumes.
      if (ag_cmd_ready || (!run && flush)) begin
        ag_valid_q <= 1'b0;
      end
      if (load) begin
        ag_valid_q    <= 1'b1;
        ag_half_q     <= walk_half;
        ag_stage_q    <= walk_stage;
        ag_count_q    <= walk_count;
        ag_slot_q     <= walk_slot;
        ag_fix_mask_q <= fix_mask;
        ag_fix_word_q <= fix_word;
        ag_final_q    <= is_final;
        walk_started  <= 1'b1;
        walk_fill     <= fill_mode;
        walk_stage    <= walk_stage + 4'd1;
        if (chunk_start) begin
          walk_chunk <= pick_chunk;
        end

        // next fill chunk, or on to the middle stages
        if (in_fill && walk_stage == EDGE_LAST) begin
          walk_done <= done_next;
          if (done_next != 8'hFF) begin
            walk_stage <= 4'd0;
          end
        end

        // drain chunks in drain order
        if (walk_drain && walk_stage == MIDDLE_LAST) begin
          walk_chunk <= 3'd0;
        end
        if (in_drain && walk_stage == FINAL_STAGE && !is_final) begin
          walk_stage <= MIDDLE_LAST + 4'd1;
          walk_chunk <= walk_chunk + 3'd1;
        end

        if (is_final) begin
          walk_active <= 1'b0;
        end
      end

      if (ag_valid_q && ag_cmd_ready) begin
        rec_final <= ag_final_q;
        rec_half  <= ag_half_q;
        rec_slot  <= ag_slot_q;
      end

      // A rewound walk ends here. A command of an older tile stays for cpn_agen.
      if (restart) begin
        walk_active <= 1'b0;
      end
    end
  end

  // STAGE 13 WRITE-BACKS
  // A drain chunk of a whole 2^14 row is 32 double-cycles of its stage 13.
  // The count is released after the bank write, like the read-after-write guard.
  reg stream_armed;
  reg stream_half;
  reg [1:0] stream_slot;
  reg [4:0] final_count;
  reg [CPN_CB_WB_LAT-1:0] ready_delay;
  reg [3:0] ready_count;

  wire                     final_wb = pe_out_valid & stream_armed &
      (pe_out_tag[CPN_PT_DEST_LSB+:2] == CPN_DEST_CBUF) & pe_out_tag[CPN_PT_SECOND] &
      (pe_out_tag[CPN_PT_STEP_LSB+:CPN_STEP_W] == {1'b0, FINAL_STAGE}) &
      (pe_out_tag[CPN_PT_HALF] == stream_half) & (pe_out_tag[CPN_PT_SLOT_LSB+:2] == stream_slot);

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_armed <= 1'b0;
      stream_half  <= 1'b0;
      stream_slot  <= 2'd0;
      final_count  <= 5'd0;
      ready_delay  <= {CPN_CB_WB_LAT{1'b0}};
      ready_count  <= 4'd0;
    end else if (clear || restart) begin
      stream_armed <= 1'b0;
      final_count  <= 5'd0;
      ready_delay  <= {CPN_CB_WB_LAT{1'b0}};
      ready_count  <= 4'd0;
    end else if (tile_begin) begin
      stream_armed <= drain_chunked;
      stream_half  <= tile_half;
      stream_slot  <= tile_slot;
      final_count  <= 5'd0;
      ready_delay  <= {CPN_CB_WB_LAT{1'b0}};
      ready_count  <= 4'd0;
    end else begin
      if (final_wb) begin
        final_count <= final_count + 5'd1;
      end
      ready_delay[0] <= final_wb & (final_count == 5'd31);
      for (i = 1; i < CPN_CB_WB_LAT; i = i + 1) begin
        ready_delay[i] <= ready_delay[i-1];
      end
      if (ready_delay[CPN_CB_WB_LAT-1]) begin
        ready_count <= ready_count + 4'd1;
      end
    end
  end

  // STREAM HOLD
  // A compute at full rate keeps its half busy in every cycle, so a fill or
  // drain on the same half only moves in the slots that a held read frees.
  // While cpn_agen still runs the last stages of the previous tile in the
  // other half, the fill of the new tile needs no held reads.
  // The beat restarts with every tile because the lockstep shadow runs two
  // cycles late, and a free-running count would put its holds elsewhere.
  // The hold is registered to keep the walk and scoreboard decode off the read
  // issue in cpn_agen, so it follows the stream state a cycle late.
  reg [STREAM_PERIOD_LOG-1:0] beat;
  reg hold_q;
  wire beat_restart = clear | restart | tile_begin;
  wire [STREAM_PERIOD_LOG-1:0] beat_next = beat_restart ? {STREAM_PERIOD_LOG{1'b0}} : beat + 1'b1;
  wire beat_hold = (beat_next[STREAM_PERIOD_LOG-1:1] == {(STREAM_PERIOD_LOG - 1) {1'b0}});
  wire stream_wait = (walk_active & in_fill & fill_streaming & (rec_half == walk_half)) |
      drain_streaming;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat   <= {STREAM_PERIOD_LOG{1'b0}};
      hold_q <= 1'b0;
    end else begin
      beat   <= beat_next;
      hold_q <= beat_hold & stream_wait & ~clear & ~restart;
    end
  end

  // OUTPUTS
  assign active = walk_active;
  assign consume = load & (in_fill ? ((walk_stage == EDGE_LAST) & (done_next == 8'hFF)) :
      ~walk_started);
  assign finish = load & is_final;
  assign final_done = ag_done & rec_final;
  assign final_half = rec_half;
  assign agen_slot = rec_slot;
  assign drain_ready = ready_count;
  assign hold = hold_q;

  assign ag_cmd_valid = ag_valid_q;
  assign ag_cmd_half = ag_half_q;
  assign ag_cmd_stage = ag_stage_q;
  assign ag_cmd_count = ag_count_q;
  assign ag_cmd_slot = ag_slot_q;
  assign ag_cmd_fix_mask = ag_fix_mask_q;
  assign ag_cmd_fix_word = ag_fix_word_q;

endmodule
