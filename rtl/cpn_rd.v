// Read engine: bursts for every layout on both ports, beats to their buffers.
module cpn_rd #(
    parameter integer WORD_W   = 256,
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,

    // job geometry, from cpn_seq
    input wire              cfg_valid,
    input wire [       4:0] cfg_log_n,
    input wire [      31:0] cfg_batch,
    input wire              cfg_dir,
    input wire              cfg_coset,
    input wire [      47:0] cfg_src,
    input wire [      47:0] cfg_twd,
    input wire [      47:0] cfg_cst,
    input wire [WORD_W-1:0] cfg_ninv,

    // chunk commands, from cpn_seq
    input  wire        cmd_valid,
    output wire        cmd_ready,
    input  wire [ 1:0] cmd_kind,   // 0 fill, 1 table, 2 drain factors
    input  wire [15:0] cmd_tile,
    input  wire [ 3:0] cmd_chunk,
    input  wire        cmd_half,
    input  wire [ 1:0] cmd_slot,

    // chunk present, to cpn_seq
    output wire        done_valid,
    output wire [ 1:0] done_kind,
    output wire [15:0] done_tile,
    output wire [ 3:0] done_chunk,
    output wire [ 1:0] done_slot,
    output wire        done_err,    // an R beat of the chunk was not OKAY

    // descriptor fetch, from cpn_reg
    input  wire         df_req_valid,
    output wire         df_req_ready,
    input  wire [ 47:0] df_req_addr,
    output wire         df_rsp_valid,
    output wire         df_rsp_last,
    output wire         df_rsp_err,
    output wire [511:0] df_rsp_data,

    // fill bursts into cpn_cbuf
    output wire                 sw_valid,
    input  wire                 sw_ready,
    output wire                 sw_half,
    output wire [ LOG_TILE-2:0] sw_word,
    output wire [          4:0] sw_step,
    output wire [         15:0] sw_wmask,
    output wire [32*WORD_W-1:0] sw_data,

    // fill-path multiply, granted a PE issue slot by cpn_seq
    output wire                 fm_req,
    input  wire                 fm_grant,
    output wire [         47:0] fm_tag,
    output wire [         15:0] fm_lane_en,
    output wire [16*WORD_W-1:0] fill_a,
    output wire [16*WORD_W-1:0] fill_b,

    // table beats into cpn_tbuf
    output wire                tw_valid,
    input  wire                tw_ready,
    output wire [        13:0] tw_entry,
    output wire                tw_poison,
    output wire [2*WORD_W-1:0] tw_data,

    // drain-path factors, to cpn_wr
    output wire                fct_valid,
    input  wire                fct_ready,
    output wire [2*WORD_W-1:0] fct_data,

    // beats as received, to cpn_chk range checks
    output wire [   1:0] tap_valid,     // a port each
    output wire [   3:0] tap_kind,
    output wire [   3:0] tap_slot,
    output wire [1023:0] tap_data,

    // no read burst outstanding
    output wire idle,

    // AXI4 read channels, port 0
    output wire         m0_arvalid,
    input  wire         m0_arready,
    output wire [  3:0] m0_arid,
    output wire [ 47:0] m0_araddr,
    output wire [  7:0] m0_arlen,
    output wire [  2:0] m0_arsize,
    output wire [  1:0] m0_arburst,
    input  wire         m0_rvalid,
    output wire         m0_rready,
    input  wire [  3:0] m0_rid,
    input  wire [511:0] m0_rdata,
    input  wire [  1:0] m0_rresp,
    input  wire         m0_rlast,

    // AXI4 read channels, port 1
    output wire         m1_arvalid,
    input  wire         m1_arready,
    output wire [  3:0] m1_arid,
    output wire [ 47:0] m1_araddr,
    output wire [  7:0] m1_arlen,
    output wire [  2:0] m1_arsize,
    output wire [  1:0] m1_arburst,
    input  wire         m1_rvalid,
    output wire         m1_rready,
    input  wire [  3:0] m1_rid,
    input  wire [511:0] m1_rdata,
    input  wire [  1:0] m1_rresp,
    input  wire         m1_rlast
);


  // The shared include declares far more than this unit uses.
  /* verilator lint_off UNUSEDPARAM */
  `include "cpn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Job geometry is held by cpn_seq for the whole job, so its valid bit is not needed here.
  wire unused_cfg = cfg_valid;

  localparam integer SLOTS = CPN_AXI_SLOTS;
  localparam integer ROW_W = 32 * WORD_W;
  localparam integer BEAT_W = 2 * WORD_W;
  localparam integer WORD_BW = LOG_TILE - 5;

  // row kinds
  localparam [2:0] RK_FILL = 3'd0;
  localparam [2:0] RK_TABLE = 3'd1;
  localparam [2:0] RK_FCT = 3'd2;
  localparam [2:0] RK_DF = 3'd3;
  localparam [2:0] RK_FACTOR = 3'd4;  // coset factors of a fill row
  localparam [1:0] MULT_NONE = 2'd0;
  localparam [1:0] MULT_COSET = 2'd2;

  // issue steps of one request: factor segments, then data segments
  localparam [1:0] STEP_F0 = 2'd0;
  localparam [1:0] STEP_F1 = 2'd1;
  localparam [1:0] STEP_D0 = 2'd2;
  localparam [1:0] STEP_D1 = 2'd3;

  integer i;

  function automatic [3:0] lowest_set;
    input [SLOTS-1:0] map;
    integer k;
    begin
      lowest_set = 4'd0;
      for (k = SLOTS - 1; k >= 0; k = k - 1) if (map[k]) lowest_set = k[3:0];
    end
  endfunction

  // Beats left in the 4 KB page from a 64-byte aligned address, 1 to 64.
  function automatic [6:0] page_beats;
    input [5:0] beat;
    begin
      page_beats = 7'd64 - {1'b0, beat};
    end
  endfunction

  // CHUNK TABLE
  reg  [ 3:0] ck_valid;
  reg  [ 1:0] ck_kind                          [0:3];
  reg  [15:0] ck_tile                          [0:3];
  reg  [ 3:0] ck_chunk                         [0:3];
  reg  [ 1:0] ck_slot                          [0:3];
  reg  [ 6:0] ck_issued                        [0:3];
  reg  [ 6:0] ck_done                          [0:3];
  reg  [ 3:0] ck_gen_done;
  reg  [ 3:0] ck_err;
  reg  [ 1:0] ck_head;
  reg  [ 1:0] ck_tail;

  wire        ag_cmd_ready;
  wire        ck_room = ~ck_valid[ck_tail];
  wire        cmd_take = cmd_valid & cmd_ready;

  assign cmd_ready = ag_cmd_ready & ck_room;

  // BLOCK GENERATION
  reg                df_busy;
  wire               ag_df_ready;
  wire               ag_req_valid;
  wire               ag_req_ready;
  wire               ag_req_live;
  wire               ag_req_last;
  wire [        1:0] ag_req_kind;
  wire [        1:0] ag_req_mult;
  wire [       47:0] ag_req_addr;
  wire [       47:0] ag_req_addr_next;
  wire [       47:0] ag_req_faddr;
  wire [       47:0] ag_req_faddr_next;
  wire [        4:0] ag_req_beats;
  wire               ag_req_half;
  wire [WORD_BW-1:0] ag_req_word;
  wire [       13:0] ag_req_entry;
  wire [        1:0] ag_req_slot;
  wire [        1:0] ag_req_id;
  wire               ag_busy;

  assign df_req_ready = ag_df_ready & ~df_busy;

  cpn_rd_addr #(
      .LOG_TILE(LOG_TILE)
  ) u_addr (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_log_n(cfg_log_n),
      .cfg_batch(cfg_batch),
      .cfg_dir(cfg_dir),
      .cfg_coset(cfg_coset),
      .cfg_src(cfg_src),
      .cfg_twd(cfg_twd),
      .cfg_cst(cfg_cst),
      .cmd_valid(cmd_valid & ck_room),
      .cmd_ready(ag_cmd_ready),
      .cmd_kind(cmd_kind),
      .cmd_tile(cmd_tile),
      .cmd_chunk(cmd_chunk),
      .cmd_half(cmd_half),
      .cmd_slot(cmd_slot),
      .cmd_id(ck_tail),
      .df_valid(df_req_valid & ~df_busy),
      .df_ready(ag_df_ready),
      .df_addr(df_req_addr),
      .req_valid(ag_req_valid),
      .req_ready(ag_req_ready),
      .req_live(ag_req_live),
      .req_last(ag_req_last),
      .req_kind(ag_req_kind),
      .req_mult(ag_req_mult),
      .req_addr(ag_req_addr),
      .req_addr_next(ag_req_addr_next),
      .req_faddr(ag_req_faddr),
      .req_faddr_next(ag_req_faddr_next),
      .req_beats(ag_req_beats),
      .req_half(ag_req_half),
      .req_word(ag_req_word),
      .req_entry(ag_req_entry),
      .req_slot(ag_req_slot),
      .req_id(ag_req_id),
      .busy(ag_busy)
  );

  // DISPATCH TO A PORT
  // Requests alternate between the ports, and go to the other one while the preferred is busy.
  reg  [1:0] pi_valid;
  reg        prefer;
  wire       dispatch_port = prefer ? ~pi_valid[1] : pi_valid[0];
  wire       can_dispatch = ~pi_valid[0] | ~pi_valid[1];
  wire       dispatch = ag_req_valid & ag_req_live & can_dispatch;
  wire       req_consumed = ag_req_valid & ag_req_ready;
  wire       req_counts = req_consumed & (ag_req_kind != 2'd3);

  assign ag_req_ready = ~ag_req_live | can_dispatch;

  // PORT ISSUERS
  reg  [        2:0] pi_kind                             [0:1];
  reg  [        1:0] pi_mult                             [0:1];
  reg  [       47:0] pi_addr                             [0:1];
  reg  [       47:0] pi_addr_next                        [0:1];
  reg  [       47:0] pi_faddr                            [0:1];
  reg  [       47:0] pi_faddr_next                       [0:1];
  reg  [        4:0] pi_beats                            [0:1];
  reg                pi_half                             [0:1];
  reg  [WORD_BW-1:0] pi_word                             [0:1];
  reg  [       13:0] pi_entry                            [0:1];
  reg  [        1:0] pi_slot                             [0:1];
  reg  [        1:0] pi_id                               [0:1];
  reg  [        1:0] pi_step                             [0:1];
  reg  [        3:0] pi_fhead                            [0:1];
  reg  [        3:0] pi_dhead                            [0:1];

  reg  [  SLOTS-1:0] free_map                            [0:1];
  reg  [        1:0] ar_valid;
  reg  [        3:0] ar_id                               [0:1];
  reg  [       47:0] ar_addr                             [0:1];
  reg  [        7:0] ar_len                              [0:1];
  wire [        1:0] ar_ready = {m1_arready, m0_arready};

  reg  [        1:0] fire;
  reg  [        3:0] fire_slot                           [0:1];
  reg  [       47:0] seg_addr                            [0:1];
  reg  [        4:0] seg_beats                           [0:1];
  reg  [        3:0] seg_offset                          [0:1];
  reg                seg_head                            [0:1];
  reg  [        3:0] seg_row                             [0:1];
  reg  [        1:0] seg_next                            [0:1];
  reg                seg_done                            [0:1];
  reg  [        6:0] fbeats                              [0:1];
  reg  [        6:0] dbeats                              [0:1];

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      fire[i] = pi_valid[i] & (|free_map[i]) & (~ar_valid[i] | ar_ready[i]);
      fire_slot[i] = lowest_set(free_map[i]);
      fbeats[i] = page_beats(pi_faddr[i][11:6]);
      dbeats[i] = page_beats(pi_addr[i][11:6]);
      seg_addr[i] = pi_addr[i];
      seg_beats[i] = pi_beats[i];
      seg_offset[i] = 4'd0;
      seg_head[i] = 1'b1;
      seg_row[i] = fire_slot[i];
      seg_next[i] = STEP_D0;
      seg_done[i] = 1'b1;
      case (pi_step[i])
        STEP_F0: begin
          seg_addr[i]  = pi_faddr[i];
          seg_beats[i] = (fbeats[i] < 7'd16) ? fbeats[i][4:0] : 5'd16;
          seg_next[i]  = (fbeats[i] < 7'd16) ? STEP_F1 : STEP_D0;
          seg_done[i]  = 1'b0;
        end
        STEP_F1: begin
          seg_addr[i] = pi_faddr_next[i];
          seg_beats[i] = 5'd16 - fbeats[i][4:0];
          seg_offset[i] = fbeats[i][3:0];
          seg_head[i] = 1'b0;
          seg_row[i] = pi_fhead[i];
          seg_next[i] = STEP_D0;
          seg_done[i] = 1'b0;
        end
        STEP_D0: begin
          if (dbeats[i] < {2'd0, pi_beats[i]}) begin
            seg_beats[i] = dbeats[i][4:0];
            seg_next[i]  = STEP_D1;
            seg_done[i]  = 1'b0;
          end
        end
        default: begin
          seg_addr[i] = pi_addr_next[i];
          seg_beats[i] = pi_beats[i] - dbeats[i][4:0];
          seg_offset[i] = dbeats[i][3:0];
          seg_head[i] = 1'b0;
          seg_row[i] = pi_dhead[i];
        end
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer   <= 1'b0;
      pi_valid <= 2'b00;
      ar_valid <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        pi_kind[i] <= RK_FILL;
        pi_mult[i] <= MULT_NONE;
        pi_addr[i] <= 48'd0;
        pi_addr_next[i] <= 48'd0;
        pi_faddr[i] <= 48'd0;
        pi_faddr_next[i] <= 48'd0;
        pi_beats[i] <= 5'd0;
        pi_half[i] <= 1'b0;
        pi_word[i] <= {WORD_BW{1'b0}};
        pi_entry[i] <= 14'd0;
        pi_slot[i] <= 2'd0;
        pi_id[i] <= 2'd0;
        pi_step[i] <= STEP_D0;
        pi_fhead[i] <= 4'd0;
        pi_dhead[i] <= 4'd0;
        ar_id[i] <= 4'd0;
        ar_addr[i] <= 48'd0;
        ar_len[i] <= 8'd0;
      end
    end else begin
      if (dispatch) prefer <= ~dispatch_port;
      for (i = 0; i < 2; i = i + 1) begin
        if (ar_valid[i] && ar_ready[i]) ar_valid[i] <= 1'b0;
        if (fire[i]) begin
          ar_valid[i] <= 1'b1;
          ar_id[i] <= fire_slot[i];
          ar_addr[i] <= seg_addr[i];
          ar_len[i] <= {3'd0, seg_beats[i] - 5'd1};
          pi_step[i] <= seg_next[i];
          if (pi_step[i] == STEP_F0) pi_fhead[i] <= fire_slot[i];
          if (pi_step[i] == STEP_D0) pi_dhead[i] <= fire_slot[i];
          if (seg_done[i]) pi_valid[i] <= 1'b0;
        end
        if (dispatch && dispatch_port == i[0]) begin
          pi_valid[i] <= 1'b1;
          pi_kind[i] <= {1'b0, ag_req_kind};
          pi_mult[i] <= ag_req_mult;
          pi_addr[i] <= ag_req_addr;
          pi_addr_next[i] <= ag_req_addr_next;
          pi_faddr[i] <= ag_req_faddr;
          pi_faddr_next[i] <= ag_req_faddr_next;
          pi_beats[i] <= ag_req_beats;
          pi_half[i] <= ag_req_half;
          pi_word[i] <= ag_req_word;
          pi_entry[i] <= ag_req_entry;
          pi_slot[i] <= ag_req_slot;
          pi_id[i] <= ag_req_id;
          pi_step[i] <= (ag_req_mult == MULT_COSET) ? STEP_F0 : STEP_D0;
        end
      end
    end
  end

  assign m0_arvalid = ar_valid[0];
  assign m0_arid = ar_id[0];
  assign m0_araddr = ar_addr[0];
  assign m0_arlen = ar_len[0];
  assign m0_arsize = CPN_AXI_SIZE_64B;
  assign m0_arburst = CPN_AXI_BURST_INCR;
  assign m1_arvalid = ar_valid[1];
  assign m1_arid = ar_id[1];
  assign m1_araddr = ar_addr[1];
  assign m1_arlen = ar_len[1];
  assign m1_arsize = CPN_AXI_SIZE_64B;
  assign m1_arburst = CPN_AXI_BURST_INCR;

  // SLOT CONTEXT, INDEXED BY {PORT, SLOT}
  // Every segment has a slot; the row of a block belongs to the slot of its first segment.
  reg [        3:0] sc_row    [0:2*SLOTS-1];
  reg [        3:0] sc_offset [0:2*SLOTS-1];
  reg [        3:0] sc_count  [0:2*SLOTS-1];
  reg [        2:0] hd_kind   [0:2*SLOTS-1];
  reg [        1:0] hd_mult   [0:2*SLOTS-1];
  reg [        4:0] hd_beats  [0:2*SLOTS-1];
  reg [        4:0] hd_got    [0:2*SLOTS-1];
  reg [       15:0] hd_err    [0:2*SLOTS-1];
  reg [        3:0] hd_partner[0:2*SLOTS-1];
  reg [2*SLOTS-1:0] hd_linked;
  reg [2*SLOTS-1:0] hd_landed;
  reg               hd_half   [0:2*SLOTS-1];
  reg [WORD_BW-1:0] hd_word   [0:2*SLOTS-1];
  reg [       13:0] hd_entry  [0:2*SLOTS-1];
  reg [        1:0] hd_slot   [0:2*SLOTS-1];
  reg [        1:0] hd_id     [0:2*SLOTS-1];

  // R CHANNEL INPUT REGISTERS
  reg [        1:0] rready_q;
  reg [        1:0] r_valid;
  reg [        3:0] r_id      [        0:1];
  reg [ BEAT_W-1:0] r_data    [        0:1];
  reg [        1:0] r_resp    [        0:1];
  reg [        1:0] r_last;

  assign m0_rready = rready_q[0];
  assign m1_rready = rready_q[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 2'b00;
      r_valid  <= 2'b00;
      r_last   <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        r_id[i]   <= 4'd0;
        r_resp[i] <= CPN_RESP_OKAY;
      end
    end else begin
      rready_q <= 2'b11;
      r_valid <= {m1_rvalid & rready_q[1], m0_rvalid & rready_q[0]};
      r_last <= {m1_rlast, m0_rlast};
      r_id[0] <= m0_rid;
      r_id[1] <= m1_rid;
      r_resp[0] <= m0_rresp;
      r_resp[1] <= m1_rresp;
    end
  end

  always @(posedge clk) begin
    r_data[0] <= m0_rdata;
    r_data[1] <= m1_rdata;
  end

  // BEAT PLACEMENT
  reg [4:0] r_slot_index[0:1];
  reg [4:0] r_row_index [0:1];
  reg [3:0] r_beat      [0:1];
  reg [4:0] r_got_next  [0:1];
  reg [1:0] r_landed;
  reg [1:0] r_tail_free;
  reg [1:0] rf_push;
  reg [3:0] rf_push_row [0:1];

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      r_slot_index[i] = {i[0], r_id[i]};
      r_row_index[i] = {i[0], sc_row[r_slot_index[i]]};
      r_beat[i] = sc_offset[r_slot_index[i]] + sc_count[r_slot_index[i]];
      r_got_next[i] = hd_got[r_row_index[i]] + 5'd1;
      r_landed[i] = r_valid[i] & (r_got_next[i] == hd_beats[r_row_index[i]]);
      r_tail_free[i] = r_valid[i] & r_last[i] & (sc_row[r_slot_index[i]] != r_id[i]);
      rf_push[i] = 1'b0;
      rf_push_row[i] = sc_row[r_slot_index[i]];
      if (r_landed[i]) begin
        case (hd_kind[r_row_index[i]])
          RK_FILL:
          rf_push[i] = (hd_mult[r_row_index[i]] != MULT_COSET) |
              hd_landed[{i[0], hd_partner[r_row_index[i]]}];
          RK_TABLE: rf_push[i] = 1'b1;
          RK_FACTOR: begin
            rf_push[i] = hd_linked[r_row_index[i]] & hd_landed[{i[0], hd_partner[r_row_index[i]]}];
            rf_push_row[i] = hd_partner[r_row_index[i]];
          end
          default: rf_push[i] = 1'b0;
        endcase
      end
    end
  end

  // READY QUEUES, ROWS IN LANDING ORDER
  reg [3:0] rf_mem  [0:2*SLOTS-1];
  reg [3:0] rf_wp   [        0:1];
  reg [3:0] rf_rp   [        0:1];
  reg [4:0] rf_count[        0:1];
  reg [1:0] rf_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 2; i = i + 1) begin
        rf_wp[i] <= 4'd0;
        rf_rp[i] <= 4'd0;
        rf_count[i] <= 5'd0;
      end
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        if (rf_push[i]) rf_wp[i] <= rf_wp[i] + 4'd1;
        if (rf_pop[i]) rf_rp[i] <= rf_rp[i] + 4'd1;
        rf_count[i] <= rf_count[i] + {4'd0, rf_push[i]} - {4'd0, rf_pop[i]};
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 2; i = i + 1) if (rf_push[i]) rf_mem[{i[0], rf_wp[i]}] <= rf_push_row[i];
  end

  // DRAIN FACTOR ORDER
  // Factor rows leave in request order: a queue of ports in dispatch order, and per port
  // a queue of rows in issue order. The port queue also holds the two requests still in
  // the issuers, so it is deeper than the 32 slots.
  reg [63:0] fo_port;
  reg [5:0] fo_wp;
  reg [5:0] fo_rp;
  reg [6:0] fo_count;
  reg [3:0] fq_mem[0:2*SLOTS-1];
  reg [3:0] fq_wp[0:1];
  reg [3:0] fq_rp[0:1];
  reg [4:0] fq_count[0:1];
  reg [1:0] fq_push;
  reg fct_pop;

  wire fo_push = dispatch & (ag_req_kind == 2'd2);
  wire fct_head_port = fo_port[fo_rp];
  wire [4:0] fct_index = {fct_head_port, fq_mem[{fct_head_port, fq_rp[fct_head_port]}]};
  wire fct_present = (fo_count != 7'd0) & (fq_count[fct_head_port] != 5'd0) & hd_landed[fct_index];

  always @(*) begin
    for (i = 0; i < 2; i = i + 1)
    fq_push[i] = fire[i] & (pi_step[i] == STEP_D0) & (pi_kind[i] == RK_FCT);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_wp <= 6'd0;
      fo_rp <= 6'd0;
      fo_count <= 7'd0;
      for (i = 0; i < 2; i = i + 1) begin
        fq_wp[i] <= 4'd0;
        fq_rp[i] <= 4'd0;
        fq_count[i] <= 5'd0;
      end
    end else begin
      if (fo_push) fo_wp <= fo_wp + 6'd1;
      if (fct_pop) fo_rp <= fo_rp + 6'd1;
      fo_count <= fo_count + {6'd0, fo_push} - {6'd0, fct_pop};
      for (i = 0; i < 2; i = i + 1) begin
        if (fq_push[i]) fq_wp[i] <= fq_wp[i] + 4'd1;
        if (fct_pop && fct_head_port == i[0]) fq_rp[i] <= fq_rp[i] + 4'd1;
        fq_count[i] <= fq_count[i] + {4'd0, fq_push[i]} - {4'd0, fct_pop && fct_head_port == i[0]};
      end
    end
  end

  always @(posedge clk) begin
    if (fo_push) fo_port[fo_wp] <= dispatch_port;
    for (i = 0; i < 2; i = i + 1) if (fq_push[i]) fq_mem[{i[0], fq_wp[i]}] <= fire_slot[i];
  end

  // LAUNCH INTO THE DELIVERY STAGES
  // One landing row is read a cycle. A coset fill reads its factor row, then its data row.
  reg              pair_pending;
  reg  [      4:0] pair_index;
  reg              df_pending;
  reg  [      4:0] df_index;
  reg              rr_port;
  reg  [      4:0] launch_index;
  reg              launch_free;
  reg              fl_valid;
  reg              fl_factor;
  reg              bl_valid;
  reg  [      1:0] bl_kind;
  reg              pair_start;
  reg              df_launch;
  wire             fl_ready;
  wire             bl_ready;
  wire [ROW_W-1:0] land_data;

  reg  [      4:0] rf_index     [0:1];
  reg  [      1:0] rf_fill_ok;
  reg  [      1:0] rf_table_ok;
  reg  [      1:0] rf_ok;
  reg              rf_pick;

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      rf_index[i] = {i[0], rf_mem[{i[0], rf_rp[i]}]};
      rf_fill_ok[i] = (rf_count[i] != 5'd0) & (hd_kind[rf_index[i]] == RK_FILL) & fl_ready;
      rf_table_ok[i] = (rf_count[i] != 5'd0) & (hd_kind[rf_index[i]] == RK_TABLE) & bl_ready;
      rf_ok[i] = rf_fill_ok[i] | rf_table_ok[i];
    end
    rf_pick = rf_ok[rr_port] ? rr_port : ~rr_port;

    launch_index = rf_index[rf_pick];
    launch_free = 1'b0;
    fl_valid = 1'b0;
    fl_factor = 1'b0;
    bl_valid = 1'b0;
    bl_kind = 2'd1;
    pair_start = 1'b0;
    df_launch = 1'b0;
    fct_pop = 1'b0;
    rf_pop = 2'b00;

    if (pair_pending) begin
      launch_index = pair_index;
      launch_free = 1'b1;
      fl_valid = 1'b1;
    end else if (fct_present && bl_ready) begin
      launch_index = fct_index;
      launch_free = 1'b1;
      bl_valid = 1'b1;
      bl_kind = 2'd2;
      fct_pop = 1'b1;
    end else if (|rf_ok) begin
      launch_free = 1'b1;
      rf_pop[rf_pick] = 1'b1;
      if (rf_fill_ok[rf_pick]) begin
        fl_valid = 1'b1;
        if (hd_mult[rf_index[rf_pick]] == MULT_COSET) begin
          launch_index = {rf_pick, hd_partner[rf_index[rf_pick]]};
          fl_factor = 1'b1;
          pair_start = 1'b1;
        end
      end else begin
        bl_valid = 1'b1;
        bl_kind  = 2'd1;
      end
    end else if (df_pending && hd_landed[df_index] && bl_ready) begin
      launch_index = df_index;
      launch_free = 1'b1;
      bl_valid = 1'b1;
      bl_kind = 2'd3;
      df_launch = 1'b1;
    end
  end

  // LANDING STORE
  cpn_rd_land #(
      .BEAT_W(BEAT_W),
      .BEATS (16),
      .ROWS  (SLOTS)
  ) u_land (
      .clk(clk),
      .w0_valid(r_valid[0]),
      .w0_row(r_row_index[0][3:0]),
      .w0_beat(r_beat[0]),
      .w0_data(r_data[0]),
      .w1_valid(r_valid[1]),
      .w1_row(r_row_index[1][3:0]),
      .w1_beat(r_beat[1]),
      .w1_data(r_data[1]),
      .rd_port(launch_index[4]),
      .rd_row(launch_index[3:0]),
      .rd_data(land_data)
  );

  // SLOT STATE
  wire       fill_done;
  wire [1:0] fill_done_id;
  wire       fill_done_err;
  wire       beat_done;
  wire [1:0] beat_done_kind;
  wire [1:0] beat_done_id;
  wire       beat_done_err;
  wire       dlv_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_map[0] <= {SLOTS{1'b1}};
      free_map[1] <= {SLOTS{1'b1}};
      hd_linked <= {2 * SLOTS{1'b0}};
      hd_landed <= {2 * SLOTS{1'b0}};
      pair_pending <= 1'b0;
      pair_index <= 5'd0;
      df_pending <= 1'b0;
      df_index <= 5'd0;
      df_busy <= 1'b0;
      rr_port <= 1'b0;
      for (i = 0; i < 2 * SLOTS; i = i + 1) begin
        sc_row[i] <= 4'd0;
        sc_offset[i] <= 4'd0;
        sc_count[i] <= 4'd0;
        hd_kind[i] <= RK_FILL;
        hd_mult[i] <= MULT_NONE;
        hd_beats[i] <= 5'd16;
        hd_got[i] <= 5'd0;
        hd_err[i] <= 16'd0;
        hd_partner[i] <= 4'd0;
        hd_half[i] <= 1'b0;
        hd_word[i] <= {WORD_BW{1'b0}};
        hd_entry[i] <= 14'd0;
        hd_slot[i] <= 2'd0;
        hd_id[i] <= 2'd0;
      end
    end else begin
      // allocation
      for (i = 0; i < 2; i = i + 1) begin
        if (fire[i]) begin
          free_map[i][fire_slot[i]] <= 1'b0;
          sc_row[{i[0], fire_slot[i]}] <= seg_row[i];
          sc_offset[{i[0], fire_slot[i]}] <= seg_offset[i];
          sc_count[{i[0], fire_slot[i]}] <= 4'd0;
          if (seg_head[i]) begin
            hd_kind[{i[0], fire_slot[i]}] <= (pi_step[i] == STEP_F0) ? RK_FACTOR : pi_kind[i];
            hd_mult[{i[0], fire_slot[i]}] <= pi_mult[i];
            hd_beats[{i[0], fire_slot[i]}] <= (pi_step[i] == STEP_F0) ? 5'd16 : pi_beats[i];
            hd_got[{i[0], fire_slot[i]}] <= 5'd0;
            hd_err[{i[0], fire_slot[i]}] <= 16'd0;
            hd_partner[{i[0], fire_slot[i]}] <= pi_fhead[i];
            hd_linked[{i[0], fire_slot[i]}] <= 1'b0;
            hd_landed[{i[0], fire_slot[i]}] <= 1'b0;
            hd_half[{i[0], fire_slot[i]}] <= pi_half[i];
            hd_word[{i[0], fire_slot[i]}] <= pi_word[i];
            hd_entry[{i[0], fire_slot[i]}] <= pi_entry[i];
            hd_slot[{i[0], fire_slot[i]}] <= pi_slot[i];
            hd_id[{i[0], fire_slot[i]}] <= pi_id[i];
          end
          if (pi_step[i] == STEP_D0 && pi_mult[i] == MULT_COSET) begin
            hd_partner[{i[0], pi_fhead[i]}] <= fire_slot[i];
            hd_linked[{i[0], pi_fhead[i]}]  <= 1'b1;
          end
          if (pi_step[i] == STEP_D0 && pi_kind[i] == RK_DF) begin
            df_pending <= 1'b1;
            df_index   <= {i[0], fire_slot[i]};
          end
        end
      end

      // beats
      for (i = 0; i < 2; i = i + 1) begin
        if (r_valid[i]) begin
          sc_count[r_slot_index[i]] <= sc_count[r_slot_index[i]] + 4'd1;
          hd_got[r_row_index[i]] <= r_got_next[i];
          if (r_resp[i] != CPN_RESP_OKAY) hd_err[r_row_index[i]][r_beat[i]] <= 1'b1;
          if (r_landed[i]) hd_landed[r_row_index[i]] <= 1'b1;
        end
        if (r_tail_free[i]) free_map[i][r_id[i]] <= 1'b1;
      end

      // launches
      if (launch_free) free_map[launch_index[4]][launch_index[3:0]] <= 1'b1;
      if (pair_start) begin
        pair_pending <= 1'b1;
        pair_index   <= rf_index[rf_pick];
      end else if (pair_pending) begin
        pair_pending <= 1'b0;
      end
      if (|rf_pop) rr_port <= ~rf_pick;
      if (df_launch) df_pending <= 1'b0;
      if (df_req_valid && df_req_ready) df_busy <= 1'b1;
      if (beat_done && beat_done_kind == 2'd3) df_busy <= 1'b0;
    end
  end

  // DELIVERY
  wire [ 4:0] launch_row = launch_index;
  wire [15:0] launch_err = hd_err[launch_row];

  cpn_rd_dlv #(
      .WORD_W  (WORD_W),
      .LOG_TILE(LOG_TILE)
  ) u_dlv (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_ninv(cfg_ninv),
      .fl_valid(fl_valid),
      .fl_ready(fl_ready),
      .fl_factor(fl_factor),
      .fl_mult(hd_mult[launch_row]),
      .fl_half(hd_half[launch_row]),
      .fl_word(hd_word[launch_row]),
      .fl_slot(hd_slot[launch_row]),
      .fl_id(hd_id[launch_row]),
      .fl_err(|launch_err),
      .fl_data(land_data),
      .bl_valid(bl_valid),
      .bl_ready(bl_ready),
      .bl_kind(bl_kind),
      .bl_entry(hd_entry[launch_row]),
      .bl_beats(hd_beats[launch_row]),
      .bl_err(launch_err),
      .bl_id(hd_id[launch_row]),
      .bl_data(land_data),
      .sw_valid(sw_valid),
      .sw_ready(sw_ready),
      .sw_half(sw_half),
      .sw_word(sw_word),
      .sw_step(sw_step),
      .sw_wmask(sw_wmask),
      .sw_data(sw_data),
      .fm_req(fm_req),
      .fm_grant(fm_grant),
      .fm_tag(fm_tag),
      .fm_lane_en(fm_lane_en),
      .fill_a(fill_a),
      .fill_b(fill_b),
      .tw_valid(tw_valid),
      .tw_ready(tw_ready),
      .tw_entry(tw_entry),
      .tw_poison(tw_poison),
      .tw_data(tw_data),
      .fct_valid(fct_valid),
      .fct_ready(fct_ready),
      .fct_data(fct_data),
      .df_rsp_valid(df_rsp_valid),
      .df_rsp_last(df_rsp_last),
      .df_rsp_err(df_rsp_err),
      .df_rsp_data(df_rsp_data),
      .fill_done(fill_done),
      .fill_done_id(fill_done_id),
      .fill_done_err(fill_done_err),
      .beat_done(beat_done),
      .beat_done_kind(beat_done_kind),
      .beat_done_id(beat_done_id),
      .beat_done_err(beat_done_err),
      .busy(dlv_busy)
  );

  // CHUNK ACCOUNTING
  reg done_q;
  reg [1:0] done_kind_q;
  reg [15:0] done_tile_q;
  reg [3:0] done_chunk_q;
  reg [1:0] done_slot_q;
  reg done_err_q;
  wire beat_counts = beat_done & (beat_done_kind != 2'd3);
  wire       head_done = ck_valid[ck_head] & ck_gen_done[ck_head] &
      (ck_issued[ck_head] == ck_done[ck_head]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_valid <= 4'd0;
      ck_gen_done <= 4'd0;
      ck_err <= 4'd0;
      ck_head <= 2'd0;
      ck_tail <= 2'd0;
      done_q <= 1'b0;
      done_kind_q <= 2'd0;
      done_tile_q <= 16'd0;
      done_chunk_q <= 4'd0;
      done_slot_q <= 2'd0;
      done_err_q <= 1'b0;
      for (i = 0; i < 4; i = i + 1) begin
        ck_kind[i]   <= 2'd0;
        ck_tile[i]   <= 16'd0;
        ck_chunk[i]  <= 4'd0;
        ck_slot[i]   <= 2'd0;
        ck_issued[i] <= 7'd0;
        ck_done[i]   <= 7'd0;
      end
    end else begin
      if (cmd_take) begin
        ck_valid[ck_tail] <= 1'b1;
        ck_kind[ck_tail] <= cmd_kind;
        ck_tile[ck_tail] <= cmd_tile;
        ck_chunk[ck_tail] <= cmd_chunk;
        ck_slot[ck_tail] <= cmd_slot;
        ck_issued[ck_tail] <= 7'd0;
        ck_done[ck_tail] <= 7'd0;
        ck_gen_done[ck_tail] <= 1'b0;
        ck_err[ck_tail] <= 1'b0;
        ck_tail <= ck_tail + 2'd1;
      end
      if (req_counts) begin
        if (ag_req_live) ck_issued[ag_req_id] <= ck_issued[ag_req_id] + 7'd1;
        if (ag_req_last) ck_gen_done[ag_req_id] <= 1'b1;
      end
      if (fill_done) begin
        ck_done[fill_done_id] <= ck_done[fill_done_id] + 7'd1;
        if (fill_done_err) ck_err[fill_done_id] <= 1'b1;
      end
      if (beat_counts) begin
        ck_done[beat_done_id] <= ck_done[beat_done_id] + 7'd1;
        if (beat_done_err) ck_err[beat_done_id] <= 1'b1;
      end

      done_q <= head_done;
      if (head_done) begin
        ck_valid[ck_head] <= 1'b0;
        ck_head <= ck_head + 2'd1;
        done_kind_q <= ck_kind[ck_head];
        done_tile_q <= ck_tile[ck_head];
        done_chunk_q <= ck_chunk[ck_head];
        done_slot_q <= ck_slot[ck_head];
        done_err_q <= ck_err[ck_head];
      end
    end
  end

  assign done_valid = done_q;
  assign done_kind  = done_kind_q;
  assign done_tile  = done_tile_q;
  assign done_chunk = done_chunk_q;
  assign done_slot  = done_slot_q;
  assign done_err   = done_err_q;

  // BEAT TAP
  reg [1:0] tap_valid_q;
  reg [1:0] tap_kind_q[0:1];
  reg [1:0] tap_slot_q[0:1];
  reg [BEAT_W-1:0] tap_data_q[0:1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_valid_q <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        tap_kind_q[i] <= 2'd0;
        tap_slot_q[i] <= 2'd0;
      end
    end else begin
      for (i = 0; i < 2; i = i + 1) begin
        tap_valid_q[i] <= r_valid[i] & (hd_kind[r_row_index[i]] != RK_DF);
        tap_slot_q[i]  <= hd_slot[r_row_index[i]];
        case (hd_kind[r_row_index[i]])
          RK_FILL:  tap_kind_q[i] <= 2'd0;
          RK_TABLE: tap_kind_q[i] <= 2'd1;
          default:  tap_kind_q[i] <= 2'd2;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < 2; i = i + 1) tap_data_q[i] <= r_data[i];
  end

  assign tap_valid = tap_valid_q;
  assign tap_kind = {tap_kind_q[1], tap_kind_q[0]};
  assign tap_slot = {tap_slot_q[1], tap_slot_q[0]};
  assign tap_data = {tap_data_q[1], tap_data_q[0]};

  // IDLE
  assign idle = (&free_map[0]) & (&free_map[1]) & ~ag_busy & ~(|pi_valid) & ~(|ck_valid) &
      ~dlv_busy & ~pair_pending & ~df_busy & ~(|r_valid) & ~(|ar_valid);

endmodule
