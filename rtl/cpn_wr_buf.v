// Drain burst buffers: one RAM of two half rows for every buffer.
module cpn_wr_buf #(
    parameter integer WORD_W = 256
) (
    input wire clk,
    input wire rst_n,

    // gathered rows from cbuf
    input  wire                 row_valid,
    input  wire [          1:0] row_buf,
    input  wire [32*WORD_W-1:0] row_data,
    output reg                  row_done,     // upper half written
    output reg  [          1:0] row_done_buf,

    // half rows from tbuf and from the drain multiply
    input  wire                 line_valid,
    input  wire [          1:0] line_buf,
    input  wire                 line_second,
    input  wire [16*WORD_W-1:0] line_data,
    input  wire                 pe_valid,
    input  wire [          1:0] pe_buf,
    input  wire                 pe_second,
    input  wire [16*WORD_W-1:0] pe_data,
    output wire                 pe_done,      // second half written
    output wire [          1:0] pe_done_buf,

    // half-row reads for the drain multiply, data the next cycle
    input  wire                 proc_read,
    input  wire [          1:0] proc_buf,
    input  wire                 proc_half,
    output wire [16*WORD_W-1:0] proc_data,

    // beat reads for the W channels, data the next cycle
    input  wire [         1:0] beat_read,
    input  wire [         1:0] beat_buf0,
    input  wire [         3:0] beat_index0,
    input  wire [         1:0] beat_buf1,
    input  wire [         3:0] beat_index1,
    output wire [2*WORD_W-1:0] beat_data0,
    output wire [2*WORD_W-1:0] beat_data1
);

  localparam integer BUFS = 4;
  localparam integer ROW_W = 32 * WORD_W;
  localparam integer HALF_W = 16 * WORD_W;
  localparam integer BEAT_W = 2 * WORD_W;

  integer b;

  // UPPER HALF OF A GATHERED ROW
  // A buffer RAM takes one half row a cycle, so the upper half of a gathered row goes in
  // the cycle after the lower one.
  reg [HALF_W-1:0] upper_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_done     <= 1'b0;
      row_done_buf <= 2'd0;
    end else begin
      row_done     <= row_valid;
      row_done_buf <= row_buf;
    end
  end

  always @(posedge clk) begin
    if (row_valid) upper_q <= row_data[ROW_W-1:HALF_W];
  end

  // PRODUCT REGISTER
  // Products are written a cycle after they leave the lanes, to keep the lane tag decode off
  // the RAM pins.
  reg              pe_valid_q;
  reg [       1:0] pe_buf_q;
  reg              pe_second_q;
  reg [HALF_W-1:0] pe_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_valid_q  <= 1'b0;
      pe_buf_q    <= 2'd0;
      pe_second_q <= 1'b0;
    end else begin
      pe_valid_q  <= pe_valid;
      pe_buf_q    <= pe_buf;
      pe_second_q <= pe_second;
    end
  end

  always @(posedge clk) begin
    if (pe_valid) pe_data_q <= pe_data;
  end

  assign pe_done = pe_valid_q & pe_second_q;
  assign pe_done_buf = pe_buf_q;

  // RAM PORTS
  // Every access belongs to the state the buffer is in, so a buffer never sees two in one
  // cycle.
  reg  [       BUFS-1:0] ram_en;
  reg  [       BUFS-1:0] ram_we;
  reg  [       BUFS-1:0] ram_half;
  reg  [BUFS*HALF_W-1:0] ram_wdata;
  wire [BUFS*HALF_W-1:0] ram_rdata;

  always @(*) begin
    for (b = 0; b < BUFS; b = b + 1) begin
      ram_en[b] = 1'b1;
      ram_we[b] = 1'b1;
      ram_half[b] = 1'b0;
      ram_wdata[b*HALF_W+:HALF_W] = row_data[HALF_W-1:0];
      if (row_valid && row_buf == b[1:0]) begin
        ram_half[b] = 1'b0;
      end else if (row_done && row_done_buf == b[1:0]) begin
        ram_half[b] = 1'b1;
        ram_wdata[b*HALF_W+:HALF_W] = upper_q;
      end else if (line_valid && line_buf == b[1:0]) begin
        ram_half[b] = line_second;
        ram_wdata[b*HALF_W+:HALF_W] = line_data;
      end else if (pe_valid_q && pe_buf_q == b[1:0]) begin
        ram_half[b] = pe_second_q;
        ram_wdata[b*HALF_W+:HALF_W] = pe_data_q;
      end else begin
        ram_we[b] = 1'b0;
        if (proc_read && proc_buf == b[1:0]) ram_half[b] = proc_half;
        else if (beat_read[0] && beat_buf0 == b[1:0]) ram_half[b] = beat_index0[3];
        else if (beat_read[1] && beat_buf1 == b[1:0]) ram_half[b] = beat_index1[3];
        else ram_en[b] = 1'b0;
      end
    end
  end

  genvar buffer;
  generate
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin : g_buf
      cpn_ram_sp #(
          .DEPTH(2),
          .WIDTH(HALF_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[buffer]),
          .we   (ram_we[buffer]),
          .addr (ram_half[buffer]),
          .wdata(ram_wdata[buffer*HALF_W+:HALF_W]),
          .rdata(ram_rdata[buffer*HALF_W+:HALF_W])
      );
    end
  endgenerate

  // READ RETURN
  reg [1:0] proc_buf_q;
  reg [1:0] beat_buf_q [0:1];
  reg [2:0] beat_sel_q [0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      proc_buf_q    <= 2'd0;
      beat_buf_q[0] <= 2'd0;
      beat_buf_q[1] <= 2'd0;
      beat_sel_q[0] <= 3'd0;
      beat_sel_q[1] <= 3'd0;
    end else begin
      proc_buf_q    <= proc_buf;
      beat_buf_q[0] <= beat_buf0;
      beat_buf_q[1] <= beat_buf1;
      beat_sel_q[0] <= beat_index0[2:0];
      beat_sel_q[1] <= beat_index1[2:0];
    end
  end

  assign proc_data  = ram_rdata[proc_buf_q*HALF_W+:HALF_W];
  assign beat_data0 = ram_rdata[beat_buf_q[0]*HALF_W+beat_sel_q[0]*BEAT_W+:BEAT_W];
  assign beat_data1 = ram_rdata[beat_buf_q[1]*HALF_W+beat_sel_q[1]*BEAT_W+:BEAT_W];

endmodule
