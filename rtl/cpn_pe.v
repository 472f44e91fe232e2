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
    output wire [       LANES-1:0] out_err_range
);

endmodule
