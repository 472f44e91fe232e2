// Landing store of the read engine: one 16-beat row per slot and port.
module cpn_rd_land #(
    parameter integer BEAT_W = 512,
    parameter integer BEATS  = 16,
    parameter integer ROWS   = 16
) (
    input wire clk,

    // beat writes, a port each
    input wire                     w0_valid,
    input wire [ $clog2(ROWS)-1:0] w0_row,
    input wire [$clog2(BEATS)-1:0] w0_beat,
    input wire [       BEAT_W-1:0] w0_data,
    input wire                     w1_valid,
    input wire [ $clog2(ROWS)-1:0] w1_row,
    input wire [$clog2(BEATS)-1:0] w1_beat,
    input wire [       BEAT_W-1:0] w1_data,

    // whole-row read, taken into the reader's own register
    input  wire                    rd_port,
    input  wire [$clog2(ROWS)-1:0] rd_row,
    output wire [BEATS*BEAT_W-1:0] rd_data
);

  localparam integer BEAT_IW = $clog2(BEATS);

  // STORAGE
  // Data only, no reset: a row is read only after every beat of it was written.
  reg [BEAT_W-1:0] store0[0:ROWS*BEATS-1];
  reg [BEAT_W-1:0] store1[0:ROWS*BEATS-1];

  always @(posedge clk) begin
    if (w0_valid) store0[{w0_row, w0_beat}] <= w0_data;
    if (w1_valid) store1[{w1_row, w1_beat}] <= w1_data;
  end

  // ROW READ
  genvar beat;
  generate
    for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_read
      wire [BEAT_IW-1:0] beat_index = beat;
      assign rd_data[beat*BEAT_W+:BEAT_W] = rd_port ? store1[{rd_row, beat_index}] :
          store0[{rd_row, beat_index}];
    end
  endgenerate

endmodule
