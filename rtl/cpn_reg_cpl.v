// Completion record writer and completion ring producer index.
module cpn_reg_cpl (
    input wire clk,
    input wire rst_n,

    input wire clear,
    input wire halt,  // soft reset or ring state error
    input wire resync,  // held writes may be dropped at the release gate
    input wire [47:0] ring_base,
    input wire [15:0] ring_mask,
    input wire [15:0] ring_head,  // software consumer index
    output wire [15:0] ring_tail,
    output wire ring_full,
    output wire idle,
    output wire quiet,  // no record write owed
    output wire ptr_err,  // the ring pointer copies disagree

    // record to write
    input wire rec_load,
    input wire [7:0] rec_status,
    input wire [15:0] rec_flags,
    input wire [15:0] rec_tag,
    input wire [31:0] rec_index,
    input wire [31:0] rec_retries,
    input wire [31:0] rec_corrected,
    input wire [63:0] rec_start,  // cycle stamp of the validation
    input wire [63:0] now,
    input wire [31:0] rec_fail_tile,
    input wire [6:0] rec_par,  // parity of status, flags, tag, index, retries, corrected, tile

    // completion record, through cpn_wr
    output wire         cw_req_valid,
    input  wire         cw_req_ready,
    output wire [ 47:0] cw_req_addr,
    output wire [511:0] cw_req_data,
    input  wire         cw_rsp_valid,
    input  wire         cw_rsp_err,

    // outcome, one cycle
    output wire done,     // record cycle over
    output wire written,  // record is in memory
    output wire job_ok,   // the job ended with status OK

    // error record for a failed record write
    output wire         er_valid,
    input  wire         er_ready,
    output wire [127:0] er_record
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_WAIT = 3'd1;
  localparam [2:0] C_ADDR = 3'd2;
  localparam [2:0] C_REQ = 3'd3;
  localparam [2:0] C_RSP = 3'd4;
  localparam [2:0] C_PUSH = 3'd5;
  localparam [2:0] C_CHECK = 3'd6;

  localparam integer COPIES = 3;

  // RECORD FIELDS, THE BITS OF A RECORD THAT ARE NOT ALWAYS ZERO
  localparam integer F_TAG = 0;
  localparam integer F_STATUS = 16;
  localparam integer F_PHASE = 24;
  localparam integer F_INDEX = 25;
  localparam integer F_RETRIES = 57;
  localparam integer F_CORRECTED = 89;
  localparam integer F_CYCLES = 121;
  localparam integer F_FLAGS = 185;
  localparam integer F_TILE = 201;
  localparam integer FIELDS_W = 233;

  reg [2:0] state_q;
  reg [7:0] status_q;
  reg [15:0] flags_q;
  reg [15:0] tag_q;
  reg [31:0] index_q;
  reg [31:0] retries_q;
  reg [31:0] corrected_q;
  reg [63:0] start_q;
  reg [16:0] diff0_q;  // low piece of the cycle count and its borrow out
  reg [50:0] diff_a_q;  // pieces 1 to 3 with no borrow in, each with its borrow out
  reg [50:0] diff_b_q;  // pieces 1 to 3 with a borrow in
  reg [31:0] fail_tile_q;
  reg [6:0] rec_par_q;
  reg done_q;
  reg written_q;
  reg job_ok_q;
  reg void_q;  // the write overlapped a resync and may have been dropped

  wire [15:0] tail_vote;
  wire phase_vote;
  wire [47:0] addr_vote;
  wire [15:0] tail_next = (tail_vote + 16'd1) & ring_mask;
  wire full = (tail_next == (ring_head & ring_mask));
  wire write_ok = (state_q == C_RSP) & cw_rsp_valid & ~void_q & ~resync;

  // RING POINTER COPIES
  // Three copies run the same steps, each from its own registers. They are
  // voted where they are used, so a single upset never reaches the record
  // write, and any difference between them stops the engine.
  wire [16*COPIES-1:0] tail_all;
  wire [COPIES-1:0] phase_all;
  wire [48*COPIES-1:0] addr_all;
  wire [COPIES-1:0] copy_differs;

  genvar c;
  generate
    for (c = 0; c < COPIES; c = c + 1) begin : g_copy
      // Synthesis joins equal registers, so the copies carry keep.
      (* keep *) reg [15:0] tail_q;
      (* keep *) reg phase_q;
      (* keep *) reg [32:0] addr_low_q;
      (* keep *) reg [47:0] addr_q;
      wire [15:0] tail_inc = (tail_q + 16'd1) & ring_mask;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tail_q <= 16'd0;
          phase_q <= 1'b1;
          addr_low_q <= 33'd0;
          addr_q <= 48'd0;
        end else if (clear) begin
          // every register of the copy, so that the clear also ends a difference
          tail_q <= 16'd0;
          phase_q <= 1'b1;
          addr_low_q <= 33'd0;
          addr_q <= 48'd0;
        end else begin
          if ((state_q == C_WAIT) && !halt && !full && !resync)
            addr_low_q <= {1'b0, ring_base[31:0]} + {11'd0, tail_q & ring_mask, 6'd0};
          if (state_q == C_ADDR)
            addr_q <= {ring_base[47:32] + {15'd0, addr_low_q[32]}, addr_low_q[31:0]};
          if (write_ok) begin
            tail_q <= tail_inc;
            if (tail_inc == 16'd0) phase_q <= ~phase_q;
          end
        end
      end

      assign tail_all[16*c+:16] = tail_q;
      assign phase_all[c] = phase_q;
      assign addr_all[48*c+:48] = addr_q;
      assign copy_differs[c] = |{tail_q ^ tail_all[15:0], phase_q ^ phase_all[0],
                                 addr_low_q ^ g_copy[0].addr_low_q, addr_q ^ addr_all[47:0]};
    end
  endgenerate

  assign tail_vote = (tail_all[15:0] & tail_all[31:16]) | (tail_all[15:0] & tail_all[47:32]) |
      (tail_all[31:16] & tail_all[47:32]);
  assign phase_vote = (phase_all[0] & phase_all[1]) | (phase_all[0] & phase_all[2]) |
      (phase_all[1] & phase_all[2]);
  assign addr_vote = (addr_all[47:0] & addr_all[95:48]) | (addr_all[47:0] & addr_all[143:96]) |
      (addr_all[95:48] & addr_all[143:96]);
  assign ptr_err = |copy_differs;

  // RECORD IMAGE
  // The cycle count is taken when the record is issued. It is subtracted in
  // 16-bit pieces, each piece above the lowest both with and without a borrow
  // in, and the borrows pick the pieces here.
  reg [63:0] cycles;
  reg [16:0] piece;
  reg borrow;
  integer k;
  integer j;
  always @* begin
    cycles = {48'd0, diff0_q[15:0]};
    borrow = diff0_q[16];
    for (k = 0; k < 3; k = k + 1) begin
      piece = borrow ? diff_b_q[17*k+:17] : diff_a_q[17*k+:17];
      cycles[16*(k+1)+:16] = piece[15:0];
      borrow = piece[16];
    end
  end

  // RECORD CHECK
  // The fields are checked as the image is made. A record that fails is
  // written RECORD_ERROR, with its phase and cycle count alone, because none
  // of its other fields can be trusted.
  wire [6:0] held_par = {
    ^fail_tile_q, ^corrected_q, ^retries_q, ^index_q, ^tag_q, ^flags_q, ^status_q
  };
  wire held_bad = |(held_par ^ rec_par_q);
  reg [FIELDS_W-1:0] fields;
  always @* begin
    fields = {FIELDS_W{1'b0}};
    if (held_bad) begin
      fields[F_STATUS+:8] = CPN_ST_RECORD_ERROR;
    end else begin
      fields[F_TAG+:16] = tag_q;
      fields[F_STATUS+:8] = status_q;
      fields[F_INDEX+:32] = index_q;
      fields[F_RETRIES+:32] = retries_q;
      fields[F_CORRECTED+:32] = corrected_q;
      fields[F_FLAGS+:16] = flags_q;
      fields[F_TILE+:32] = fail_tile_q;
    end
    fields[F_PHASE] = phase_vote;
    fields[F_CYCLES+:64] = cycles;
  end

  // The image is held in three voted copies, so a single upset never
  // reaches the record write.
  wire [FIELDS_W*COPIES-1:0] fields_all;
  generate
    for (c = 0; c < COPIES; c = c + 1) begin : g_image
      (* keep *) reg [FIELDS_W-1:0] fields_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fields_q <= {FIELDS_W{1'b0}};
        else if (!clear && state_q == C_ADDR) fields_q <= fields;
      end
      assign fields_all[FIELDS_W*c+:FIELDS_W] = fields_q;
    end
  endgenerate
  wire [FIELDS_W-1:0] fields_vote = (fields_all[0+:FIELDS_W] & fields_all[FIELDS_W+:FIELDS_W]) |
      (fields_all[0+:FIELDS_W] & fields_all[2*FIELDS_W+:FIELDS_W]) |
      (fields_all[FIELDS_W+:FIELDS_W] & fields_all[2*FIELDS_W+:FIELDS_W]);

  reg [CPN_CPL_W-1:0] image;
  always @* begin
    image = {CPN_CPL_W{1'b0}};
    image[CPN_C_TAG_LSB+:16] = fields_vote[F_TAG+:16];
    image[CPN_C_STATUS_LSB+:CPN_C_STATUS_W] = fields_vote[F_STATUS+:8];
    image[CPN_C_PHASE] = fields_vote[F_PHASE];
    image[CPN_C_INDEX_LSB+:32] = fields_vote[F_INDEX+:32];
    image[CPN_C_RETRIES_LSB+:32] = fields_vote[F_RETRIES+:32];
    image[CPN_C_CORRECTED_LSB+:32] = fields_vote[F_CORRECTED+:32];
    image[CPN_C_CYCLES_LSB+:64] = fields_vote[F_CYCLES+:64];
    image[CPN_C_FLAGS_LSB+:CPN_ERRF_W] = fields_vote[F_FLAGS+:16];
    image[CPN_C_FAIL_TILE_LSB+:32] = fields_vote[F_TILE+:32];
  end

  // SEQUENCE

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= C_IDLE;
      status_q <= 8'd0;
      flags_q <= 16'd0;
      tag_q <= 16'd0;
      index_q <= 32'd0;
      retries_q <= 32'd0;
      corrected_q <= 32'd0;
      start_q <= 64'd0;
      diff0_q <= 17'd0;
      diff_a_q <= 51'd0;
      diff_b_q <= 51'd0;
      fail_tile_q <= 32'd0;
      rec_par_q <= 7'd0;
      done_q <= 1'b0;
      written_q <= 1'b0;
      job_ok_q <= 1'b0;
      void_q <= 1'b0;
    end else if (clear) begin
      state_q <= C_IDLE;
      done_q <= 1'b0;
      written_q <= 1'b0;
      job_ok_q <= 1'b0;
      void_q <= 1'b0;
    end else begin
      // The cycle count is taken on every edge, so that its subtracts need
      // no enable. C_ADDR sees the count of the edge that left C_WAIT.
      diff0_q <= {1'b0, now[15:0]} - {1'b0, start_q[15:0]};
      for (j = 0; j < 3; j = j + 1) begin
        diff_a_q[17*j+:17] <= {1'b0, now[16*(j+1)+:16]} - {1'b0, start_q[16*(j+1)+:16]};
        diff_b_q[17*j+:17] <= {1'b0, now[16*(j+1)+:16]} - {1'b0, start_q[16*(j+1)+:16]} - 17'd1;
      end
      done_q <= 1'b0;
      written_q <= 1'b0;
      void_q <= (void_q | resync) & ((state_q == C_REQ) | (state_q == C_RSP)) & ~cw_rsp_valid;
      case (state_q)
        C_IDLE: begin
          if (rec_load) begin
            status_q <= rec_status;
            flags_q <= rec_flags;
            tag_q <= rec_tag;
            index_q <= rec_index;
            retries_q <= rec_retries;
            corrected_q <= rec_corrected;
            start_q <= rec_start;
            fail_tile_q <= rec_fail_tile;
            rec_par_q <= rec_par;
            state_q <= C_WAIT;
          end
        end

        C_WAIT: begin
          if (halt) begin
            state_q <= C_IDLE;
          end else if (!full && !resync) begin
            state_q <= C_ADDR;
          end
        end

        C_ADDR: begin
          state_q <= C_CHECK;
        end

        // The write waits a cycle, so that every check of the state its
        // address was made from has been seen before it is offered.
        C_CHECK: begin
          state_q <= (halt || ptr_err) ? C_IDLE : C_REQ;
        end

        C_REQ: begin
          if (cw_req_ready) state_q <= C_RSP;
        end

        // A write that overlapped a resync is made again once it is over,
        // because the gate drops a held write and answers it OKAY.
        C_RSP: begin
          if (cw_rsp_valid && (void_q || resync)) begin
            state_q <= C_WAIT;
          end else if (cw_rsp_valid) begin
            job_ok_q <= (fields_vote[F_STATUS+:8] == CPN_ST_OK);
            if (cw_rsp_err) begin
              state_q <= C_PUSH;
            end else begin
              done_q <= 1'b1;
              written_q <= 1'b1;
              state_q <= C_IDLE;
            end
          end
        end

        C_PUSH: begin
          if (er_ready) begin
            done_q  <= 1'b1;
            state_q <= C_IDLE;
          end
        end

        default: state_q <= C_IDLE;
      endcase
    end
  end

  // ERROR RECORD
  reg [CPN_ER_W-1:0] record;
  always @* begin
    record = {CPN_ER_W{1'b0}};
    record[CPN_E_TAG_LSB+:16] = tag_q;
    record[CPN_E_KIND_LSB+:4] = CPN_EF_BRESP[3:0];
    record[CPN_E_PASS_LSB+:4] = CPN_PASS_NTT;
    record[CPN_E_INDEX_LSB+:32] = index_q;
    record[CPN_E_FINAL] = 1'b1;
  end

  // OUTPUTS
  assign ring_tail = tail_vote;
  assign ring_full = full;
  assign idle = (state_q == C_IDLE);
  assign quiet = (state_q != C_REQ) && (state_q != C_RSP) && (state_q != C_PUSH);

  assign cw_req_valid = (state_q == C_REQ);
  assign cw_req_addr = addr_vote;
  assign cw_req_data = image;

  assign done = done_q;
  assign written = written_q;
  assign job_ok = job_ok_q;

  assign er_valid = (state_q == C_PUSH);
  assign er_record = record;

endmodule
