// Tap, window and result checks of cpn_chk.
module cpn_chk_sva #(
    parameter int LOG_TILE = 14
) (
    input logic clk,
    input logic rst_n,

    input logic        open_valid,
    input logic [ 1:0] open_slot,
    input logic [ 1:0] tap_drain_slot,
    input logic        close_valid,
    input logic [ 1:0] close_slot,
    input logic        tap_fill_valid,
    input logic        tap_drain_valid,
    input logic [31:0] tap_drain_emask,
    input logic [31:0] tap_drain_first,
    input logic        tap_drain_xpose,
    input logic        res_valid,
    input logic [ 1:0] res_slot,
    input logic        res_restage,

    input logic [        31:0] fill_first,
    input logic                fill_take,
    input logic [LOG_TILE-1:0] row_mask,
    input logic [LOG_TILE-1:0] row_mask_q,
    input logic                open_half,
    input logic [         3:0] open_q,
    input logic [         3:0] half_q,
    input logic [         3:0] pending_q,
    input logic [         3:0] xpose_q,
    input logic                reduce_start,
    input logic [         1:0] run_slot_q,
    input logic [        15:0] acc_settled,
    input logic                tb_ecc_corr,
    input logic                tb_ecc_uncorr,
    input logic                tb_ecc_drain,
    input logic [         1:0] tb_ecc_slot,
    input logic [         6:0] corr_new_q,
    input logic [         8:0] corr_backlog_q,
    input logic [        15:0] corr_spill_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // TAPS
  // The picked element is an OR of the marked ones, so more than one per beat
  // would corrupt the row sums.
  a_one_fill_first :
  assert property (tap_fill_valid |-> $onehot0(fill_first));
  a_one_drain_first :
  assert property (tap_drain_valid && !tap_drain_xpose |-> $onehot0(
      tap_drain_first & tap_drain_emask
  ));

  // The row starts of a fill beat are found with the row mask of the cycle before.
  a_fill_row_mask :
  assert property (fill_take |-> row_mask_q == row_mask);

  // A transposed drain beat carries a tbuf entry, not a row-start mask.
  a_xpose_drain_slot :
  assert property (tap_drain_valid && tap_drain_xpose |-> xpose_q[tap_drain_slot]);

  // WINDOW
  // A replay opens its tile and every younger open tile again, and a slot
  // always holds the same tile while it is open.
  a_reopen_same_tile :
  assert property (open_valid && open_q[open_slot] |-> half_q[open_slot] == open_half);
  a_close_open :
  assert property (close_valid |-> open_q[close_slot]);

  // SUMS
  // The low-half carries of a slot's sums are added a cycle after the last beat, so
  // they must all be in before its reduction reads the sums.
  a_sums_settled :
  assert property (reduce_start |-> acc_settled[4*run_slot_q+:4] == 4'hF);

  // RESULTS
  a_result_closed :
  assert property (res_valid |-> ($past(pending_q) & (4'b0001 << res_slot)) != 4'b0000);
  a_restage_xpose :
  assert property (res_valid && res_restage |-> ($past(
      xpose_q
  ) & (4'b0001 << res_slot)) != 4'b0000);
  a_result_once :
  assert property (res_valid |=> !(res_valid && res_slot == $past(res_slot)));

  // FLAG ROUTING
  // A tbuf drain read belongs to a transpose tile that is still open.
  a_tbuf_drain_slot :
  assert property ((tb_ecc_corr || tb_ecc_uncorr) && tb_ecc_drain |-> open_q[tb_ecc_slot] &&
                   xpose_q[tb_ecc_slot]);

  // CORRECTED ERROR COUNT
  a_corr_events :
  assert property (corr_new_q <= 7'd104);
  a_backlog_bound :
  assert property (corr_backlog_q <= 9'd390);
  a_backlog_spill :
  assert property (corr_spill_q != 16'd0 |-> corr_backlog_q >= 9'd31);

endmodule

bind cpn_chk cpn_chk_sva #(
    .LOG_TILE(LOG_TILE)
) u_chk_sva (
    .clk(clk),
    .rst_n(rst_n),
    .open_valid(open_valid),
    .open_slot(open_slot),
    .tap_drain_slot(tap_drain_slot),
    .close_valid(close_valid),
    .close_slot(close_slot),
    .tap_fill_valid(tap_fill_valid),
    .fill_take(fill_take),
    .row_mask(row_mask),
    .row_mask_q(row_mask_q),
    .tap_drain_valid(tap_drain_valid),
    .tap_drain_emask(tap_drain_emask),
    .tap_drain_first(tap_drain_first),
    .tap_drain_xpose(tap_drain_xpose),
    .res_valid(res_valid),
    .res_slot(res_slot),
    .res_restage(res_restage),
    .fill_first(fill_first),
    .open_half(open_half),
    .open_q(open_q),
    .half_q(half_q),
    .pending_q(pending_q),
    .xpose_q(xpose_q),
    .reduce_start(reduce_start),
    .run_slot_q(run_slot_q),
    .acc_settled(acc_settled),
    .tb_ecc_corr(tb_ecc_corr),
    .tb_ecc_uncorr(tb_ecc_uncorr),
    .tb_ecc_drain(tb_ecc_drain),
    .tb_ecc_slot(tb_ecc_slot),
    .corr_new_q(corr_new_q),
    .corr_backlog_q(corr_backlog_q),
    .corr_spill_q(corr_spill_q)
);
