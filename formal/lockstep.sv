// Formal harness for lockstep mismatch detection in cpn_ls.

// The proof script cuts the shadow units' outputs (shadow_out is a free value in
// every cycle), so detection holds for any shadow behaviour. Divergence is judged
// against this harness's own two-cycle history of the primary outputs, and the
// request compare of the release gates against the same history of the port
// requests at the bottom of the primary outputs.
module formal_lockstep #(
    parameter integer IN_W     = 2646,
    parameter integer OUT_W    = 3105,
    parameter integer SHADOW   = 1,
    parameter integer REQ      = 1,
    parameter integer LANES    = 16,
    parameter integer LOG_TILE = 14
) (
    input logic             clk,
    input logic             rst_n,
    input logic [ IN_W-1:0] pri_in,
    input logic [OUT_W-1:0] pri_out,
    input logic             pri_table,
    input logic             clear
);

  localparam integer SETTLE = 3;  // cycles after reset or clear that compare old state
  localparam integer PORT_REQ_W = 66;  // one AR or AW request: valid, ID, address, length, size, burst
  localparam integer REQ_W = REQ == 1 ? 4 * PORT_REQ_W : 1;

  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  u_reset :
  assume property (@(posedge clk) started || !rst_n);

  wire mismatch;
  wire table_split;
  wire agree;
  wire [3:0] req_match;
  wire [3:0] req_same;
  wire [4*PORT_REQ_W-1:0] shadow_req;

  cpn_ls #(
      .IN_W    (IN_W),
      .OUT_W   (OUT_W),
      .SHADOW  (SHADOW),
      .REQ     (REQ),
      .LANES   (LANES),
      .WORD_W  (256),
      .LOG_TILE(LOG_TILE)
  ) u_ls (
      .clk     (clk),
      .rst_n   (rst_n),
      .pri_in  (pri_in),
      .pri_out (pri_out),
      .pri_table(pri_table),
      .clear   (clear),
      .mismatch (mismatch),
      .table_split(table_split),
      .agree    (agree),
      .req_match(req_match),
      .req_same (req_same),
      .shadow_req(shadow_req)
  );

  // REFERENCE HISTORY
  logic [OUT_W-1:0] out_h1;
  logic [OUT_W-1:0] out_h2;
  logic [ IN_W-1:0] in_h1;
  logic [ IN_W-1:0] in_h2;
  logic [      1:0] quiet;  // cycles since reset or clear, saturating
  logic             diverged_h1;
  logic             diverged_h2;
  logic             clear_h1;
  logic             equal_h1;  // shadow outputs equal the primary's two back
  logic             mismatch_h1;
  logic             live_h1;  // out of reset in the previous cycle
  logic             live_h2;
  logic [REQ_W-1:0] req_out_h3;  // the primary's port requests three back
  logic [REQ_W-1:0] req_shadow_h1;  // the shadow's one back

  wire              armed = (quiet == 2'(SETTLE)) && !clear;
  wire              diverged = armed && (u_ls.shadow_out != out_h2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_h1      <= '0;
      out_h2      <= '0;
      in_h1       <= '0;
      in_h2       <= '0;
      quiet       <= 2'd0;
      diverged_h1 <= 1'b0;
      diverged_h2 <= 1'b0;
      clear_h1    <= 1'b0;
      equal_h1    <= 1'b0;
      mismatch_h1 <= 1'b0;
      live_h1     <= 1'b0;
      live_h2     <= 1'b0;
      req_out_h3  <= '0;
      req_shadow_h1 <= '0;
    end else begin
      out_h1      <= pri_out;
      out_h2      <= out_h1;
      in_h1       <= pri_in;
      in_h2       <= in_h1;
      quiet       <= clear ? 2'd0 : (quiet == 2'(SETTLE)) ? quiet : quiet + 2'd1;
      diverged_h1 <= diverged;
      diverged_h2 <= diverged_h1;
      clear_h1    <= clear;
      equal_h1    <= u_ls.shadow_out == out_h2;
      mismatch_h1 <= mismatch;
      live_h1     <= 1'b1;
      live_h2     <= live_h1;
      req_out_h3  <= out_h2[REQ_W-1:0];
      req_shadow_h1 <= u_ls.shadow_out[REQ_W-1:0];
    end
  end

  // PROPERTIES
  // Flagged two cycles after the divergence unless a clear came between.
  a_ls_detect :
  assert property (@(posedge clk) !rst_n || !diverged_h2 || clear_h1 || mismatch);
  a_ls_sticky :
  assert property (@(posedge clk) !rst_n || !live_h1 || !mismatch_h1 || clear_h1 || mismatch);
  a_ls_table_cleared :
  assert property (@(posedge clk) !rst_n || !clear_h1 || !table_split);
  a_ls_cleared :
  assert property (@(posedge clk) !rst_n || !clear_h1 || !mismatch);
  a_ls_cause :
  assert property (@(posedge clk) !rst_n || !mismatch || mismatch_h1 || diverged_h2);
  a_ls_reset :
  assert property (@(posedge clk) live_h1 || !mismatch);
  // The release gate trusts agree only when the shadow's outputs of the last
  // cycle and the one before equal the primary's of two cycles earlier.
  a_ls_agree :
  assert property (@(posedge clk) !rst_n || !agree ||
      (equal_h1 && !diverged_h2 && !mismatch_h1 && !clear_h1));

  // A release gate offers a request only when the shadow made it: each
  // request compare says exactly that the primary offered a request two
  // cycles back and that the shadow's request now is the same, in every
  // field. The backstop of the gates reads the shadow's requests as they are.
  generate
    if (REQ == 1) begin : g_req
      genvar k;
      for (k = 0; k < 4; k = k + 1) begin : g_port
        wire [PORT_REQ_W-1:0] primary = out_h2[PORT_REQ_W*k+:PORT_REQ_W];
        wire [PORT_REQ_W-1:0] shadow = u_ls.shadow_out[PORT_REQ_W*k+:PORT_REQ_W];
        a_ls_req_match :
        assert property (@(posedge clk) !rst_n ||
            req_match[k] == (primary[PORT_REQ_W-1] && shadow == primary));
        a_ls_req_same :
        assert property (@(posedge clk) !rst_n || req_same[k] == (shadow == primary));
`ifndef FORMAL
        a_sim_req_match :
        assert property (@(posedge clk) disable iff (!rst_n) req_match[k] |->
            $past(pri_out[PORT_REQ_W*k+PORT_REQ_W-1], 2) &&
            u_ls.shadow_out[PORT_REQ_W*k+:PORT_REQ_W] == $past(pri_out[PORT_REQ_W*k+:PORT_REQ_W], 2));
`endif
      end
      a_ls_shadow_req :
      assert property (@(posedge clk) !rst_n || shadow_req == u_ls.shadow_out[4*PORT_REQ_W-1:0]);
    end else begin : g_no_req
      a_ls_req_open :
      assert property (@(posedge clk) !rst_n || (req_match == 4'b1111 && req_same == 4'b1111));
    end
  endgenerate

  // The shadow units see the primary inputs exactly two cycles late.
  generate
    if (SHADOW == 1) begin : g_inputs
      a_ls_input_delay :
      assert property (@(posedge clk) !rst_n || (u_ls.g_units.in_d1_q == in_h1 &&
          u_ls.g_units.in_d2_q == in_h2));
    end
  endgenerate

  // STATE INVARIANTS
  // These tie the unit's delay line, settle window and chunk flags to the
  // harness history. Each holds on its own, and together they make the
  // properties above inductive at a small depth.
  wire [2:0] settle_expect = (quiet == 2'd3) ? 3'b000 : (3'b001 << quiet);
  wire [2:0] settle_low = (3'b001 << quiet) - 3'b001;
  a_ls_output_delay :
  assert property (@(posedge clk) !rst_n || (u_ls.out_d1_q == out_h1 && u_ls.out_d2_q == out_h2));
  a_ls_settle :
  assert property (@(posedge clk) !rst_n ||
      (u_ls.settle_q & (settle_low | settle_expect)) == settle_expect);
  a_ls_chunks :
  assert property (@(posedge clk) !rst_n || (|u_ls.chunk_diff_q) == diverged_h1);

`ifndef FORMAL
  // SIMULATION FORMS
  a_sim_detect :
  assert property (@(posedge clk) disable iff (!rst_n) diverged && !clear ##1 !clear |-> ##[0:1] mismatch);
  a_sim_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) mismatch && !clear |=> mismatch);
  a_sim_table_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !table_split);
  a_sim_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) clear |=> !mismatch);
  a_sim_cause :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(mismatch) |-> $past(diverged, 2));
  a_sim_agree :
  assert property (@(posedge clk) disable iff (!rst_n) agree |-> $past(!diverged && !mismatch));
`endif

endmodule
