// Barrett reduction of a double-width product, with the quotient exposed for the residue check.
module cpn_barrett #(
    parameter integer W      = 256,
    parameter integer K_W    = 9,
    parameter integer CSA_TM = 2,    // tree stages of t * mu
    parameter integer CSA_QP = 2     // tree stages of q * p
) (
    input  wire           clk,
    // field constants, static during a job
    input  wire [    W:0] brt_mu,
    input  wire [  W-1:0] brt_p,
    input  wire [K_W-1:0] brt_k,
    // product, and results Q_LAT and R_LAT cycles later
    input  wire [2*W-1:0] brt_x,
    output wire [  W-1:0] brt_q,
    output reg  [  W-1:0] brt_r,
    output reg  [    1:0] brt_corr,
    output reg            brt_over   // remainder not below 2^W, with brt_r
);

  localparam integer TM_LAT = 4 + CSA_TM;  // shift, then tiles and tree
  localparam integer Q_LAT = TM_LAT + 4;  // adder, shift
  localparam integer QP_LAT = Q_LAT + 2 + CSA_QP;  // then candidate rows, adder and select
  localparam integer R_W = W + 2;  // remainder candidates below 3p, signed

  // FIELD CONSTANTS
  reg [K_W-1:0] brt_k_down;  // k - 1
  reg [K_W-1:0] brt_k_up;  // k + 1
  reg [R_W-1:0] brt_p_neg;  // ones' complement of p
  reg [R_W-1:0] brt_p2_neg;  // ones' complement of 2p

  always @(posedge clk) begin
    brt_k_down <= brt_k - {{(K_W - 1) {1'b0}}, 1'b1};
    brt_k_up   <= brt_k + {{(K_W - 1) {1'b0}}, 1'b1};
    brt_p_neg  <= ~{2'b00, brt_p};
    brt_p2_neg <= ~{1'b0, brt_p, 1'b0};
  end

  // T = FLOOR(X / 2^(K-1)), UP TO W + 1 BITS
  wire [W:0] brt_t;

  cpn_barrett_shift #(
      .IN_W (2 * W),
      .OUT_W(W + 1),
      .AMT_W(K_W)
  ) u_shift_t (
      .clk       (clk),
      .shf_in    (brt_x),
      .shf_amount(brt_k_down),
      .shf_out_s2(brt_t)
  );

  // T * MU
  // Both factors may have bit W set, so the W x W product gets three correction rows.
  wire [W-1:0] brt_t_low = brt_t[W-1:0];
  wire [W-1:0] brt_mu_low = brt_mu[W-1:0];
  wire brt_t_top = brt_t[W];
  wire brt_mu_top = brt_mu[W];
  wire [2*W+1:0] brt_tm_sum;
  wire [2*W+1:0] brt_tm_carry;

  wire [3*(2*W+2)-1:0] brt_tm_addend = {
    {1'b0, brt_t_top & brt_mu_top, {(2 * W) {1'b0}}},
    {2'b00, {W{brt_mu_top}} & brt_t_low, {W{1'b0}}},
    {2'b00, {W{brt_t_top}} & brt_mu_low, {W{1'b0}}}
  };

  cpn_mul_kara #(
      .W         (W),
      .OUT_W     (2 * W + 2),
      .ADDENDS   (3),
      .CSA_STAGES(CSA_TM)
  ) u_mul_tm (
      .clk       (clk),
      .mul_a     (brt_t_low),
      .mul_b     (brt_mu_low),
      .mul_addend(brt_tm_addend),
      .mul_sum   (brt_tm_sum),
      .mul_carry (brt_tm_carry)
  );

  wire [2*W+1:0] brt_tm;

  cpn_pe_cpa #(
      .WIDTH(2 * W + 2)
  ) u_add_tm (
      .clk       (clk),
      .cpa_x     (brt_tm_sum),
      .cpa_y     (brt_tm_carry),
      .cpa_cin   (1'b0),
      .cpa_sum_s2(brt_tm)
  );

  // Q = FLOOR(T * MU / 2^(K+1))
  cpn_barrett_shift #(
      .IN_W (2 * W + 2),
      .OUT_W(W),
      .AMT_W(K_W)
  ) u_shift_q (
      .clk       (clk),
      .shf_in    (brt_tm),
      .shf_amount(brt_k_up),
      .shf_out_s2(brt_q)
  );

  // Q * P, LOW R_W BITS
  wire [R_W-1:0] brt_qp_sum;
  wire [R_W-1:0] brt_qp_carry;

  cpn_mul_kara #(
      .W         (W),
      .OUT_W     (R_W),
      .ADDENDS   (1),
      .CSA_STAGES(CSA_QP)
  ) u_mul_qp (
      .clk       (clk),
      .mul_a     (brt_q),
      .mul_b     (brt_p),
      .mul_addend({R_W{1'b0}}),
      .mul_sum   (brt_qp_sum),
      .mul_carry (brt_qp_carry)
  );

  // REMAINDER CANDIDATES X - QP - JP, J = 0..2
  wire [R_W-1:0] brt_x_low;

  cpn_pe_delay #(
      .WIDTH(R_W),
      .DEPTH(QP_LAT)
  ) u_delay_x (
      .clk    (clk),
      .dly_in (brt_x[R_W-1:0]),
      .dly_out(brt_x_low)
  );

  wire [R_W-1:0] brt_r0;
  wire [R_W-1:0] brt_r1;
  wire [R_W-1:0] brt_r2;

  cpn_barrett_rem #(
      .WIDTH(R_W)
  ) u_rem0 (
      .clk      (clk),
      .rem_x    (brt_x_low),
      .rem_sum  (brt_qp_sum),
      .rem_carry(brt_qp_carry),
      .rem_neg  ({R_W{1'b0}}),
      .rem_bias (2'd2),
      .rem_out  (brt_r0)
  );

  cpn_barrett_rem #(
      .WIDTH(R_W)
  ) u_rem1 (
      .clk      (clk),
      .rem_x    (brt_x_low),
      .rem_sum  (brt_qp_sum),
      .rem_carry(brt_qp_carry),
      .rem_neg  (brt_p_neg),
      .rem_bias (2'd3),
      .rem_out  (brt_r1)
  );

  cpn_barrett_rem #(
      .WIDTH(R_W)
  ) u_rem2 (
      .clk      (clk),
      .rem_x    (brt_x_low),
      .rem_sum  (brt_qp_sum),
      .rem_carry(brt_qp_carry),
      .rem_neg  (brt_p2_neg),
      .rem_bias (2'd3),
      .rem_out  (brt_r2)
  );

  // SELECT
  // The estimate is at most two below the quotient, so the least non-negative candidate is taken.
  // The bits it drops above W must be zero. They are flagged, because a quotient error that is a
  // multiple of 2^32 can leave the residue check balanced.
  always @(posedge clk) begin
    if (!brt_r2[R_W-1]) begin
      brt_r    <= brt_r2[W-1:0];
      brt_corr <= 2'd2;
      brt_over <= brt_r2[W];
    end else if (!brt_r1[R_W-1]) begin
      brt_r    <= brt_r1[W-1:0];
      brt_corr <= 2'd1;
      brt_over <= brt_r1[W];
    end else begin
      brt_r    <= brt_r0[W-1:0];
      brt_corr <= 2'd0;
      brt_over <= brt_r0[R_W-1] | brt_r0[W];
    end
  end

endmodule
