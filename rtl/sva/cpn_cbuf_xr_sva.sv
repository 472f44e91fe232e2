// Bound checker of the transpose read.
module cpn_cbuf_xr_sva #(
    parameter int LANES    = 16,
    parameter int LOG_TILE = 14
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        xc_valid,
    input logic                        xc_ready,
    input logic                        xc_half,
    input logic                        xc_last,
    input logic [  LANES*LOG_TILE-1:0] xc_pos,
    input logic [  LANES*LOG_TILE-1:0] xc_entry,
    input logic [                 1:0] pair_state,
    input logic                        pair_half,
    input logic                        issue_valid,
    input logic                        issue_phase,
    input logic [2*LANES*LOG_TILE-1:0] issue_pos
);

  localparam int LOG_LANES = $clog2(LANES);
  localparam int LOG_BANKS = $clog2(2 * LANES);
  localparam int WORD_BITS = LOG_TILE - 1;

  function automatic logic lanes_in_banks(logic [LANES*LOG_TILE-1:0] pos);
    for (int lane = 0; lane < LANES; lane++) begin
      if (pos[lane*LOG_TILE+:LOG_LANES] != LOG_LANES'(lane)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic [LOG_BANKS-1:0] bank_of(logic [WORD_BITS-1:0] word);
    logic [LOG_BANKS-1:0] bank = '0;
    for (int p = 0; p < WORD_BITS; p++) bank[p%LOG_BANKS] ^= word[p];
    return bank;
  endfunction

  // Two requests of one phase in one bank must ask for the same word.
  function automatic logic phase_conflict_free(logic [2*LANES*LOG_TILE-1:0] pos, logic phase);
    for (int first = 0; first < 2 * LANES; first++) begin
      for (int second = first + 1; second < 2 * LANES; second++) begin
        logic [WORD_BITS-1:0] word_a = pos[first*LOG_TILE+1+:WORD_BITS];
        logic [WORD_BITS-1:0] word_b = pos[second*LOG_TILE+1+:WORD_BITS];
        if (pos[first*LOG_TILE+LOG_LANES-1] == phase && pos[second*LOG_TILE+LOG_LANES-1] == phase
            && bank_of(
                word_a
            ) == bank_of(
                word_b
            ) && word_a != word_b)
          return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // MOVES
  a_lane_bank :
  assert property (@(posedge clk) disable iff (!rst_n) xc_valid |-> lanes_in_banks(xc_pos))
  else $error("transpose lane reads another logical bank");

  a_pair_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      xc_valid && pair_state == 2'd1 |-> xc_half == pair_half)
  else $error("the two moves of a pair read different halves");

  a_xc_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      xc_valid && !xc_ready |=> xc_valid && $stable(
      {xc_half, xc_last, xc_pos, xc_entry}
  ))
  else $error("transpose move dropped or changed before ready");

  // BANK ACCESS
  a_phase_banks :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |-> phase_conflict_free(
      issue_pos, issue_phase
  ))
  else $error("transpose read phase with two words in one bank");

  // That a phase finds its half free of other accesses is checked in
  // cpn_cbuf_sva (a_xc_alone), against the accesses of the parent unit.

endmodule

bind cpn_cbuf_xr cpn_cbuf_xr_sva #(
    .LANES   (LANES),
    .LOG_TILE(LOG_TILE)
) u_cbuf_xr_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .xc_valid   (move_valid),
    .xc_ready   (move_ready),
    .xc_half    (move_half),
    .xc_last    (move_last),
    .xc_pos     (move_pos),
    .xc_entry   (move_entry),
    .pair_state (u_pair.state),
    .pair_half  (u_pair.pair_half),
    .issue_valid(issue_valid),
    .issue_phase(issue_phase),
    .issue_pos  (issue_pos)
);
