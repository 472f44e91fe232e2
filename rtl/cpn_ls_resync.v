// Lockstep resync: quiesce on a mismatch, clear both sequencers and restore the job.
module cpn_ls_resync #(
    parameter integer WORD_W = 256,
    parameter integer SETTLE = 64    // cycles for results still in the lanes
) (
    input wire clk,
    input wire rst_n,

    input wire [ 3:0] retry_limit,
    input wire        mismatch,
    input wire        escape,       // a write left a port different from the shadow's
    input wire [47:0] escape_addr,

    // control from the register block
    input  wire ctrl_abort,
    input  wire eng_halt,
    input  wire eng_clear,
    output wire seq_abort,
    output wire seq_halt,
    output wire seq_clear,
    output wire ls_clear,

    // descriptor handoff, register block side
    input  wire              job_valid,
    output wire              job_ready,
    input  wire [    1023:0] job_desc,
    input  wire [      31:0] job_index,
    input  wire [WORD_W-1:0] job_p,
    input  wire [  WORD_W:0] job_mu,
    input  wire [       8:0] job_k,

    // descriptor handoff, sequencer side
    output wire              seq_job_valid,
    input  wire              seq_job_ready,
    output wire [    1023:0] seq_job_desc,
    output wire [      31:0] seq_job_index,
    output wire [WORD_W-1:0] seq_job_p,
    output wire [  WORD_W:0] seq_job_mu,
    output wire [       8:0] seq_job_k,
    output wire              seq_job_resume,
    output wire [       3:0] seq_job_resume_pass,
    output wire [      31:0] seq_job_resume_tile,
    output wire              seq_job_resume_keep,

    // checkpoint, from cpn_rb
    input  wire        ckpt_valid,
    input  wire [ 3:0] ckpt_pass,
    input  wire [31:0] ckpt_tile,
    input  wire        ckpt_staged,
    output wire        ckpt_keep,    // the running job was restored, cpn_rb keeps its checkpoint
    output wire        ckpt_hold,    // cpn_rb takes no verdict until the copies are restored

    // completion record
    input  wire        seq_end_valid,
    output wire        seq_end_ready,
    output wire        end_valid,
    input  wire        end_ready,
    input  wire [ 7:0] seq_end_status,
    output wire [ 7:0] end_status,
    input  wire [31:0] seq_end_retries,
    output wire [31:0] end_retries,
    input  wire [31:0] seq_end_corrected,
    output wire [31:0] end_corrected,

    // engine state
    input wire seq_busy,
    input wire rd_idle,
    input wire wr_idle,

    // error records and flags
    input  wire [ 15:0] job_tag,
    input  wire [ 31:0] job_number,
    input  wire         rb_er_valid,
    input  wire [127:0] rb_er_record,
    output wire         er_valid,
    output wire [127:0] er_record,
    input  wire [ 15:0] rb_fail_flags,
    output wire [ 15:0] fail_flags,

    output wire busy,   // a resync is under way
    output wire absorb  // held writes are dropped, held reads let out
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] RS_IDLE = 3'd0;
  localparam [2:0] RS_QUIESCE = 3'd1;  // halt and wait for every burst
  localparam [2:0] RS_SETTLE = 3'd2;
  localparam [2:0] RS_CLEAR = 3'd3;
  localparam [2:0] RS_RESTART = 3'd4;  // hand over the kept descriptor and the checkpoint
  localparam [2:0] RS_SPENT = 3'd5;  // over the limit, the job fails on its tile flags

  reg [2:0] state;
  reg [6:0] settle_q;
  reg job_open_q;  // a descriptor was handed over and its record not taken
  reg [3:0] count_q;  // resyncs of the running job
  reg abort_pend_q;
  reg job_resync_q;
  reg escaped_q;  // a write of the running job left different
  reg escape_pend_q;  // its record is not yet pushed
  reg [47:0] escape_addr_q;
  reg [1:0] record_pend_q;  // LOCKSTEP records not yet pushed
  reg [3:0] record_pass_q;  // checkpoint at the mismatch
  reg [31:0] record_tile_q;

  wire active = (state != RS_IDLE) & (state != RS_SPENT);
  wire restart = (state == RS_RESTART);
  wire take_fresh = job_valid & job_ready;
  wire take_restart = restart & seq_job_ready;
  wire end_take = seq_end_valid & seq_end_ready;
  wire lanes_empty = (~seq_busy | seq_end_valid) & rd_idle & wr_idle;
  wire can_resync = count_q < retry_limit;
  wire start = (state == RS_IDLE) & mismatch & job_open_q & can_resync;
  wire record_emit = (record_pend_q != 2'd0) & ~rb_er_valid;
  wire escape_emit = escape_pend_q & ~rb_er_valid & ~record_emit;

  // RESYNC CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= RS_IDLE;
      settle_q <= 7'd0;
      job_open_q <= 1'b0;
      count_q <= 4'd0;
      abort_pend_q <= 1'b0;
      job_resync_q <= 1'b0;
      escaped_q <= 1'b0;
      escape_pend_q <= 1'b0;
      escape_addr_q <= 48'd0;
      record_pend_q <= 2'd0;
    end else if (eng_clear) begin
      state <= RS_IDLE;
      job_open_q <= 1'b0;
      count_q <= 4'd0;
      abort_pend_q <= 1'b0;
      job_resync_q <= 1'b0;
      escaped_q <= 1'b0;
      escape_pend_q <= 1'b0;
      record_pend_q <= 2'd0;
    end else begin
      record_pend_q <= record_pend_q + {1'b0, start} - {1'b0, record_emit};

      // A write that left different is recorded once, with its address, and
      // ends the job as an abort would.
      if (escape && !escape_pend_q) begin
        escape_pend_q <= 1'b1;
        escape_addr_q <= escape_addr;
      end else if (escape_emit) begin
        escape_pend_q <= 1'b0;
      end

      // job bookkeeping
      if (take_fresh) begin
        job_open_q <= 1'b1;
        count_q <= 4'd0;
        job_resync_q <= 1'b0;
        escaped_q <= 1'b0;
      end else if (end_take) begin
        job_open_q <= 1'b0;
        job_resync_q <= 1'b0;
        escaped_q <= 1'b0;
      end else if (escape && job_open_q) begin
        escaped_q <= 1'b1;
      end

      // An abort during a resync is held for the restored job.
      if ((ctrl_abort && active) || (escape && job_open_q && seq_busy && !seq_end_valid))
        abort_pend_q <= 1'b1;
      else if (!active && seq_busy) abort_pend_q <= 1'b0;

      case (state)
        RS_IDLE: begin
          if (start) begin
            state <= RS_QUIESCE;
            count_q <= count_q + 4'd1;
            job_resync_q <= 1'b1;
          end else if (mismatch) begin
            state <= job_open_q ? RS_SPENT : RS_QUIESCE;
          end
        end

        // A mismatch with no job open is quiesced as well, because a record
        // write or descriptor read may be held at the gate, and the shadow
        // would never make it again after the clear.
        RS_QUIESCE: begin
          settle_q <= SETTLE[6:0];
          if (lanes_empty) state <= RS_SETTLE;
        end

        RS_SETTLE: begin
          if (!lanes_empty) state <= RS_QUIESCE;
          else if (settle_q != 7'd0) settle_q <= settle_q - 7'd1;
          else state <= RS_CLEAR;
        end

        // A soft reset halts the sequencer, which then takes no job. The restart
        // is dropped, because the reset writes no record for the running job.
        RS_CLEAR: begin
          state <= (job_open_q && !eng_halt) ? RS_RESTART : RS_IDLE;
        end

        RS_RESTART: begin
          if (take_restart || eng_halt) state <= RS_IDLE;
        end

        // The mismatch stays asserted, so the tiles of the job are flagged
        // until it fails. Both copies are cleared once its record is taken.
        RS_SPENT: begin
          if (end_take) state <= RS_CLEAR;
        end

        default: begin
          state <= RS_IDLE;
        end
      endcase
    end
  end

  // CHECKPOINT
  // The descriptor and its constants are kept for the whole job, because the
  // fetch may already hold the next one and the context can be rewritten.
  reg [1023:0] desc_q;
  reg [31:0] index_q;
  reg [WORD_W-1:0] p_q;
  reg [WORD_W:0] mu_q;
  reg [8:0] k_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q  <= 1024'd0;
      index_q <= 32'd0;
      p_q     <= {WORD_W{1'b0}};
      mu_q    <= {(WORD_W + 1) {1'b0}};
      k_q     <= 9'd0;
    end else if (take_fresh) begin
      desc_q  <= job_desc;
      index_q <= job_index;
      p_q     <= job_p;
      mu_q    <= job_mu;
      k_q     <= job_k;
    end
  end

  // EARLIER RUNS
  // The restored job begins with zero counts and flags, so the replays,
  // corrections and error kinds of the cleared runs are kept here and added
  // to its record.
  reg [31:0] retries_q;
  reg [31:0] corrected_q;
  reg [15:0] flags_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retries_q   <= 32'd0;
      corrected_q <= 32'd0;
      flags_q     <= 16'd0;
    end else if (eng_clear || take_fresh) begin
      retries_q   <= 32'd0;
      corrected_q <= 32'd0;
      flags_q     <= 16'd0;
    end else if (state == RS_CLEAR && job_open_q) begin
      retries_q   <= end_retries;
      corrected_q <= end_corrected;
      flags_q     <= fail_flags;
    end
  end

  // SEQUENCER CONTROL
  assign seq_halt = eng_halt | (state == RS_QUIESCE) | (state == RS_SETTLE);
  assign seq_clear = eng_clear | (state == RS_CLEAR);
  assign ls_clear = seq_clear;
  assign seq_abort = ctrl_abort | (abort_pend_q & ~active);

  // DESCRIPTOR HANDOFF
  // The restored job begins at the checkpoint of cpn_rb, or at its first pass
  // when no tile was issued. A job taken in the cycle of a mismatch that found
  // none open is restarted, because the checkpoint still belongs to the job
  // before. A request reaches a port only as it was compared, so no mismatch
  // needs more than the checkpoint.
  assign job_ready = seq_job_ready & ~active;
  assign seq_job_resume = restart & ckpt_valid & job_resync_q;
  assign seq_job_resume_pass = ckpt_pass;
  assign seq_job_resume_tile = ckpt_tile;
  assign seq_job_resume_keep = ckpt_staged;
  assign ckpt_keep = job_resync_q;
  assign ckpt_hold = start | active;
  assign seq_job_valid = restart | (job_valid & ~active);
  assign seq_job_desc = restart ? desc_q : job_desc;
  assign seq_job_index = restart ? index_q : job_index;
  assign seq_job_p = restart ? p_q : job_p;
  assign seq_job_mu = restart ? mu_q : job_mu;
  assign seq_job_k = restart ? k_q : job_k;

  // COMPLETION RECORD
  assign end_valid = seq_end_valid & ~active;
  assign seq_end_ready = end_ready & ~active;

  // Writes of a job over the limit are dropped at the gate, so such a job
  // never ends OK even when no tile was left to flag.
  wire spent_ok = (state == RS_SPENT) & (seq_end_status == CPN_ST_OK);
  assign end_status = escaped_q ? CPN_ST_ESCAPED : spent_ok ? CPN_ST_RETRY_LIMIT : seq_end_status;
  assign end_retries = retries_q + seq_end_retries;
  assign end_corrected = corrected_q + seq_end_corrected;

  // ERROR RECORDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_pass_q <= 4'd0;
      record_tile_q <= 32'd0;
    end else if (start) begin
      record_pass_q <= ckpt_pass;
      record_tile_q <= ckpt_tile;
    end
  end

  // The restored job clears the window's records, so the resync pushes its
  // own LOCKSTEP record between those of cpn_rb.
  reg [CPN_ER_W-1:0] record;
  always @* begin
    record = {CPN_ER_W{1'b0}};
    record[CPN_E_TAG_LSB+:16] = job_tag;
    record[CPN_E_INDEX_LSB+:32] = job_number;
    record[CPN_E_KIND_LSB+:4] = CPN_EF_LOCKSTEP[3:0];
    record[CPN_E_PASS_LSB+:4] = record_pass_q;
    record[CPN_E_TILE_LSB+:32] = record_tile_q;
    record[CPN_E_RETRY_LSB+:8] = {4'd0, count_q};
  end

  // The record of a write that left different gives its address in place of
  // the tile, the top 16 bits in the reserved field.
  reg [CPN_ER_W-1:0] escape_record;
  always @* begin
    escape_record = {CPN_ER_W{1'b0}};
    escape_record[CPN_E_TAG_LSB+:16] = job_tag;
    escape_record[CPN_E_INDEX_LSB+:32] = job_number;
    escape_record[CPN_E_KIND_LSB+:4] = CPN_EF_LOCKSTEP[3:0];
    escape_record[CPN_E_RETRY_LSB+:8] = {4'd0, count_q};
    escape_record[CPN_E_TILE_LSB+:32] = escape_addr_q[31:0];
    escape_record[CPN_E_ADDR_HI_LSB+:16] = escape_addr_q[47:32];
    escape_record[CPN_E_FINAL] = 1'b1;
    escape_record[CPN_E_ESCAPED] = 1'b1;
  end

  assign er_valid = rb_er_valid | record_emit | escape_emit;
  assign er_record = rb_er_valid ? rb_er_record : record_emit ? record : escape_record;
  assign fail_flags = flags_q | rb_fail_flags | (job_resync_q ? (16'd1 << CPN_EF_LOCKSTEP) : 16'd0);

  assign busy = active;
  assign absorb = (state == RS_QUIESCE) | (state == RS_SETTLE) | (state == RS_SPENT);

endmodule
