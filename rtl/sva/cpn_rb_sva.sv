// Commit gating checks of cpn_rb against an independent window model.
module cpn_rb_sva (
    input logic clk,
    input logic rst_n,

    input logic        job_start,
    input logic        job_resume,
    input logic        hold,
    input logic        tile_valid,
    input logic [ 1:0] tile_slot,
    input logic [31:0] tile_index,
    input logic [ 3:0] tile_pass,
    input logic        tile_half,
    input logic        rd_done_valid,
    input logic [ 2:0] rd_done_kind,
    input logic [ 1:0] rd_done_slot,
    input logic        rd_done_err,
    input logic        rd_ecc_uncorr,
    input logic [ 1:0] rd_ecc_slot,
    input logic        ecc_uncorr,
    input logic        ecc_uncorr_half,
    input logic        tb_ecc_uncorr,
    input logic        tb_ecc_drain,
    input logic        res_valid,
    input logic [ 1:0] res_slot,
    input logic        res_pass,
    input logic [15:0] res_flags,
    input logic        sw_err_valid,
    input logic        sw_err_tiled,
    input logic [ 1:0] sw_err_slot,
    input logic        wr_retry_valid,
    input logic [15:0] wr_retry_left,
    input logic        commit_valid,
    input logic [ 1:0] commit_slot,
    input logic        replay_valid,
    input logic [ 1:0] replay_slot,
    input logic        fail_valid,
    input logic [15:0] fail_flags,
    input logic [31:0] fail_tile,
    input logic        er_valid,
    input logic        retry_inc,
    input logic        ckpt_valid,
    input logic [31:0] ckpt_tile
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // WINDOW MODEL
  logic [1:0] order[4];
  logic [1:0] head;
  logic [2:0] count;
  logic [3:0] issued;
  logic [3:0] passed;
  logic [3:0] owed;  // a failed result waits for its replay or failure
  logic failed;
  logic [31:0] index[4];
  logic rewound;  // a replay was decided in this job
  logic [3:0] rewinding;  // replayed, not issued again
  logic [3:0] half;
  logic [3:0] row;  // a tile of an on-chip, S1 or S3 pass
  logic [3:0] early_seen;  // fill read, landing, cbuf or table ECC error of the tile, since issue
  logic [3:0] table_seen;  // table ECC error of a lanes read a cycle ago, which the unit registers
  logic commit_h1;
  logic [1:0] commit_slot_h1;

  // cpn_seq counts a committed tile in its window until two cycles after
  // commit_valid, and nothing may be issued to its slot in that time.
  wire retiring = (commit_valid && commit_slot == tile_slot) ||
      (commit_h1 && commit_slot_h1 == tile_slot);
  wire issue = tile_valid && !retiring;

  // A re-issue of a live slot restarts its tile and leaves the window as it is.
  wire reissue = issue && issued[tile_slot];

  wire clean = res_pass && (res_flags & ~(16'd1 << CPN_EF_ECC_CORR)) == 16'd0;
  // A result in the cycle of fail_valid comes after the job's failure and is
  // ignored by the unit, so the model must not expect a decision for it.
  // A result of a tile replayed before its verdict belongs to the old attempt.
  // A lockstep hold takes no verdict and no software error.
  wire sw_seen = sw_err_valid && !hold;

  // A replay in a row pass rewinds every younger tile of the window with the
  // replayed one, and each of them waits for its re-issue.
  function automatic logic younger(logic [1:0] slot, logic [1:0] than);
    logic [1:0] slot_age;
    logic [1:0] than_age;
    slot_age = slot - order[head];
    than_age = than - order[head];
    return slot_age > than_age;
  endfunction
  wire [3:0] rewound_with;
  for (genvar g = 0; g < 4; g++) begin : g_with
    assign rewound_with[g] = replay_valid && row[replay_slot] && issued[g] && younger(
        2'(g), replay_slot
    );
  end

  wire taken = res_valid && !hold && issued[res_slot] && !passed[res_slot] && !failed && !fail_valid &&
      !(issue && tile_slot == res_slot) && !rewinding[res_slot] &&
      !(replay_valid && replay_slot == res_slot) && !rewound_with[res_slot];
  wire fill_err = rd_done_valid && rd_done_err && rd_done_kind == 3'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || job_start) begin
      head    <= 2'd0;
      count   <= 3'd0;
      issued  <= 4'd0;
      passed  <= 4'd0;
      owed    <= 4'd0;
      failed  <= 1'b0;
      rewound <= 1'b0;
      rewinding <= 4'd0;
      early_seen <= 4'd0;
      table_seen <= 4'd0;
      commit_h1 <= 1'b0;
    end else begin
      commit_h1 <= commit_valid;
      commit_slot_h1 <= commit_slot;
      for (int s = 0; s < 4; s++) begin
        if ((fill_err && rd_done_slot == 2'(s)) || (rd_ecc_uncorr && rd_ecc_slot == 2'(s)) ||
            (ecc_uncorr && ecc_uncorr_half == half[s]))
          early_seen[s] <= 1'b1;
        table_seen[s] <= tb_ecc_uncorr && !tb_ecc_drain;
        if (table_seen[s]) early_seen[s] <= 1'b1;
      end
      rewinding <= rewinding | rewound_with | (replay_valid ? 4'(1) << replay_slot : 4'd0);
      if (commit_valid) begin
        head <= head + 2'd1;
        issued[commit_slot] <= 1'b0;
        passed[commit_slot] <= 1'b0;
      end
      if (issue) begin
        passed[tile_slot] <= 1'b0;
        half[tile_slot] <= tile_half;
        row[tile_slot] <= tile_pass == CPN_PASS_NTT || tile_pass == CPN_PASS_S1 ||
            tile_pass == CPN_PASS_S3;
        rewinding[tile_slot] <= 1'b0;
        early_seen[tile_slot] <= 1'b0;
      end
      if (issue && !reissue) begin
        order[head+count[1:0]] <= tile_slot;
        issued[tile_slot] <= 1'b1;
        index[tile_slot] <= tile_index;
      end
      if (replay_valid) rewound <= 1'b1;
      count <= count + 3'(issue && !reissue) - 3'(commit_valid);
      if (taken && clean) passed[res_slot] <= 1'b1;
      if (replay_valid) owed[replay_slot] <= 1'b0;
      if (taken && !clean) owed[res_slot] <= 1'b1;
      if (fail_valid) begin
        failed <= 1'b1;
        owed   <= 4'd0;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || job_start);

  // COMMIT GATING
  a_commit_in_order :
  assert property (commit_valid |-> count != 3'd0 && commit_slot == order[head]);
  a_commit_passed :
  assert property (commit_valid |-> passed[commit_slot]);
  a_no_commit_after_fail :
  assert property (commit_valid |-> !failed);

  // ONE DECISION PER RESULT
  // A replay follows a failed result, or an early error of a tile without a verdict.
  a_replay_owed :
  assert property (replay_valid |-> owed[replay_slot] || (early_seen[replay_slot] &&
                   !passed[replay_slot]));
  a_decision_made :
  assert property (taken && !clean && !sw_seen |=> replay_valid || fail_valid);
  a_fail_once :
  assert property (fail_valid |-> !failed);

  // A software error read for an open tile fails the job with that tile.
  wire [31:0] sw_index = index[sw_err_slot];
  a_sw_tile :
  assert property (sw_seen && !failed && !fail_valid && sw_err_tiled && issued[sw_err_slot] &&
                   !(commit_valid && commit_slot == sw_err_slot) |=>
                   fail_valid && fail_tile == $past(
      sw_index
  ));

  // ONE-EXPRESSION FORMS FOR THE PROOF
  f_commit_in_order :
  assert property (@(posedge clk) !rst_n || job_start || !commit_valid ||
                   (count != 3'd0 && commit_slot == order[head]));
  f_commit_passed :
  assert property (@(posedge clk) !rst_n || job_start || !commit_valid || passed[commit_slot]);
  f_no_commit_after_fail :
  assert property (@(posedge clk) !rst_n || job_start || !commit_valid || !failed);

  // RE-ISSUE AFTER A REPLAY
  a_reissue_same_tile :
  assert property (reissue |-> tile_index == index[tile_slot]);
  a_reissue_after_replay :
  assert property (reissue |-> rewound);
  a_no_issue_retiring :
  assert property (!(tile_valid && retiring));

  // BRESP REISSUES
  a_bresp_flagged :
  assert property (wr_retry_valid && !failed && !fail_valid && !sw_seen |=>
                   fail_flags[CPN_EF_BRESP]);
  a_no_reissue_after_fail :
  assert property (failed || fail_valid |-> wr_retry_left == 16'd0);

  // A tile that waits for its replay offers the write engine no retry.
  logic [3:0] left_any;
  always_comb begin
    for (int s = 0; s < 4; s++) left_any[s] = wr_retry_left[4*s+:4] != 4'd0;
  end
  a_no_reissue_rewinding :
  assert property ((rewinding & left_any) == 4'd0);

  // CHECKPOINT
  // The oldest tile of the window, or with none the tile after the last
  // commit, which a restored job keeps. The checkpoint moves a cycle before
  // commit_valid, so that cycle is skipped.
  logic ckpt_seen;
  logic [31:0] ckpt_next;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ckpt_seen <= 1'b0;
      ckpt_next <= 32'd0;
    end else if (job_start && !job_resume) begin
      ckpt_seen <= 1'b0;
    end else if (commit_valid) begin
      ckpt_seen <= 1'b1;
      ckpt_next <= index[commit_slot] + 32'd1;
    end
  end

  a_ckpt_head :
  assert property (!commit_valid && count != 3'd0 |-> ckpt_valid && ckpt_tile == index[order[head]]);
  a_ckpt_commit :
  assert property (!commit_valid && count == 3'd0 |->
                   ckpt_valid == ckpt_seen && (!ckpt_seen || ckpt_tile == ckpt_next));
  a_hold_no_replay :
  assert property (hold |=> !replay_valid);

  // REWOUND TILES
  // A rewound tile is issued again before any younger one, and never commits while it waits.
  // The window state is passed in, so that the assertion samples it.
  function automatic logic oldest_rewinding(logic [1:0] slot, logic [3:0] waiting,
                                            logic [1:0] first);
    for (int r = 0; r < 4; r++) begin
      if (waiting[r] && 2'(r) - first < slot - first) return 1'b0;
    end
    return waiting[slot];
  endfunction

  a_rewound_issued_first :
  assert property (issue && rewinding != 4'd0 |-> oldest_rewinding(
      tile_slot, rewinding, order[head]
  ));
  a_rewound_no_commit :
  assert property (commit_valid |-> !rewinding[commit_slot]);

  // EVENTS
  a_retry_counted :
  assert property (replay_valid |-> retry_inc && er_valid);
  a_window_size :
  assert property (count <= 3'd4);

endmodule

bind cpn_rb cpn_rb_sva u_rb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .job_start(job_start),
    .job_resume(job_resume),
    .hold(hold),
    .tile_valid(tile_valid),
    .tile_slot(tile_slot),
    .tile_index(tile_index),
    .tile_pass(tile_pass),
    .tile_half(tile_half),
    .rd_done_valid(rd_done_valid),
    .rd_done_kind(rd_done_kind),
    .rd_done_slot(rd_done_slot),
    .rd_done_err(rd_done_err),
    .rd_ecc_uncorr(rd_ecc_uncorr),
    .rd_ecc_slot(rd_ecc_slot),
    .ecc_uncorr(ecc_uncorr),
    .ecc_uncorr_half(ecc_uncorr_half),
    .tb_ecc_uncorr(tb_ecc_uncorr),
    .tb_ecc_drain(tb_ecc_drain),
    .res_valid(res_valid),
    .res_slot(res_slot),
    .res_pass(res_pass),
    .res_flags(res_flags),
    .sw_err_valid(sw_err_valid),
    .sw_err_tiled(sw_err_tiled),
    .sw_err_slot(sw_err_slot),
    .wr_retry_valid(wr_retry_valid),
    .wr_retry_left(wr_retry_left),
    .commit_valid(commit_valid),
    .commit_slot(commit_slot),
    .replay_valid(replay_valid),
    .replay_slot(replay_slot),
    .fail_valid(fail_valid),
    .fail_flags(fail_flags),
    .fail_tile(fail_tile),
    .er_valid(er_valid),
    .retry_inc(retry_inc),
    .ckpt_valid(ckpt_valid),
    .ckpt_tile(ckpt_tile)
);
