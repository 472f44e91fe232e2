// Address generator checker: read spacing, lane timing, twiddle banks and the RAW guard.
module cpn_agen_sva #(
    parameter int LANES    = 16,
    parameter int LOG_TILE = 14
) (
    input logic clk,
    input logic rst_n,

    input logic cmd_ready,
    input logic hold,
    input logic flush,
    input logic done,

    input logic                      cr_valid,
    input logic                      cr_first_live,
    input logic                      tr_valid,
    input logic [LANES*LOG_TILE-1:0] tr_entry,
    input logic                      pe_valid,
    input logic [              47:0] pe_tag,

    input logic phase,
    input logic raw_hazard,
    input logic raw_full,
    input logic raw_pop,
    input logic raw_head_valid,

    input logic       xm_busy,
    input logic       move_taken,
    input logic       xw_valid,
    input logic [3:0] move_inflight
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TW_OFF = CPN_CB_RD_LAT - CPN_TB_RD_LAT;
  localparam int MOVE_STOP = 16;  // flush to the end of a move, with no compute on its half
  localparam int BANK_W = $clog2(LANES);

  // At most one distinct entry per bank (entry mod LANES) among the lanes.
  function automatic logic banks_clean(logic [LANES*LOG_TILE-1:0] entries);
    for (int a = 0; a < LANES; a++) begin
      for (int b = 0; b < a; b++) begin
        if (entries[a*LOG_TILE+:BANK_W] == entries[b*LOG_TILE+:BANK_W] &&
            entries[a*LOG_TILE+:LOG_TILE] != entries[b*LOG_TILE+:LOG_TILE])
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // READS
  // A read is decided in the cycle before it leaves.
  read_held :
  assert property (@(posedge clk) disable iff (!rst_n) cr_valid |-> $past(!hold && !flush));
  read_phase :
  assert property (@(posedge clk) disable iff (!rst_n) cr_valid |-> phase == 1'b0);
  read_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) cr_valid |=> !cr_valid);
  read_live :
  assert property (@(posedge clk) disable iff (!rst_n) cr_valid |-> cr_first_live);
  done_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> cr_valid);

  // RAW GUARD
  raw_clear :
  assert property (@(posedge clk) disable iff (!rst_n) cr_valid |-> $past(
      !raw_hazard && !raw_full
  ));
  raw_pop_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) raw_pop |-> raw_head_valid);

  // LANE AND TWIDDLE TIMING
  // The compute issue leaves a cycle before its operands, for the issue register
  // of the lane arbiter.
  localparam int ISSUE_LAT = CPN_CB_RD_LAT - 1;
  lane_cycles :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_valid |-> ##ISSUE_LAT (pe_valid && !pe_tag[CPN_PT_SECOND])
      ##1 (pe_valid && pe_tag[CPN_PT_SECOND]));
  lane_follows_read :
  assert property (@(posedge clk) disable iff (!rst_n) pe_valid && !pe_tag[CPN_PT_SECOND] |-> $past(
      cr_valid, ISSUE_LAT
  ));
  twiddle_cycles :
  assert property (@(posedge clk) disable iff (!rst_n) cr_valid |-> ##TW_OFF tr_valid ##1 tr_valid);
  twiddle_before_lane :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> ##(CPN_TB_RD_LAT-1) pe_valid);
  twiddle_banks :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> banks_clean(tr_entry));

  // TRANSPOSE MOVE
  move_count_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      xw_valid && !move_taken |-> move_inflight != 4'd0);
  move_count_high :
  assert property (@(posedge clk) disable iff (!rst_n)
      move_taken && !xw_valid |-> move_inflight != 4'hF);
  move_write_inside :
  assert property (@(posedge clk) disable iff (!rst_n) xw_valid |-> xm_busy);
  move_stop_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) flush [* MOVE_STOP] |-> !xm_busy);

  // COMMAND HANDSHAKE
  // A command taken during a flush is dropped, and no stage runs on after one.
  cmd_flush_drop :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> cmd_ready && !cr_valid);

endmodule

bind cpn_agen cpn_agen_sva #(
    .LANES   (LANES),
    .LOG_TILE(LOG_TILE)
) u_agen_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_ready(cmd_ready),
    .hold(hold),
    .flush(flush),
    .done(done),
    .cr_valid(cr_valid),
    .cr_first_live(cr_mask[0]),
    .tr_valid(tr_valid),
    .tr_entry(tr_entry),
    .pe_valid(pe_valid),
    .pe_tag(pe_tag),
    .phase(phase),
    .raw_hazard(raw_hazard),
    .raw_full(raw_full),
    .raw_pop(u_raw.pop),
    .raw_head_valid(u_raw.entry_valid[u_raw.read_ptr]),
    .xm_busy(xm_busy),
    .move_taken(move_taken),
    .xw_valid(xw_valid),
    .move_inflight(move_inflight)
);
