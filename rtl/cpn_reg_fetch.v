// Descriptor ring fetch, validation and job handoff.
module cpn_reg_fetch (
    input wire clk,
    input wire rst_n,

    input wire clear,
    input wire enable,
    input wire halt,  // soft reset or ring state error
    input wire resync,  // held reads may be answered with zeros at the release gate
    input wire [47:0] ring_base,
    input wire [15:0] ring_mask,
    input wire [15:0] ring_tail,
    input wire job_allow,  // no job in the sequencer
    output wire [15:0] ring_head,

    output wire holding,    // a validated or failed descriptor waits here
    output wire decided,    // one cycle, the descriptor has been judged
    output wire quiet,      // no fetch burst owed
    output wire idle,       // no fetch under way and none held
    output wire ptr_err,    // the ring pointer copies disagree
    output wire desc_upset, // one cycle, the descriptor just handed over failed its check

    // descriptor fetch, through cpn_rd
    output wire         df_req_valid,
    input  wire         df_req_ready,
    output wire [ 47:0] df_req_addr,
    input  wire         df_rsp_valid,
    input  wire         df_rsp_last,
    input  wire         df_rsp_err,
    input  wire [511:0] df_rsp_data,

    // context snapshot
    output wire [  1:0] snap_ctx,
    input  wire [255:0] snap_p,
    input  wire [256:0] snap_mu,
    input  wire [  8:0] snap_k,
    input  wire [ 17:0] snap_par,
    input  wire         snap_valid,
    input  wire         k_busy,

    // validated job, to cpn_seq
    output wire          job_valid,
    input  wire          job_ready,
    output wire [1023:0] job_desc,
    output wire [  31:0] job_index,
    output wire [ 255:0] job_p,
    output wire [ 256:0] job_mu,
    output wire [   8:0] job_k,
    output wire [  17:0] job_par,    // context parity of p, mu and k

    // job that ends here, to the record writer
    output wire        end_valid,
    input  wire        end_ready,
    output wire [ 7:0] end_status,
    output wire [15:0] end_flags,
    output wire [15:0] end_tag,
    output wire [15:0] end_index,

    // error record
    output wire         er_valid,
    input  wire         er_ready,
    output wire [127:0] er_record
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_ADDR = 4'd1;
  localparam [3:0] S_REQ = 4'd2;
  localparam [3:0] S_RSP = 4'd3;
  localparam [3:0] S_SNAP = 4'd4;
  localparam [3:0] S_CHECK = 4'd5;
  localparam [3:0] S_DECIDE = 4'd6;
  localparam [3:0] S_JOB = 4'd7;
  localparam [3:0] S_PUSH = 4'd8;
  localparam [3:0] S_END = 4'd9;
  localparam [3:0] S_VERIFY = 4'd10;
  localparam [3:0] S_GIVEN = 4'd11;
  localparam [3:0] S_GIVEN_PUSH = 4'd12;
  localparam [3:0] S_ADDR_HIGH = 4'd13;

  localparam integer CHUNKS = CPN_WORD_W / 32;
  localparam integer ADDRS = 5;
  localparam integer DESC_WORDS = CPN_DESC_W / 32;
  localparam integer BEAT_WORDS = DESC_WORDS / 2;
  localparam integer COPIES = 3;

  reg [3:0] state_q;
  reg beat_q;
  reg fetch_err_q;
  reg [CPN_DESC_W-1:0] desc_q;
  reg [DESC_WORDS-1:0] desc_par_q;  // word parity, taken from the R beats
  reg desc_err_q;
  reg [CPN_WORD_W-1:0] p_q;
  reg [CPN_MU_W-1:0] mu_q;
  reg [CPN_K_W-1:0] k_q;
  (* keep *) reg [17:0] par_q;  // kept apart from mu_q[256], which bit 16 equals
  reg ctx_valid_q;
  reg [CHUNKS-1:0] ninv_lt_q;
  reg [CHUNKS-1:0] ninv_eq_q;
  reg par_err_q;
  reg [31:0] batch_less_q;  // batch - 1
  reg batch_zero_q;
  reg addr_bad_q;
  reg job_valid_q;
  reg [7:0] status_q;
  reg [15:0] flags_q;
  reg decided_q;
  reg void_q;  // the fetch overlapped a resync, its data may be gate zeros


  // DESCRIPTOR FIELDS
  wire desc_dir = desc_q[CPN_D_DIR];
  wire desc_coset = desc_q[CPN_D_COSET];
  wire [1:0] desc_ctx = desc_q[CPN_D_CTX_LSB+:CPN_D_CTX_W];
  wire [4:0] desc_log_n = desc_q[CPN_D_LOGN_LSB+:CPN_D_LOGN_W];
  wire [15:0] desc_tag = desc_q[CPN_D_TAG_LSB+:CPN_D_TAG_W];
  wire [31:0] desc_batch = desc_q[CPN_D_BATCH_LSB+:CPN_D_BATCH_W];
  wire [CPN_WORD_W-1:0] desc_ninv = desc_q[CPN_D_NINV_LSB+:CPN_WORD_W];

  wire [ADDRS*CPN_D_ADDR_W-1:0] desc_addrs = {
    desc_q[CPN_D_CST_LSB+:CPN_D_ADDR_W],
    desc_q[CPN_D_TWD_LSB+:CPN_D_ADDR_W],
    desc_q[CPN_D_DST_LSB+:CPN_D_ADDR_W],
    desc_q[CPN_D_SCR_LSB+:CPN_D_ADDR_W],
    desc_q[CPN_D_SRC_LSB+:CPN_D_ADDR_W]
  };

  // CHECK STAGE
  // The scratch is used only by decomposed jobs and the coset table only by
  // coset jobs, so an unused base is not checked.
  wire [ADDRS-1:0] addr_used = {desc_coset, 2'b11, (desc_log_n > CPN_LOG_TILE[4:0]), 1'b1};
  reg [ADDRS-1:0] addr_bad;
  integer a;
  always @* begin
    for (a = 0; a < ADDRS; a = a + 1) begin
      addr_bad[a] = (|desc_addrs[a*CPN_D_ADDR_W+:6]) |
          (|desc_addrs[a*CPN_D_ADDR_W+CPN_AXI_ADDR_W+:CPN_D_ADDR_W-CPN_AXI_ADDR_W]);
    end
  end

  reg [CHUNKS-1:0] chunk_lt;
  reg [CHUNKS-1:0] chunk_eq;
  integer ch;
  always @* begin
    for (ch = 0; ch < CHUNKS; ch = ch + 1) begin
      chunk_lt[ch] = desc_ninv[32*ch+:32] < p_q[32*ch+:32];
      chunk_eq[ch] = desc_ninv[32*ch+:32] == p_q[32*ch+:32];
    end
  end

  reg [17:0] par_now;
  integer pw;
  always @* begin
    for (pw = 0; pw < 8; pw = pw + 1) par_now[pw] = ^p_q[32*pw+:32];
    for (pw = 0; pw < 8; pw = pw + 1) par_now[8+pw] = ^mu_q[32*pw+:32];
    par_now[16] = mu_q[CPN_MU_W-1];
    par_now[17] = ^k_q;
  end

  // DECIDE STAGE
  // N^-1 < p when the highest unequal chunk is lower.
  reg ninv_below;
  integer d;
  always @* begin
    ninv_below = 1'b0;
    for (d = 0; d < CHUNKS; d = d + 1) begin
      if (!ninv_eq_q[d]) ninv_below = ninv_lt_q[d];
    end
  end

  // batch x N <= 2^28 holds when batch - 1 has no bit at or above 28 - log2 N
  reg [31:0] batch_limit_mask;
  integer m;
  always @* begin
    for (m = 0; m < 32; m = m + 1) begin
      batch_limit_mask[m] = ({1'b0, m[5:0]} + {2'd0, desc_log_n}) >= CPN_LOG_N_MAX[6:0];
    end
  end

  // A decomposed job (L above 14) has exactly one row.
  wire decomposed = (desc_log_n > CPN_LOG_TILE[4:0]);
  wire bad_log_n = (desc_log_n < CPN_LOG_N_MIN[4:0]) | (desc_log_n > CPN_LOG_N_MAX[4:0]);
  wire bad_batch = batch_zero_q | (|(batch_less_q & batch_limit_mask)) |
      (decomposed & (|batch_less_q));
  wire bad_ninv = desc_dir & ~ninv_below;
  wire bad_desc = bad_log_n | bad_batch | addr_bad_q | ~ctx_valid_q | bad_ninv;
  wire bad_const = par_err_q;

  // SEQUENCE
  wire [15:0] head_vote;
  wire [15:0] index_vote;
  wire [47:0] addr_vote;
  wire ring_empty = ((head_vote & ring_mask) == (ring_tail & ring_mask));
  wire start = enable & ~halt & ~resync & ~ring_empty;
  wire void_now = void_q | resync;
  wire beat_take = df_rsp_valid & (state_q == S_RSP);
  wire head_advance = beat_take & df_rsp_last & ~void_now;

  // RING POINTER COPIES
  // Three copies run the same steps, each from its own registers. They are
  // voted where they are used, so a single upset never reaches the fetch
  // request, and any difference between them stops the engine.
  wire [16*COPIES-1:0] head_all;
  wire [16*COPIES-1:0] index_all;
  wire [48*COPIES-1:0] addr_all;
  wire [COPIES-1:0] copy_differs;

  genvar c;
  generate
    for (c = 0; c < COPIES; c = c + 1) begin : g_copy
      // Synthesis joins equal registers, so the copies carry keep.
      (* keep *)reg [15:0] head_q;
      // head_q + 1, kept a cycle ahead, so that the increment is not chained
      // behind the last R beat. head_q never changes twice within three cycles.
      (* keep *)reg [15:0] head_inc_q;
      (* keep *)reg [15:0] index_q;
      (* keep *)reg [32:0] addr_low_q;
      (* keep *)reg [47:0] addr_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          head_q <= 16'd0;
          head_inc_q <= 16'd1;
          index_q <= 16'd0;
          addr_low_q <= 33'd0;
          addr_q <= 48'd0;
        end else if (clear) begin
          // every register of the copy, so that the clear also ends a difference
          head_q <= 16'd0;
          head_inc_q <= 16'd1;
          index_q <= 16'd0;
          addr_low_q <= 33'd0;
          addr_q <= 48'd0;
        end else begin
          head_inc_q <= head_q + 16'd1;
          if ((state_q == S_IDLE) && start) index_q <= head_q & ring_mask;
          if (state_q == S_ADDR) addr_low_q <= {1'b0, ring_base[31:0]} + {10'd0, index_q, 7'd0};
          if (state_q == S_ADDR_HIGH)
            addr_q <= {ring_base[47:32] + {15'd0, addr_low_q[32]}, addr_low_q[31:0]};
          if (head_advance) head_q <= head_inc_q & ring_mask;
        end
      end

      assign head_all[16*c+:16] = head_q;
      assign index_all[16*c+:16] = index_q;
      assign addr_all[48*c+:48] = addr_q;
      assign copy_differs[c] = |{head_q ^ head_all[15:0], head_inc_q ^ g_copy[0].head_inc_q,
                                 index_q ^ index_all[15:0], addr_low_q ^ g_copy[0].addr_low_q,
                                 addr_q ^ addr_all[47:0]};
    end
  endgenerate

  assign head_vote = (head_all[15:0] & head_all[31:16]) | (head_all[15:0] & head_all[47:32]) |
      (head_all[31:16] & head_all[47:32]);
  assign index_vote = (index_all[15:0] & index_all[31:16]) | (index_all[15:0] & index_all[47:32]) |
      (index_all[31:16] & index_all[47:32]);
  assign addr_vote = (addr_all[47:0] & addr_all[95:48]) | (addr_all[47:0] & addr_all[143:96]) |
      (addr_all[95:48] & addr_all[143:96]);
  assign ptr_err = |copy_differs;

  // DESCRIPTOR CHECK
  // The check is registered, so it judges the value of the cycle before. The
  // descriptor stays put for a cycle after its handoff, which is when the
  // value that the sequencer took is judged.
  reg [BEAT_WORDS-1:0] beat_par;
  reg [DESC_WORDS-1:0] desc_par_now;
  integer pb;
  always @* begin
    for (pb = 0; pb < BEAT_WORDS; pb = pb + 1) beat_par[pb] = ^df_rsp_data[32*pb+:32];
    for (pb = 0; pb < DESC_WORDS; pb = pb + 1) desc_par_now[pb] = ^desc_q[32*pb+:32];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      beat_q <= 1'b0;
      fetch_err_q <= 1'b0;
      desc_q <= {CPN_DESC_W{1'b0}};
      desc_par_q <= {DESC_WORDS{1'b0}};
      desc_err_q <= 1'b0;
      p_q <= {CPN_WORD_W{1'b0}};
      mu_q <= {CPN_MU_W{1'b0}};
      k_q <= {CPN_K_W{1'b0}};
      par_q <= 18'd0;
      ctx_valid_q <= 1'b0;
      ninv_lt_q <= {CHUNKS{1'b0}};
      ninv_eq_q <= {CHUNKS{1'b0}};
      par_err_q <= 1'b0;
      batch_less_q <= 32'd0;
      batch_zero_q <= 1'b0;
      addr_bad_q <= 1'b0;
      job_valid_q <= 1'b0;
      status_q <= CPN_ST_OK;
      flags_q <= 16'd0;
      decided_q <= 1'b0;
      void_q <= 1'b0;
    end else if (clear) begin
      state_q <= S_IDLE;
      job_valid_q <= 1'b0;
      decided_q <= 1'b0;
      void_q <= 1'b0;
      desc_err_q <= 1'b0;
    end else begin
      desc_err_q <= |(desc_par_now ^ desc_par_q);
      decided_q <= (beat_take && df_rsp_last && !void_now && (fetch_err_q || df_rsp_err || !beat_q)) ||
          (state_q == S_DECIDE);
      void_q <= void_now & ((state_q == S_REQ) | (state_q == S_RSP)) & ~(beat_take & df_rsp_last);
      case (state_q)
        S_IDLE: begin
          if (start) state_q <= S_ADDR;
        end

        S_ADDR: begin
          state_q <= S_ADDR_HIGH;
        end

        S_ADDR_HIGH: begin
          beat_q <= 1'b0;
          fetch_err_q <= 1'b0;
          state_q <= S_VERIFY;
        end

        // The request waits a cycle, so that every check of the state its
        // address was made from has been seen before it is offered.
        S_VERIFY: begin
          state_q <= (halt || ptr_err || !enable) ? S_IDLE : S_REQ;
        end

        // A request that the read engine has not taken is withdrawn when
        // ENABLE is cleared or the engine halts, because that engine may be
        // busy with the running job for a long time. The same ring entry is
        // fetched later.
        S_REQ: begin
          if (df_req_ready) state_q <= S_RSP;
          else if (!enable || halt) state_q <= S_IDLE;
        end

        S_RSP: begin
          if (beat_take) begin
            if (beat_q) begin
              desc_q[CPN_DESC_W-1:512] <= df_rsp_data;
              desc_par_q[DESC_WORDS-1:BEAT_WORDS] <= beat_par;
            end else begin
              desc_q[511:0] <= df_rsp_data;
              desc_par_q[BEAT_WORDS-1:0] <= beat_par;
            end
            beat_q <= ~beat_q;
            fetch_err_q <= fetch_err_q | df_rsp_err;
            // A fetch that overlapped a resync is made again from the same
            // ring entry once the resync is over, because the gate may have
            // answered it with zeros.
            if (df_rsp_last && void_now) begin
              state_q <= S_IDLE;
            end else if (df_rsp_last) begin
              if (fetch_err_q || df_rsp_err || !beat_q) begin
                status_q <= CPN_ST_FETCH_ERROR;
                flags_q  <= 16'd1 << CPN_EF_DESC;
                state_q  <= S_PUSH;
              end else begin
                state_q <= S_SNAP;
              end
            end
          end
        end

        S_SNAP: begin
          if (!k_busy) begin
            p_q <= snap_p;
            mu_q <= snap_mu;
            k_q <= snap_k;
            par_q <= snap_par;
            ctx_valid_q <= snap_valid;
            state_q <= S_CHECK;
          end
        end

        S_CHECK: begin
          ninv_lt_q <= chunk_lt;
          ninv_eq_q <= chunk_eq;
          par_err_q <= |(par_now ^ par_q);
          batch_less_q <= desc_batch - 32'd1;
          batch_zero_q <= (desc_batch == 32'd0);
          addr_bad_q <= |(addr_bad & addr_used);
          state_q <= S_DECIDE;
        end

        S_DECIDE: begin
          if (desc_err_q) begin
            status_q <= CPN_ST_DESC_ERROR;
            flags_q  <= 16'd1 << CPN_EF_DESC;
            state_q  <= S_PUSH;
          end else if (bad_desc || bad_const) begin
            status_q <= bad_const ? CPN_ST_CONST_ERROR : CPN_ST_BAD_DESC;
            flags_q  <= ({15'd0, bad_desc} << CPN_EF_DESC) | ({15'd0, bad_const} << CPN_EF_CONST);
            state_q  <= S_PUSH;
          end else begin
            status_q <= CPN_ST_OK;
            flags_q  <= 16'd0;
            state_q  <= S_JOB;
          end
        end

        // A job waits until the sequencer has ended the previous one, so that
        // completion records leave in descriptor order.
        S_JOB: begin
          if (!job_valid_q) begin
            if (desc_err_q) begin
              status_q <= CPN_ST_DESC_ERROR;
              flags_q  <= 16'd1 << CPN_EF_DESC;
              state_q  <= S_PUSH;
            end else if (job_allow && !halt) begin
              job_valid_q <= 1'b1;
            end
          end else if (job_ready) begin
            job_valid_q <= 1'b0;
            state_q <= S_GIVEN;
          end
        end

        // The sequencer has the job, and cpn_reg aborts it on desc_upset.
        S_GIVEN: begin
          if (desc_err_q) begin
            status_q <= CPN_ST_DESC_ERROR;
            flags_q  <= 16'd1 << CPN_EF_DESC;
            state_q  <= S_GIVEN_PUSH;
          end else begin
            state_q <= S_IDLE;
          end
        end

        S_GIVEN_PUSH: begin
          if (er_ready) state_q <= S_IDLE;
        end

        S_PUSH: begin
          if (er_ready) state_q <= S_END;
        end

        S_END: begin
          if (end_ready) state_q <= S_IDLE;
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // ERROR RECORD
  wire [3:0] er_kind = flags_q[CPN_EF_CONST] ? CPN_EF_CONST[3:0] : CPN_EF_DESC[3:0];

  // The tag of a descriptor that could not be read, or that failed its
  // check, is not trusted.
  wire [15:0] record_tag = ((status_q == CPN_ST_FETCH_ERROR) || (status_q == CPN_ST_DESC_ERROR)) ?
      16'd0 : desc_tag;

  reg [CPN_ER_W-1:0] record;
  always @* begin
    record = {CPN_ER_W{1'b0}};
    record[CPN_E_TAG_LSB+:16] = record_tag;
    record[CPN_E_KIND_LSB+:4] = er_kind;
    record[CPN_E_PASS_LSB+:4] = CPN_PASS_NTT;
    record[CPN_E_INDEX_LSB+:32] = {16'd0, index_vote};
    record[CPN_E_FINAL] = 1'b1;
  end

  // OUTPUTS
  assign ring_head = head_vote;

  assign holding = (state_q == S_JOB) || (state_q == S_PUSH) || (state_q == S_END);
  assign decided = decided_q;
  assign quiet = (state_q != S_REQ) && (state_q != S_RSP);
  assign idle = (state_q == S_IDLE);

  assign df_req_valid = (state_q == S_REQ);
  assign df_req_addr = addr_vote;

  assign snap_ctx = desc_ctx;

  assign job_valid = job_valid_q;
  assign job_desc = desc_q;
  assign job_index = {16'd0, index_vote};
  assign job_p = p_q;
  assign job_mu = mu_q;
  assign job_k = k_q;
  assign job_par = par_q;

  assign end_valid = (state_q == S_END);
  assign end_status = status_q;
  assign end_flags = flags_q;
  assign end_tag = record_tag;
  assign end_index = index_vote;

  assign er_valid = (state_q == S_PUSH) || (state_q == S_GIVEN_PUSH);
  assign desc_upset = (state_q == S_GIVEN) && desc_err_q;
  assign er_record = record;

endmodule
