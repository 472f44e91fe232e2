// Handoff and quiesce rules of the lockstep resync.
module cpn_ls_resync_sva (
    input logic clk,
    input logic rst_n,

    input logic [2:0] state,
    input logic       eng_clear,
    input logic       eng_halt,
    input logic       mismatch,
    input logic       active,
    input logic       job_valid,
    input logic       job_ready,
    input logic       end_valid,
    input logic       seq_halt,
    input logic [1:0] record_pend_q,
    input logic       start,
    input logic       record_emit
);

  localparam [2:0] RS_QUIESCE = 3'd1;
  localparam [2:0] RS_SETTLE = 3'd2;
  localparam [2:0] RS_CLEAR = 3'd3;
  localparam [2:0] RS_RESTART = 3'd4;

  default clocking cb @(posedge clk);
  endclocking

  // HANDOFF
  // The register block sees neither a descriptor taken nor a record offered
  // while both copies are being restored.
  a_no_take_in_resync :
  assert property (disable iff (!rst_n) active |-> !(job_valid && job_ready));
  a_no_record_in_resync :
  assert property (disable iff (!rst_n) active |-> !end_valid);

  // QUIESCE
  a_halt_held :
  assert property (disable iff (!rst_n) (state == RS_QUIESCE || state == RS_SETTLE) |-> seq_halt);
  a_clear_one_cycle :
  assert property (disable iff (!rst_n || eng_clear) (state == RS_CLEAR) |=> !(state == RS_CLEAR));
  a_halt_ends_restart :
  assert property (disable iff (!rst_n) (state == RS_RESTART && eng_halt) |=> state != RS_RESTART);
  a_mismatch_taken :
  assert property (disable iff (!rst_n || eng_clear) mismatch && state == 3'd0 |=> state != 3'd0);

  // RECORDS
  a_record_count :
  assert property (disable iff (!rst_n) !(record_pend_q == 2'd3 && start && !record_emit));

endmodule

bind cpn_ls_resync cpn_ls_resync_sva u_ls_resync_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .state        (state),
    .eng_clear    (eng_clear),
    .eng_halt     (eng_halt),
    .mismatch     (mismatch),
    .active       (active),
    .job_valid    (job_valid),
    .job_ready    (job_ready),
    .end_valid    (end_valid),
    .seq_halt     (seq_halt),
    .record_pend_q(record_pend_q),
    .start        (start),
    .record_emit  (record_emit)
);
