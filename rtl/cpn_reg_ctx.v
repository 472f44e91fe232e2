// Four field contexts with word parity and the derived bit length of p.
module cpn_reg_ctx (
    input wire clk,
    input wire rst_n,

    // register port, word index inside one context
    input  wire        wr_en,
    input  wire [ 1:0] wr_ctx,
    input  wire [ 4:0] wr_word,
    input  wire [31:0] wr_data,
    input  wire [ 3:0] wr_strb,
    input  wire [ 1:0] rd_ctx,
    input  wire [ 4:0] rd_word,
    output reg  [31:0] rd_data,
    output wire        changed,  // P or MU of any context written

    // snapshot for a job
    input  wire [  1:0] snap_ctx,
    output wire [255:0] snap_p,
    output wire [256:0] snap_mu,
    output wire [  8:0] snap_k,
    output wire [ 17:0] snap_par,    // P words, MU words, K
    output wire         snap_valid,
    output wire         k_busy
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer CTXS = 4;
  localparam integer P_WORDS = 8;
  localparam integer MU_WORDS = 9;
  localparam [4:0] P_WORD = CPN_R_CTX_P[6:2];
  localparam [4:0] MU_WORD = CPN_R_CTX_MU[6:2];
  localparam [4:0] K_WORD = CPN_R_CTX_K[6:2];
  localparam [4:0] VALID_WORD = CPN_R_CTX_VALID[6:2];

  // STORAGE
  reg [31:0] p_q[0:CTXS*P_WORDS-1];
  reg [P_WORDS-1:0] p_par_q[0:CTXS-1];
  reg [31:0] mu_q[0:CTXS*(MU_WORDS-1)-1];
  reg mu_top_q[0:CTXS-1];  // bit 256
  // The check bit of the one-bit top word of mu equals that bit, and keep
  // stops synthesis from joining the two.
  (* keep *) reg [MU_WORDS-1:0] mu_par_q[0:CTXS-1];
  reg [CPN_K_W-1:0] k_q[0:CTXS-1];
  reg k_par_q[0:CTXS-1];
  reg valid_q[0:CTXS-1];

  // WRITE MERGE
  wire [31:0] byte_mask = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};
  wire [4:0] p_index = wr_word - P_WORD;
  wire [4:0] mu_index = wr_word - MU_WORD;
  wire hit_p = (p_index < P_WORDS[4:0]);
  wire hit_mu = (mu_index < MU_WORDS[4:0]);
  wire hit_valid = (wr_word == VALID_WORD);
  wire [4:0] p_slot = {wr_ctx, p_index[2:0]};
  wire [4:0] mu_slot = {wr_ctx, mu_index[2:0]};
  wire mu_is_top = (mu_index == MU_WORDS[4:0] - 5'd1);
  wire [31:0] p_old = p_q[p_slot];
  wire [31:0] mu_old = mu_is_top ? {31'd0, mu_top_q[wr_ctx]} : mu_q[mu_slot];
  wire [31:0] p_new = (p_old & ~byte_mask) | (wr_data & byte_mask);
  wire [31:0] mu_new = (mu_old & ~byte_mask) | (wr_data & byte_mask);
  wire any_strb = |wr_strb;
  wire wr_p = wr_en & any_strb & hit_p;
  wire wr_mu = wr_en & any_strb & hit_mu;
  wire wr_valid = wr_en & wr_strb[0] & hit_valid;

  // K PIPELINE
  reg k_req_q;
  reg [1:0] k_req_ctx_q;
  reg k_s1_q;
  reg [1:0] k_s1_ctx_q;
  reg [P_WORDS-1:0] k_s1_nz_q;
  reg [5*P_WORDS-1:0] k_s1_top_q;
  reg k_s2_q;
  reg [1:0] k_s2_ctx_q;
  reg [CPN_K_W-1:0] k_s2_value_q;

  // highest set bit of each word of p
  reg [P_WORDS-1:0] word_nz;
  reg [5*P_WORDS-1:0] word_top;
  integer w;
  integer b;
  always @* begin
    word_nz  = {P_WORDS{1'b0}};
    word_top = {5 * P_WORDS{1'b0}};
    for (w = 0; w < P_WORDS; w = w + 1) begin
      word_nz[w] = |p_q[{k_req_ctx_q, w[2:0]}];
      for (b = 0; b < 32; b = b + 1) begin
        if (p_q[{k_req_ctx_q, w[2:0]}][b]) word_top[5*w+:5] = b[4:0];
      end
    end
  end

  // highest nonzero word
  reg [CPN_K_W-1:0] k_pick;
  integer v;
  always @* begin
    k_pick = {CPN_K_W{1'b0}};
    for (v = 0; v < P_WORDS; v = v + 1) begin
      if (k_s1_nz_q[v]) k_pick = {1'b0, v[2:0], k_s1_top_q[5*v+:5]} + 9'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_req_q <= 1'b0;
      k_req_ctx_q <= 2'd0;
      k_s1_q <= 1'b0;
      k_s1_ctx_q <= 2'd0;
      k_s1_nz_q <= {P_WORDS{1'b0}};
      k_s1_top_q <= {5 * P_WORDS{1'b0}};
      k_s2_q <= 1'b0;
      k_s2_ctx_q <= 2'd0;
      k_s2_value_q <= {CPN_K_W{1'b0}};
    end else begin
      k_req_q <= wr_p;
      if (wr_p) k_req_ctx_q <= wr_ctx;
      k_s1_q <= k_req_q;
      if (k_req_q) begin
        k_s1_ctx_q <= k_req_ctx_q;
        k_s1_nz_q  <= word_nz;
        k_s1_top_q <= word_top;
      end
      k_s2_q <= k_s1_q;
      if (k_s1_q) begin
        k_s2_ctx_q   <= k_s1_ctx_q;
        k_s2_value_q <= k_pick;
      end
    end
  end

  assign k_busy = wr_p | k_req_q | k_s1_q | k_s2_q;

  // CONTEXT REGISTERS
  integer c;
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (c = 0; c < CTXS; c = c + 1) begin
        p_par_q[c]  <= {P_WORDS{1'b0}};
        mu_top_q[c] <= 1'b0;
        mu_par_q[c] <= {MU_WORDS{1'b0}};
        k_q[c]      <= {CPN_K_W{1'b0}};
        k_par_q[c]  <= 1'b0;
        valid_q[c]  <= 1'b0;
      end
      for (i = 0; i < CTXS * P_WORDS; i = i + 1) p_q[i] <= 32'd0;
      for (i = 0; i < CTXS * (MU_WORDS - 1); i = i + 1) mu_q[i] <= 32'd0;
    end else begin
      if (wr_p) begin
        p_q[p_slot] <= p_new;
        p_par_q[wr_ctx][p_index[2:0]] <= ^p_new;
      end

      if (wr_mu) begin
        if (mu_is_top) mu_top_q[wr_ctx] <= mu_new[0];
        else mu_q[mu_slot] <= mu_new;
        mu_par_q[wr_ctx][mu_index[3:0]] <= mu_is_top ? mu_new[0] : ^mu_new;
      end

      if (wr_p || wr_mu) valid_q[wr_ctx] <= 1'b0;
      else if (wr_valid) valid_q[wr_ctx] <= wr_data[0];

      if (k_s2_q) begin
        k_q[k_s2_ctx_q] <= k_s2_value_q;
        k_par_q[k_s2_ctx_q] <= ^k_s2_value_q;
      end
    end
  end

  // READ PORT
  wire [4:0] rd_p_index = rd_word - P_WORD;
  wire [4:0] rd_mu_index = rd_word - MU_WORD;
  wire [4:0] rd_mu_slot = {rd_ctx, rd_mu_index[2:0]};
  always @* begin
    rd_data = 32'd0;
    if (rd_p_index < P_WORDS[4:0]) begin
      rd_data = p_q[{rd_ctx, rd_p_index[2:0]}];
    end else if (rd_mu_index == MU_WORDS[4:0] - 5'd1) begin
      rd_data = {31'd0, mu_top_q[rd_ctx]};
    end else if (rd_mu_index < MU_WORDS[4:0]) begin
      rd_data = mu_q[rd_mu_slot];
    end else if (rd_word == K_WORD) begin
      rd_data = {{(32 - CPN_K_W) {1'b0}}, k_q[rd_ctx]};
    end else if (rd_word == VALID_WORD) begin
      rd_data = {31'd0, valid_q[rd_ctx]};
    end
  end

  // SNAPSHOT MUX
  genvar g;
  generate
    for (g = 0; g < P_WORDS; g = g + 1) begin : g_snap_p
      assign snap_p[32*g+:32] = p_q[{snap_ctx, g[2:0]}];
    end
    for (g = 0; g < MU_WORDS - 1; g = g + 1) begin : g_snap_mu
      assign snap_mu[32*g+:32] = mu_q[{snap_ctx, g[2:0]}];
    end
  endgenerate

  assign snap_mu[CPN_MU_W-1] = mu_top_q[snap_ctx];
  assign snap_k = k_q[snap_ctx];
  assign snap_par = {k_par_q[snap_ctx], mu_par_q[snap_ctx], p_par_q[snap_ctx]};
  assign snap_valid = valid_q[snap_ctx];
  assign changed = wr_p | wr_mu;

endmodule
