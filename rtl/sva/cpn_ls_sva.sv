// Detection latency and stickiness of the lockstep mismatch.
module cpn_ls_sva #(
    parameter integer OUT_W = 64
) (
    input logic clk,
    input logic rst_n,

    input logic             clear,
    input logic             mismatch,
    input logic [OUT_W-1:0] shadow_out,
    input logic [OUT_W-1:0] out_d2_q,
    input logic             settling
);

  default clocking cb @(posedge clk);
  endclocking

  wire  diverged = (shadow_out != out_d2_q) && !settling;

  // history for the one-expression form
  logic diverged_d1;
  logic diverged_d2;
  logic cleared_d1;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diverged_d1 <= 1'b0;
      diverged_d2 <= 1'b0;
      cleared_d1  <= 1'b0;
    end else begin
      diverged_d1 <= diverged;
      diverged_d2 <= diverged_d1;
      cleared_d1  <= clear;
    end
  end

  // DETECTION
  a_flag_within_two :
  assert property (disable iff (!rst_n || clear) diverged |-> ##[1:2] mismatch);
  a_sticky :
  assert property (disable iff (!rst_n) mismatch && !clear |=> mismatch);
  a_cleared :
  assert property (disable iff (!rst_n) clear |=> !mismatch);

  f_flag_within_two :
  assert property (@(posedge clk) !rst_n || clear || cleared_d1 || !diverged_d2 || mismatch);

  // NO FALSE ALARM
  a_cause :
  assert property (disable iff (!rst_n) $rose(mismatch) |-> $past(diverged, 2));

endmodule

bind cpn_ls cpn_ls_sva #(
    .OUT_W(OUT_W)
) u_ls_sva (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .mismatch(mismatch),
    .shadow_out(shadow_out),
    .out_d2_q(out_d2_q),
    .settling(settling)
);
