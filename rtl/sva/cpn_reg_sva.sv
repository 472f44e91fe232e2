// Handshake and control checks of cpn_reg.
module cpn_reg_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_awready,
    input logic        s_wready,
    input logic        s_bvalid,
    input logic        s_bready,
    input logic [ 1:0] s_bresp,
    input logic        s_arready,
    input logic        s_rvalid,
    input logic        s_rready,
    input logic [31:0] s_rdata,

    input logic ctrl_abort,
    input logic eng_halt,
    input logic eng_clear,
    input logic eng_idle,
    input logic stop_now,
    input logic enable_q,
    input logic fetch_stopped,
    input logic fetch_quiet,

    input logic          df_req_valid,
    input logic          df_req_ready,
    input logic [  47:0] df_req_addr,
    input logic          job_valid,
    input logic          job_ready,
    input logic [1023:0] job_desc,
    input logic [ 255:0] job_p,
    input logic [ 256:0] job_mu,
    input logic [   8:0] job_k,
    input logic          cw_req_valid,
    input logic          cw_req_ready,
    input logic [  47:0] cw_req_addr,
    input logic [ 511:0] cw_req_data,
    input logic          inflight_q,
    input logic          end_held_q,
    input logic          fatal_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // AXI4-LITE RESPONSES
  a_b_hold :
  assert property (s_bvalid && !s_bready |=> s_bvalid && $stable(s_bresp));
  a_r_hold :
  assert property (s_rvalid && !s_rready |=> s_rvalid && $stable(s_rdata));
  a_one_write :
  assert property (s_bvalid |-> !s_awready && !s_wready);
  a_one_read :
  assert property (s_rvalid |-> !s_arready);
  a_closed_in_clear :
  assert property (eng_clear |-> !s_awready && !s_wready && !s_arready);

  // REQUESTS HOLD UNTIL TAKEN
  // A fetch not yet taken is withdrawn when ENABLE is cleared or the engine halts.
  a_df_hold :
  assert property (df_req_valid && !df_req_ready && enable_q && !stop_now |=>
                   df_req_valid && $stable(
      df_req_addr
  ));
  a_df_withdrawn :
  assert property (df_req_valid && !df_req_ready && !enable_q |=> !df_req_valid);
  a_cw_hold :
  assert property (cw_req_valid && !cw_req_ready |=> cw_req_valid && $stable(
      cw_req_addr
  ) && $stable(
      cw_req_data
  ));
  a_job_hold :
  assert property (job_valid && !job_ready && !eng_clear |=> job_valid && $stable(
      job_desc
  ) && $stable(
      job_p
  ) && $stable(
      job_mu
  ) && $stable(
      job_k
  ));

  // NO NEW WORK WHILE HALTED
  a_df_halt :
  assert property ($rose(df_req_valid) |-> !eng_halt);
  a_df_enabled :
  assert property ($rose(df_req_valid) |-> $past(enable_q));
  a_stopped_no_fetch :
  assert property (fetch_stopped |-> !df_req_valid && fetch_quiet);
  a_cw_halt :
  assert property ($rose(cw_req_valid) |-> !eng_halt);
  a_job_halt :
  assert property ($rose(job_valid) |-> !eng_halt);
  a_job_single :
  assert property (job_valid |-> !inflight_q);
  // The run tag, index and start stay for a held end, so no job is handed over.
  a_job_after_held_end :
  assert property (job_valid |-> !end_held_q);

  // RING STATE ERRORS
  a_fatal_halts :
  assert property (fatal_q |-> eng_halt);
  a_fatal_until_clear :
  assert property (fatal_q && !eng_clear |=> fatal_q);
  a_fatal_no_job :
  assert property (fatal_q |-> !$rose(job_valid));

  // CONTROL PULSES
  a_clear_pulse :
  assert property (eng_clear |=> !eng_clear);
  a_clear_when_idle :
  assert property (eng_clear |-> eng_halt && $past(eng_idle));
  a_abort_pulse :
  assert property (ctrl_abort |=> !ctrl_abort);
  a_abort_running :
  assert property (ctrl_abort |-> $past(inflight_q));

endmodule

bind cpn_reg cpn_reg_sva u_reg_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_awready(s_awready),
    .s_wready(s_wready),
    .s_bvalid(s_bvalid),
    .s_bready(s_bready),
    .s_bresp(s_bresp),
    .s_arready(s_arready),
    .s_rvalid(s_rvalid),
    .s_rready(s_rready),
    .s_rdata(s_rdata),
    .ctrl_abort(ctrl_abort),
    .eng_halt(eng_halt),
    .eng_clear(eng_clear),
    .eng_idle(eng_idle),
    .stop_now(stop_now),
    .enable_q(enable_q),
    .fetch_stopped(status_word[CPN_STAT_FETCH_STOPPED]),
    .fetch_quiet(fetch_quiet),
    .df_req_valid(df_req_valid),
    .df_req_ready(df_req_ready),
    .df_req_addr(df_req_addr),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job_desc(job_desc),
    .job_p(job_p),
    .job_mu(job_mu),
    .job_k(job_k),
    .cw_req_valid(cw_req_valid),
    .cw_req_ready(cw_req_ready),
    .cw_req_addr(cw_req_addr),
    .cw_req_data(cw_req_data),
    .inflight_q(inflight_q),
    .end_held_q(end_held_q),
    .fatal_q(fatal_q)
);
