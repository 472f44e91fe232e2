// Lockstep shadow of the write issue path: port and slot choice, burst contexts and AW send.
module cpn_ls_wr #(
    parameter integer LOG_TILE = 14
) (
    input wire clk,
    input wire rst_n,
    input wire issue_clear, // every register back to its reset value

    // burst from the shadow burst generator
    input wire        req_valid,
    input wire        req_live,
    input wire        req_split,
    input wire [47:0] req_addr,
    input wire [47:0] req_addr_next,
    input wire [ 4:0] req_beats,

    // the primary's decisions of when, two cycles late
    input wire        take_new,      // a new burst took a buffer
    input wire        take_reissue,  // a burst to reissue took a buffer
    input wire        send_valid,    // the buffer at the send pointer is ready to send
    input wire        record_take,   // a completion record was taken
    input wire        prefer,        // port preferred for a new burst
    input wire [47:0] record_addr,
    input wire [ 1:0] awready,       // as the engine saw it, a port each
    input wire [ 1:0] bvalid,        // B channels as the engine saw them
    input wire [ 3:0] bid0,
    input wire [ 1:0] bresp0,
    input wire [ 3:0] bid1,
    input wire [ 1:0] bresp1,
    input wire [ 1:0] ballow,        // B errors that the primary reissued

    // AW channels as the shadow makes them
    output wire        m0_awvalid,
    output wire [ 3:0] m0_awid,
    output wire [47:0] m0_awaddr,
    output wire [ 7:0] m0_awlen,
    output wire        m1_awvalid,
    output wire [ 3:0] m1_awid,
    output wire [47:0] m1_awaddr,
    output wire [ 7:0] m1_awlen
);

  // Only the times come from the primary. Port, IDs, address and length of
  // every AW are worked out here, so the slot context that never reaches an
  // AW is tied off.
  localparam integer BUFS = 4;

  integer i;

  // SLOT TABLE
  wire pick_valid;
  wire [1:0] pick_one;
  wire [1:0] pick_two;
  wire [3:0] pick_first[0:1];
  wire [3:0] pick_second[0:1];
  wire re_valid;
  wire [4:0] re_index;
  wire [47:0] re_addr;
  wire [3:0] re_offset;
  wire [4:0] re_beats;
  wire [1:0] aw_free;
  wire send_take;

  // PORT AND SLOTS OF A NEW BURST
  // The preferred port is the primary's, because either port is correct. A
  // take that the shadow could not have made is left out, so the AW it leads
  // to differs.
  wire [1:0] port_has = pick_valid ? (req_split ? pick_two : pick_one) : 2'b00;
  wire new_port = prefer ? port_has[1] : ~port_has[0];
  wire [3:0] new_slot0 = pick_first[new_port];
  wire [3:0] new_slot1 = pick_second[new_port];
  wire take = take_new & req_valid & req_live & (|port_has);
  wire reissue = take_reissue & re_valid;
  wire record_port = ~aw_free[0];
  wire [3:0] record_slot = pick_first[record_port];
  wire record = record_take & pick_valid & (|aw_free) & pick_one[record_port];

  // B RESPONSES
  // A response to a slot that the shadow holds free is left out, so that an
  // upset response reaches neither the slot table nor its checker.
  wire [15:0] free_map0;
  wire [15:0] free_map1;
  wire [1:0] b_held = {~free_map1[bid1], ~free_map0[bid0]};
  wire [1:0] b_seen = bvalid & b_held;

  /* verilator lint_off PINCONNECTEMPTY */
  cpn_wr_slot #(
      .LOG_TILE  (LOG_TILE),
      .STORE_BITS(1)
  ) u_slot (
      .clk(clk),
      .rst_n(rst_n),
      .issue_clear(issue_clear),
      .clear(1'b0),
      .free_map0(free_map0),
      .free_map1(free_map1),
      .pick_valid(pick_valid),
      .pick_one(pick_one),
      .pick_two(pick_two),
      .pick_first0(pick_first[0]),
      .pick_second0(pick_second[0]),
      .pick_first1(pick_first[1]),
      .pick_second1(pick_second[1]),
      .take(take),
      .take_port(new_port),
      .take_slot0(new_slot0),
      .take_slot1(new_slot1),
      .take_split(req_split),
      .take_multiply(1'b0),
      .take_xpose(1'b0),
      .take_store(1'b0),
      .take_id(2'd0),
      .take_tslot(2'd0),
      .take_addr(req_addr),
      .take_addr_next(req_addr_next),
      .take_beats(req_beats),
      .take_word({(LOG_TILE - 1) {1'b0}}),
      .take_shift(4'd0),
      .take_narrow(1'b0),
      .take_mode(2'd0),
      .take_select(1'b0),
      .take_half(1'b0),
      .take_buf(2'd0),
      .take_gen(1'b0),
      .record_take(record),
      .record_port(record_port),
      .record_slot(record_slot),
      .re_valid(re_valid),
      .re_index(re_index),
      .re_take(reissue),
      .re_buf(2'd0),
      .re_gen(1'b0),
      .re_multiply(),
      .re_tslot(),
      .re_xpose(),
      .re_store(),
      .re_addr(re_addr),
      .re_offset(re_offset),
      .re_beats(re_beats),
      .re_word(),
      .re_shift(),
      .re_narrow(),
      .re_mode(),
      .re_select(),
      .re_half(),
      .pin_id0(4'd0),
      .pin_id1(4'd0),
      .pin_ctx0(),
      .pin_ctx1(),
      .b_valid(),
      .b_ok(),
      .b_error(),
      .b_allow(ballow),
      .b_record(),
      .b_answer(),
      .b_fail(),
      .b_retry(),
      .b_tslot0(),
      .b_tslot1(),
      .b_id0(),
      .b_id1(),
      .b_multiply(),
      .b_store0(),
      .b_store1(),
      .m0_bvalid(b_seen[0]),
      .m0_bready(),
      .m0_bid(bid0),
      .m0_bresp(bresp0),
      .m1_bvalid(b_seen[1]),
      .m1_bready(),
      .m1_bid(bid1),
      .m1_bresp(bresp1)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // BURST CONTEXTS
  // Buffers are taken and sent in order, so the contexts form a queue whose
  // pointers need not match the primary's buffer numbers.
  reg [BUFS-1:0] b_port;
  reg [BUFS-1:0] b_split;
  reg [     3:0] b_slot0   [0:BUFS-1];
  reg [     3:0] b_slot1   [0:BUFS-1];
  reg [    47:0] b_addr0   [0:BUFS-1];
  reg [    47:0] b_addr1   [0:BUFS-1];
  reg [     3:0] b_offset0 [0:BUFS-1];
  reg [     4:0] b_beats0  [0:BUFS-1];
  reg [     1:0] alloc_ptr;
  reg [     1:0] send_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_port  <= {BUFS{1'b0}};
      b_split <= {BUFS{1'b0}};
      for (i = 0; i < BUFS; i = i + 1) begin
        b_slot0[i]   <= 4'd0;
        b_slot1[i]   <= 4'd0;
        b_addr0[i]   <= 48'd0;
        b_addr1[i]   <= 48'd0;
        b_offset0[i] <= 4'd0;
        b_beats0[i]  <= 5'd16;
      end
      alloc_ptr <= 2'd0;
      send_ptr  <= 2'd0;
    end else if (issue_clear) begin
      b_port  <= {BUFS{1'b0}};
      b_split <= {BUFS{1'b0}};
      for (i = 0; i < BUFS; i = i + 1) begin
        b_slot0[i]   <= 4'd0;
        b_slot1[i]   <= 4'd0;
        b_addr0[i]   <= 48'd0;
        b_addr1[i]   <= 48'd0;
        b_offset0[i] <= 4'd0;
        b_beats0[i]  <= 5'd16;
      end
      alloc_ptr <= 2'd0;
      send_ptr  <= 2'd0;
    end else begin
      if (reissue) begin
        b_port[alloc_ptr] <= re_index[4];
        b_split[alloc_ptr] <= 1'b0;
        b_slot0[alloc_ptr] <= re_index[3:0];
        b_addr0[alloc_ptr] <= re_addr;
        b_offset0[alloc_ptr] <= re_offset;
        b_beats0[alloc_ptr] <= re_beats;
        alloc_ptr <= alloc_ptr + 2'd1;
      end else if (take) begin
        b_port[alloc_ptr] <= new_port;
        b_split[alloc_ptr] <= req_split;
        b_slot0[alloc_ptr] <= new_slot0;
        b_slot1[alloc_ptr] <= new_slot1;
        b_addr0[alloc_ptr] <= req_addr;
        b_addr1[alloc_ptr] <= req_addr_next;
        b_offset0[alloc_ptr] <= 4'd0;
        b_beats0[alloc_ptr] <= req_beats;
        alloc_ptr <= alloc_ptr + 2'd1;
      end
      if (send_take) send_ptr <= send_ptr + 2'd1;
    end
  end

  // SEND PATH
  // The W streams have no data and no load, and synthesis removes them.
  /* verilator lint_off PINCONNECTEMPTY */
  cpn_wr_send #(
      .BEAT_W(512)
  ) u_send (
      .clk(clk),
      .rst_n(rst_n),
      .issue_clear(issue_clear),
      .sd_valid(send_valid),
      .sd_port(b_port[send_ptr]),
      .sd_split(b_split[send_ptr]),
      .sd_buf(send_ptr),
      .sd_slot0(b_slot0[send_ptr]),
      .sd_slot1(b_slot1[send_ptr]),
      .sd_addr0(b_addr0[send_ptr]),
      .sd_addr1(b_addr1[send_ptr]),
      .sd_offset0(b_offset0[send_ptr]),
      .sd_beats0(b_beats0[send_ptr]),
      .sd_take(send_take),
      .rec_capture(record),
      .rec_take(record),
      .rec_port(record_port),
      .rec_slot(record_slot),
      .rec_addr(record_addr),
      .rec_data(512'd0),
      .aw_free(aw_free),
      .beat_read(),
      .beat_buf0(),
      .beat_index0(),
      .beat_code0(576'd0),
      .beat_buf1(),
      .beat_index1(),
      .beat_code1(576'd0),
      .pin_id0(),
      .pin_id1(),
      .pin_ctx0(15'd0),
      .pin_ctx1(15'd0),
      .pin_bad(),
      .pin_slot0(),
      .pin_slot1(),
      .pin_record_bad(),
      .free_valid(),
      .free_buf0(),
      .free_buf1(),
      .busy(),
      .aw_posted(2'b00),
      .m0_awvalid(m0_awvalid),
      .m0_awready(awready[0]),
      .m0_awid(m0_awid),
      .m0_awaddr(m0_awaddr),
      .m0_awlen(m0_awlen),
      .m0_wvalid(),
      .m0_wready(1'b1),
      .m0_wdata(),
      .m0_wlast(),
      .m1_awvalid(m1_awvalid),
      .m1_awready(awready[1]),
      .m1_awid(m1_awid),
      .m1_awaddr(m1_awaddr),
      .m1_awlen(m1_awlen),
      .m1_wvalid(),
      .m1_wready(1'b1),
      .m1_wdata(),
      .m1_wlast()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
