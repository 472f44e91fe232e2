module tb_axi_mem #(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic         arvalid,
    output logic         arready,
    input  logic [  3:0] arid,
    input  logic [ 47:0] araddr,
    input  logic [  7:0] arlen,
    output logic         rvalid,
    input  logic         rready,
    output logic [  3:0] rid,
    output logic [511:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,

    input  logic         awvalid,
    output logic         awready,
    input  logic [  3:0] awid,
    input  logic [ 47:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic         wvalid,
    output logic         wready,
    input  logic [511:0] wdata,
    input  logic         wlast,
    output logic         bvalid,
    input  logic         bready,
    output logic [  3:0] bid,
    output logic [  1:0] bresp,

    output logic empty
);

  import tb_axi_pkg::*;

  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int beat;
    longint ready;
  } burst_t;

  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int got;
    bit [511:0] data[16];
  } write_t;

  typedef struct {
    int id;
    bit [1:0] resp;
    bit record;
    longint ready;
  } resp_t;

  burst_t rq[$];
  write_t wq[$];
  resp_t bq[$];
  bit [511:0] lead_data[$];  // W beats ahead of their AW
  bit lead_last[$];
  longint cycle = 0;
  int last_rid = -1;
  bit b_record;

  // One of the due entries that are the oldest of their ID, at random
  class picker #(type T = burst_t);
    static function automatic int pick(ref T queue[$], input longint now);
      int choices[$];
      for (int i = 0; i < queue.size(); i++) begin
        bit older = 0;
        for (int j = 0; j < i; j++) if (queue[j].id == queue[i].id) older = 1;
        if (!older && queue[i].ready <= now) choices.push_back(i);
      end
      if (choices.size() == 0) return -1;
      return choices[$urandom_range(choices.size()-1)];
    endfunction
  endclass

  assign empty = (rq.size() == 0) && (wq.size() == 0) && (bq.size() == 0) &&
      (lead_data.size() == 0) && !rvalid && !bvalid;

  // A W beat into the oldest write that still owes beats, which is answered after its last.
  // Returns 0 when no write owes a beat.
  function automatic bit take_beat(bit [511:0] data, bit last);
    automatic int slot = -1;
    for (int i = 0; i < wq.size(); i++) if (slot < 0 && wq[i].got <= wq[i].len) slot = i;
    if (slot < 0) return 0;
    wq[slot].data[wq[slot].got] = data;
    if (last != (wq[slot].got == wq[slot].len))
      fail($sformatf("port %0d: WLAST wrong on beat %0d of %0d", PORT, wq[slot].got, wq[slot].len));
    wq[slot].got++;
    if (wq[slot].got > wq[slot].len) begin
      automatic resp_t b;
      automatic bit fail = ($urandom_range(99) < b_err_pct);
      for (int k = 0; k <= wq[slot].len; k++)
      mem[(wq[slot].addr>>6)+k] = fail ? ~wq[slot].data[k] : wq[slot].data[k];
      if (fail) begin
        if (b_err_count.exists(wq[slot].addr)) b_err_count[wq[slot].addr]++;
        else b_err_count[wq[slot].addr] = 1;
      end
      b.id = wq[slot].id;
      b.resp = fail ? 2'b10 : 2'b00;
      b.record = (wq[slot].addr == record_addr);
      b.ready = cycle + $urandom_range(latency_max, 2);
      bq.push_back(b);
      wq.delete(slot);
    end
    return 1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready <= 1'b0;
      rvalid <= 1'b0;
      bvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      bid <= '0;
      bresp <= '0;
    end else begin
      cycle <= cycle + 1;

      // requests
      if (arvalid && arready) begin
        rq.push_back('{arid, araddr, arlen, 0, cycle + $urandom_range(latency_max, 2)});
        ar_count[PORT]++;
      end
      if (awvalid && awready) begin
        automatic write_t w;
        w.id   = awid;
        w.addr = awaddr;
        w.len  = awlen;
        w.got  = 0;
        wq.push_back(w);
        aw_count[PORT]++;
        if (awaddr == record_addr) begin
          if (data_writes_open != 0)
            fail($sformatf("record AW while %0d data writes are unanswered", data_writes_open));
        end else begin
          data_writes_open++;
        end
        while (lead_data.size() != 0 && take_beat(lead_data[0], lead_last[0])) begin
          void'(lead_data.pop_front());
          void'(lead_last.pop_front());
        end
      end

      // write data, in AW order, possibly ahead of the AW
      if (wvalid && wready) begin
        if (lead_data.size() != 0 || !take_beat(wdata, wlast)) begin
          lead_data.push_back(wdata);
          lead_last.push_back(wlast);
          w_lead_count[PORT]++;
        end
      end

      // read data, interleaved across IDs
      if (!rvalid || rready) begin
        automatic int k = picker#(burst_t)::pick(rq, cycle);
        if (rvalid && rready && rlast) r_last_count[PORT]++;
        if (k >= 0) begin
          automatic bit fail = ($urandom_range(99) < r_err_pct);
          automatic bit [511:0] line = read_line((rq[k].addr >> 6) + rq[k].beat);
          if (k != 0) out_of_order++;
          if (last_rid >= 0 && last_rid != rq[k].id && rq[k].beat != 0) r_interleaved++;
          last_rid = rq[k].id;
          rvalid <= 1'b1;
          rid <= rq[k].id;
          rdata <= fail ? ~line : line;
          rresp <= fail ? 2'b10 : 2'b00;
          rlast <= (rq[k].beat == rq[k].len);
          rq[k].beat++;
          if (rq[k].beat > rq[k].len) rq.delete(k);
        end else begin
          rvalid <= 1'b0;
        end
      end

      // write responses, out of order across IDs
      if (!bvalid || bready) begin
        automatic int k = picker#(resp_t)::pick(bq, cycle);
        if (bvalid && bready) begin
          b_count[PORT]++;
          if (!b_record) data_writes_open--;
        end
        if (k >= 0) begin
          b_record = bq[k].record;
          bvalid <= 1'b1;
          bid <= bq[k].id;
          bresp <= bq[k].resp;
          bq.delete(k);
        end else begin
          bvalid <= 1'b0;
        end
      end

      arready <= ($urandom_range(99) < ready_pct);
      // In the W-first order an AW is taken only after a beat of its burst has come.
      awready <= ($urandom_range(99) < ready_pct) && (!aw_after_w || lead_data.size() != 0);
      wready  <= ($urandom_range(99) < ready_pct);
    end
  end

endmodule
