// Modular adder and subtractor of the butterfly, three cycles from operands to results.
module cpn_pe_addsub #(
    parameter integer W = 256
) (
    input  wire         clk,
    input  wire [W-1:0] add_p,      // static during a job
    input  wire [W-1:0] add_u,
    input  wire [W-1:0] add_m,
    output reg  [W-1:0] add_x_s3,   // (u + m) mod p
    output reg  [W-1:0] add_y_s3,   // (u - m) mod p
    output reg          add_cx_s3,  // p was taken off the sum
    output reg          add_cy_s3   // p was added to the difference
);

  localparam integer S = W + 2;

  wire [S-1:0] add_u_ext = {2'b00, add_u};
  wire [S-1:0] add_m_ext = {2'b00, add_m};
  wire [S-1:0] add_p_ext = {2'b00, add_p};

  // THREE-INPUT ROWS
  wire [S-1:0] add_sx_a = add_u_ext ^ add_m_ext ^ ~add_p_ext;
  wire [S-1:0] add_sx_b = ((add_u_ext & add_m_ext) | (add_u_ext & ~add_p_ext) |
                           (add_m_ext & ~add_p_ext)) << 1;
  wire [S-1:0] add_dy_a = add_u_ext ^ ~add_m_ext ^ add_p_ext;
  wire [S-1:0] add_dy_b = ((add_u_ext & ~add_m_ext) | (add_u_ext & add_p_ext) |
                           (~add_m_ext & add_p_ext)) << 1;

  // CANDIDATES
  // Short segments, since m fans out to all four adders and a carry-save level sits in front.
  wire [S-1:0] add_s_s2;  // u + m
  wire [S-1:0] add_sx_s2;  // u + m - p
  wire [S-1:0] add_d_s2;  // u - m
  wire [S-1:0] add_dy_s2;  // u - m + p

  cpn_pe_cpa #(
      .WIDTH(S),
      .SEG  (16)
  ) u_add_s (
      .clk       (clk),
      .cpa_x     (add_u_ext),
      .cpa_y     (add_m_ext),
      .cpa_cin   (1'b0),
      .cpa_sum_s2(add_s_s2)
  );

  cpn_pe_cpa #(
      .WIDTH(S),
      .SEG  (16)
  ) u_add_sx (
      .clk       (clk),
      .cpa_x     (add_sx_a),
      .cpa_y     (add_sx_b),
      .cpa_cin   (1'b1),
      .cpa_sum_s2(add_sx_s2)
  );

  cpn_pe_cpa #(
      .WIDTH(S),
      .SEG  (16)
  ) u_add_d (
      .clk       (clk),
      .cpa_x     (add_u_ext),
      .cpa_y     (~add_m_ext),
      .cpa_cin   (1'b1),
      .cpa_sum_s2(add_d_s2)
  );

  cpn_pe_cpa #(
      .WIDTH(S),
      .SEG  (16)
  ) u_add_dy (
      .clk       (clk),
      .cpa_x     (add_dy_a),
      .cpa_y     (add_dy_b),
      .cpa_cin   (1'b1),
      .cpa_sum_s2(add_dy_s2)
  );

  // SELECT
  always @(posedge clk) begin
    add_cx_s3 <= ~add_sx_s2[S-1];
    add_x_s3  <= add_sx_s2[S-1] ? add_s_s2[W-1:0] : add_sx_s2[W-1:0];
    add_cy_s3 <= add_d_s2[S-1];
    add_y_s3  <= add_d_s2[S-1] ? add_dy_s2[W-1:0] : add_d_s2[W-1:0];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Bits above W of the selected candidate are zero without a fault, and the residue check sees them.
  wire add_unused = |{add_s_s2[S-1:W], add_sx_s2[S-2:W], add_d_s2[S-2:W], add_dy_s2[S-1:W]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
