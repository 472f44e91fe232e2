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
  logic [WORD_W-1:0] original;
  logic [WORD_W-1:0] forced;
  bit on_x;
  bit holding;

  initial begin
    index = cpn_tb_pkg::register_lane($sformatf("%m"));
    live = '0;
    product = '0;
    holding = 0;
  end

  // An idle lane has zero operands, so a result is live when its operands were not.
  // A plain multiply (a fill or drain factor) issues with u at zero, and its
  // product leaves on lane_x.
  always @(posedge clk) begin
    live <= {live[Latency+1:0], |{lane_u, lane_v, lane_w}};
    product <= {product[Latency+1:0], lane_u == '0 && lane_v != '0 && lane_w != '0};
    if (index == 0 && |live) cpn_tb_pkg::lane_busy_cycles++;
  end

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
  always @(negedge clk) begin
    if (holding) begin
      if (on_x) release cpn_pe_lane.lane_x;
      else release cpn_pe_lane.lane_y;
      holding = 0;
    end else if (cpn_tb_pkg::lane_target == index && cpn_tb_pkg::cycle >= cpn_tb_pkg::lane_after &&
                 (&live[Latency+1:Latency-2] || cpn_tb_pkg::lane_products && product[Latency-1])) begin
      on_x = product[Latency-1] ? 1'b1 : 1'($urandom_range(1));
      original = on_x ? lane_x : lane_y;
      forced = wrong_value(original, cpn_tb_pkg::lane_mode);
      if (on_x) force cpn_pe_lane.lane_x = forced;
      else force cpn_pe_lane.lane_y = forced;
      holding = 1;
      cpn_tb_pkg::lane_target = -1;
      cpn_tb_pkg::lane_forced++;
      cpn_tb_pkg::lane_forced_cycle = cpn_tb_pkg::cycle;
      $display("[%0d] fault: %s.%s forced from %h to %h%s", cpn_tb_pkg::cycle, cpn_tb_pkg::lane_path[index],
               on_x ? "lane_x" : "lane_y", original, forced, product[Latency-1] ? " (plain multiply)" : "");
    end
  end

  always @(negedge clk) begin
    if (cpn_tb_pkg::held_target == index && cpn_tb_pkg::cycle >= cpn_tb_pkg::held_after) begin
      cpn_tb_pkg::held_bit = $urandom_range($bits(cpn_pe_lane.lane_p) - 1);
      cpn_pe_lane.lane_p[cpn_tb_pkg::held_bit] ^= 1'b1;
      cpn_tb_pkg::held_target = -1;
      cpn_tb_pkg::held_flips++;
      cpn_tb_pkg::held_cycle = cpn_tb_pkg::cycle;
      $display("[%0d] fault: lane_p bit %0d flipped under %s", cpn_tb_pkg::cycle, cpn_tb_pkg::held_bit,
               cpn_tb_pkg::lane_path[index]);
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
