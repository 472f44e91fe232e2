// Register file, field contexts, descriptor ring fetch and completion ring.
module cpn_reg (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite subordinate
    input  wire        s_awvalid,
    output wire        s_awready,
    input  wire [11:0] s_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // every access is treated alike, so the protection bits are ignored
    input  wire [ 2:0] s_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_wvalid,
    output wire        s_wready,
    input  wire [31:0] s_wdata,
    input  wire [ 3:0] s_wstrb,
    output wire        s_bvalid,
    input  wire        s_bready,
    output wire [ 1:0] s_bresp,
    input  wire        s_arvalid,
    output wire        s_arready,
    input  wire [11:0] s_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // every access is treated alike, so the protection bits are ignored
    input  wire [ 2:0] s_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        s_rvalid,
    input  wire        s_rready,
    output wire [31:0] s_rdata,
    output wire [ 1:0] s_rresp,

    // interrupts
    output wire irq_done,
    output wire irq_error,

    // engine control
    output wire       ctrl_abort,   // one-cycle request
    output wire       eng_halt,     // stop taking new work
    output wire       eng_clear,    // synchronous clear of engine state
    input  wire       eng_idle,     // no job and no burst outstanding
    input  wire       ls_mismatch,  // held reads may be answered with zeros at the gate
    input  wire       ls_resync,    // held writes may be dropped at the gate
    output wire [3:0] retry_limit,

    // context writes, to the twiddle table cache
    output wire ctx_written,

    // descriptor fetch, through cpn_rd
    output wire         df_req_valid,
    input  wire         df_req_ready,
    output wire [ 47:0] df_req_addr,
    input  wire         df_rsp_valid,
    input  wire         df_rsp_last,
    input  wire         df_rsp_err,
    input  wire [511:0] df_rsp_data,

    // validated job with its context snapshot, to cpn_seq
    output wire          job_valid,
    input  wire          job_ready,
    output wire [1023:0] job_desc,
    output wire [  31:0] job_index,
    output wire [ 255:0] job_p,
    output wire [ 256:0] job_mu,
    output wire [   8:0] job_k,

    // check bits of the constants held for the job in the sequencer
    output wire [17:0] run_par,      // word parity of p, mu and k
    output wire [ 7:0] run_ninv_par, // word parity of N^-1

    // job end, from cpn_seq
    input  wire        end_valid,
    output wire        end_ready,
    input  wire [ 7:0] end_status,
    input  wire [15:0] end_flags,
    input  wire [31:0] end_retries,
    input  wire [31:0] end_corrected,
    input  wire [31:0] end_fail_tile,

    // completion record, through cpn_wr
    output wire         cw_req_valid,
    input  wire         cw_req_ready,
    output wire [ 47:0] cw_req_addr,
    output wire [511:0] cw_req_data,
    input  wire         cw_rsp_valid,
    input  wire         cw_rsp_err,

    // error records and event counts
    input wire         er_valid,
    input wire [127:0] er_record,
    input wire         cnt_corrected,
    input wire         cnt_retry
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [9:0] CTX_WORDS = 10'd4 * CPN_R_CTX_STRIDE[11:2];

  // AXI FRONT END
  wire wr_en;
  wire [9:0] wr_word;
  wire [31:0] wr_data;
  wire [3:0] wr_strb;
  wire rd_en;
  wire [9:0] rd_word;
  reg [31:0] rd_data;
  reg clear_q;

  cpn_reg_axil u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .block(clear_q),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awaddr(s_awaddr),
      .s_wvalid(s_wvalid),
      .s_wready(s_wready),
      .s_wdata(s_wdata),
      .s_wstrb(s_wstrb),
      .s_bvalid(s_bvalid),
      .s_bready(s_bready),
      .s_bresp(s_bresp),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_araddr(s_araddr),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .s_rdata(s_rdata),
      .s_rresp(s_rresp),
      .wr_en(wr_en),
      .wr_word(wr_word),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .rd_en(rd_en),
      .rd_word(rd_word),
      .rd_data(rd_data)
  );

  // WRITE DECODE
  wire [11:0] wr_word_addr = {wr_word, 2'b00};
  wire [31:0] wr_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire [31:0] wr_ones = wr_data & wr_mask;
  wire [9:0] wr_ctx_word = wr_word - CPN_R_CTX_BASE[11:2];
  wire wr_ctx_hit = (wr_ctx_word < CTX_WORDS);

  function automatic wr_at;
    input enable;
    input [11:0] address;
    input [11:0] offset;
    begin
      wr_at = enable && (address == offset);
    end
  endfunction

  function automatic [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [31:0] mask;
    begin
      merge = (old & ~mask) | (data & mask);
    end
  endfunction

  // Ring sizes are held in 1..16, so a write outside that range is clamped.
  function automatic [4:0] clamp_log;
    input [4:0] value;
    begin
      if (value == 5'd0) clamp_log = 5'd1;
      else if (value > CPN_RING_LOG_MAX[4:0]) clamp_log = CPN_RING_LOG_MAX[4:0];
      else clamp_log = value;
    end
  endfunction

  function automatic [15:0] log_mask;
    input [4:0] value;
    integer i;
    begin
      for (i = 0; i < 16; i = i + 1) log_mask[i] = (i < value);
    end
  endfunction

  // CONFIGURATION
  reg enable_q;
  reg [3:0] retry_limit_q;
  reg [1:0] irq_enable_q;
  reg [47:6] dring_base_q;
  reg [4:0] dring_log_q;
  reg [47:6] cring_base_q;
  reg [4:0] cring_log_q;
  reg [3:0] ring_cfg_par_q;  // parity of the four ring base and size registers

  wire [15:0] dring_mask = log_mask(dring_log_q);
  wire [15:0] cring_mask = log_mask(cring_log_q);
  wire [47:0] dring_base = {dring_base_q, 6'd0};
  wire [47:0] cring_base = {cring_base_q, 6'd0};

  /* verilator lint_off UNUSEDSIGNAL */
  // merged bus words, wider than the fields they update
  wire [31:0] dring_low_new = merge({dring_base_q[31:6], 6'd0}, wr_data, wr_mask);
  wire [31:0] dring_high_new = merge({16'd0, dring_base_q[47:32]}, wr_data, wr_mask);
  wire [31:0] cring_low_new = merge({cring_base_q[31:6], 6'd0}, wr_data, wr_mask);
  wire [31:0] cring_high_new = merge({16'd0, cring_base_q[47:32]}, wr_data, wr_mask);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      retry_limit_q <= CPN_RETRY_LIMIT_RESET;
      irq_enable_q <= 2'd0;
      dring_base_q <= 42'd0;
      dring_log_q <= 5'd1;
      cring_base_q <= 42'd0;
      cring_log_q <= 5'd1;
      ring_cfg_par_q <= 4'b1010;
    end else begin
      if (wr_at(wr_en, wr_word_addr, CPN_R_CTRL) && wr_strb[0])
        enable_q <= wr_data[CPN_CTRL_ENABLE];
      if (wr_at(wr_en, wr_word_addr, CPN_R_RETRY_LIMIT) && wr_strb[0])
        retry_limit_q <= wr_data[3:0];
      if (wr_at(wr_en, wr_word_addr, CPN_R_IRQ_ENABLE) && wr_strb[0]) irq_enable_q <= wr_data[1:0];
      if (wr_at(wr_en, wr_word_addr, CPN_R_DRING_BASE_LO)) begin
        dring_base_q[31:6] <= dring_low_new[31:6];
        ring_cfg_par_q[0]  <= ^{dring_low_new[31:6], dring_base_q[47:32]};
      end
      if (wr_at(wr_en, wr_word_addr, CPN_R_DRING_BASE_HI)) begin
        dring_base_q[47:32] <= dring_high_new[15:0];
        ring_cfg_par_q[0]   <= ^{dring_base_q[31:6], dring_high_new[15:0]};
      end
      if (wr_at(wr_en, wr_word_addr, CPN_R_DRING_LOG_SIZE) && wr_strb[0]) begin
        dring_log_q <= clamp_log(wr_data[4:0]);
        ring_cfg_par_q[1] <= ^clamp_log(wr_data[4:0]);
      end
      if (wr_at(wr_en, wr_word_addr, CPN_R_CRING_BASE_LO)) begin
        cring_base_q[31:6] <= cring_low_new[31:6];
        ring_cfg_par_q[2]  <= ^{cring_low_new[31:6], cring_base_q[47:32]};
      end
      if (wr_at(wr_en, wr_word_addr, CPN_R_CRING_BASE_HI)) begin
        cring_base_q[47:32] <= cring_high_new[15:0];
        ring_cfg_par_q[2]   <= ^{cring_base_q[31:6], cring_high_new[15:0]};
      end
      if (wr_at(wr_en, wr_word_addr, CPN_R_CRING_LOG_SIZE) && wr_strb[0]) begin
        cring_log_q <= clamp_log(wr_data[4:0]);
        ring_cfg_par_q[3] <= ^clamp_log(wr_data[4:0]);
      end
    end
  end

  // SOFT RESET
  reg  resetting_q;
  wire fetch_quiet;
  wire cpl_quiet;
  wire clear_now = resetting_q & ~clear_q & eng_idle & fetch_quiet & cpl_quiet;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resetting_q <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_now;
      if (clear_q) resetting_q <= 1'b0;
      else if (wr_at(wr_en, wr_word_addr, CPN_R_CTRL) && wr_ones[CPN_CTRL_SOFT_RESET])
        resetting_q <= 1'b1;
    end
  end

  // Ring pointer writes are dropped while resetting, because the clear sets the
  // pointers anyway. Every other write takes effect.
  wire live_wr = ~resetting_q;

  // SOFTWARE RING POINTERS
  reg [15:0] dring_tail_q;
  reg [15:0] cring_head_q;
  reg [1:0] ring_ptr_par_q;  // parity of dring_tail_q and cring_head_q
  /* verilator lint_off UNUSEDSIGNAL */
  // merged bus words, wider than the pointers they update
  wire [31:0] dring_tail_new = merge({16'd0, dring_tail_q}, wr_data, wr_mask);
  wire [31:0] cring_head_new = merge({16'd0, cring_head_q}, wr_data, wr_mask);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] dring_tail_next = dring_tail_new[15:0] & dring_mask;
  wire [15:0] cring_head_next = cring_head_new[15:0] & cring_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dring_tail_q   <= 16'd0;
      cring_head_q   <= 16'd0;
      ring_ptr_par_q <= 2'd0;
    end else if (clear_q) begin
      dring_tail_q   <= 16'd0;
      cring_head_q   <= 16'd0;
      ring_ptr_par_q <= 2'd0;
    end else begin
      if (wr_at(wr_en, wr_word_addr, CPN_R_DRING_TAIL) && live_wr) begin
        dring_tail_q <= dring_tail_next;
        ring_ptr_par_q[0] <= ^dring_tail_next;
      end
      if (wr_at(wr_en, wr_word_addr, CPN_R_CRING_HEAD) && live_wr) begin
        cring_head_q <= cring_head_next;
        ring_ptr_par_q[1] <= ^cring_head_next;
      end
    end
  end

  // RING STATE CHECK
  // The ring registers, the engine's ring pointers and the addresses made
  // from them cannot be repaired, so a failed check stops the engine until it
  // is reset. The clear of a soft reset ends the stop, and a base or size
  // register that still fails its check stops the engine again.
  reg fatal_q;
  wire fetch_ptr_err;
  wire cpl_ptr_err;
  wire ring_cfg_err = |(ring_cfg_par_q ^{^cring_log_q, ^cring_base_q, ^dring_log_q, ^dring_base_q});
  wire ring_ptr_err = |(ring_ptr_par_q ^{^cring_head_q, ^dring_tail_q});
  wire fatal_set = ring_cfg_err | ring_ptr_err | fetch_ptr_err | cpl_ptr_err;
  wire stop = resetting_q | fatal_q;
  wire stop_now = stop | fatal_set;  // for the units that offer requests

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fatal_q <= 1'b0;
    else if (clear_q) fatal_q <= 1'b0;
    else if (fatal_set) fatal_q <= 1'b1;
  end

  // FIELD CONTEXTS
  wire [31:0] ctx_rd_data;
  wire [11:0] rd_word_addr = {rd_word, 2'b00};
  wire [9:0] rd_ctx_word = rd_word - CPN_R_CTX_BASE[11:2];
  wire rd_ctx_hit = (rd_ctx_word < CTX_WORDS);
  wire [1:0] snap_ctx;
  wire [255:0] snap_p;
  wire [256:0] snap_mu;
  wire [8:0] snap_k;
  wire [17:0] snap_par;
  wire snap_valid;
  wire k_busy;

  cpn_reg_ctx u_ctx (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(wr_en & wr_ctx_hit),
      .wr_ctx(wr_ctx_word[6:5]),
      .wr_word(wr_ctx_word[4:0]),
      .wr_data(wr_data),
      .wr_strb(wr_strb),
      .rd_ctx(rd_ctx_word[6:5]),
      .rd_word(rd_ctx_word[4:0]),
      .rd_data(ctx_rd_data),
      .changed(ctx_written),
      .snap_ctx(snap_ctx),
      .snap_p(snap_p),
      .snap_mu(snap_mu),
      .snap_k(snap_k),
      .snap_par(snap_par),
      .snap_valid(snap_valid),
      .k_busy(k_busy)
  );

  // JOB IN THE SEQUENCER
  // The sequencer takes its copies of the constants at the handoff, and the
  // check bits that go with them are taken on the same edge.
  reg inflight_q;
  reg end_held_q;  // a sequencer end waits for the record writer
  reg [15:0] run_tag_q;
  reg [31:0] run_index_q;
  reg [17:0] run_par_q;
  reg run_desc_bad_q;  // the running job's descriptor failed its check at the handoff
  reg [1:0] run_rec_par_q;  // parity of run_tag_q and run_index_q
  wire fetch_desc_upset;
  reg [7:0] run_ninv_par_q;
  reg [7:0] ninv_par;
  wire [17:0] fetch_job_par;
  wire handoff = job_valid & job_ready;
  wire seq_end_take = end_valid & end_ready;
  integer ninv_word;

  always @* begin
    for (ninv_word = 0; ninv_word < 8; ninv_word = ninv_word + 1)
    ninv_par[ninv_word] = ^job_desc[CPN_D_NINV_LSB+32*ninv_word+:32];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_par_q      <= 18'd0;
      run_ninv_par_q <= 8'd0;
    end else if (handoff) begin
      run_par_q      <= fetch_job_par;
      run_ninv_par_q <= ninv_par;
    end
  end

  assign run_par      = run_par_q;
  assign run_ninv_par = run_ninv_par_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= 1'b0;
      run_tag_q <= 16'd0;
      run_index_q <= 32'd0;
      run_desc_bad_q <= 1'b0;
      run_rec_par_q <= 2'd0;
    end else if (clear_q) begin
      inflight_q <= 1'b0;
      run_desc_bad_q <= 1'b0;
    end else begin
      if (handoff) begin
        inflight_q <= 1'b1;
        run_tag_q <= job_desc[CPN_D_TAG_LSB+:CPN_D_TAG_W];
        run_index_q <= job_index;
        run_desc_bad_q <= 1'b0;
        run_rec_par_q <= {^job_index, ^job_desc[CPN_D_TAG_LSB+:CPN_D_TAG_W]};
      end else if (seq_end_take) begin
        inflight_q <= 1'b0;
      end
      if (fetch_desc_upset) run_desc_bad_q <= 1'b1;
    end
  end

  // CYCLE STAMPS
  // A job's cycles run from its validation to its record write, measured
  // against a free-running stamp.
  wire [63:0] now;
  wire fetch_decided;
  reg [63:0] hold_start_q;
  reg [63:0] run_start_q;

  cpn_reg_cnt64 u_now (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(1'b0),
      .inc  (1'b1),
      .value(now)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_start_q <= 64'd0;
      run_start_q  <= 64'd0;
    end else begin
      if (fetch_decided) hold_start_q <= now;
      if (handoff) run_start_q <= hold_start_q;
    end
  end

  // DESCRIPTOR FETCH
  wire [15:0] dring_head;

  wire fetch_holding;
  wire fetch_idle;
  wire fetch_end_valid;
  wire fetch_end_ready;
  wire [7:0] fetch_end_status;
  wire [15:0] fetch_end_flags;
  wire [15:0] fetch_end_tag;
  wire [15:0] fetch_end_index;
  wire fetch_er_valid;
  wire fetch_er_ready;
  wire [127:0] fetch_er_record;

  cpn_reg_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_q),
      .enable(enable_q),
      .halt(stop_now),
      .resync(ls_mismatch),
      .ring_base(dring_base),
      .ring_mask(dring_mask),
      .ring_tail(dring_tail_q),
      .job_allow(~inflight_q & ~end_held_q),
      .ring_head(dring_head),

      .holding(fetch_holding),
      .decided(fetch_decided),
      .quiet(fetch_quiet),
      .idle(fetch_idle),
      .ptr_err(fetch_ptr_err),
      .desc_upset(fetch_desc_upset),
      .df_req_valid(df_req_valid),
      .df_req_ready(df_req_ready),
      .df_req_addr(df_req_addr),
      .df_rsp_valid(df_rsp_valid),
      .df_rsp_last(df_rsp_last),
      .df_rsp_err(df_rsp_err),
      .df_rsp_data(df_rsp_data),
      .snap_ctx(snap_ctx),
      .snap_p(snap_p),
      .snap_mu(snap_mu),
      .snap_k(snap_k),
      .snap_par(snap_par),
      .snap_valid(snap_valid),
      .k_busy(k_busy),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .job_index(job_index),
      .job_p(job_p),
      .job_mu(job_mu),
      .job_k(job_k),
      .job_par(fetch_job_par),
      .end_valid(fetch_end_valid),
      .end_ready(fetch_end_ready),
      .end_status(fetch_end_status),
      .end_flags(fetch_end_flags),
      .end_tag(fetch_end_tag),
      .end_index(fetch_end_index),
      .er_valid(fetch_er_valid),
      .er_ready(fetch_er_ready),
      .er_record(fetch_er_record)
  );

  // COMPLETION RECORDS
  // Ends from the sequencer are taken and dropped while resetting or stopped,
  // because the clear discards the ring pointers that their records would use.
  wire cpl_idle;
  wire [15:0] cring_tail;
  wire cring_full;
  wire cpl_done;
  wire cpl_written;
  wire cpl_job_ok;
  wire cpl_er_valid;
  wire cpl_er_ready;
  wire [127:0] cpl_er_record;

  // An end that finds the writer busy is held here. A job over its limit of
  // lockstep restores can only be cleared once its end is taken, while the
  // record before it waits for that clear to be written again.
  reg [7:0] held_status_q;
  reg [15:0] held_flags_q;
  reg [31:0] held_retries_q;
  reg [31:0] held_corrected_q;
  reg [31:0] held_fail_tile_q;
  reg [4:0] held_par_q;  // parity of the held status, flags, retries, corrected and tile
  wire [4:0] end_par = {^end_fail_tile, ^end_corrected, ^end_retries, ^end_flags, ^end_status};
  wire end_hold = end_valid & ~end_held_q & ~cpl_idle & ~stop;
  wire seq_load = (end_held_q | end_valid) & cpl_idle & ~stop;
  wire local_load = fetch_end_valid & cpl_idle & ~stop & ~inflight_q & ~end_valid & ~end_held_q;
  wire rec_load = seq_load | local_load;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_held_q <= 1'b0;
      held_status_q <= 8'd0;
      held_flags_q <= 16'd0;
      held_retries_q <= 32'd0;
      held_corrected_q <= 32'd0;
      held_fail_tile_q <= 32'd0;
      held_par_q <= 5'd0;
    end else if (clear_q || stop) begin
      end_held_q <= 1'b0;
    end else begin
      if (end_hold) begin
        end_held_q <= 1'b1;
        held_status_q <= end_status;
        held_flags_q <= end_flags;
        held_retries_q <= end_retries;
        held_corrected_q <= end_corrected;
        held_fail_tile_q <= end_fail_tile;
        held_par_q <= end_par;
      end else if (cpl_idle) begin
        end_held_q <= 1'b0;
      end
    end
  end

  // A job whose descriptor failed its check at the handoff was aborted at
  // once, and ends DESC_ERROR with tag 0 whatever the sequencer reports.
  wire [ 7:0] seq_status = run_desc_bad_q ? CPN_ST_DESC_ERROR :
      end_held_q ? held_status_q : end_status;
  wire [15:0] seq_flags = (end_held_q ? held_flags_q : end_flags) |
      ({15'd0, run_desc_bad_q} << CPN_EF_DESC);
  wire [15:0] seq_tag = run_desc_bad_q ? 16'd0 : run_tag_q;

  // RECORD CHECK BITS
  // Each field's parity comes from where the field was taken in, so that the
  // record writer can check its copy. A job that ends in the fetch never ends
  // OK, so a fetch status of OK is given a parity that fails.
  wire [4:0] seq_end_par = end_held_q ? held_par_q : end_par;
  wire [15:0] seq_base_flags = end_held_q ? held_flags_q : end_flags;
  wire [6:0] seq_rec_par = {
    seq_end_par[4:2],
    run_rec_par_q[1],
    run_rec_par_q[0] & ~run_desc_bad_q,
    seq_end_par[1] ^ (run_desc_bad_q & ~seq_base_flags[CPN_EF_DESC]),
    run_desc_bad_q ? ^CPN_ST_DESC_ERROR : seq_end_par[0]
  };
  wire [6:0] local_rec_par = {
    3'd0,
    ^fetch_end_index,
    ^fetch_end_tag,
    ^fetch_end_flags,
    ^fetch_end_status ^ (fetch_end_status == CPN_ST_OK)
  };
  wire [31:0] seq_retries = end_held_q ? held_retries_q : end_retries;
  wire [31:0] seq_corrected = end_held_q ? held_corrected_q : end_corrected;
  wire [31:0] seq_fail_tile = end_held_q ? held_fail_tile_q : end_fail_tile;

  assign end_ready = stop | ~end_held_q;
  assign fetch_end_ready = local_load;

  cpn_reg_cpl u_cpl (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_q),
      .halt(stop_now),
      .resync(ls_resync),
      .ring_base(cring_base),
      .ring_mask(cring_mask),
      .ring_head(cring_head_q),
      .ring_tail(cring_tail),
      .ring_full(cring_full),
      .idle(cpl_idle),
      .quiet(cpl_quiet),
      .ptr_err(cpl_ptr_err),
      .rec_load(rec_load),
      .rec_status(seq_load ? seq_status : fetch_end_status),
      .rec_flags(seq_load ? seq_flags : fetch_end_flags),
      .rec_tag(seq_load ? seq_tag : fetch_end_tag),
      .rec_index(seq_load ? run_index_q : {16'd0, fetch_end_index}),
      .rec_retries(seq_load ? seq_retries : 32'd0),
      .rec_corrected(seq_load ? seq_corrected : 32'd0),
      .rec_start(seq_load ? run_start_q : hold_start_q),
      .now(now),
      .rec_fail_tile(seq_load ? seq_fail_tile : 32'd0),
      .rec_par(seq_load ? seq_rec_par : local_rec_par),
      .cw_req_valid(cw_req_valid),
      .cw_req_ready(cw_req_ready),
      .cw_req_addr(cw_req_addr),
      .cw_req_data(cw_req_data),
      .cw_rsp_valid(cw_rsp_valid),
      .cw_rsp_err(cw_rsp_err),
      .done(cpl_done),
      .written(cpl_written),
      .job_ok(cpl_job_ok),
      .er_valid(cpl_er_valid),
      .er_ready(cpl_er_ready),
      .er_record(cpl_er_record)
  );

  // ERROR RECORD FIFO
  // Records from cpn_rb have no ready, so they always win the single push port.
  // The check bits of each record are taken ahead of the choice, which is late.
  function automatic [3:0] record_parity;
    input [127:0] record;
    integer w;
    begin
      for (w = 0; w < 4; w = w + 1) record_parity[w] = ^record[32*w+:32];
    end
  endfunction

  wire er_push = er_valid | cpl_er_valid | fetch_er_valid;
  wire [127:0] er_push_data = er_valid ? er_record : cpl_er_valid ? cpl_er_record : fetch_er_record;
  wire [3:0] rb_er_par = record_parity(er_record);
  wire [3:0] cpl_er_par = record_parity(cpl_er_record);
  wire [3:0] fetch_er_par = record_parity(fetch_er_record);
  wire [3:0] er_push_par = er_valid ? rb_er_par : cpl_er_valid ? cpl_er_par : fetch_er_par;
  wire er_pop = wr_at(wr_en, wr_word_addr, CPN_R_ERR_POP) && (|wr_strb);
  wire [127:0] er_head;
  wire [4:0] er_level;
  wire er_overflow;

  assign cpl_er_ready   = ~er_valid;
  assign fetch_er_ready = ~er_valid & ~cpl_er_valid;

  cpn_reg_efifo #(
      .DEPTH(CPN_ERR_FIFO_DEPTH),
      .WIDTH(CPN_ER_W),
      .PTR_W(4),
      .MARK (CPN_E_CORRUPT)
  ) u_efifo (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear_q),
      .push(er_push),
      .push_data(er_push_data),
      .push_par(er_push_par),
      .pop(er_pop),
      .head(er_head),
      .level(er_level),
      .overflow(er_overflow)
  );

  // INTERRUPTS
  reg [1:0] irq_status_q;
  reg irq_done_q;
  reg irq_error_q;
  wire [1:0] irq_set;
  assign irq_set[CPN_IRQ_DONE]  = cpl_written;
  assign irq_set[CPN_IRQ_ERROR] = (cpl_done & ~cpl_job_ok) | er_push | (fatal_set & ~fatal_q);
  wire [1:0] irq_w1c = wr_at(wr_en, wr_word_addr, CPN_R_IRQ_STATUS) ? wr_ones[1:0] : 2'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= 2'd0;
      irq_done_q   <= 1'b0;
      irq_error_q  <= 1'b0;
    end else begin
      if (clear_q) irq_status_q <= 2'd0;
      else irq_status_q <= (irq_status_q & ~irq_w1c) | irq_set;
      irq_done_q  <= irq_status_q[CPN_IRQ_DONE] & irq_enable_q[CPN_IRQ_DONE];
      irq_error_q <= irq_status_q[CPN_IRQ_ERROR] & irq_enable_q[CPN_IRQ_ERROR];
    end
  end

  assign irq_done  = irq_done_q;
  assign irq_error = irq_error_q;

  // COUNTERS
  // A job runs from its validation until its record has been written.
  wire job_running = fetch_holding | inflight_q | end_held_q | ~cpl_idle;
  reg [31:0] jobs_ok_q;
  reg [31:0] jobs_failed_q;
  reg [31:0] ecc_corrected_q;
  reg [31:0] tile_retries_q;
  reg [31:0] busy_high_q;  // high half taken when the low half is read
  reg corrected_q;  // corrected-error pulse, one cycle late
  reg retry_q;  // retry pulse, one cycle late
  wire [63:0] busy_cycles;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_ok_q <= 32'd0;
      jobs_failed_q <= 32'd0;
      ecc_corrected_q <= 32'd0;
      corrected_q <= 1'b0;
      retry_q <= 1'b0;
      tile_retries_q <= 32'd0;
      busy_high_q <= 32'd0;
    end else if (clear_q) begin
      jobs_ok_q <= 32'd0;
      jobs_failed_q <= 32'd0;
      ecc_corrected_q <= 32'd0;
      corrected_q <= 1'b0;
      retry_q <= 1'b0;
      tile_retries_q <= 32'd0;
      busy_high_q <= 32'd0;
    end else begin
      if (cpl_done && cpl_job_ok) jobs_ok_q <= jobs_ok_q + 32'd1;
      if (cpl_done && !cpl_job_ok) jobs_failed_q <= jobs_failed_q + 32'd1;
      corrected_q <= cnt_corrected;
      if (corrected_q) ecc_corrected_q <= ecc_corrected_q + 32'd1;
      retry_q <= cnt_retry;
      if (retry_q) tile_retries_q <= tile_retries_q + 32'd1;
      if (rd_en && rd_word_addr == CPN_R_BUSY_CYCLES_LO) busy_high_q <= busy_cycles[63:32];
    end
  end

  cpn_reg_cnt64 u_busy_cycles (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear_q),
      .inc  (job_running & ~clear_q),
      .value(busy_cycles)
  );

  // CONTROL PULSES
  reg abort_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_q <= 1'b0;
    else
      abort_q <= ((wr_at(
          wr_en, wr_word_addr, CPN_R_CTRL
      ) && wr_ones[CPN_CTRL_ABORT]) || fetch_desc_upset) && inflight_q;
  end

  assign ctrl_abort = abort_q;
  assign eng_halt = stop;
  assign eng_clear = clear_q;
  assign retry_limit = retry_limit_q;

  // STATUS
  wire [31:0] status_word;
  assign status_word[CPN_STAT_BUSY] = job_running & ~fatal_q;
  assign status_word[CPN_STAT_RESETTING] = resetting_q;
  assign status_word[CPN_STAT_ERR_PENDING] = (er_level != 5'd0);
  assign status_word[CPN_STAT_ERR_OVERFLOW] = er_overflow;
  assign status_word[CPN_STAT_CRING_FULL] = cring_full;
  assign status_word[CPN_STAT_FETCH_STOPPED] = ~enable_q & fetch_idle & ~job_running;
  assign status_word[CPN_STAT_FATAL] = fatal_q;
  assign status_word[31:7] = 25'd0;

  // READ MUX
  always @* begin
    rd_data = 32'd0;
    if (rd_ctx_hit) begin
      rd_data = ctx_rd_data;
    end else begin
      case (rd_word_addr)
        CPN_R_ID: rd_data = CPN_ID_VALUE;
        CPN_R_CTRL: rd_data = {31'd0, enable_q};
        CPN_R_STATUS: rd_data = status_word;
        CPN_R_RETRY_LIMIT: rd_data = {28'd0, retry_limit_q};
        CPN_R_IRQ_STATUS: rd_data = {30'd0, irq_status_q};
        CPN_R_IRQ_ENABLE: rd_data = {30'd0, irq_enable_q};
        CPN_R_DRING_BASE_LO: rd_data = {dring_base_q[31:6], 6'd0};
        CPN_R_DRING_BASE_HI: rd_data = {16'd0, dring_base_q[47:32]};
        CPN_R_DRING_LOG_SIZE: rd_data = {27'd0, dring_log_q};
        CPN_R_DRING_TAIL: rd_data = {16'd0, dring_tail_q};
        CPN_R_DRING_HEAD: rd_data = {16'd0, dring_head};
        CPN_R_CRING_BASE_LO: rd_data = {cring_base_q[31:6], 6'd0};
        CPN_R_CRING_BASE_HI: rd_data = {16'd0, cring_base_q[47:32]};
        CPN_R_CRING_LOG_SIZE: rd_data = {27'd0, cring_log_q};
        CPN_R_CRING_HEAD: rd_data = {16'd0, cring_head_q};
        CPN_R_CRING_TAIL: rd_data = {16'd0, cring_tail};
        CPN_R_JOBS_OK: rd_data = jobs_ok_q;
        CPN_R_JOBS_FAILED: rd_data = jobs_failed_q;
        CPN_R_ECC_CORRECTED: rd_data = ecc_corrected_q;
        CPN_R_TILE_RETRIES: rd_data = tile_retries_q;
        CPN_R_BUSY_CYCLES_LO: rd_data = busy_cycles[31:0];
        CPN_R_BUSY_CYCLES_HI: rd_data = busy_high_q;
        CPN_R_ERR_LEVEL: rd_data = {27'd0, er_level};
        CPN_R_ERR_W0: rd_data = er_head[31:0];
        CPN_R_ERR_W1: rd_data = er_head[63:32];
        CPN_R_ERR_W2: rd_data = er_head[95:64];
        CPN_R_ERR_W3: rd_data = er_head[127:96];
        default: rd_data = 32'd0;
      endcase
    end
  end

endmodule
