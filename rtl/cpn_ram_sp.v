// Single-port RAM with a registered read and no write mask.
module cpn_ram_sp #(
    parameter integer DEPTH = 256,
    parameter integer WIDTH = 576
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata   // one cycle after a read, unknown otherwise
);

  // Simulation defines CPN_RAM_MODEL and reads dv/models/cpn_ram_sp_model.sv,
  // which has the fault-injection backdoor. Synthesis sees the macros.
`ifdef CPN_RAM_MODEL

  cpn_ram_sp_model #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_model (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

`else

  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer MACRO_DEPTH = 256;
  localparam integer ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam integer ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam integer WIDE_COLS = WIDTH / 256;
  localparam integer NARROW_COLS = (WIDTH - 256 * WIDE_COLS + 31) / 32;
  localparam integer PAD_W = 256 * WIDE_COLS + 32 * NARROW_COLS;

  generate
    if (DEPTH * WIDTH <= 4096) begin : g_flops

      // SMALL ARRAY IN FLOPS
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (en) begin
          if (we) mem[addr] <= wdata;
          else rdata_q <= mem[addr];
        end
      end

      assign rdata = rdata_q;

    end else begin : g_macro

      // MACRO TILES
      // Rows of 256 words are stacked, columns of 256 and 32 bits side by side.
      wire [     PAD_W-1:0] wdata_pad;
      wire [ROWS*PAD_W-1:0] row_rdata;
      wire [      ROWS-1:0] row_en;
      wire [           7:0] macro_addr;

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_no_pad
        assign wdata_pad = wdata;
      end

      if (ADDR_W >= 8) begin : g_addr
        assign macro_addr = addr[7:0];
      end else begin : g_short_addr
        assign macro_addr = {{(8 - ADDR_W) {1'b0}}, addr};
      end

      genvar row;
      genvar col;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        for (col = 0; col < WIDE_COLS; col = col + 1) begin : g_wide
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_en[row]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[256*col+:256]),
              .rd_out (row_rdata[row*PAD_W+256*col+:256])
          );
        end
        for (col = 0; col < NARROW_COLS; col = col + 1) begin : g_narrow
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_en[row]),
              .we_in  (we),
              .addr_in(macro_addr),
              .wd_in  (wdata_pad[256*WIDE_COLS+32*col+:32]),
              .rd_out (row_rdata[row*PAD_W+256*WIDE_COLS+32*col+:32])
          );
        end
      end

      // ROW SELECT
      if (ROWS > 1) begin : g_rows
        localparam integer CHOICES = 1 << ROW_W;
        wire [        ROW_W-1:0] row_sel = addr[ADDR_W-1:8];
        reg  [        ROW_W-1:0] row_sel_q;
        wire [CHOICES*PAD_W-1:0] row_choice;

        for (row = 0; row < ROWS; row = row + 1) begin : g_en
          assign row_en[row] = en && (row_sel == row);
        end

        always @(posedge clk) begin
          if (en && !we) row_sel_q <= row_sel;
        end

        assign row_choice[ROWS*PAD_W-1:0] = row_rdata;
        if (CHOICES > ROWS) begin : g_spare
          assign row_choice[CHOICES*PAD_W-1:ROWS*PAD_W] = {((CHOICES - ROWS) * PAD_W) {1'b0}};
        end
        assign rdata = row_choice[row_sel_q*PAD_W+:WIDTH];
      end else begin : g_one_row
        assign row_en = en;
        assign rdata  = row_rdata[WIDTH-1:0];
      end

    end
  endgenerate

`endif

endmodule
