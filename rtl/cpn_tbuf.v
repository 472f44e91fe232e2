// Twiddle buffer: 16 SECDED banks, entry e in bank e mod 16.
module cpn_tbuf #(
    parameter integer LANES    = 16,
    parameter integer WORD_W   = 256,
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,

    // table load, one beat of two entries, from cpn_rd
    input  wire                tw_valid,
    output wire                tw_ready,
    input  wire [        13:0] tw_entry,   // even entry index
    input  wire                tw_poison,  // beat had an error response
    input  wire [2*WORD_W-1:0] tw_data,

    // twiddle read, one entry index a lane, from cpn_agen
    input  wire                    tr_valid,
    input  wire [    LANES*14-1:0] tr_entry,
    output reg                     tr_rvalid,
    output wire [LANES*WORD_W-1:0] tr_w,

    // transpose write, one move in distinct banks, from cpn_cbuf
    input wire                    xw_valid,
    input wire [    LANES*14-1:0] xw_entry,
    input wire [       LANES-1:0] xw_poison,  // element failed its staging code
    input wire [LANES*WORD_W-1:0] xw_data,

    // transposed drain read of LANES consecutive entries, from cpn_wr
    input  wire                              xr_valid,
    output wire                              xr_ready,
    input  wire [LOG_TILE-$clog2(LANES)-1:0] xr_addr,    // entries 16 xr_addr to 16 xr_addr + 15
    input  wire [                      15:0] xr_tag,
    output reg                               xr_rvalid,
    output reg  [                      15:0] xr_rtag,
    output wire [          LANES*WORD_W-1:0] xr_data,

    // SECDED results
    output reg ecc_corr,
    output reg ecc_uncorr
);

  /* verilator lint_off UNUSEDPARAM */
  // The shared include defines constants for every unit.
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LOG_BANKS = $clog2(LANES);
  localparam integer ADDR_W = LOG_TILE - LOG_BANKS;
  localparam integer DEPTH = 1 << ADDR_W;
  localparam integer ELEM_W = WORD_W + WORD_W / 8;

  // The poison pattern gives every code a weight-7 syndrome, which is no
  // column, and stays uncorrectable with any one more bit error.
  localparam [71:0] POISON = {8'h7F, 64'd0};

  integer lane;
  integer bank_index;

  // PORT ORDER
  // Twiddle reads and transpose writes are registered at the port and reach
  // the banks a cycle later. A transpose write cannot wait and never meets a
  // twiddle read. Drain reads take the next cycle without either and table
  // beats what is left.
  reg running;  // reads and beats are refused in reset and in the cycle after it
  reg tr_valid_q;
  reg [LANES*14-1:0] tr_entry_q;
  reg xw_valid_q;
  reg [LANES*14-1:0] xw_entry_q;
  reg [LANES*ELEM_W-1:0] xw_code_q;
  wire xr_fire = xr_valid && xr_ready;
  wire [LANES*ELEM_W-1:0] move_code;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      tr_valid_q <= 1'b0;
      xw_valid_q <= 1'b0;
    end else begin
      running    <= 1'b1;
      tr_valid_q <= tr_valid;
      xw_valid_q <= xw_valid;
    end
  end

  always @(posedge clk) begin
    tr_entry_q <= tr_entry;
    xw_entry_q <= xw_entry;
    xw_code_q  <= move_code;
  end

  // DRAIN SLOT
  // tw_ready comes from registers. A table beat is written in the cycle it is
  // taken, because the sequencer counts a table chunk present from the
  // handshakes of its beats. A drain read taken with a beat therefore waits
  // in the drain slot, and beats wait while it is held. A drain read is still
  // refused beside a transpose write or twiddle read offered in its cycle, as
  // the port rule of the drain requires.
  reg                               drain_held;
  reg  [LOG_TILE-$clog2(LANES)-1:0] drain_addr_q;
  reg  [                      15:0] drain_tag_q;
  wire                              tw_fire;
  wire                              banks_free = !xw_valid_q && !tr_valid_q;
  wire                              drain_valid = drain_held || xr_fire;
  wire [LOG_TILE-$clog2(LANES)-1:0] drain_addr = drain_held ? drain_addr_q : xr_addr;
  wire [                      15:0] drain_tag = drain_held ? drain_tag_q : xr_tag;
  wire                              xr_issue = drain_valid && banks_free && !tw_fire;

  assign xr_ready = running && banks_free && !drain_held && !xw_valid && !tr_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_held <= 1'b0;
    else drain_held <= drain_valid && !xr_issue;
  end

  always @(posedge clk) begin
    if (!drain_held) begin
      drain_addr_q <= xr_addr;
      drain_tag_q  <= xr_tag;
    end
  end

  // READ BANK SELECTION
  // Lanes that ask for one bank ask for the same entry, so the address is
  // an OR over the lanes that hit the bank. A drain read takes every bank at
  // one address.
  reg [       LANES-1:0] read_en_s0;
  reg [LANES*ADDR_W-1:0] read_addr_s0;
  reg [    LANES*14-1:0] read_entry_s0;

  always @* begin
    read_en_s0   = {LANES{xr_issue}};
    read_addr_s0 = {LANES{drain_addr}};
    if (!xr_issue) begin
      read_addr_s0 = {(LANES * ADDR_W) {1'b0}};
      for (bank_index = 0; bank_index < LANES; bank_index = bank_index + 1) begin
        for (lane = 0; lane < LANES; lane = lane + 1) begin
          if (tr_entry_q[lane*14+:LOG_BANKS] == bank_index[LOG_BANKS-1:0]) begin
            read_en_s0[bank_index] = read_en_s0[bank_index] | tr_valid_q;
            read_addr_s0[bank_index*ADDR_W+:ADDR_W] = read_addr_s0[bank_index*ADDR_W+:ADDR_W] |
                tr_entry_q[lane*14+LOG_BANKS+:ADDR_W];
          end
        end
      end
    end
  end

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      read_entry_s0[lane*14+:14] = tr_entry_q[lane*14+:14];
      if (xr_issue) begin
        read_entry_s0[lane*14+:14] = 14'd0;
        read_entry_s0[lane*14+:LOG_TILE] = {drain_addr, lane[LOG_BANKS-1:0]};
      end
    end
  end

  // TABLE WRITE
  // A beat is written in the cycle it is taken, so a later twiddle read
  // always sees it. It waits out the bank cycle of every twiddle read, not
  // only of those on its own bank pair, to keep tw_entry off tw_ready. Beats
  // start at even entries and take a bank pair.
  wire [LOG_BANKS-1:0] write_bank = tw_entry[LOG_BANKS-1:0];
  wire [LOG_BANKS-1:0] write_bank_odd = write_bank | {{(LOG_BANKS - 1) {1'b0}}, 1'b1};
  wire [   ELEM_W-1:0] even_code;
  wire [   ELEM_W-1:0] odd_code;
  wire [     4*72-1:0] poison_mask = tw_poison ? {4{POISON}} : {(4 * 72) {1'b0}};

  assign tw_ready = running && banks_free && !drain_held;
  assign tw_fire  = tw_valid && tw_ready;

  cpn_ecc_enc u_enc_even (
      .data(tw_data[0+:WORD_W]),
      .tile(1'b0),
      .half(1'b0),
      .pos (tw_entry),
      .step(CPN_STEP_TABLE),
      .code(even_code)
  );

  cpn_ecc_enc u_enc_odd (
      .data(tw_data[WORD_W+:WORD_W]),
      .tile(1'b0),
      .half(1'b0),
      .pos (tw_entry | 14'd1),
      .step(CPN_STEP_TABLE),
      .code(odd_code)
  );

  // TRANSPOSE WRITE
  // Every lane is coded with its own entry ahead of the port register and
  // steered to the bank of that entry after it. A tile is drained before the
  // next one is moved in, so the tile parity flips with the first move after
  // a drain read, and drain reads expect the parity of the tile moved last.
  reg  [LANES*ELEM_W-1:0] move_bank_code;
  reg  [LANES*ADDR_W-1:0] move_bank_addr;
  reg                     xpose_tile;
  reg                     xpose_drained;  // a drain read came after the last move
  wire                    move_tile = xpose_drained ? !xpose_tile : xpose_tile;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xpose_tile    <= 1'b0;
      xpose_drained <= 1'b0;
    end else if (xw_valid) begin
      xpose_tile    <= move_tile;
      xpose_drained <= 1'b0;
    end else if (xr_issue) begin
      xpose_drained <= 1'b1;
    end
  end

  genvar move_lane;
  generate
    for (move_lane = 0; move_lane < LANES; move_lane = move_lane + 1) begin : g_move_enc
      wire [ELEM_W-1:0] clean_code;

      cpn_ecc_enc u_enc (
          .data(xw_data[move_lane*WORD_W+:WORD_W]),
          .tile(move_tile),
          .half(1'b0),
          .pos (xw_entry[move_lane*14+:14]),
          .step(CPN_STEP_XPOSE),
          .code(clean_code)
      );

      assign move_code[move_lane*ELEM_W+:ELEM_W] = clean_code ^
          (xw_poison[move_lane] ? {4{POISON}} : {ELEM_W{1'b0}});
    end
  endgenerate

  always @* begin
    move_bank_code = {(LANES * ELEM_W) {1'b0}};
    move_bank_addr = {(LANES * ADDR_W) {1'b0}};
    for (bank_index = 0; bank_index < LANES; bank_index = bank_index + 1) begin
      for (lane = 0; lane < LANES; lane = lane + 1) begin
        if (xw_entry_q[lane*14+:LOG_BANKS] == bank_index[LOG_BANKS-1:0]) begin
          move_bank_code[bank_index*ELEM_W+:ELEM_W] = move_bank_code[bank_index*ELEM_W+:ELEM_W] |
              xw_code_q[lane*ELEM_W+:ELEM_W];
          move_bank_addr[bank_index*ADDR_W+:ADDR_W] = move_bank_addr[bank_index*ADDR_W+:ADDR_W] |
              xw_entry_q[lane*14+LOG_BANKS+:ADDR_W];
        end
      end
    end
  end

  // BANKS
  reg  [    LANES*14-1:0] entry_s1;
  reg  [    LANES*14-1:0] entry_s2;
  wire [LANES*ELEM_W-1:0] bank_rdata_s2;

  genvar bank;
  generate
    for (bank = 0; bank < LANES; bank = bank + 1) begin : g_bank
      wire              write_here = tw_fire && (write_bank == bank || write_bank_odd == bank);
      reg               cmd_en;
      reg               cmd_we;
      reg  [ADDR_W-1:0] cmd_addr;
      reg  [ELEM_W-1:0] cmd_wdata;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmd_en <= 1'b0;
          cmd_we <= 1'b0;
        end else begin
          cmd_en <= xw_valid_q || read_en_s0[bank] || write_here;
          cmd_we <= xw_valid_q || write_here;
        end
      end

      // Address and data take the table beat wherever no move or read needs
      // the bank, so that only the enables wait for tw_ready.
      always @(posedge clk) begin
        cmd_addr <= xw_valid_q ? move_bank_addr[bank*ADDR_W+:ADDR_W] :
            read_en_s0[bank] ? read_addr_s0[bank*ADDR_W+:ADDR_W] : tw_entry[LOG_BANKS+:ADDR_W];
        if (xw_valid_q) cmd_wdata <= move_bank_code[bank*ELEM_W+:ELEM_W];
        else if (tw_valid) cmd_wdata <= ((bank % 2) == 1 ? odd_code : even_code) ^ poison_mask;
      end

      cpn_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(ELEM_W)
      ) u_ram (
          .clk  (clk),
          .en   (cmd_en),
          .we   (cmd_we),
          .addr (cmd_addr),
          .wdata(cmd_wdata),
          .rdata(bank_rdata_s2[bank*ELEM_W+:ELEM_W])
      );
    end
  endgenerate

  // LANE SELECTION
  // The lane select feeds the decoder, which registers its syndrome, in the
  // cycle the bank data arrive.
  reg                    valid_s1;
  reg                    valid_s2;
  reg                    valid_s3;
  reg                    drain_s1;
  reg                    drain_s2;
  reg                    drain_s3;
  reg                    tile_s1;
  reg                    tile_s2;
  reg [            15:0] tag_s1;
  reg [            15:0] tag_s2;
  reg [            15:0] tag_s3;
  reg [LANES*ELEM_W-1:0] lane_code_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      drain_s1 <= 1'b0;
      drain_s2 <= 1'b0;
      drain_s3 <= 1'b0;
    end else begin
      valid_s1 <= tr_valid_q || xr_issue;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      drain_s1 <= xr_issue;
      drain_s2 <= drain_s1;
      drain_s3 <= drain_s2;
    end
  end

  always @(posedge clk) begin
    entry_s1 <= read_entry_s0;
    entry_s2 <= entry_s1;
    tile_s1  <= xr_issue && xpose_tile;
    tile_s2  <= tile_s1;
    tag_s1   <= drain_tag;
    tag_s2   <= tag_s1;
    tag_s3   <= tag_s2;
  end

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1)
    lane_code_s2[lane*ELEM_W+:ELEM_W] = bank_rdata_s2[entry_s2[lane*14+:LOG_BANKS]*ELEM_W+:ELEM_W];
  end

  // SECDED DECODE
  // Each lane checks its own entry index and the step of the port, so a
  // wrong bank, a wrong address or a table word read as a tile shows.
  wire [  CPN_STEP_W-1:0] step_s2 = drain_s2 ? CPN_STEP_XPOSE : CPN_STEP_TABLE;
  wire [LANES*WORD_W-1:0] lane_data_s3;
  wire [       LANES-1:0] lane_corr_s3;
  wire [       LANES-1:0] lane_uncorr_s3;

  genvar lane_id;
  generate
    for (lane_id = 0; lane_id < LANES; lane_id = lane_id + 1) begin : g_dec
      cpn_ecc_dec u_dec (
          .clk   (clk),
          .code  (lane_code_s2[lane_id*ELEM_W+:ELEM_W]),
          .tile  (tile_s2),
          .half  (1'b0),
          .pos   (entry_s2[lane_id*14+:14]),
          .step  (step_s2),
          .data  (lane_data_s3[lane_id*WORD_W+:WORD_W]),
          .corr  (lane_corr_s3[lane_id]),
          .uncorr(lane_uncorr_s3[lane_id])
      );
    end
  endgenerate

  // OUTPUT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_rvalid  <= 1'b0;
      xr_rvalid  <= 1'b0;
      ecc_corr   <= 1'b0;
      ecc_uncorr <= 1'b0;
    end else begin
      tr_rvalid  <= valid_s3 && !drain_s3;
      xr_rvalid  <= valid_s3 && drain_s3;
      ecc_corr   <= valid_s3 && |lane_corr_s3;
      ecc_uncorr <= valid_s3 && |lane_uncorr_s3;
    end
  end

  // A word that failed its code goes out as zero to keep the PE operands
  // below p, and the flag replays the tile.
  reg [LANES*WORD_W-1:0] safe_data_s3;
  reg [LANES*WORD_W-1:0] lane_data_s4;

  always @* begin
    for (lane = 0; lane < LANES; lane = lane + 1)
    safe_data_s3[lane*WORD_W+:WORD_W] = lane_uncorr_s3[lane] ? {WORD_W{1'b0}} :
        lane_data_s3[lane*WORD_W+:WORD_W];
  end

  always @(posedge clk) begin
    if (valid_s3) lane_data_s4 <= safe_data_s3;
    if (valid_s3 && drain_s3) xr_rtag <= tag_s3;
  end

  assign tr_w    = lane_data_s4;
  assign xr_data = lane_data_s4;

endmodule
