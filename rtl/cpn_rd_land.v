// Landing store of the read engine: 16-beat rows of each port, in RAM banks.
module cpn_rd_land #(
    parameter integer BEAT_W = 512,
    parameter integer SIDE_W = 2,
    parameter integer BEATS  = 16,
    parameter integer ROWS   = 16
) (
    input wire clk,
    input wire rst_n,

    // beat writes, a port each
    input wire                     w0_valid,
    input wire [ $clog2(ROWS)-1:0] w0_row,
    input wire [$clog2(BEATS)-1:0] w0_beat,
    input wire [       BEAT_W-1:0] w0_data,
    input wire [       SIDE_W-1:0] w0_side,
    input wire                     w1_valid,
    input wire [ $clog2(ROWS)-1:0] w1_row,
    input wire [$clog2(BEATS)-1:0] w1_beat,
    input wire [       BEAT_W-1:0] w1_data,
    input wire [       SIDE_W-1:0] w1_side,

    // every beat given to the port so far is in its banks
    output wire [1:0] settled,

    // whole-row read, data in the following cycle
    input  wire                    rd_valid,
    input  wire                    rd_port,
    input  wire [$clog2(ROWS)-1:0] rd_row,
    output wire [BEATS*BEAT_W-1:0] rd_data,
    output reg  [BEATS*SIDE_W-1:0] rd_side
);

  localparam integer ROW_IW = $clog2(ROWS);
  localparam integer BEAT_IW = $clog2(BEATS);

  wire [             1:0] w_valid = {w1_valid, w0_valid};
  wire [      ROW_IW-1:0] w_row                          [             0:1];
  wire [     BEAT_IW-1:0] w_beat                         [             0:1];
  wire [      BEAT_W-1:0] w_data                         [             0:1];
  wire [      SIDE_W-1:0] w_side                         [             0:1];
  wire [BEATS*BEAT_W-1:0] port_data                      [             0:1];
  reg  [      SIDE_W-1:0] side_store                     [0:2*ROWS*BEATS-1];
  reg                     rd_port_q;

  assign w_row[0]  = w0_row;
  assign w_row[1]  = w1_row;
  assign w_beat[0] = w0_beat;
  assign w_beat[1] = w1_beat;
  assign w_data[0] = w0_data;
  assign w_data[1] = w1_data;
  assign w_side[0] = w0_side;
  assign w_side[1] = w1_side;

  genvar port;
  genvar beat;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_port

      // HOLD REGISTER
      // A row read takes every bank of the port, so the beat that arrives with it waits here,
      // as does a beat whose bank the waiting beat takes in the next cycle.
      wire               reading = rd_valid & (rd_port == port);
      reg                hold_valid;
      reg  [ ROW_IW-1:0] hold_row;
      reg  [BEAT_IW-1:0] hold_beat;
      reg  [ BEAT_W-1:0] hold_data;
      wire               hold_write = hold_valid & ~reading;
      wire               clash = hold_valid & (hold_beat == w_beat[port]);
      wire               direct_write = w_valid[port] & ~reading & ~clash;
      wire               hold_load = w_valid[port] & (reading | clash);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) hold_valid <= 1'b0;
        else if (hold_load) hold_valid <= 1'b1;
        else if (hold_write) hold_valid <= 1'b0;
      end

      always @(posedge clk) begin
        if (hold_load) begin
          hold_row  <= w_row[port];
          hold_beat <= w_beat[port];
          hold_data <= w_data[port];
        end
      end

      assign settled[port] = ~hold_valid;

      // BANKS
      for (beat = 0; beat < BEATS; beat = beat + 1) begin : g_bank
        wire [BEAT_IW-1:0] beat_index = beat;
        wire               from_hold = hold_write & (hold_beat == beat_index);
        wire               from_port = direct_write & (w_beat[port] == beat_index);

        cpn_ram_sp #(
            .DEPTH(ROWS),
            .WIDTH(BEAT_W)
        ) u_bank (
            .clk  (clk),
            .en   (reading | from_hold | from_port),
            .we   (~reading),
            .addr (reading ? rd_row : (from_hold ? hold_row : w_row[port])),
            .wdata(from_hold ? hold_data : w_data[port]),
            .rdata(port_data[port][beat*BEAT_W+:BEAT_W])
        );
      end

    end
  endgenerate

  // SIDE BITS
  // The side bits are few, so they stay in flops written as the beat arrives. Every beat of a
  // row has arrived before the row is read, so no hold is needed for them.
  integer p;
  integer b;
  always @(posedge clk) begin
    for (p = 0; p < 2; p = p + 1) begin
      if (w_valid[p]) side_store[{p[0], w_row[p], w_beat[p]}] <= w_side[p];
    end
    if (rd_valid) begin
      for (b = 0; b < BEATS; b = b + 1) begin
        rd_side[b*SIDE_W+:SIDE_W] <= side_store[{rd_port, rd_row, b[BEAT_IW-1:0]}];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_port_q <= 1'b0;
    else if (rd_valid) rd_port_q <= rd_port;
  end

  assign rd_data = rd_port_q ? port_data[1] : port_data[0];

endmodule
