// Formal harness for the lockstep resync: quiesce, restore and handoff.

// Every input is free. The harness keeps the last descriptor that the
// register block handed over and how long the engine has been quiet.
module formal_ls_resync #(
    parameter integer WORD_W = 8,
    parameter integer SETTLE = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic [       3:0] retry_limit,
    input logic              mismatch,
    input logic              escape,
    input logic [      47:0] escape_addr,
    input logic              ctrl_abort,
    input logic              eng_halt,
    input logic              eng_clear,
    input logic              job_valid,
    input logic [    1023:0] job_desc,
    input logic [      31:0] job_index,
    input logic [WORD_W-1:0] job_p,
    input logic [  WORD_W:0] job_mu,
    input logic [       8:0] job_k,
    input logic              seq_job_ready,
    input logic              seq_end_valid,
    input logic              end_ready,
    input logic [       7:0] seq_end_status,
    input logic [      31:0] seq_end_retries,
    input logic [      31:0] seq_end_corrected,
    input logic              seq_busy,
    input logic              rd_idle,
    input logic              wr_idle,
    input logic [      15:0] job_tag,
    input logic [      31:0] job_number,
    input logic              rb_er_valid,
    input logic [     127:0] rb_er_record,
    input logic [      15:0] rb_fail_flags,
    input logic              ckpt_valid,
    input logic [       3:0] ckpt_pass,
    input logic [      31:0] ckpt_tile,
    input logic              ckpt_staged
);

  localparam [2:0] RS_IDLE = 3'd0;
  localparam [2:0] RS_QUIESCE = 3'd1;
  localparam [2:0] RS_SETTLE = 3'd2;
  localparam [2:0] RS_CLEAR = 3'd3;
  localparam [2:0] RS_RESTART = 3'd4;
  localparam [2:0] RS_SPENT = 3'd5;
  localparam [7:0] ST_OK = 8'd0;
  localparam [7:0] ST_ESCAPED = 8'd10;

  wire              seq_abort;
  wire              seq_halt;
  wire              seq_clear;
  wire              ls_clear;
  wire              job_ready;
  wire              seq_job_valid;
  wire [    1023:0] seq_job_desc;
  wire [      31:0] seq_job_index;
  wire [WORD_W-1:0] seq_job_p;
  wire [  WORD_W:0] seq_job_mu;
  wire [       8:0] seq_job_k;
  wire              seq_job_resume;
  wire [       3:0] seq_job_resume_pass;
  wire [      31:0] seq_job_resume_tile;
  wire              seq_job_resume_keep;
  wire              ckpt_keep;
  wire              ckpt_hold;
  wire              seq_end_ready;
  wire              end_valid;
  wire [       7:0] end_status;
  wire [      31:0] end_retries;
  wire [      31:0] end_corrected;
  wire              er_valid;
  wire [     127:0] er_record;
  wire [      15:0] fail_flags;
  wire              busy;
  wire              absorb;

  cpn_ls_resync #(
      .WORD_W(WORD_W),
      .SETTLE(SETTLE)
  ) u_resync (
      .clk                (clk),
      .rst_n              (rst_n),
      .retry_limit        (retry_limit),
      .mismatch           (mismatch),
      .escape             (escape),
      .escape_addr        (escape_addr),
      .ctrl_abort         (ctrl_abort),
      .eng_halt           (eng_halt),
      .eng_clear          (eng_clear),
      .seq_abort          (seq_abort),
      .seq_halt           (seq_halt),
      .seq_clear          (seq_clear),
      .ls_clear           (ls_clear),
      .job_valid          (job_valid),
      .job_ready          (job_ready),
      .job_desc           (job_desc),
      .job_index          (job_index),
      .job_p              (job_p),
      .job_mu             (job_mu),
      .job_k              (job_k),
      .seq_job_valid      (seq_job_valid),
      .seq_job_ready      (seq_job_ready),
      .seq_job_desc       (seq_job_desc),
      .seq_job_index      (seq_job_index),
      .seq_job_p          (seq_job_p),
      .seq_job_mu         (seq_job_mu),
      .seq_job_k          (seq_job_k),
      .seq_job_resume     (seq_job_resume),
      .seq_job_resume_pass(seq_job_resume_pass),
      .seq_job_resume_tile(seq_job_resume_tile),
      .seq_job_resume_keep(seq_job_resume_keep),
      .ckpt_valid         (ckpt_valid),
      .ckpt_pass          (ckpt_pass),
      .ckpt_tile          (ckpt_tile),
      .ckpt_staged        (ckpt_staged),
      .ckpt_keep          (ckpt_keep),
      .ckpt_hold          (ckpt_hold),
      .seq_end_valid      (seq_end_valid),
      .seq_end_ready      (seq_end_ready),
      .end_valid          (end_valid),
      .end_ready          (end_ready),
      .seq_end_status     (seq_end_status),
      .end_status         (end_status),
      .seq_end_retries    (seq_end_retries),
      .end_retries        (end_retries),
      .seq_end_corrected  (seq_end_corrected),
      .end_corrected      (end_corrected),
      .seq_busy           (seq_busy),
      .rd_idle            (rd_idle),
      .wr_idle            (wr_idle),
      .job_tag            (job_tag),
      .job_number         (job_number),
      .rb_er_valid        (rb_er_valid),
      .rb_er_record       (rb_er_record),
      .er_valid           (er_valid),
      .er_record          (er_record),
      .rb_fail_flags      (rb_fail_flags),
      .fail_flags         (fail_flags),
      .busy               (busy),
      .absorb             (absorb)
  );

  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  u_reset :
  assume property (@(posedge clk) started || !rst_n);

  // REFERENCE RECORD
  wire           lanes_empty = (!seq_busy || seq_end_valid) && rd_idle && wr_idle;
  logic [   2:0] quiet_run;  // cycles the engine has been quiet, saturating
  logic [1023:0] desc_h;
  logic [   2:0] state_h1;
  logic          mismatch_idle_h1;
  logic          halt_restart_h1;  // halted while clearing or restarting
  logic          take_fresh_h1;
  logic          take_restart_h1;
  logic          escaped_h;  // a write of the open job left different

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_run        <= 3'd0;
      desc_h           <= '0;
      state_h1         <= RS_IDLE;
      mismatch_idle_h1 <= 1'b0;
      halt_restart_h1  <= 1'b0;
      take_fresh_h1    <= 1'b0;
      take_restart_h1  <= 1'b0;
      escaped_h        <= 1'b0;
    end else begin
      if (eng_clear || (job_valid && job_ready) || (seq_end_valid && seq_end_ready)) escaped_h <= 1'b0;
      else if (escape && u_resync.job_open_q) escaped_h <= 1'b1;
      quiet_run <= !lanes_empty ? 3'd0 : (quiet_run == 3'd7) ? quiet_run : quiet_run + 3'd1;
      desc_h <= (job_valid && job_ready) ? job_desc : desc_h;
      state_h1 <= u_resync.state;
      mismatch_idle_h1 <= mismatch && u_resync.state == RS_IDLE && !eng_clear;
      halt_restart_h1 <= eng_halt && (u_resync.state == RS_CLEAR || u_resync.state == RS_RESTART);
      take_fresh_h1 <= job_valid && job_ready && !eng_clear && !u_resync.start;
      take_restart_h1  <= u_resync.state == RS_RESTART && seq_job_ready && !eng_clear &&
          seq_job_resume;
    end
  end

  // PROPERTIES
  // While both copies are restored the register block neither hands over a
  // descriptor nor sees a record, the sequencer is halted, and the restart
  // comes only after the engine has been quiet for the settle time. The
  // restarted job gets the descriptor that was handed over last.
  a_rs_no_take :
  assert property (@(posedge clk) !rst_n || !busy || !(job_valid && job_ready));
  a_rs_no_record :
  assert property (@(posedge clk) !rst_n || !busy || !end_valid);
  a_rs_halt :
  assert property (@(posedge clk) !rst_n ||
      !(u_resync.state == RS_QUIESCE || u_resync.state == RS_SETTLE) || seq_halt);
  a_rs_quiet_restart :
  assert property (@(posedge clk) !rst_n || !(state_h1 == RS_SETTLE && u_resync.state == RS_CLEAR) ||
      quiet_run >= 3'(SETTLE + 2));
  a_rs_restart_desc :
  assert property (@(posedge clk) !rst_n || u_resync.state != RS_RESTART || seq_job_desc == desc_h);
  a_rs_spent_fails :
  assert property (@(posedge clk) !rst_n || u_resync.state != RS_SPENT || !end_valid ||
      end_status != ST_OK);
  a_rs_halt_drops_restart :
  assert property (@(posedge clk) !rst_n || !halt_restart_h1 || u_resync.state == RS_IDLE);
  // The restored job is handed the checkpoint of cpn_rb, and a fresh job
  // never is. cpn_rb keeps its checkpoint at the start of a restored job
  // only, and takes no verdict while the copies are restored.
  a_rs_resume_ckpt :
  assert property (@(posedge clk) !rst_n || u_resync.state != RS_RESTART ||
      (seq_job_resume == (ckpt_valid && u_resync.job_resync_q) && seq_job_resume_pass == ckpt_pass &&
       seq_job_resume_tile == ckpt_tile && seq_job_resume_keep == ckpt_staged));
  // A job one of whose writes left different from the shadow's never ends
  // with any status but ESCAPED.
  a_rs_escaped_kept :
  assert property (@(posedge clk) !rst_n || u_resync.escaped_q == escaped_h);
  a_rs_escaped_fails :
  assert property (@(posedge clk) !rst_n || !escaped_h || !end_valid || end_status == ST_ESCAPED);
  a_rs_resume_restart :
  assert property (@(posedge clk) !rst_n || !seq_job_resume || u_resync.state == RS_RESTART);
  a_rs_keep_restored :
  assert property (@(posedge clk) !rst_n || !take_restart_h1 || ckpt_keep);
  a_rs_keep_fresh :
  assert property (@(posedge clk) !rst_n || !take_fresh_h1 || !ckpt_keep);
  a_rs_hold :
  assert property (@(posedge clk) !rst_n || !busy || ckpt_hold);
  a_rs_spent_no_hold :
  assert property (@(posedge clk) !rst_n || u_resync.state != RS_SPENT || !ckpt_hold);
  a_rs_mismatch_taken :
  assert property (@(posedge clk) !rst_n || !mismatch_idle_h1 || u_resync.state != RS_IDLE);

  // STATE INVARIANTS
  a_rs_settle_range :
  assert property (@(posedge clk) !rst_n || u_resync.settle_q <= 7'(SETTLE));
  a_rs_settle_quiet :
  assert property (@(posedge clk) !rst_n || u_resync.state != RS_SETTLE ||
      {4'd0, quiet_run} + u_resync.settle_q >= 7'(SETTLE + 1));
  a_rs_desc_kept :
  assert property (@(posedge clk) !rst_n || u_resync.desc_q == desc_h);
  a_rs_resync_flag :
  assert property (@(posedge clk) !rst_n || !u_resync.job_resync_q || u_resync.count_q != 4'd0);
  a_rs_state_range :
  assert property (@(posedge clk) !rst_n || u_resync.state <= RS_SPENT);

`ifndef FORMAL
  // SIMULATION FORMS
  a_sim_rs_no_take :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !(job_valid && job_ready));
  a_sim_rs_quiet_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_resync.state == RS_SETTLE ##1 u_resync.state == RS_CLEAR |-> quiet_run >= 3'(SETTLE + 2));
  a_sim_rs_restart_desc :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_resync.state == RS_RESTART |-> seq_job_desc == desc_h);
  a_sim_rs_resume_restart :
  assert property (@(posedge clk) disable iff (!rst_n) seq_job_resume |-> u_resync.state == RS_RESTART);
  a_sim_rs_keep_restored :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_resync.state == RS_RESTART && seq_job_ready && !eng_clear && seq_job_resume |=> ckpt_keep);
  a_sim_rs_hold :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> ckpt_hold);
  a_sim_rs_escaped_fails :
  assert property (@(posedge clk) disable iff (!rst_n) escaped_h && end_valid |-> end_status == ST_ESCAPED);
  a_sim_rs_spent_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_resync.state == RS_SPENT && end_valid |-> end_status != ST_OK);
`endif

endmodule
