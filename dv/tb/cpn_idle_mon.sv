module cpn_idle_mon (
    input logic clk,
    input logic rst_n,

    // job control
    input logic [2:0] seq_state,
    input logic       tile_start,

    // tile walks
    input logic [31:0] tile_total,
    input logic [31:0] comp_tile,
    input logic        comp_half,
    input logic        comp_fill_ok,
    input logic [ 1:0] last_issued,
    input logic        fill_active,
    input logic [31:0] fill_tile,
    input logic        fill_clear,

    // stage walk
    input logic walk_active,
    input logic stage_ready,
    input logic chunk_ok,
    input logic ag_cmd_valid,
    input logic arb_hold,
    input logic stream_hold,

    // address generator
    input logic agen_active,
    input logic agen_phase,
    input logic agen_issue,
    input logic raw_hazard,
    input logic raw_full,
    input logic lanes_compute
);

  import cpn_tb_pkg::*;

  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateRun = 3'd1;
  localparam logic [2:0] StateRewind = 3'd3;
  // agen read decision to its compute offer, a cycle before the lanes
  localparam int Depth = CPN_CB_RD_LAT;

  idle_cause_e cause;
  idle_cause_e odd_cause;  // cause of the last decision cycle, before a read slot
  idle_cause_e delayed[Depth];
  bit issued_before;
  bit job_begun;

  initial begin
    issued_before = 0;
    job_begun = 0;
    odd_cause = IDLE_OTHER;
    foreach (delayed[i]) delayed[i] = IDLE_OTHER;
  end

  function automatic idle_cause_e fill_wait();
    if (fill_active && fill_tile == comp_tile && !fill_clear) return IDLE_HALF;
    return IDLE_FILL;
  endfunction

  // CAUSE AT THE AGEN READ DECISION
  // A read is decided on an odd cycle and leaves on the even one after it.
  always_comb begin
    if (agen_issue || (issued_before && !agen_phase)) begin
      cause = IDLE_COMPUTE;
    end else if (agen_active) begin
      if (!agen_phase) cause = odd_cause;
      else if (arb_hold) cause = IDLE_MULTIPLY;
      else if (stream_hold) cause = IDLE_STREAM;
      else if (raw_hazard || raw_full) cause = IDLE_RAW;
      else cause = IDLE_OTHER;
    end else if (seq_state == StateIdle) begin
      cause = job_begun ? IDLE_END : IDLE_START;
    end else if (seq_state != StateRun && seq_state != StateRewind) begin
      cause = IDLE_END;
    end else if (comp_tile >= tile_total) begin
      cause = IDLE_LAST_DRAIN;
    end else if (ag_cmd_valid) begin
      cause = IDLE_OTHER;
    end else if (walk_active) begin
      if (!stage_ready) cause = IDLE_TABLE;
      else if (!chunk_ok) cause = fill_wait();
      else cause = IDLE_OTHER;
    end else if (last_issued[comp_half]) begin
      cause = IDLE_HALF;
    end else if (!comp_fill_ok) begin
      cause = fill_wait();
    end else begin
      cause = IDLE_OTHER;
    end
  end

  // TRACE AT THE LANES
  always @(posedge clk) begin
    if (!rst_n) begin
      issued_before = 0;
    end else begin
      issued_before = agen_issue;
      if (agen_phase) odd_cause = cause;
      if (tile_start) job_begun = 1;
      if (idle_trace_on) begin
        if (lanes_compute) idle_trace.push_back(IDLE_COMPUTE);
        else if (delayed[Depth-1] == IDLE_COMPUTE) idle_trace.push_back(IDLE_OTHER);
        else idle_trace.push_back(delayed[Depth-1]);
      end else begin
        job_begun = 0;
      end
      for (int i = Depth - 1; i > 0; i--) delayed[i] = delayed[i-1];
      delayed[0] = cause;
    end
  end

endmodule

bind cpn_ntt cpn_idle_mon u_idle_mon (
    .clk          (clk),
    .rst_n        (rst_n),
    .seq_state    (u_seq.state),
    .tile_start   (u_seq.tile_start),
    .tile_total   (u_seq.u_tile.tile_total),
    .comp_tile    (u_seq.u_tile.comp_tile),
    .comp_half    (u_seq.u_tile.comp_half),
    .comp_fill_ok (u_seq.u_tile.comp_fill_ok),
    .last_issued  (u_seq.u_tile.last_issued),
    .fill_active  (u_seq.u_tile.fill_active),
    .fill_tile    (u_seq.u_tile.fill_tile),
    .fill_clear   (u_seq.u_tile.fill_clear),
    .walk_active  (u_seq.u_tile.u_stage.walk_active),
    .stage_ready  (u_seq.u_tile.u_stage.stage_ready),
    .chunk_ok     (u_seq.u_tile.u_stage.chunk_ok),
    .ag_cmd_valid (u_seq.ag_cmd_valid),
    .arb_hold     (u_seq.arb_hold),
    .stream_hold  (u_seq.stream_hold),
    .agen_active  (u_agen.cur_active),
    .agen_phase   (u_agen.phase),
    .agen_issue   (u_agen.issue),
    .raw_hazard   (u_agen.raw_hazard),
    .raw_full     (u_agen.raw_full),
    .lanes_compute(u_agen.pe_valid)
);
