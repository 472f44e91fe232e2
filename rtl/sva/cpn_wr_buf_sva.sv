// Drain buffer checker: one access a cycle on every buffer RAM.
module cpn_wr_buf_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] buf_live,
    input logic [3:0] buf_open,
    input logic [3:0] buf_product,
    input logic       row_valid,
    input logic [1:0] row_buf,
    input logic       row_done,
    input logic [1:0] row_done_buf,
    input logic       line_valid,
    input logic [1:0] line_buf,
    input logic       pe_valid,
    input logic [1:0] pe_buf,
    input logic       proc_read,
    input logic [1:0] proc_buf,
    input logic [1:0] beat_read,
    input logic [1:0] beat_buf0,
    input logic [1:0] beat_buf1
);

  logic [6:0] wants[4];

  always_comb begin
    for (int b = 0; b < 4; b++) begin
      wants[b] = {
        row_valid && row_buf == b[1:0] && buf_open[b],
        row_done && row_done_buf == b[1:0] && buf_open[b],
        line_valid && line_buf == b[1:0] && buf_open[b],
        pe_valid && pe_buf == b[1:0] && buf_product[b],
        proc_read && proc_buf == b[1:0],
        beat_read[0] && beat_buf0 == b[1:0],
        beat_read[1] && beat_buf1 == b[1:0]
      };
    end
  end

  // ACCESS
  one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      wants[0]
  ) <= 1 && $countones(
      wants[1]
  ) <= 1 && $countones(
      wants[2]
  ) <= 1 && $countones(
      wants[3]
  ) <= 1);
  access_live :
  assert property (@(posedge clk) disable iff (!rst_n) (|wants[0] -> buf_live[0]) &&
      (|wants[1] -> buf_live[1]) && (|wants[2] -> buf_live[2]) && (|wants[3] -> buf_live[3]));

endmodule

bind cpn_wr_buf cpn_wr_buf_sva u_cpn_wr_buf_sva (
    .clk(clk),
    .rst_n(rst_n),
    .buf_live(buf_live),
    .buf_open(buf_open),
    .buf_product(buf_product),
    .row_valid(row_valid),
    .row_buf(row_buf),
    .row_done(row_done),
    .row_done_buf(row_done_buf),
    .line_valid(line_valid),
    .line_buf(line_buf),
    .pe_valid(pe_valid_q),
    .pe_buf(pe_buf_q),
    .proc_read(proc_read),
    .proc_buf(proc_buf),
    .beat_read(beat_read),
    .beat_buf0(beat_buf0),
    .beat_buf1(beat_buf1)
);
