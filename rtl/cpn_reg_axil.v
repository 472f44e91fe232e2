// AXI4-Lite front end with one write and one read outstanding.
module cpn_reg_axil (
    input wire clk,
    input wire rst_n,

    input wire block,  // accept nothing this cycle

    // AXI4-Lite subordinate
    input  wire        s_awvalid,
    output wire        s_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // byte addresses, the register is picked by bits 11:2
    input  wire [11:0] s_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_wvalid,
    output wire        s_wready,
    input  wire [31:0] s_wdata,
    input  wire [ 3:0] s_wstrb,
    output wire        s_bvalid,
    input  wire        s_bready,
    output wire [ 1:0] s_bresp,
    input  wire        s_arvalid,
    output wire        s_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        s_rvalid,
    input  wire        s_rready,
    output wire [31:0] s_rdata,
    output wire [ 1:0] s_rresp,

    // register access
    output wire        wr_en,
    output wire [ 9:0] wr_word,
    output wire [31:0] wr_data,
    output wire [ 3:0] wr_strb,
    output wire        rd_en,
    output wire [ 9:0] rd_word,
    input  wire [31:0] rd_data
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The readies come from registers alone. They are low throughout the reset,
  // and open_q rises at the first edge after it, so a request offered in the
  // first cycle after the release is taken at the next edge.
  reg  open_q;
  wire open_port = open_q & ~block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else open_q <= 1'b1;
  end

  // WRITE CHANNELS
  reg aw_full_q;
  reg [9:0] aw_word_q;
  reg w_full_q;
  reg [31:0] w_data_q;
  reg [3:0] w_strb_q;
  reg b_valid_q;

  wire aw_take = s_awvalid & s_awready;
  wire w_take = s_wvalid & s_wready;
  wire wr_fire = aw_full_q & w_full_q & ~b_valid_q & ~block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      aw_word_q <= 10'd0;
      w_full_q  <= 1'b0;
      w_data_q  <= 32'd0;
      w_strb_q  <= 4'd0;
      b_valid_q <= 1'b0;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_word_q <= s_awaddr[11:2];
      end else if (wr_fire) begin
        aw_full_q <= 1'b0;
      end

      if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= s_wdata;
        w_strb_q <= s_wstrb;
      end else if (wr_fire) begin
        w_full_q <= 1'b0;
      end

      if (wr_fire) b_valid_q <= 1'b1;
      else if (s_bready) b_valid_q <= 1'b0;
    end
  end

  // The next AW or W waits for the B handshake, which keeps one write outstanding.
  assign s_awready = open_port & ~aw_full_q & ~b_valid_q;
  assign s_wready = open_port & ~w_full_q & ~b_valid_q;
  assign s_bvalid = b_valid_q;
  assign s_bresp = CPN_RESP_OKAY;

  assign wr_en = wr_fire;
  assign wr_word = aw_word_q;
  assign wr_data = w_data_q;
  assign wr_strb = w_strb_q;

  // READ CHANNEL
  reg ar_full_q;
  reg [9:0] ar_word_q;
  reg r_valid_q;
  reg [31:0] r_data_q;

  wire ar_take = s_arvalid & s_arready;
  wire rd_fire = ar_full_q & ~block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      ar_word_q <= 10'd0;
      r_valid_q <= 1'b0;
      r_data_q  <= 32'd0;
    end else begin
      if (ar_take) begin
        ar_full_q <= 1'b1;
        ar_word_q <= s_araddr[11:2];
      end else if (rd_fire) begin
        ar_full_q <= 1'b0;
      end

      if (rd_fire) begin
        r_valid_q <= 1'b1;
        r_data_q  <= rd_data;
      end else if (s_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  assign s_arready = open_port & ~ar_full_q & ~r_valid_q;
  assign s_rvalid = r_valid_q;
  assign s_rdata = r_data_q;
  assign s_rresp = CPN_RESP_OKAY;

  assign rd_en = rd_fire;
  assign rd_word = ar_word_q;

endmodule
