// Sixteen butterfly lanes with a shared issue port and residue checks.
module cpn_pe #(
    parameter integer LANES  = 16,
    parameter integer WORD_W = 256
) (
    input wire clk,
    input wire rst_n,

    // field constants of the running job
    input wire [WORD_W-1:0] ctx_p,
    input wire [  WORD_W:0] ctx_mu,
    input wire [       8:0] ctx_k,
    input wire [WORD_W-1:0] ctx_ninv,

    // word parity of p, mu and k, and of N^-1, kept with the job
    input wire [WORD_W/16+1:0] ctx_par,
    input wire [WORD_W/32-1:0] ctx_ninv_par,

    // issue, from cpn_seq
    input wire             issue_valid,
    input wire [      1:0] issue_src,      // CPN_SRC_*
    input wire             issue_op,       // CPN_OP_*
    input wire [LANES-1:0] issue_lane_en,
    input wire [     47:0] issue_tag,

    // compute operands, from cpn_cbuf and cpn_tbuf
    input wire [LANES*WORD_W-1:0] cmp_u,
    input wire [LANES*WORD_W-1:0] cmp_v,
    input wire [LANES*WORD_W-1:0] cmp_w,

    // fill-path multiply operands, from cpn_rd
    input wire [LANES*WORD_W-1:0] fill_a,
    input wire [LANES*WORD_W-1:0] fill_b,

    // drain-path multiply operands, from cpn_cbuf and cpn_rd
    input wire [LANES*WORD_W-1:0] drain_a,
    input wire [LANES*WORD_W-1:0] drain_b,

    // results, CPN_PE_LAT cycles after issue
    output wire                    out_valid,
    output wire [       LANES-1:0] out_lane_en,
    output wire [            47:0] out_tag,
    output wire [LANES*WORD_W-1:0] out_x,
    output wire [LANES*WORD_W-1:0] out_y,
    output wire [       LANES-1:0] out_err_residue,
    output wire [       LANES-1:0] out_err_range,
    output wire                    out_err_const     // a held constant failed its parity
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // OPERAND SELECT
  // An idle or disabled lane gets zero operands, so it computes a clean zero and never flags.
  // A multiply clears the addend, which leaves (-a b) mod p on out_y. Source code 3 reads as compute.
  wire         pe_sel_fill = issue_src == CPN_SRC_FILL;
  wire         pe_sel_drain = issue_src == CPN_SRC_DRAIN;
  wire         pe_sel_compute = ~pe_sel_fill & ~pe_sel_drain;
  wire         pe_add_u = issue_op == CPN_OP_BFLY;

  // RESIDUE OF P
  wire [127:0] pe_ctx_rp;

  cpn_residue #(
      .WIDTH(WORD_W),
      .RES_W(64)
  ) u_res_p (
      .res_value(ctx_p),
      .res_sum  (pe_ctx_rp[63:0]),
      .res_carry(pe_ctx_rp[127:64])
  );

  wire [LANES*WORD_W-1:0] pe_lane_x;
  wire [LANES*WORD_W-1:0] pe_lane_y;
  wire [       LANES-1:0] pe_lane_err_residue;
  wire [       LANES-1:0] pe_lane_err_range;
  wire [       LANES-1:0] pe_lane_err_const;

  genvar lane;
  genvar source;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire live = issue_valid & issue_lane_en[lane];
      wire [WORD_W-1:0] op_u = {WORD_W{live & pe_add_u}} & cmp_u[lane*WORD_W+:WORD_W];
      wire [WORD_W-1:0] op_v = ({WORD_W{live & pe_sel_compute}} & cmp_v[lane*WORD_W+:WORD_W]) |
                               ({WORD_W{live & pe_sel_fill}} & fill_a[lane*WORD_W+:WORD_W]) |
                               ({WORD_W{live & pe_sel_drain}} & drain_a[lane*WORD_W+:WORD_W]);
      wire [WORD_W-1:0] op_w = ({WORD_W{live & pe_sel_compute}} & cmp_w[lane*WORD_W+:WORD_W]) |
                               ({WORD_W{live & pe_sel_fill}} & fill_b[lane*WORD_W+:WORD_W]) |
                               ({WORD_W{live & pe_sel_drain}} & drain_b[lane*WORD_W+:WORD_W]);

      // Residues are taken from every source ahead of the select and go through a select of their
      // own, so that the lane sees a wrong operand word as a residue mismatch.
      wire [6*WORD_W-1:0] mul_source = {
        drain_b[lane*WORD_W+:WORD_W],
        drain_a[lane*WORD_W+:WORD_W],
        fill_b[lane*WORD_W+:WORD_W],
        fill_a[lane*WORD_W+:WORD_W],
        cmp_w[lane*WORD_W+:WORD_W],
        cmp_v[lane*WORD_W+:WORD_W]
      };
      wire [6*128-1:0] mul_source_res;
      wire [63:0] add_source_res;

      cpn_residue #(
          .WIDTH(WORD_W)
      ) u_res_u (
          .res_value(cmp_u[lane*WORD_W+:WORD_W]),
          .res_sum  (add_source_res[31:0]),
          .res_carry(add_source_res[63:32])
      );

      for (source = 0; source < 6; source = source + 1) begin : g_res
        cpn_residue #(
            .WIDTH(WORD_W),
            .RES_W(64)
        ) u_res (
            .res_value(mul_source[source*WORD_W+:WORD_W]),
            .res_sum  (mul_source_res[128*source+:64]),
            .res_carry(mul_source_res[128*source+64+:64])
        );
      end

      wire [63:0] op_ru = {64{live & pe_add_u}} & add_source_res;
      wire [127:0] op_rv = ({128{live & pe_sel_compute}} & mul_source_res[0+:128]) |
                           ({128{live & pe_sel_fill}} & mul_source_res[256+:128]) |
                           ({128{live & pe_sel_drain}} & mul_source_res[512+:128]);
      wire [127:0] op_rw = ({128{live & pe_sel_compute}} & mul_source_res[128+:128]) |
                           ({128{live & pe_sel_fill}} & mul_source_res[384+:128]) |
                           ({128{live & pe_sel_drain}} & mul_source_res[640+:128]);

      cpn_pe_lane #(
          .WORD_W(WORD_W)
      ) u_lane (
          .clk             (clk),
          .ctx_p           (ctx_p),
          .ctx_mu          (ctx_mu),
          .ctx_k           (ctx_k),
          .ctx_rp          (pe_ctx_rp),
          .ctx_par         (ctx_par),
          .lane_u          (op_u),
          .lane_v          (op_v),
          .lane_w          (op_w),
          .lane_ru         (op_ru),
          .lane_rv         (op_rv),
          .lane_rw         (op_rw),
          .lane_x          (pe_lane_x[lane*WORD_W+:WORD_W]),
          .lane_y          (pe_lane_y[lane*WORD_W+:WORD_W]),
          .lane_err_residue(pe_lane_err_residue[lane]),
          .lane_err_range  (pe_lane_err_range[lane]),
          .lane_err_const  (pe_lane_err_const[lane])
      );
    end
  endgenerate

  // ISSUE CONTROL, DELAYED WITH THE LANES
  reg [CPN_PE_LAT-1:0] pe_valid_pipe;
  reg [CPN_PE_LAT*LANES-1:0] pe_lane_en_pipe;
  reg [CPN_PE_LAT*48-1:0] pe_tag_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_valid_pipe   <= {CPN_PE_LAT{1'b0}};
      pe_lane_en_pipe <= {(CPN_PE_LAT * LANES) {1'b0}};
    end else begin
      pe_valid_pipe   <= {pe_valid_pipe[CPN_PE_LAT-2:0], issue_valid};
      pe_lane_en_pipe <= {pe_lane_en_pipe[CPN_PE_LAT*LANES-LANES-1:0], issue_lane_en};
    end
  end

  always @(posedge clk) pe_tag_pipe <= {pe_tag_pipe[CPN_PE_LAT*48-49:0], issue_tag};

  // CONSTANT CHECKS
  // A lane reports its held constants while it has work in flight. N^-1 is
  // held outside the lanes and is checked whenever any lane has work.
  localparam integer WORDS = WORD_W / 32;

  reg     [LANES-1:0] pe_lane_busy;
  reg     [WORDS-1:0] pe_ninv_par_now;
  reg                 pe_ninv_bad;
  reg                 pe_const_bad;
  integer             stage;
  integer             word;

  always @* begin
    pe_lane_busy = {LANES{1'b0}};
    for (stage = 0; stage < CPN_PE_LAT; stage = stage + 1) begin
      pe_lane_busy = pe_lane_busy |
          ({LANES{pe_valid_pipe[stage]}} & pe_lane_en_pipe[stage*LANES+:LANES]);
    end
    for (word = 0; word < WORDS; word = word + 1) begin
      pe_ninv_par_now[word] = ^ctx_ninv[32*word+:32];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_ninv_bad  <= 1'b0;
      pe_const_bad <= 1'b0;
    end else begin
      pe_ninv_bad  <= |(pe_ninv_par_now ^ ctx_ninv_par);
      pe_const_bad <= |(pe_lane_err_const & pe_lane_busy) || (pe_ninv_bad && |pe_lane_busy);
    end
  end

  assign out_err_const = pe_const_bad;

  // RESULTS
  wire [LANES-1:0] pe_live_out = {LANES{out_valid}} & out_lane_en;

  assign out_valid       = pe_valid_pipe[CPN_PE_LAT-1];
  assign out_lane_en     = pe_lane_en_pipe[CPN_PE_LAT*LANES-1-:LANES];
  assign out_tag         = pe_tag_pipe[CPN_PE_LAT*48-1-:48];
  assign out_x           = pe_lane_x;
  assign out_y           = pe_lane_y;
  assign out_err_residue = pe_lane_err_residue & pe_live_out;
  assign out_err_range   = pe_lane_err_range & pe_live_out;

endmodule
