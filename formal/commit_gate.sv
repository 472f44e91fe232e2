// Formal harness for commit gating, order and retry decisions of cpn_rb.

// A window model kept here follows the tiles that cpn_seq issues and the
// results that cpn_chk returns. Tiles are issued to free slots, at most four
// at a time, as the tile commit protocol states. A slot is free again in the
// cycle its commit is announced. Results, software errors and job starts are
// free. Once a replay was decided in the job, any tile of the window may be
// issued again to its own slot, which covers the rewind of cpn_seq, including
// a re-issue in the cycle before the tile would commit.
module formal_commit_gate (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] retry_limit,
    input logic        job_start,
    input logic        job_resume,
    input logic        hold,
    input logic        spent,
    input logic        tile_valid,
    input logic [ 1:0] tile_slot,
    input logic [31:0] tile_index,
    input logic        res_valid,
    input logic [ 1:0] res_slot,
    input logic        res_pass,
    input logic [15:0] res_flags,
    input logic        sw_err_valid,
    input logic [15:0] sw_err_flags,
    input logic        sw_err_tiled,
    input logic [ 1:0] sw_err_slot,
    input logic        wr_retry_valid,
    input logic [ 1:0] wr_retry_slot,
    input logic [ 3:0] stage_clean,
    input logic        fill_cmd_valid,
    input logic [ 1:0] fill_cmd_slot,
    input logic        drain_cmd_valid,
    input logic [ 1:0] drain_cmd_slot
);

  `include "cpn_defs.vh"

  localparam [15:0] FAIL_MASK = ~(16'd1 << CPN_EF_ECC_CORR);

  wire         commit_valid;
  wire [  1:0] commit_slot;
  wire         replay_valid;
  wire [  1:0] replay_slot;
  wire         fail_valid;
  wire [  7:0] fail_status;
  wire [ 15:0] fail_flags;
  wire [ 31:0] fail_tile;
  wire [ 31:0] retries;
  wire         er_valid;
  wire [127:0] er_record;
  wire         retry_inc;
  wire [ 15:0] wr_retry_left;
  wire         ckpt_valid;
  wire [  3:0] ckpt_pass;
  wire [ 31:0] ckpt_tile;
  wire         ckpt_keep;

  cpn_rb u_rb (
      .clk            (clk),
      .rst_n          (rst_n),
      .retry_limit    (retry_limit),
      .job_start      (job_start),
      .job_resume     (job_resume),
      .hold           (hold),
      .spent          (spent),
      .job_tag        (16'd0),
      .job_index      (32'd0),
      .tile_valid     (tile_valid),
      .tile_slot      (tile_slot),
      .tile_index     (tile_index),
      .tile_pass      (4'd0),
      .tile_half      (1'b0),
      .fill_cmd_valid (fill_cmd_valid),
      .fill_cmd_slot  (fill_cmd_slot),
      .drain_cmd_valid(drain_cmd_valid),
      .drain_cmd_slot (drain_cmd_slot),
      .rd_done_valid  (1'b0),
      .rd_done_kind   (3'd0),
      .rd_done_slot   (2'd0),
      .rd_done_err    (1'b0),
      .rd_ecc_uncorr  (1'b0),
      .rd_ecc_slot    (2'd0),
      .ecc_uncorr     (1'b0),
      .ecc_uncorr_half(1'b0),
      .tb_ecc_uncorr  (1'b0),
      .tb_ecc_drain   (1'b0),
      .res_valid      (res_valid),
      .res_slot       (res_slot),
      .res_pass       (res_pass),
      .res_flags      (res_flags),
      .sw_err_valid   (sw_err_valid),
      .sw_err_flags   (sw_err_flags),
      .sw_err_tiled   (sw_err_tiled),
      .sw_err_slot    (sw_err_slot),
      .rd_resp_err    (1'b0),
      .wr_resp_err    (1'b0),
      .wr_retry_valid (wr_retry_valid),
      .wr_retry_slot  (wr_retry_slot),
      .wr_retry_left  (wr_retry_left),
      .stage_clean    (stage_clean),
      .commit_valid   (commit_valid),
      .commit_slot    (commit_slot),
      .replay_valid   (replay_valid),
      .replay_slot    (replay_slot),
      .fail_valid     (fail_valid),
      .fail_status    (fail_status),
      .fail_flags     (fail_flags),
      .fail_tile      (fail_tile),
      .retries        (retries),
      .ckpt_valid     (ckpt_valid),
      .ckpt_pass      (ckpt_pass),
      .ckpt_tile      (ckpt_tile),
      .ckpt_keep      (ckpt_keep),
      .er_valid       (er_valid),
      .er_record      (er_record),
      .retry_inc      (retry_inc)
  );

  // WINDOW MODEL
  logic [1:0] order[4];
  logic [1:0] head;
  logic [2:0] count;
  logic [3:0] issued;
  logic [3:0] passed;
  logic [3:0] owed;  // bad result waiting for its decision
  logic rewound;  // a replay was decided in this job
  logic [3:0] replays[4];
  logic [4:0] charges[4];  // replays and write reissues since issue
  logic failed;
  logic [1:0] head_wait;  // cycles the passed head has waited for its commit
  logic decide_h1;  // a bad result was taken in the previous cycle
  logic [1:0] decide_slot_h1;
  logic started = 1'b0;
  // The checkpoint is compared on the low four index bits, which keeps the
  // rest of the tile registers outside the proof's cone.
  logic [3:0] index[4];  // tile index of each issued slot, low bits
  logic ckpt_seen;  // a tile committed since the last fresh job start
  logic [3:0] ckpt_next;  // tile after the last commit, low bits
  logic hold_h1;
  logic spent_h1;

  wire [1:0] head_slot = order[head];
  // A lockstep hold takes no verdict and no software error.
  wire sw_seen = sw_err_valid && !hold;
  wire clean = res_pass && ((res_flags & FAIL_MASK) == 16'd0);
  // The failure decision is visible in the cycle that fail_valid is asserted.
  wire stopped = failed || fail_valid;
  // A result that meets an issue of its own slot belongs to the old attempt.
  // Every tile here is a row tile, so a replay rewinds the younger tiles of the
  // window with the replayed one, and each of them waits for its re-issue.
  logic [3:0] rewinding = 4'd0;
  logic [3:0] rewound_with;
  always @(*) begin
    for (int s = 0; s < 4; s++) begin
      rewound_with[s] = replay_valid && issued[s] &&
          (2'(2'(s) - head_slot) > 2'(replay_slot - head_slot));
    end
  end
  always @(posedge clk) begin
    if (!rst_n || job_start) rewinding <= 4'd0;
    else begin
      rewinding <= rewinding | rewound_with;
      if (replay_valid) rewinding[replay_slot] <= 1'b1;
      if (tile_valid) rewinding[tile_slot] <= 1'b0;
    end
  end
  wire taken = res_valid && !hold && issued[res_slot] && !passed[res_slot] && !stopped &&
      !(tile_valid && tile_slot == res_slot) && !rewinding[res_slot] &&
      !(replay_valid && replay_slot == res_slot) && !rewound_with[res_slot];
  wire head_passed = (count != 3'd0) && passed[head_slot] && !stopped;
  wire write_charge = wr_retry_valid && !stopped && !sw_seen;

  // An issue to the slot whose commit is announced takes a free slot.
  wire reissue = tile_valid && issued[tile_slot] && !(commit_valid && tile_slot == commit_slot);

  // CHECKPOINT MODEL
  // A commit announced in the cycle of a restored job start still moves the
  // checkpoint, because cpn_rb moved it a cycle before.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ckpt_seen <= 1'b0;
      ckpt_next <= 4'd0;
    end else if (job_start && !job_resume) begin
      ckpt_seen <= 1'b0;
    end else if (commit_valid) begin
      ckpt_seen <= 1'b1;
      ckpt_next <= index[commit_slot] + 4'd1;
    end
  end

  // KEPT HALF MODEL
  // Every tile here is a row tile. Its half holds its results from its first
  // drain command on, until the tile two behind it sends a fill command. A
  // replay of that tile does not take its writes back.
  logic [3:0] drained;
  logic [3:0] refilled;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained  <= 4'd0;
      refilled <= 4'd0;
    end else if (job_start) begin
      drained  <= 4'd0;
      refilled <= 4'd0;
    end else begin
      for (int s = 0; s < 4; s++) begin
        if (tile_valid && tile_slot == 2'(s)) drained[s] <= 1'b0;
        else if (drain_cmd_valid && drain_cmd_slot == 2'(s)) drained[s] <= 1'b1;
        if (fill_cmd_valid && fill_cmd_slot == 2'(s)) refilled[s] <= 1'b1;
        else if (tile_valid && !reissue && tile_slot == 2'(s)) refilled[s] <= 1'b0;
      end
    end
  end

  // ENVIRONMENT
  always @(posedge clk) started <= 1'b1;
  u_reset :
  assume property (@(posedge clk) started || !rst_n);
  logic commit_h1 = 1'b0;
  logic [1:0] commit_slot_h1 = 2'd0;
  always @(posedge clk) begin
    commit_h1 <= commit_valid;
    commit_slot_h1 <= commit_slot;
  end
  u_not_retiring :
  assume property (@(posedge clk) !(tile_valid && ((commit_valid && tile_slot == commit_slot) ||
                   (commit_h1 && tile_slot == commit_slot_h1))));
  u_free_slot :
  assume property (@(posedge clk) !reissue || rewound);
  u_retry_issued :
  assume property (@(posedge clk) !wr_retry_valid || issued[wr_retry_slot]);
  u_no_issue_at_start :
  assume property (@(posedge clk) !(tile_valid && job_start));
  u_limit_held :
  assume property (@(posedge clk) !started || job_start || retry_limit == $past(retry_limit));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head           <= 2'd0;
      count          <= 3'd0;
      issued         <= 4'd0;
      passed         <= 4'd0;
      owed           <= 4'd0;
      rewound        <= 1'b0;
      failed         <= 1'b0;
      head_wait      <= 2'd0;
      decide_h1      <= 1'b0;
      decide_slot_h1 <= 2'd0;
      hold_h1        <= 1'b0;
      spent_h1       <= 1'b0;
      for (int s = 0; s < 4; s++) begin
        index[s]   <= 4'd0;
        order[s]   <= 2'd0;
        replays[s] <= 4'd0;
        charges[s] <= 5'd0;
      end
    end else if (job_start) begin
      hold_h1   <= 1'b0;
      spent_h1  <= 1'b0;
      head      <= 2'd0;
      count     <= 3'd0;
      issued    <= 4'd0;
      passed    <= 4'd0;
      owed      <= 4'd0;
      rewound   <= 1'b0;
      failed    <= 1'b0;
      head_wait <= 2'd0;
      decide_h1 <= 1'b0;
    end else begin
      hold_h1  <= hold;
      spent_h1 <= spent;
      if (commit_valid) begin
        head                <= head + 2'd1;
        issued[commit_slot] <= 1'b0;
        passed[commit_slot] <= 1'b0;
      end
      // A tile issued again keeps its place and its replay count.
      if (tile_valid) passed[tile_slot] <= 1'b0;
      if (tile_valid && !reissue) begin
        order[head+count[1:0]] <= tile_slot;
        issued[tile_slot]      <= 1'b1;
        passed[tile_slot]      <= 1'b0;
        replays[tile_slot]     <= 4'd0;
        index[tile_slot]       <= tile_index[3:0];
      end
      count <= count + {2'd0, tile_valid && !reissue} - {2'd0, commit_valid};
      if (replay_valid) begin
        owed[replay_slot]    <= 1'b0;
        rewound              <= 1'b1;
        replays[replay_slot] <= replays[replay_slot] + 4'd1;
      end

      // A write reissue is charged in its own cycle, a replay when it is announced.
      for (int s = 0; s < 4; s++) begin
        if (tile_valid && !reissue && tile_slot == 2'(s)) charges[s] <= 5'd0;
        else
          charges[s] <= charges[s] + 5'(replay_valid && replay_slot == 2'(s)) +
              5'(write_charge && wr_retry_slot == 2'(s));
      end
      if (taken && clean) passed[res_slot] <= 1'b1;
      if (taken && !clean && !sw_seen) owed[res_slot] <= 1'b1;
      if (fail_valid) begin
        failed <= 1'b1;
        owed   <= 4'd0;
      end
      head_wait      <= (head_passed && !commit_valid) ? head_wait + 2'd1 : 2'd0;
      decide_h1      <= taken && !clean && !sw_seen;
      decide_slot_h1 <= res_slot;
    end
  end

  // PROPERTIES
  wire live = rst_n && started && !job_start;

  // Commits go to the oldest tile, only after a clean result, never after the job failed.
  a_commit_order :
  assert property (@(posedge clk) !live || !commit_valid || (count != 3'd0 && commit_slot == head_slot));
  a_commit_passed :
  assert property (@(posedge clk) !live || !commit_valid || passed[commit_slot]);
  a_commit_not_failed :
  assert property (@(posedge clk) !live || !commit_valid || !failed);

  // A passed oldest tile commits within two cycles.
  a_commit_progress :
  assert property (@(posedge clk) !live || head_wait <= 2'd1);

  // Every bad result gets one decision in the next cycle, and only bad results do.
  a_decision :
  assert property (@(posedge clk) !live || !decide_h1 || replay_valid || fail_valid);
  a_replay_owed :
  assert property (@(posedge clk) !live || !replay_valid || owed[replay_slot]);
  a_replay_limit :
  assert property (@(posedge clk) !live || !replay_valid || replays[replay_slot] < retry_limit);
  // Replays and write reissues together never pass the retry limit of a tile
  // unless the job fails.
  generate
    for (genvar g = 0; g < 4; g = g + 1) begin : g_charges
      a_charge_limit :
      assert property (@(posedge clk) !live || stopped || !issued[g] || charges[g] <= 5'(retry_limit));
      // The write engine is never told of more retries than the tile has left.
      a_left_limit :
      assert property (@(posedge clk) !live || stopped || !issued[g] ||
                       5'(wr_retry_left[4*g+:4]) + charges[g] <= 5'(retry_limit));
    end
  endgenerate
  a_fail_once :
  assert property (@(posedge clk) !live || !fail_valid || !failed);

  // A hold takes no decision. The checkpoint names the oldest tile in the
  // window, or with the window empty the tile after the last commit, which a
  // restored job start keeps. A commit is announced a cycle after the
  // checkpoint moves, so the check skips that cycle.
  a_hold_no_replay :
  assert property (@(posedge clk) !live || !hold_h1 || !replay_valid);

  // A job over its limit of lockstep restores replays no tile, so a bad result
  // fails it at once.
  a_spent_no_replay :
  assert property (@(posedge clk) !live || !spent_h1 || !replay_valid);
  a_ckpt_head :
  assert property (@(posedge clk) !live || commit_valid || count == 3'd0 ||
      (ckpt_valid && ckpt_tile[3:0] == index[head_slot]));
  a_ckpt_commit :
  assert property (@(posedge clk) !live || commit_valid || count != 3'd0 ||
      (ckpt_valid == ckpt_seen && (!ckpt_seen || ckpt_tile[3:0] == ckpt_next)));

  // The checkpoint keeps only an open row tile whose half still holds its
  // results, whose staging side was clean and which waits for no replay.
  wire [1:0] head_shared = head_slot ^ 2'd2;
  wire kept_intact = drained[head_slot] && !(issued[head_shared] && refilled[head_shared]) &&
      stage_clean[head_slot] && !rewinding[head_slot];
  a_keep_open :
  assert property (@(posedge clk) !live || commit_valid || count != 3'd0 || !ckpt_keep);
  a_keep_intact :
  assert property (@(posedge clk) !live || commit_valid || count == 3'd0 || !ckpt_keep ||
      kept_intact);

`ifndef FORMAL
  // SIMULATION FORMS
  a_sim_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n || job_start)
      commit_valid |-> count != 3'd0 && commit_slot == head_slot && passed[commit_slot] && !failed);
  a_sim_progress :
  assert property (@(posedge clk) disable iff (!rst_n || job_start)
      head_passed && !commit_valid |=> commit_valid || !head_passed);
  a_sim_decision :
  assert property (@(posedge clk) disable iff (!rst_n || job_start)
      taken && !clean && !sw_seen |=> replay_valid || fail_valid);
  a_sim_ckpt :
  assert property (@(posedge clk) disable iff (!rst_n || job_start)
      !commit_valid |-> (count != 3'd0) ? (ckpt_valid && ckpt_tile[3:0] == index[head_slot]) :
      (ckpt_valid == ckpt_seen && (!ckpt_seen || ckpt_tile[3:0] == ckpt_next)));
  a_sim_keep :
  assert property (@(posedge clk) disable iff (!rst_n || job_start)
      ckpt_keep && !commit_valid |-> count != 3'd0 && kept_intact);
  a_sim_hold :
  assert property (@(posedge clk) disable iff (!rst_n || job_start) hold |=> !replay_valid);
  a_sim_spent :
  assert property (@(posedge clk) disable iff (!rst_n || job_start) spent |=> !replay_valid);
  a_sim_replay_limit :
  assert property (@(posedge clk) disable iff (!rst_n || job_start)
      replay_valid |-> owed[replay_slot] && replays[replay_slot] < retry_limit);
`endif

endmodule
