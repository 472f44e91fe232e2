module tb_reg;

  `include "cpn_defs.vh"

  localparam int WATCHDOG = 400000;
  localparam logic [47:0] DBASE = 48'h0000_1234_0000;
  localparam logic [47:0] CBASE = 48'h0000_5678_0040;
  localparam string TB_NAME = "tb_reg";
  localparam int ERROR_LIMIT = 10;

  `include "tb_common.svh"

  // DUT PORTS
  logic s_awvalid = 0, s_wvalid = 0, s_bready = 0, s_arvalid = 0, s_rready = 0;
  logic [11:0] s_awaddr = 0, s_araddr = 0;
  logic [31:0] s_wdata = 0;
  logic [ 3:0] s_wstrb = 0;
  wire s_awready, s_wready, s_bvalid, s_arready, s_rvalid;
  wire [1:0] s_bresp, s_rresp;
  wire [31:0] s_rdata;
  wire irq_done, irq_error, ctrl_abort, eng_halt, eng_clear;
  wire [3:0] retry_limit;
  wire ctx_written;
  logic eng_idle;
  wire df_req_valid;
  logic df_req_ready = 0;
  wire [47:0] df_req_addr;
  logic df_rsp_valid = 0, df_rsp_last = 0, df_rsp_err = 0;
  logic [511:0] df_rsp_data = '0;
  wire job_valid;
  logic job_ready = 0;
  wire [1023:0] job_desc;
  wire [31:0] job_index;
  wire [255:0] job_p;
  wire [256:0] job_mu;
  wire [8:0] job_k;
  logic end_valid = 0;
  wire end_ready;
  logic [7:0] end_status = 0;
  logic [15:0] end_flags = 0;
  logic [31:0] end_retries = 0, end_corrected = 0, end_fail_tile = 0;
  wire cw_req_valid;
  logic cw_req_ready = 0;
  wire [47:0] cw_req_addr;
  wire [511:0] cw_req_data;
  logic cw_rsp_valid = 0, cw_rsp_err = 0;
  logic er_valid = 0;
  logic [127:0] er_record = '0;
  logic cnt_corrected = 0, cnt_retry = 0;

  cpn_reg dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awaddr(s_awaddr),
      .s_awprot(3'd0),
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
      .s_arprot(3'd0),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .s_rdata(s_rdata),
      .s_rresp(s_rresp),
      .irq_done(irq_done),
      .irq_error(irq_error),
      .ctrl_abort(ctrl_abort),
      .eng_halt(eng_halt),
      .eng_clear(eng_clear),
      .eng_idle(eng_idle),
      .ls_mismatch(1'b0),
      .ls_resync(1'b0),
      .retry_limit(retry_limit),
      .ctx_written(ctx_written),
      .df_req_valid(df_req_valid),
      .df_req_ready(df_req_ready),
      .df_req_addr(df_req_addr),
      .df_rsp_valid(df_rsp_valid),
      .df_rsp_last(df_rsp_last),
      .df_rsp_err(df_rsp_err),
      .df_rsp_data(df_rsp_data),
      .job_valid(job_valid),
      .job_ready(job_ready),
      .job_desc(job_desc),
      .job_index(job_index),
      .job_p(job_p),
      .job_mu(job_mu),
      .job_k(job_k),
      .end_valid(end_valid),
      .end_ready(end_ready),
      .end_status(end_status),
      .end_flags(end_flags),
      .end_retries(end_retries),
      .end_corrected(end_corrected),
      .end_fail_tile(end_fail_tile),
      .cw_req_valid(cw_req_valid),
      .cw_req_ready(cw_req_ready),
      .cw_req_addr(cw_req_addr),
      .cw_req_data(cw_req_data),
      .cw_rsp_valid(cw_rsp_valid),
      .cw_rsp_err(cw_rsp_err),
      .er_valid(er_valid),
      .er_record(er_record),
      .cnt_corrected(cnt_corrected),
      .cnt_retry(cnt_retry)
  );

  // WATCHDOG
  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $error("tb_reg: watchdog expired");
    $finish;
  end

  // MEMORY MODEL, 64-BYTE BEATS
  logic [511:0] mem[logic [47:0]];

  function automatic logic [511:0] mem_read(input logic [47:0] addr);
    if (mem.exists(addr)) return mem[addr];
    return '0;
  endfunction

  // FIELD MODEL
  logic [255:0] ctx_p[4];
  logic [256:0] ctx_mu[4];
  logic ctx_ok[4];

  function automatic int bit_length(input logic [255:0] value);
    for (int i = 255; i >= 0; i--) if (value[i]) return i + 1;
    return 0;
  endfunction

  // A hard reset bumps the epoch, and every stub drops what it was doing.
  int epoch = 0;
  longint busy_total = 0;  // cycles with a fetched descriptor still owed its record
  int written_ok = 0;  // record writes answered since the last reset

  // STUB FAULT KNOBS
  int fetch_err_beat = -1;  // beat of the next fetch answered with an error
  bit write_err_next = 0;  // next record write answered with SLVERR
  bit rsp_slow = 0;  // long latencies, to hold traffic across a soft reset

  // DESCRIPTOR FETCH RESPONDER
  logic [47:0] df_addr_q[$];
  int df_outstanding = 0;
  int fetch_done_q[$];  // cycle of the last beat of every fetch, in ring order
  int jobs_open = 0;  // fetched descriptors whose record cycle is not over

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      df_req_ready <= 1'b0;
    end else begin
      df_req_ready <= df_req_valid && !df_req_ready && ($urandom_range(0, 2) != 0);
      if (df_req_valid && df_req_ready) begin
        df_addr_q.push_back(df_req_addr);
        df_outstanding++;
      end
    end
  end

  initial begin : df_responder
    forever begin
      @(posedge clk);
      if (df_addr_q.size() != 0 && rst_n) begin
        automatic logic [47:0] addr = df_addr_q.pop_front();
        automatic int err_beat = fetch_err_beat;
        automatic int ep = epoch;
        fetch_err_beat = -1;
        repeat (rsp_slow ? $urandom_range(150, 250) : $urandom_range(0, 6)) @(posedge clk);
        // one assignment per signal and time step, so gaps clear valid first
        for (int beat = 0; beat < 2 && ep == epoch; beat++) begin
          while ($urandom_range(
              0, 3
          ) == 0) begin
            df_rsp_valid <= 1'b0;
            @(posedge clk);
          end
          if (ep != epoch) break;
          df_rsp_valid <= 1'b1;
          df_rsp_last <= (beat == 1);
          df_rsp_err <= (beat == err_beat);
          df_rsp_data <= (beat == err_beat) ? {16{32'hDEAD_BEEF}} : mem_read(addr + 48'(64 * beat));
          @(posedge clk);
        end
        df_rsp_valid <= 1'b0;
        df_rsp_last  <= 1'b0;
        df_rsp_err   <= 1'b0;
        if (ep == epoch) begin
          df_outstanding--;
          fetch_done_q.push_back(cycle);
          jobs_open++;
        end
      end
    end
  end

  // RECORD WRITE RESPONDER
  logic [47:0] cw_addr_q[$];
  logic [511:0] cw_data_q[$];
  int cw_issue_q[$];
  int cw_outstanding = 0;
  int cw_valid_since = -1;  // first cycle of the pending request

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cw_req_ready <= 1'b0;
    end else begin
      cw_req_ready <= cw_req_valid && !cw_req_ready && ($urandom_range(0, 2) != 0);
      if (cw_req_valid && cw_valid_since < 0) cw_valid_since = cycle;
      if (cw_req_valid && cw_req_ready) begin
        cw_addr_q.push_back(cw_req_addr);
        cw_data_q.push_back(cw_req_data);
        cw_issue_q.push_back(cw_valid_since);
        cw_valid_since = -1;
        cw_outstanding++;
      end
    end
  end

  // Records in the order they reached memory, with the write outcome.
  logic [47:0] rec_addr[$];
  logic [511:0] rec_data[$];
  bit rec_err[$];
  int rec_issue[$];

  initial begin : cw_responder
    forever begin
      @(posedge clk);
      if (cw_addr_q.size() != 0 && rst_n) begin
        automatic logic [47:0] addr = cw_addr_q.pop_front();
        automatic logic [511:0] data = cw_data_q.pop_front();
        automatic int issue = cw_issue_q.pop_front();
        automatic bit err = write_err_next;
        automatic int ep = epoch;
        write_err_next = 0;
        repeat (rsp_slow ? $urandom_range(150, 250) : $urandom_range(0, 6)) @(posedge clk);
        if (ep != epoch) continue;
        if (!err) mem[addr] = data;
        written_ok++;
        rec_addr.push_back(addr);
        rec_data.push_back(data);
        rec_err.push_back(err);
        rec_issue.push_back(issue);
        jobs_open--;
        cw_rsp_valid <= 1'b1;
        cw_rsp_err   <= err;
        @(posedge clk);
        cw_rsp_valid <= 1'b0;
        cw_rsp_err   <= 1'b0;
        cw_outstanding--;
      end
    end
  end

  // SEQUENCER STUB
  // A job runs a random time and ends with the status chosen for it. Under
  // eng_halt it ends at once with ABORTED.
  typedef struct {
    logic [7:0]  status;
    logic [15:0] flags;
    logic [31:0] retries;
    logic [31:0] corrected;
    logic [31:0] fail_tile;
    logic [63:0] cycles;
    logic [15:0] tag;
    logic [31:0] index;
  } end_t;

  logic [1023:0] seq_desc_q[$];  // jobs the sequencer received
  logic [31:0] seq_index_q[$];
  logic [255:0] seq_p_q[$];
  logic [256:0] seq_mu_q[$];
  logic [8:0] seq_k_q[$];
  end_t seq_end_q[$];  // ends it reported, in order
  bit seq_busy = 0;
  int seq_run_min = 10;
  int seq_run_max = 60;

  initial begin : seq_stub
    forever begin
      @(posedge clk);
      if (!rst_n || eng_clear) begin
        seq_busy = 0;
        job_ready <= 1'b0;
      end else if (job_valid && !eng_halt && !seq_busy) begin
        automatic int   start;
        automatic int   run;
        automatic int   ep = epoch;
        automatic end_t e;
        repeat ($urandom_range(0, 3)) @(posedge clk);
        if (ep != epoch) continue;
        job_ready <= 1'b1;
        @(posedge clk);
        job_ready <= 1'b0;
        start = cycle;
        seq_busy = 1;
        e.tag = job_desc[CPN_D_TAG_LSB+:16];
        e.index = job_index;
        seq_desc_q.push_back(job_desc);
        seq_index_q.push_back(job_index);
        seq_p_q.push_back(job_p);
        seq_mu_q.push_back(job_mu);
        seq_k_q.push_back(job_k);
        run = $urandom_range(seq_run_min, seq_run_max);
        for (int i = 0; i < run && !eng_halt; i++) @(posedge clk);
        if (ep != epoch) continue;
        case ($urandom_range(
            0, 5
        ))
          0: e.status = CPN_ST_RETRY_LIMIT;
          1: e.status = CPN_ST_BAD_INPUT;
          default: e.status = CPN_ST_OK;
        endcase
        if (eng_halt) e.status = CPN_ST_ABORTED;
        e.flags = (e.status == CPN_ST_OK) ? 16'd0 : 16'($urandom);
        e.retries = $urandom_range(0, 9);
        e.corrected = $urandom;
        e.fail_tile = $urandom;
        end_valid <= 1'b1;
        end_status <= e.status;
        end_flags <= e.flags;
        end_retries <= e.retries;
        end_corrected <= e.corrected;
        end_fail_tile <= e.fail_tile;
        do @(posedge clk); while (!end_ready);
        e.cycles = 64'(cycle - start);
        end_valid <= 1'b0;
        if (!eng_halt) seq_end_q.push_back(e);
        seq_busy = 0;
      end
    end
  end

  always @(negedge clk) begin
    eng_idle = !seq_busy && df_outstanding == 0 && cw_outstanding == 0 &&
        df_addr_q.size() == 0 && cw_addr_q.size() == 0;
  end

  // AXI4-LITE DRIVER
  // The main sequence and the record consumer share the port through a lock.
  bit bus_busy = 0;

  task automatic bus_lock();
    while (bus_busy) @(posedge clk);
    bus_busy = 1;
  endtask

  task automatic axi_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
    int order = $urandom_range(0, 2);
    int gap = $urandom_range(0, 3);
    bus_lock();
    fork
      begin
        if (order == 1) repeat (gap + 1) @(posedge clk);
        s_awvalid <= 1'b1;
        s_awaddr  <= addr;
        do @(posedge clk); while (!s_awready);
        s_awvalid <= 1'b0;
      end
      begin
        if (order == 0) repeat (gap + 1) @(posedge clk);
        s_wvalid <= 1'b1;
        s_wdata  <= data;
        s_wstrb  <= strb;
        do @(posedge clk); while (!s_wready);
        s_wvalid <= 1'b0;
      end
    join
    repeat ($urandom_range(0, 2)) @(posedge clk);
    s_bready <= 1'b1;
    do @(posedge clk); while (!s_bvalid);
    s_bready <= 1'b0;
    bus_busy = 0;
    if (s_bresp != CPN_RESP_OKAY) fail($sformatf("BRESP %0d at %03h", s_bresp, addr));
  endtask

  task automatic axi_read(input logic [11:0] addr, output logic [31:0] data);
    bus_lock();
    s_arvalid <= 1'b1;
    s_araddr  <= addr;
    do @(posedge clk); while (!s_arready);
    s_arvalid <= 1'b0;
    repeat ($urandom_range(0, 2)) @(posedge clk);
    s_rready <= 1'b1;
    do @(posedge clk); while (!s_rvalid);
    s_rready <= 1'b0;
    bus_busy = 0;
    data = s_rdata;
    if (s_rresp != CPN_RESP_OKAY) fail($sformatf("RRESP %0d at %03h", s_rresp, addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input string what = "");
    logic [31:0] data;
    axi_read(addr, data);
    if (data !== value)
      fail($sformatf("read %03h %s: got %08h, expected %08h", addr, what, data, value));
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  // PORT CHECKS DURING RESETS
  always @(posedge clk) begin
    if (eng_clear && (s_awready || s_wready || s_arready)) fail("port ready in the clear cycle");
  end

  always @(posedge clk) begin
    if (!rst_n && (s_awready || s_wready || s_arready)) fail("port ready in reset");
  end

  int ctx_writes = 0;
  always @(posedge clk) begin
    if (ctx_written && rst_n) ctx_writes++;
  end

  int abort_pulses = 0;
  int clear_pulses = 0;
  always @(posedge clk) begin
    if (ctrl_abort && rst_n) abort_pulses++;
    if (eng_clear && rst_n) begin
      clear_pulses++;
      written_ok = 0;
      jobs_open  = 0;
      busy_total = 0;
      fetch_done_q.delete();
    end
    if (jobs_open > 0 && !eng_clear) busy_total++;
  end

  // DESCRIPTOR BUILDER
  typedef struct {
    bit dir;
    bit coset;
    bit order;
    logic [1:0] ctx;
    logic [4:0] log_n;
    logic [15:0] tag;
    logic [31:0] batch;
    logic [63:0] addr[5];
    logic [255:0] ninv;
  } desc_t;

  function automatic logic [1023:0] pack_desc(input desc_t d);
    logic [1023:0] v = '0;
    v[CPN_D_DIR] = d.dir;
    v[CPN_D_COSET] = d.coset;
    v[CPN_D_ORDER] = d.order;
    v[CPN_D_CTX_LSB+:2] = d.ctx;
    v[CPN_D_LOGN_LSB+:5] = d.log_n;
    v[CPN_D_TAG_LSB+:16] = d.tag;
    v[CPN_D_BATCH_LSB+:32] = d.batch;
    v[CPN_D_SRC_LSB+:64] = d.addr[0];
    v[CPN_D_SCR_LSB+:64] = d.addr[1];
    v[CPN_D_DST_LSB+:64] = d.addr[2];
    v[CPN_D_TWD_LSB+:64] = d.addr[3];
    v[CPN_D_CST_LSB+:64] = d.addr[4];
    v[CPN_D_NINV_LSB+:256] = d.ninv;
    v[1023:768] = {8{32'hA5A5_0000 | 32'(d.tag)}};
    return v;
  endfunction

  function automatic desc_t good_desc(input logic [15:0] tag);
    desc_t d;
    d.dir   = $urandom_range(0, 1);
    d.coset = $urandom_range(0, 1);
    d.order = $urandom_range(0, 1);
    d.ctx   = 2'($urandom_range(0, 3));
    d.log_n = 5'($urandom_range(CPN_LOG_N_MIN, CPN_LOG_TILE));
    d.tag   = tag;
    d.batch = $urandom_range(1, 4);
    for (int i = 0; i < 5; i++) d.addr[i] = {16'd0, 16'($urandom), 16'($urandom), 16'd0} & ~64'h3F;
    d.ninv = ctx_p[d.ctx] >> $urandom_range(1, 8);
    return d;
  endfunction

  // Software model of the validation rules.
  function automatic bit desc_ok(input desc_t d);
    if (d.log_n < CPN_LOG_N_MIN || d.log_n > CPN_LOG_N_MAX) return 0;
    if (d.batch == 0) return 0;
    if (d.log_n > CPN_LOG_TILE && d.batch != 1) return 0;
    if ((64'(d.batch) << d.log_n) > (64'd1 << 28)) return 0;
    if (!ctx_ok[d.ctx]) return 0;
    // the scratch is used only above 2^14 points, the coset table only by coset jobs
    for (int i = 0; i < 5; i++) begin
      bit used = (i == 1) ? (d.log_n > CPN_LOG_TILE) : (i == 4) ? d.coset : 1'b1;
      if (used && (d.addr[i][5:0] != 0 || d.addr[i][63:48] != 0)) return 0;
    end
    if (d.dir && d.ninv >= ctx_p[d.ctx]) return 0;
    return 1;
  endfunction

  // EXPECTED RECORDS
  typedef struct {
    bit from_seq;  // outcome decided by the sequencer stub
    logic [7:0] status;
    logic [15:0] flags;
    logic [15:0] tag;
    logic [31:0] index;
    logic [1023:0] desc;
    logic [1:0] ctx;
  } expect_t;

  expect_t exp_q[$];
  int exp_tail = 0;
  bit exp_phase = 1;
  int dr_tail = 0;  // software producer index
  int cr_head = 0;  // software consumer index
  int dr_log = 1;
  int cr_log = 1;
  int jobs_ok = 0;
  int jobs_failed = 0;

  int seq_seen = 0;  // jobs of seq_desc_q already checked
  logic [127:0] er_model[$];
  bit er_overflow = 0;

  task automatic push_error_model(input logic [127:0] record);
    if (er_model.size() < CPN_ERR_FIFO_DEPTH) er_model.push_back(record);
    else er_overflow = 1;
  endtask

  function automatic logic [127:0] final_record(input logic [15:0] tag, input logic [3:0] kind,
                                                input logic [31:0] index);
    logic [127:0] r = '0;
    r[CPN_E_TAG_LSB+:16] = tag;
    r[CPN_E_KIND_LSB+:4] = kind;
    r[CPN_E_INDEX_LSB+:32] = index;
    r[CPN_E_FINAL] = 1'b1;
    return r;
  endfunction

  task automatic post_desc(input desc_t d, input bit fetch_fails = 0, input bit const_fails = 0);
    expect_t e;
    logic [1023:0] image = pack_desc(d);
    mem[DBASE+48'(128*dr_tail)] = image[511:0];
    mem[DBASE+48'(128*dr_tail+64)] = image[1023:512];
    e.desc = image;
    e.ctx = d.ctx;
    e.index = dr_tail;
    e.tag = d.tag;
    if (fetch_fails) begin
      e.from_seq = 0;
      e.status = CPN_ST_FETCH_ERROR;
      e.flags = 16'd1 << CPN_EF_DESC;
      e.tag = 16'd0;
    end else if (const_fails) begin
      e.from_seq = 0;
      e.status = CPN_ST_CONST_ERROR;
      e.flags = 16'd1 << CPN_EF_CONST;
    end else if (desc_ok(d)) begin
      e.from_seq = 1;
    end else begin
      e.from_seq = 0;
      e.status = CPN_ST_BAD_DESC;
      e.flags = 16'd1 << CPN_EF_DESC;
    end
    exp_q.push_back(e);
    dr_tail = (dr_tail + 1) % (1 << dr_log);
  endtask

  // Checks every record written so far against the expectations, in order.
  int rec_seen = 0;
  task automatic check_records();
    while (rec_seen < rec_addr.size()) begin
      logic [511:0] r = rec_data[rec_seen];
      expect_t e;
      end_t s;
      logic [63:0] cycles = 0;
      logic [31:0] retries = 0, corrected = 0, fail_tile = 0;
      if (exp_q.size() == 0) begin
        fail("record with no expectation");
        rec_seen++;
        continue;
      end
      e = exp_q.pop_front();
      if (e.from_seq) begin
        if (seq_end_q.size() == 0) begin
          fail("record before its job ended");
          rec_seen++;
          continue;
        end
        s = seq_end_q.pop_front();
        e.status = s.status;
        e.flags = s.flags;
        retries = s.retries;
        corrected = s.corrected;
        fail_tile = s.fail_tile;
        cycles = s.cycles;
        if (s.index != e.index) fail($sformatf("job index %0d, expected %0d", s.index, e.index));

      end
      if (rec_addr[rec_seen] != CBASE + 48'(64 * exp_tail))
        fail($sformatf("record address %h, expected slot %0d", rec_addr[rec_seen], exp_tail));
      if (r[CPN_C_TAG_LSB+:16] != e.tag)
        fail($sformatf("record tag %h, expected %h", r[15:0], e.tag));
      if (r[CPN_C_STATUS_LSB+:8] != e.status)
        fail($sformatf("record status %0d, expected %0d", r[CPN_C_STATUS_LSB+:8], e.status));
      if (r[CPN_C_PHASE] != exp_phase) fail("record phase");
      if (r[CPN_C_INDEX_LSB+:32] != e.index) fail("record index");
      if (r[CPN_C_RETRIES_LSB+:32] != retries) fail("record retries");
      if (r[CPN_C_CORRECTED_LSB+:32] != corrected) fail("record corrected count");
      // cycles run from validation, a few cycles after the last fetch beat, to
      // the record issue, a few cycles before the request is seen
      begin
        int fetched = fetch_done_q.size() ? fetch_done_q.pop_front() : 0;
        int slack = rec_issue[rec_seen] - fetched - int'(r[CPN_C_CYCLES_LSB+:64]);
        if (r[CPN_C_CYCLES_LSB+64-1:CPN_C_CYCLES_LSB+32] != 0 || slack < 0 || slack > 12)
          fail($sformatf(
               "record cycles %0d, fetch at %0d, issue at %0d",
               r[CPN_C_CYCLES_LSB+:64],
               fetched,
               rec_issue[rec_seen]
               ));
      end
      if (r[CPN_C_FLAGS_LSB+:16] != e.flags) fail("record flags");
      if (r[CPN_C_FAIL_TILE_LSB+:32] != fail_tile) fail("record fail tile");
      if (r[511:256] != 0 || r[223:208] != 0 || r[31:25] != 0) fail("record reserved bits");
      if (e.status == CPN_ST_OK) jobs_ok++;
      else jobs_failed++;
      if (!e.from_seq)
        push_error_model(
            final_record(
            e.tag, (e.status == CPN_ST_CONST_ERROR) ? 4'(CPN_EF_CONST) : 4'(CPN_EF_DESC), e.index));
      if (rec_err[rec_seen]) push_error_model(final_record(e.tag, 4'(CPN_EF_BRESP), e.index));
      exp_tail = (exp_tail + 1) % (1 << cr_log);
      if (exp_tail == 0) exp_phase = ~exp_phase;
      rec_seen++;
    end
  endtask

  // Checks what the sequencer received for every valid job.
  task automatic check_jobs();
    while (seq_seen < seq_desc_q.size()) begin
      logic [1023:0] d = seq_desc_q[seq_seen];
      int c = d[CPN_D_CTX_LSB+:2];
      if (seq_p_q[seq_seen] != ctx_p[c]) fail("job p");
      if (seq_mu_q[seq_seen] != ctx_mu[c]) fail("job mu");
      if (seq_k_q[seq_seen] != 9'(bit_length(ctx_p[c]))) fail("job k");
      seq_seen++;
    end
  endtask

  // Runs until every posted descriptor has its record.
  task automatic drain_ring(input int limit = 20000);
    int t = 0;
    while (exp_q.size() != 0 && t < limit) begin
      wait_cycles(20);
      t += 20;
      check_jobs();
      check_records();
    end
    if (exp_q.size() != 0) begin
      $display(
          "tb_reg: fetch state %0d, record state %0d, job_valid %0b, seq_busy %0b, head %0d, tail %0d",
          dut.u_fetch.state_q, dut.u_cpl.state_q, job_valid, seq_busy, dut.u_fetch.ring_head,
          dut.dring_tail_q);
      fail($sformatf("%0d records missing", exp_q.size()));
    end
    wait_cycles(4);
  endtask

  task automatic ring_doorbell();
    axi_write(CPN_R_DRING_TAIL, dr_tail);
  endtask

  task automatic write_ctx(input int c, input logic [255:0] p, input logic [256:0] mu);
    logic [11:0] base = CPN_R_CTX_BASE + 12'(c) * CPN_R_CTX_STRIDE;
    for (int w = 0; w < 8; w++) axi_write(base + CPN_R_CTX_P + 12'(4 * w), p[32*w+:32]);
    for (int w = 0; w < 9; w++) axi_write(base + CPN_R_CTX_MU + 12'(4 * w), 32'(mu >> (32 * w)));
    ctx_p[c]  = p;
    ctx_mu[c] = mu;
    ctx_ok[c] = 0;
  endtask

  function automatic logic [255:0] random_odd(input int bits);
    logic [255:0] v = '0;
    for (int w = 0; w < 8; w++) v[32*w+:32] = $urandom;
    if (bits < 256) v = v & ((256'd1 << bits) - 1);
    v[bits-1] = 1'b1;
    v[0] = 1'b1;
    return v;
  endfunction

  task automatic check_counters();
    logic [31:0] lo, hi;
    expect_reg(CPN_R_JOBS_OK, jobs_ok, "JOBS_OK");
    expect_reg(CPN_R_JOBS_FAILED, jobs_failed, "JOBS_FAILED");
    axi_read(CPN_R_BUSY_CYCLES_LO, lo);
    axi_read(CPN_R_BUSY_CYCLES_HI, hi);
    if ({hi, lo} > 64'(busy_total + 12 * (jobs_ok + jobs_failed) + 12) ||
        {hi, lo} + 64'(12 * (jobs_ok + jobs_failed) + 12) < 64'(busy_total))
      fail($sformatf("BUSY_CYCLES %0d, expected about %0d", {hi, lo}, busy_total));
  endtask

  task automatic check_error_fifo();
    logic [31:0] level;
    axi_read(CPN_R_ERR_LEVEL, level);
    if (level != er_model.size())
      fail($sformatf("ERR_LEVEL %0d, expected %0d", level, er_model.size()));
    while (er_model.size() != 0) begin
      logic [127:0] r = er_model.pop_front();
      expect_reg(CPN_R_ERR_W0, r[31:0], "ERR_W0");
      expect_reg(CPN_R_ERR_W1, r[63:32], "ERR_W1");
      expect_reg(CPN_R_ERR_W2, r[95:64], "ERR_W2");
      expect_reg(CPN_R_ERR_W3, r[127:96], "ERR_W3");
      axi_write(CPN_R_ERR_POP, 32'd1);
    end
    expect_reg(CPN_R_ERR_LEVEL, 0, "ERR_LEVEL after pops");
    expect_reg(CPN_R_ERR_W0, 0, "ERR_W0 when empty");
  endtask

  // TEST SECTIONS
  task automatic test_reset_values();
    logic [31:0] ctx_base;
    expect_reg(CPN_R_ID, CPN_ID_VALUE, "ID");
    expect_reg(CPN_R_CTRL, 0, "CTRL");
    expect_reg(CPN_R_STATUS, 32'd1 << CPN_STAT_FETCH_STOPPED, "STATUS");
    expect_reg(CPN_R_RETRY_LIMIT, 32'(CPN_RETRY_LIMIT_RESET), "RETRY_LIMIT");
    expect_reg(CPN_R_IRQ_STATUS, 0, "IRQ_STATUS");
    expect_reg(CPN_R_IRQ_ENABLE, 0, "IRQ_ENABLE");
    expect_reg(CPN_R_DRING_BASE_LO, 0, "DRING_BASE_LO");
    expect_reg(CPN_R_DRING_BASE_HI, 0, "DRING_BASE_HI");
    expect_reg(CPN_R_DRING_LOG_SIZE, 1, "DRING_LOG_SIZE");
    expect_reg(CPN_R_DRING_TAIL, 0, "DRING_TAIL");
    expect_reg(CPN_R_DRING_HEAD, 0, "DRING_HEAD");
    expect_reg(CPN_R_CRING_BASE_LO, 0, "CRING_BASE_LO");
    expect_reg(CPN_R_CRING_BASE_HI, 0, "CRING_BASE_HI");
    expect_reg(CPN_R_CRING_LOG_SIZE, 1, "CRING_LOG_SIZE");
    expect_reg(CPN_R_CRING_HEAD, 0, "CRING_HEAD");
    expect_reg(CPN_R_CRING_TAIL, 0, "CRING_TAIL");
    expect_reg(CPN_R_JOBS_OK, 0, "JOBS_OK");
    expect_reg(CPN_R_JOBS_FAILED, 0, "JOBS_FAILED");
    expect_reg(CPN_R_ECC_CORRECTED, 0, "ECC_CORRECTED");
    expect_reg(CPN_R_TILE_RETRIES, 0, "TILE_RETRIES");
    expect_reg(CPN_R_BUSY_CYCLES_LO, 0, "BUSY_CYCLES_LO");
    expect_reg(CPN_R_BUSY_CYCLES_HI, 0, "BUSY_CYCLES_HI");
    expect_reg(CPN_R_ERR_LEVEL, 0, "ERR_LEVEL");
    expect_reg(CPN_R_ERR_W0, 0, "ERR_W0");
    expect_reg(CPN_R_ERR_W1, 0, "ERR_W1");
    expect_reg(CPN_R_ERR_W2, 0, "ERR_W2");
    expect_reg(CPN_R_ERR_W3, 0, "ERR_W3");
    expect_reg(CPN_R_ERR_POP, 0, "ERR_POP");
    for (int c = 0; c < 4; c++) begin
      ctx_base = CPN_R_CTX_BASE + c * CPN_R_CTX_STRIDE;
      for (int w = 0; w < 32; w++) expect_reg(12'(ctx_base + 4 * w), 0, "context");
    end
    if (irq_done || irq_error || eng_halt || eng_clear || ctrl_abort || job_valid || df_req_valid ||
        cw_req_valid)
      fail("outputs after reset");
    if (retry_limit != CPN_RETRY_LIMIT_RESET) fail("retry_limit port after reset");
  endtask

  // Reads and writes of every register, with strobes and unmapped offsets.
  task automatic test_access();
    logic [31:0] v;
    logic [11:0] masked[5] = '{
        CPN_R_IRQ_ENABLE,
        CPN_R_DRING_BASE_LO,
        CPN_R_DRING_BASE_HI,
        CPN_R_CRING_BASE_LO,
        CPN_R_CRING_BASE_HI
    };
    logic [31:0] masks[5] = '{32'h3, 32'hFFFF_FFC0, 32'hFFFF, 32'hFFFF_FFC0, 32'hFFFF};
    string masked_names[5] = '{
        "IRQ_ENABLE",
        "DRING_BASE_LO",
        "DRING_BASE_HI",
        "CRING_BASE_LO",
        "CRING_BASE_HI"
    };
    logic [11:0] unmapped[] = '{
        12'h018,
        12'h01C,
        12'h034,
        12'h054,
        12'h078,
        12'h098,
        12'h0FC,
        12'h14C,
        12'h17C,
        12'h300,
        12'h7F0,
        12'hFFC
    };
    logic [11:0] read_only[] = '{
        CPN_R_ID,
        CPN_R_STATUS,
        CPN_R_DRING_HEAD,
        CPN_R_CRING_TAIL,
        CPN_R_JOBS_OK,
        CPN_R_JOBS_FAILED,
        CPN_R_ECC_CORRECTED,
        CPN_R_TILE_RETRIES,
        CPN_R_BUSY_CYCLES_LO,
        CPN_R_BUSY_CYCLES_HI,
        CPN_R_ERR_LEVEL,
        CPN_R_ERR_W0,
        CPN_R_ERR_W3
    };
    foreach (unmapped[i]) begin
      axi_write(unmapped[i], $urandom);
      expect_reg(unmapped[i], 0, "unmapped");
    end
    foreach (read_only[i]) axi_write(read_only[i], 32'hFFFF_FFFF);
    expect_reg(CPN_R_ID, CPN_ID_VALUE, "ID after write");
    expect_reg(CPN_R_DRING_HEAD, 0, "DRING_HEAD after write");
    expect_reg(CPN_R_JOBS_OK, 0, "JOBS_OK after write");

    for (int i = 0; i < 4; i++) begin
      v = $urandom;
      axi_write(CPN_R_RETRY_LIMIT, v);
      expect_reg(CPN_R_RETRY_LIMIT, v & 32'hF, "RETRY_LIMIT");
      if (retry_limit != v[3:0]) fail("retry_limit port");
      foreach (masked[k]) begin
        v = $urandom;
        axi_write(masked[k], v);
        expect_reg(masked[k], v & masks[k], masked_names[k]);
      end
    end

    // byte strobes
    axi_write(CPN_R_DRING_BASE_LO, 32'h1122_3344);
    axi_write(CPN_R_DRING_BASE_LO, 32'hAABB_CCDD, 4'b0100);
    expect_reg(CPN_R_DRING_BASE_LO, 32'h11BB_3340, "strobed BASE_LO");
    axi_write(CPN_R_DRING_BASE_LO, 32'hFFFF_FFFF, 4'b0000);
    expect_reg(CPN_R_DRING_BASE_LO, 32'h11BB_3340, "BASE_LO after empty strobe");

    // ring sizes clamp to 1..16, pointers wrap with the size
    axi_write(CPN_R_DRING_LOG_SIZE, 0);
    expect_reg(CPN_R_DRING_LOG_SIZE, 1, "log size 0");
    axi_write(CPN_R_DRING_LOG_SIZE, 31);
    expect_reg(CPN_R_DRING_LOG_SIZE, 16, "log size 31");
    axi_write(CPN_R_CRING_LOG_SIZE, 7);
    expect_reg(CPN_R_CRING_LOG_SIZE, 7, "log size 7");
    axi_write(CPN_R_CRING_HEAD, 32'h0000_01FF);
    expect_reg(CPN_R_CRING_HEAD, 32'h7F, "CRING_HEAD masked");
    axi_write(CPN_R_CRING_HEAD, 0);
    axi_write(CPN_R_DRING_LOG_SIZE, 3);
    axi_write(CPN_R_DRING_TAIL, 32'hFFFF_FFFB);
    expect_reg(CPN_R_DRING_TAIL, 3, "DRING_TAIL masked");
    axi_write(CPN_R_DRING_TAIL, 0);

    // CTRL pulses read 0, ENABLE is kept
    axi_write(CPN_R_CTRL, 32'h0000_0003);
    expect_reg(CPN_R_CTRL, 1, "CTRL after ENABLE and ABORT");
    axi_write(CPN_R_CTRL, 0);
    expect_reg(CPN_R_CTRL, 0, "CTRL cleared");
    if (abort_pulses != 0) fail("abort pulse while idle");

    // IRQ status is write-1-to-clear and starts clear
    axi_write(CPN_R_IRQ_STATUS, 32'hFFFF_FFFF);
    expect_reg(CPN_R_IRQ_STATUS, 0, "IRQ_STATUS");
  endtask

  task automatic test_contexts();
    logic [31:0] v;
    for (int c = 0; c < 4; c++) begin
      logic [255:0] p = random_odd($urandom_range(3, 256));
      logic [256:0] mu = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, 1'b1
      };
      logic [11:0] base = CPN_R_CTX_BASE + 12'(c) * CPN_R_CTX_STRIDE;
      int writes_before = ctx_writes;
      write_ctx(c, p, mu);
      if (ctx_writes != writes_before + 17) fail("ctx_written pulses for 8 P and 9 MU words");
      for (int w = 0; w < 8; w++) expect_reg(base + 12'(4 * w), p[32*w+:32], "P word");
      for (int w = 0; w < 9; w++)
      expect_reg(base + CPN_R_CTX_MU + 12'(4 * w), 32'(mu >> (32 * w)), "MU word");
      expect_reg(base + CPN_R_CTX_K, bit_length(p), "K");
      expect_reg(base + CPN_R_CTX_VALID, 0, "VALID after writes");
      axi_write(base + CPN_R_CTX_K, 32'h1FF);
      expect_reg(base + CPN_R_CTX_K, bit_length(p), "K after write");
      axi_write(base + CPN_R_CTX_VALID, 32'hFFFF_FFFF);
      expect_reg(base + CPN_R_CTX_VALID, 1, "VALID set");
      if (ctx_writes != writes_before + 17) fail("ctx_written on a K or VALID write");
      ctx_ok[c] = 1;
    end

    // a write of P or MU clears VALID, strobes apply to P
    begin
      logic [11:0] base = CPN_R_CTX_BASE + 12'd2 * CPN_R_CTX_STRIDE;
      v = ctx_p[2][63:32];
      axi_write(base + 12'd4, 32'h0000_AB00, 4'b0010);
      v[15:8] = 8'hAB;
      ctx_p[2][63:32] = v;
      expect_reg(base + 12'd4, v, "strobed P word");
      expect_reg(base + CPN_R_CTX_VALID, 0, "VALID after P write");
      expect_reg(base + CPN_R_CTX_K, bit_length(ctx_p[2]), "K after P write");
      axi_write(base + CPN_R_CTX_VALID, 1);
      axi_write(base + CPN_R_CTX_MU + 12'd32, 32'h3);
      ctx_mu[2][256] = 1'b1;
      expect_reg(base + CPN_R_CTX_MU + 12'd32, 1, "MU top word");
      expect_reg(base + CPN_R_CTX_VALID, 0, "VALID after MU write");
      axi_write(base + CPN_R_CTX_VALID, 1);
    end

    // small p, K of a single word
    begin
      logic [255:0] p = 256'd5;
      write_ctx(3, p, 257'd3);
      expect_reg(CPN_R_CTX_BASE + 12'd3 * CPN_R_CTX_STRIDE + CPN_R_CTX_K, 3, "K of 5");
      axi_write(CPN_R_CTX_BASE + 12'd3 * CPN_R_CTX_STRIDE + CPN_R_CTX_VALID, 1);
      ctx_ok[3] = 1;
    end
  endtask

  task automatic setup_rings(input int dlog, input int clog);
    axi_write(CPN_R_DRING_BASE_LO, DBASE[31:0]);
    axi_write(CPN_R_DRING_BASE_HI, 32'(DBASE[47:32]));
    axi_write(CPN_R_DRING_LOG_SIZE, dlog);
    axi_write(CPN_R_CRING_BASE_LO, CBASE[31:0]);
    axi_write(CPN_R_CRING_BASE_HI, 32'(CBASE[47:32]));
    axi_write(CPN_R_CRING_LOG_SIZE, clog);
    dr_log = dlog;
    cr_log = clog;
  endtask

  // Consumes records as software would, keeping the completion ring open.
  bit consumer_on = 0;
  initial begin : consumer
    forever begin
      wait_cycles(50);
      if (consumer_on && rst_n && written_ok % (1 << cr_log) != cr_head) begin
        cr_head = written_ok % (1 << cr_log);
        axi_write(CPN_R_CRING_HEAD, cr_head);
      end
    end
  end

  task automatic sync_consumer();
    cr_head = written_ok % (1 << cr_log);
    axi_write(CPN_R_CRING_HEAD, cr_head);
  endtask

  task automatic test_jobs(input int count);
    for (int i = 0; i < count; i++) begin
      desc_t d = good_desc(16'(1000 + i));
      post_desc(d);
      if ($urandom_range(0, 2) == 0) ring_doorbell();
      // keep the descriptor ring from filling
      if (i % ((1 << dr_log) - 1) == (1 << dr_log) - 2) begin
        ring_doorbell();
        drain_ring();
      end
    end
    ring_doorbell();
    drain_ring();
  endtask

  task automatic test_bad_descriptors();
    desc_t d;
    int n = 0;
    for (int kind = 0; kind < 16; kind++) begin
      d = good_desc(16'(2000 + kind));
      case (kind)
        0: d.log_n = 4;
        1: begin
          d.log_n = 15;
          d.batch = 2;
        end
        2: begin
          d.log_n = 28;
          d.batch = 2;
        end
        3: d.batch = 0;
        4: begin
          d.log_n = 14;
          d.batch = 32'h4001;
        end
        5: begin
          d.log_n = 14;
          d.batch = 32'h4000;
        end
        6: begin
          d.log_n = 5;
          d.batch = 32'h80_0001;
        end
        7: d.addr[$urandom_range(0, 4)][5] = 1'b1;
        8: d.addr[$urandom_range(0, 4)][48+$urandom_range(0, 15)] = 1'b1;
        9: begin
          d.dir  = 1;
          d.ninv = ctx_p[d.ctx];
        end
        10: begin
          d.dir  = 1;
          d.ninv = ctx_p[d.ctx] + 256'd1;
        end
        11: begin
          d.dir  = 0;
          d.ninv = ~256'd0;
        end
        12: d.addr[0][0] = 1'b1;
        13: d.batch = 32'hFFFF_FFFF;
        14: d.log_n = 31;
        15: begin
          d.dir   = 1;
          d.ninv  = ctx_p[d.ctx] - 256'd1;
          d.log_n = 5;
          d.batch = 32'h80_0000;
        end
        default: ;
      endcase
      post_desc(d);
      n++;
      if (n == (1 << dr_log) - 1) begin
        ring_doorbell();
        drain_ring();
        n = 0;
      end
    end
    ring_doorbell();
    drain_ring();

    // an invalid context
    axi_write(CPN_R_CTX_BASE + CPN_R_CTX_STRIDE + CPN_R_CTX_VALID, 0);
    ctx_ok[1] = 0;
    d = good_desc(16'd2100);
    d.ctx = 1;
    post_desc(d);
    ring_doorbell();
    drain_ring();
    axi_write(CPN_R_CTX_BASE + CPN_R_CTX_STRIDE + CPN_R_CTX_VALID, 1);
    ctx_ok[1] = 1;

    // fetch errors on either beat
    for (int beat = 0; beat < 2; beat++) begin
      fetch_err_beat = beat;
      d = good_desc(16'(2200 + beat));
      post_desc(d, 1);
      ring_doorbell();
      drain_ring();
    end
  endtask

  task automatic test_irq();
    logic [31:0] v;
    axi_write(CPN_R_IRQ_STATUS, 3);
    axi_write(CPN_R_IRQ_ENABLE, 0);
    begin
      desc_t d = good_desc(16'd3000);
      d.log_n = 2;
      post_desc(d);
      ring_doorbell();
      drain_ring();
    end
    expect_reg(CPN_R_IRQ_STATUS, 3, "IRQ_STATUS after a bad descriptor");
    wait_cycles(2);
    if (irq_done || irq_error) fail("interrupt while disabled");
    axi_write(CPN_R_IRQ_ENABLE, 1);
    wait_cycles(2);
    if (!irq_done || irq_error) fail("irq_done alone enabled");
    axi_write(CPN_R_IRQ_ENABLE, 3);
    wait_cycles(2);
    if (!irq_done || !irq_error) fail("both interrupts enabled");
    axi_write(CPN_R_IRQ_STATUS, 1);
    expect_reg(CPN_R_IRQ_STATUS, 2, "IRQ_STATUS after clearing DONE");
    wait_cycles(2);
    if (irq_done || !irq_error) fail("irq_done after clear");
    axi_write(CPN_R_IRQ_STATUS, 2);
    wait_cycles(2);
    if (irq_done || irq_error) fail("interrupts after clear");
    check_error_fifo();
  endtask

  task automatic test_error_fifo();
    logic [31:0] v;
    // records from cpn_rb, past the depth
    for (int i = 0; i < CPN_ERR_FIFO_DEPTH + 4; i++) begin
      logic [127:0] r = {$urandom, $urandom, $urandom, $urandom};
      int gap = $urandom_range(0, 2);
      er_valid  <= 1'b1;
      er_record <= r;
      @(posedge clk);
      if (gap != 0) er_valid <= 1'b0;
      push_error_model(r);
      wait_cycles(gap);
    end
    er_valid <= 1'b0;
    axi_read(CPN_R_STATUS, v);
    if (!v[CPN_STAT_ERR_PENDING] || !v[CPN_STAT_ERR_OVERFLOW]) fail("STATUS after overflow");
    check_error_fifo();
    axi_read(CPN_R_STATUS, v);
    if (!v[CPN_STAT_ERR_OVERFLOW]) fail("overflow not sticky");
    axi_write(CPN_R_ERR_POP, 1);
    expect_reg(CPN_R_ERR_LEVEL, 0, "pop of an empty FIFO");
    axi_write(CPN_R_IRQ_STATUS, 3);
  endtask

  task automatic test_counters();
    int corrected = $urandom_range(10, 40);
    int retries = $urandom_range(10, 40);
    fork
      begin
        for (int i = 0; i < corrected; i++) begin
          int gap = $urandom_range(0, 2);
          cnt_corrected <= 1'b1;
          @(posedge clk);
          if (gap != 0) cnt_corrected <= 1'b0;
          wait_cycles(gap);
        end
        cnt_corrected <= 1'b0;
      end
      begin
        for (int i = 0; i < retries; i++) begin
          int gap = $urandom_range(0, 3);
          cnt_retry <= 1'b1;
          @(posedge clk);
          if (gap != 0) cnt_retry <= 1'b0;
          wait_cycles(gap);
        end
        cnt_retry <= 1'b0;
      end
    join
    @(posedge clk);
    expect_reg(CPN_R_ECC_CORRECTED, corrected, "ECC_CORRECTED");
    expect_reg(CPN_R_TILE_RETRIES, retries, "TILE_RETRIES");
  endtask

  // A flipped context bit behind the register port fails the job's snapshot check.
  task automatic test_const_error();
    desc_t d = good_desc(16'd4500);
    logic [31:0] word = ctx_p[0][31:0];
    d.ctx = 0;
    d.dir = 0;
    dut.u_ctx.p_q[0] = word ^ 32'h0000_0100;
    post_desc(d, 0, 1);
    ring_doorbell();
    drain_ring();
    axi_write(CPN_R_CTX_BASE + CPN_R_CTX_P, word);
    axi_write(CPN_R_CTX_BASE + CPN_R_CTX_VALID, 1);
    post_desc(good_desc(16'd4501));
    ring_doorbell();
    drain_ring();
    check_error_fifo();
    axi_write(CPN_R_IRQ_STATUS, 3);
  endtask

  task automatic test_record_write_error();
    desc_t d = good_desc(16'd4000);
    write_err_next = 1;
    post_desc(d);
    d = good_desc(16'd4001);
    post_desc(d);
    ring_doorbell();
    drain_ring();
    expect_reg(CPN_R_CRING_TAIL, exp_tail, "CRING_TAIL after a failed record write");
    if (rec_err.size() < 1 || rec_addr[rec_addr.size()-1] == rec_addr[rec_addr.size()-2])
      fail("record after a failed write reused its slot");
    check_error_fifo();
    axi_write(CPN_R_IRQ_STATUS, 3);
  endtask

  task automatic test_cring_full();
    logic [31:0] v;
    int slots = (1 << cr_log) - 1;
    consumer_on = 0;
    wait_cycles(100);
    sync_consumer();
    for (int i = 0; i < slots; i++) post_desc(good_desc(16'(5000 + i)));
    ring_doorbell();
    drain_ring();
    post_desc(good_desc(16'd5100));
    ring_doorbell();
    wait_cycles(1000);
    axi_read(CPN_R_STATUS, v);
    if (!v[CPN_STAT_CRING_FULL]) fail("CRING_FULL not set");
    check_jobs();
    check_records();
    if (exp_q.size() != 1)
      fail($sformatf("%0d records pending while full, expected 1", exp_q.size()));
    consumer_on = 1;
    drain_ring();
    axi_read(CPN_R_STATUS, v);
    wait_cycles(200);
    axi_read(CPN_R_STATUS, v);
    if (v[CPN_STAT_CRING_FULL]) fail("CRING_FULL after consumption");
  endtask

  task automatic test_abort();
    int pulses = abort_pulses;
    seq_run_min = 300;
    seq_run_max = 400;
    post_desc(good_desc(16'd6000));
    ring_doorbell();
    wait (seq_busy);
    wait_cycles(20);
    axi_write(CPN_R_CTRL, 32'h3);
    wait_cycles(2);
    if (abort_pulses != pulses + 1) fail("abort pulse count");
    seq_run_min = 10;
    seq_run_max = 60;
    drain_ring();
  endtask

  // Soft reset while descriptors, a job and record writes are in flight.
  task automatic test_soft_reset();
    logic [31:0] v;
    logic [31:0] level;
    int records;
    int clears = clear_pulses;
    int resets_seen;
    bit saw_resetting = 0;
    logic [31:0] cfg_before[8];
    logic [11:0] kept[8] = '{
        CPN_R_DRING_BASE_LO,
        CPN_R_DRING_BASE_HI,
        CPN_R_DRING_LOG_SIZE,
        CPN_R_CRING_BASE_LO,
        CPN_R_CRING_LOG_SIZE,
        CPN_R_RETRY_LIMIT,
        CPN_R_IRQ_ENABLE,
        CPN_R_CTRL
    };
    axi_write(CPN_R_RETRY_LIMIT, 7);
    foreach (kept[i]) axi_read(kept[i], cfg_before[i]);
    consumer_on = 0;
    wait_cycles(100);
    sync_consumer();
    rsp_slow = 1;
    for (int i = 0; i < 3; i++) post_desc(good_desc(16'(7000 + i)));
    ring_doorbell();
    fork
      begin
        @(posedge clk iff cnt_retry == 0);
        for (int i = 0; i < 5; i++) begin
          cnt_retry <= 1'b1;
          @(posedge clk);
        end
        cnt_retry <= 1'b0;
      end
      wait_cycles($urandom_range(30, 120));
    join
    wait (df_outstanding > 0 || cw_outstanding > 0);
    for (int i = 0; i < 2; i++) begin
      er_valid  <= 1'b1;
      er_record <= {$urandom, $urandom, $urandom, $urandom};
      @(posedge clk);
    end
    er_valid <= 1'b0;
    axi_write(CPN_R_CTRL, 32'h5);

    // reads and writes are answered while resetting, and only ring pointer
    // writes are dropped
    axi_read(CPN_R_STATUS, v);
    if (!v[CPN_STAT_RESETTING]) fail("RESETTING not read as 1");
    axi_read(CPN_R_ERR_LEVEL, level);
    axi_write(CPN_R_ERR_POP, 1);
    expect_reg(CPN_R_ERR_LEVEL, level - 1, "ERR_POP while resetting");
    records = rec_addr.size();
    axi_write(CPN_R_IRQ_STATUS, 3);
    axi_read(CPN_R_IRQ_STATUS, v);
    if (v != 0 && rec_addr.size() == records) fail("IRQ_STATUS not cleared while resetting");
    axi_write(CPN_R_IRQ_ENABLE, 2);
    cfg_before[6] = 2;
    axi_write(CPN_R_DRING_TAIL, 1);
    rsp_slow = 0;
    if (!eng_halt || clear_pulses != clears)
      fail("soft reset ended before the test could follow it");

    // the first cycle after the clear carries an access
    @(posedge clk iff eng_clear);
    s_arvalid <= 1'b1;
    s_araddr  <= CPN_R_DRING_HEAD;
    @(posedge clk);
    if (!s_arready) fail("read not taken in the first cycle after the clear");
    s_arvalid <= 1'b0;
    s_rready  <= 1'b1;
    do @(posedge clk); while (!s_rvalid);
    s_rready <= 1'b0;
    if (s_rdata != 0) fail("DRING_HEAD after soft reset");
    if (clear_pulses != clears + 1) fail("eng_clear pulse count");
    if (eng_halt) fail("eng_halt after the clear");

    // nothing pending survives, configuration stays
    wait_cycles(300);
    if (job_valid || df_req_valid || cw_req_valid) fail("work started after soft reset");
    foreach (kept[i]) expect_reg(kept[i], cfg_before[i], "kept configuration");
    expect_reg(CPN_R_STATUS, 0, "STATUS after soft reset");
    expect_reg(CPN_R_IRQ_STATUS, 0, "IRQ_STATUS after soft reset");
    expect_reg(CPN_R_DRING_TAIL, 0, "DRING_TAIL after soft reset");
    expect_reg(CPN_R_CRING_HEAD, 0, "CRING_HEAD after soft reset");
    expect_reg(CPN_R_CRING_TAIL, 0, "CRING_TAIL after soft reset");
    expect_reg(CPN_R_JOBS_OK, 0, "JOBS_OK after soft reset");
    expect_reg(CPN_R_JOBS_FAILED, 0, "JOBS_FAILED after soft reset");
    expect_reg(CPN_R_TILE_RETRIES, 0, "TILE_RETRIES after soft reset");
    expect_reg(CPN_R_ECC_CORRECTED, 0, "ECC_CORRECTED after soft reset");
    expect_reg(CPN_R_BUSY_CYCLES_LO, 0, "BUSY_CYCLES after soft reset");
    expect_reg(CPN_R_ERR_LEVEL, 0, "ERR_LEVEL after soft reset");
    for (int c = 0; c < 4; c++) begin
      expect_reg(CPN_R_CTX_BASE + 12'(c) * CPN_R_CTX_STRIDE, ctx_p[c][31:0], "context P kept");
      expect_reg(CPN_R_CTX_BASE + 12'(c) * CPN_R_CTX_STRIDE + CPN_R_CTX_VALID, 32'(ctx_ok[c]),
                 "VALID kept");
    end

    // software model restarts with the rings
    check_jobs();
    seq_end_q.delete();
    exp_q.delete();
    rec_seen = rec_addr.size();
    exp_tail = 0;
    exp_phase = 1;
    dr_tail = 0;
    cr_head = 0;
    jobs_ok = 0;
    jobs_failed = 0;
    busy_total = 0;
    er_model.delete();
    consumer_on = 1;
    test_jobs(4);
    check_counters();
  endtask

  // rst_n in the middle of traffic, then an access in the first cycle after it.
  // An error record upset in the FIFO is read with CORRUPT set.
  task automatic test_record_check();
    logic [127:0] r = {$urandom, $urandom, $urandom, $urandom} & ~(128'h3 << CPN_E_FINAL);
    int flip = $urandom_range(0, 127);
    logic [31:0] v;
    expect_reg(CPN_R_ERR_LEVEL, 0, "before the record check");
    er_valid  <= 1'b1;
    er_record <= r;
    @(posedge clk);
    er_valid <= 1'b0;
    @(negedge clk);
    dut.u_efifo.slot_q[dut.u_efifo.rd_ptr_q][flip] = ~dut.u_efifo.slot_q[dut.u_efifo.rd_ptr_q][flip];
    r[flip] = ~r[flip];
    r[CPN_E_CORRUPT] = 1'b1;
    for (int w = 0; w < 4; w++) begin
      axi_read(CPN_R_ERR_W0 + 12'(4 * w), v);
      if (v !== r[32*w+:32]) fail($sformatf("upset record word %0d: %08h, expected %08h", w, v, r[32*w+:32]));
    end
    axi_write(CPN_R_ERR_POP, 1);
    expect_reg(CPN_R_ERR_LEVEL, 0, "after the upset record");
    axi_write(CPN_R_IRQ_STATUS, 3);
  endtask

  // One copy of the fetch head upset with the engine idle: FATAL, the error
  // interrupt and the halt follow, and only the soft reset after ends them.
  task automatic test_ring_check();
    logic [31:0] v;
    int copy = $urandom_range(0, 2);
    @(negedge clk);
    case (copy)
      0: dut.u_fetch.g_copy[0].head_q[0] = ~dut.u_fetch.g_copy[0].head_q[0];
      1: dut.u_fetch.g_copy[1].head_q[0] = ~dut.u_fetch.g_copy[1].head_q[0];
      default: dut.u_fetch.g_copy[2].head_q[0] = ~dut.u_fetch.g_copy[2].head_q[0];
    endcase
    wait_cycles(3);
    if (!eng_halt) fail("no halt after a head copy upset");
    axi_read(CPN_R_STATUS, v);
    if (!v[CPN_STAT_FATAL] || v[CPN_STAT_BUSY]) fail($sformatf("STATUS %08h after a head copy upset", v));
    axi_read(CPN_R_IRQ_STATUS, v);
    if (!v[CPN_IRQ_ERROR]) fail("IRQ_STATUS.ERROR not set by a head copy upset");
    wait_cycles(50);
    if (!eng_halt) fail("the halt of a ring state error ended without a reset");
  endtask

  task automatic test_hard_reset();
    logic [31:0] v;
    rsp_slow = 1;
    consumer_on = 0;
    for (int i = 0; i < 3; i++) post_desc(good_desc(16'(8000 + i)));
    ring_doorbell();
    wait_cycles($urandom_range(20, 100));
    while (bus_busy) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    epoch++;
    written_ok = 0;
    seq_busy   = 0;
    job_ready <= 1'b0;
    s_awvalid <= 1'b0;
    s_wvalid <= 1'b0;
    s_arvalid <= 1'b0;
    s_bready <= 1'b0;
    s_rready <= 1'b0;
    end_valid <= 1'b0;
    df_rsp_valid <= 1'b0;
    cw_rsp_valid <= 1'b0;
    df_addr_q.delete();
    cw_addr_q.delete();
    cw_data_q.delete();
    wait_cycles(5);
    rsp_slow = 0;
    df_outstanding = 0;
    cw_outstanding = 0;
    jobs_open = 0;
    busy_total = 0;
    fetch_done_q.delete();
    @(negedge clk);
    rst_n = 1'b1;
    s_arvalid <= 1'b1;
    s_araddr  <= CPN_R_RETRY_LIMIT;
    // The readies rise at the first edge after the release, so the read
    // offered in the first cycle is taken at the second edge.
    @(posedge clk);
    @(posedge clk);
    if (!s_arready) fail("read not taken at the second edge after rst_n");
    while (!s_arready) @(posedge clk);
    s_arvalid <= 1'b0;
    s_rready  <= 1'b1;
    do @(posedge clk); while (!s_rvalid);
    s_rready <= 1'b0;
    if (s_rdata != 32'(CPN_RETRY_LIMIT_RESET)) fail("RETRY_LIMIT after rst_n");
    rec_seen = rec_addr.size();
    seq_end_q.delete();
    exp_q.delete();
    er_model.delete();
    seq_seen = seq_desc_q.size();
    test_reset_values();
  endtask

  // MAIN
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int c = 0; c < 4; c++) begin
      ctx_p[c]  = '0;
      ctx_mu[c] = '0;
      ctx_ok[c] = 0;
    end
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(2);

    test_reset_values();
    test_access();
    test_contexts();
    setup_rings(2, 2);
    axi_write(CPN_R_CTRL, 1);
    consumer_on = 1;
    test_jobs(10);
    check_counters();
    test_bad_descriptors();
    check_counters();
    check_error_fifo();
    test_irq();
    test_error_fifo();
    test_record_check();
    test_counters();
    test_record_write_error();
    test_const_error();
    test_cring_full();
    test_abort();
    check_counters();

    // larger rings, many wraps
    drain_ring();
    test_soft_reset();
    consumer_on = 0;
    wait_cycles(100);
    test_ring_check();
    axi_write(CPN_R_CTRL, 32'h5);
    wait (!eng_halt);
    wait_cycles(10);
    expect_reg(CPN_R_STATUS, 32'd0, "STATUS after the soft reset that ends FATAL");
    exp_tail = 0;
    exp_phase = 1;
    dr_tail = 0;
    cr_head = 0;
    jobs_ok = 0;
    jobs_failed = 0;
    busy_total = 0;
    rec_seen = rec_addr.size();
    seq_end_q.delete();
    er_model.delete();
    setup_rings(3, 1);
    consumer_on = 1;
    test_jobs(12);
    check_counters();

    test_hard_reset();

    wait_cycles(10);
    if (errors == 0) $display("PASS");
    else $error("tb_reg: %0d errors", errors);
    $finish;
  end

endmodule
