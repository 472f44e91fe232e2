`ifdef CPN_FAULT_HOOKS
module cpn_pe_hook #(
    parameter int WORD_W = 256
) (
    input logic              clk,
    input logic [WORD_W-1:0] ctx_p,
    input logic [       8:0] ctx_k,
    input logic [WORD_W-1:0] lane_u,
    input logic [WORD_W-1:0] lane_v,
    input logic [WORD_W-1:0] lane_w,
    input logic [WORD_W-1:0] lane_x,
    input logic [WORD_W-1:0] lane_y
);

  localparam int Latency = cpn_tb_pkg::CPN_PE_LAT;

  int index;
  logic [Latency+2:0] live;  // operands present, by cycles ago
  logic [Latency+2:0] product;  // plain multiply issued, by cycles ago
  logic [1:0] slot[Latency+3];  // tile window slot of the issue, by cycles ago
  int waived_slot;  // slot whose operand check this hook switched off, or -1
  logic [WORD_W-1:0] original;
  logic [WORD_W-1:0] forced;
  bit on_x;
  bit holding;

  initial begin
    index = cpn_tb_pkg::register_lane($sformatf("%m"));
    live = '0;
    product = '0;
    holding = 0;
    waived_slot = -1;
  end

  // An idle lane has zero operands, so a result is live when its operands were not.
  // A plain multiply (a fill or drain factor) issues with u at zero, and its
  // product leaves on lane_x.
  always @(posedge clk) begin
    live <= {live[Latency+1:0], |{lane_u, lane_v, lane_w}};
    product <= {product[Latency+1:0], lane_u == '0 && lane_v != '0 && lane_w != '0};
    for (int k = Latency + 2; k > 0; k--) slot[k] <= slot[k-1];
    slot[0] <= cpn_pe.issue_tag[cpn_tb_pkg::CPN_PT_SLOT_LSB+:2];
    if (index == 0 && |live) cpn_tb_pkg::lane_busy_cycles++;
  end

  // A value at or above p, so that the lane's range check sees it
  function automatic logic [WORD_W-1:0] high_value();
    logic [WORD_W:0] room;
    logic [WORD_W:0] offset;
    room = (WORD_W + 1)'(1) << WORD_W;
    room -= ctx_p;
    for (int i = 0; i < WORD_W; i += 32) offset[i+:32] = $urandom;
    offset[WORD_W] = 1'b0;
    offset %= room;
    return WORD_W'(ctx_p + offset);
  endfunction

  // A wrong value that stays below p, so that the lane range check alone cannot see it
  function automatic logic [WORD_W-1:0] wrong_value(logic [WORD_W-1:0] right, int mode);
    logic [WORD_W:0] sum;
    logic [WORD_W-1:0] delta;
    logic [WORD_W-1:0] value;
    value = right ^ (WORD_W'(1) << $urandom_range(ctx_k > 1 ? ctx_k - 2 : 0));
    if (mode != 0 || value >= ctx_p) begin
      for (int i = 0; i < WORD_W; i += 32) delta[i+:32] = $urandom;
      delta = ctx_p > 1 ? delta % (ctx_p - 1) + 1 : 1;
      sum = right + delta;
      if (sum >= ctx_p) sum -= ctx_p;
      value = sum[WORD_W-1:0];
    end
    return value;
  endfunction

  // One result port is overwritten for exactly one rising edge: forced after a
  // falling edge, released after the next one. The result that edge samples
  // had its operands in live[Latency-1]. Butterflies are taken inside a run of
  // four live cycles. Step 2 factor multiplies arrive two at a time, so when
  // asked for, a plain multiply is taken on its own.
  //
  // Mode 2 forces a value at or above p on the adder output lane_x_s3 or
  // lane_y_s3 instead, ahead of the lane's range check and of the two output
  // registers, so the range check sees it and the value leaves on lane_x or
  // lane_y two cycles later. The operand checker of cpn_pe_sva assumes
  // operands below p, so it is told to let that lane's value pass
  // (fault_waive) while the value is in flight.
  bit at_s3;
  int ahead;

  always @(negedge clk) begin
    if (holding) begin
      if (at_s3 && on_x) release cpn_pe_lane.lane_x_s3;
      else if (at_s3) release cpn_pe_lane.lane_y_s3;
      else if (on_x) release cpn_pe_lane.lane_x;
      else release cpn_pe_lane.lane_y;
      holding = 0;
    end else if (cpn_tb_pkg::lane_target == index && cpn_tb_pkg::cycle >= cpn_tb_pkg::lane_after) begin
      ahead = cpn_tb_pkg::lane_mode == 2 ? 2 : 0;
      if (&live[Latency-2-ahead+:4] || cpn_tb_pkg::lane_products && product[Latency-1-ahead]) begin
        at_s3 = cpn_tb_pkg::lane_mode == 2;
        on_x = product[Latency-1-ahead] ? 1'b1 : 1'($urandom_range(1));
        if (at_s3) begin
          // Later operands of the tile may descend from the value, until its replay.
          waived_slot = slot[Latency-1-ahead];
          cpn_pe.u_cpn_pe_sva.fault_waive[waived_slot] = 1'b1;
          cpn_tb_pkg::range_waived = 1;
          original = on_x ? cpn_pe_lane.lane_x_s3 : cpn_pe_lane.lane_y_s3;
          forced = high_value();
          if (on_x) force cpn_pe_lane.lane_x_s3 = forced;
          else force cpn_pe_lane.lane_y_s3 = forced;
        end else begin
          original = on_x ? lane_x : lane_y;
          forced = wrong_value(original, cpn_tb_pkg::lane_mode);
          if (on_x) force cpn_pe_lane.lane_x = forced;
          else force cpn_pe_lane.lane_y = forced;
        end
        holding = 1;
        cpn_tb_pkg::lane_target = -1;
        cpn_tb_pkg::lane_forced++;
        cpn_tb_pkg::lane_forced_cycle = cpn_tb_pkg::cycle;
        $display("[%0d] fault: %s.%s forced from %h to %h%s%s", cpn_tb_pkg::cycle, cpn_tb_pkg::lane_path[index],
                 on_x ? "lane_x" : "lane_y", original, forced, at_s3 ? " (_s3, at or above p)" : "",
                 product[Latency-1-ahead] ? " (plain multiply)" : "");
      end
    end
  end

  // The operand check of the slot comes back on when its tile is replayed,
  // which starts the tile again from its source.
  always @(posedge clk) begin
    if (waived_slot >= 0 && cpn_ntt.rb_replay_valid && cpn_ntt.rb_replay_slot == 2'(waived_slot)) begin
      cpn_pe.u_cpn_pe_sva.fault_waive[waived_slot] = 1'b0;
      $display("[%0d] fault: operand check of slot %0d back on at its replay", cpn_tb_pkg::cycle, waived_slot);
      waived_slot = -1;
      cpn_tb_pkg::range_waived = 0;
    end
  end

  always @(negedge clk) begin
    if (cpn_tb_pkg::held_target == index && cpn_tb_pkg::cycle >= cpn_tb_pkg::held_after) begin
      case (cpn_tb_pkg::held_kind)
        1: begin
          cpn_tb_pkg::held_bit = $urandom_range($bits(cpn_pe_lane.lane_mu) - 1);
          cpn_pe_lane.lane_mu[cpn_tb_pkg::held_bit] ^= 1'b1;
        end
        2: begin
          cpn_tb_pkg::held_bit = $urandom_range($bits(cpn_pe_lane.lane_k) - 1);
          cpn_pe_lane.lane_k[cpn_tb_pkg::held_bit] ^= 1'b1;
        end
        default: begin
          cpn_tb_pkg::held_bit = $urandom_range($bits(cpn_pe_lane.lane_p) - 1);
          cpn_pe_lane.lane_p[cpn_tb_pkg::held_bit] ^= 1'b1;
        end
      endcase
      cpn_tb_pkg::held_target = -1;
      cpn_tb_pkg::held_flips++;
      cpn_tb_pkg::held_cycle = cpn_tb_pkg::cycle;
      $display("[%0d] fault: lane_%s bit %0d flipped under %s", cpn_tb_pkg::cycle,
               cpn_tb_pkg::held_kind == 1 ? "mu" : cpn_tb_pkg::held_kind == 2 ? "k" : "p",
               cpn_tb_pkg::held_bit, cpn_tb_pkg::lane_path[index]);
    end
  end

endmodule

bind cpn_pe_lane cpn_pe_hook #(
    .WORD_W(WORD_W)
) u_fault_hook (
    .clk   (clk),
    .ctx_p (ctx_p),
    .ctx_k (ctx_k),
    .lane_u(lane_u),
    .lane_v(lane_v),
    .lane_w(lane_w),
    .lane_x(lane_x),
    .lane_y(lane_y)
);
`endif
