// AXI4-LITE DRIVER
class cpn_lite;
  virtual cpn_axil_if vif;
  int timeout = 2000;
  int stall_pct = 25;  // cycles the response ready stays low
  bit busy;

  function new(virtual cpn_axil_if vif);
    this.vif = vif;
    busy = 0;
  endfunction

  task drive_idle();
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.bready <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready <= 1'b0;
    vif.awaddr <= '0;
    vif.awprot <= '0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.araddr <= '0;
    vif.arprot <= '0;
  endtask

  task acquire();
    while (busy) @(posedge vif.clk);
    busy = 1;
  endtask

  // AW and W go in a random order, one of them up to three cycles behind the other.
  // Valids are driven before the first edge, so a call right after a reset release
  // presents its request in the first cycle.
  task write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
    int order;
    int delay;
    int waited;
    bit aw_on;
    bit w_on;
    bit aw_done;
    bit w_done;
    bit b_ready;
    acquire();
    order = $urandom_range(2);
    delay = $urandom_range(3);
    vif.awaddr <= address;
    vif.awprot <= 3'($urandom);
    vif.wdata <= data;
    vif.wstrb <= strobe;
    aw_on = order != 1;
    w_on = order != 0;
    aw_done = 0;
    w_done = 0;
    vif.awvalid <= aw_on;
    vif.wvalid <= w_on;
    b_ready = 0;
    vif.bready <= 1'b0;
    waited = 0;
    forever begin
      @(posedge vif.clk);
      if (aw_on && vif.awready) begin
        aw_on = 0;
        aw_done = 1;
      end
      if (w_on && vif.wready) begin
        w_on = 0;
        w_done = 1;
      end
      if (b_ready && vif.bvalid) begin
        if (vif.bresp != CPN_RESP_OKAY) fail($sformatf("register write %h answered %0d", address, vif.bresp));
        break;
      end
      waited++;
      if (!aw_done && !aw_on && waited > delay) aw_on = 1;
      if (!w_done && !w_on && waited > delay) w_on = 1;
      vif.awvalid <= aw_on;
      vif.wvalid <= w_on;
      b_ready = (aw_done || w_done) && (stall_pct == 0 || $urandom_range(99) >= stall_pct);
      vif.bready <= b_ready;
      if (waited > timeout) begin
        fail($sformatf("register write %h not answered in %0d cycles", address, timeout));
        break;
      end
    end
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.bready <= 1'b0;
    busy = 0;
  endtask

  task read(bit [11:0] address, output bit [31:0] data);
    int waited;
    bit ar_on;
    bit r_ready;
    acquire();
    vif.araddr <= address;
    vif.arprot <= 3'($urandom);
    vif.arvalid <= 1'b1;
    vif.rready <= 1'b0;
    ar_on = 1;
    r_ready = 0;
    waited = 0;
    data = '0;
    forever begin
      @(posedge vif.clk);
      if (ar_on && vif.arready) ar_on = 0;
      if (r_ready && vif.rvalid) begin
        data = vif.rdata;
        if (vif.rresp != CPN_RESP_OKAY) fail($sformatf("register read %h answered %0d", address, vif.rresp));
        break;
      end
      waited++;
      vif.arvalid <= ar_on;
      r_ready = stall_pct == 0 || $urandom_range(99) >= stall_pct;
      vif.rready <= r_ready;
      if (waited > timeout) begin
        fail($sformatf("register read %h not answered in %0d cycles", address, timeout));
        break;
      end
    end
    vif.arvalid <= 1'b0;
    vif.rready <= 1'b0;
    busy = 0;
  endtask

  task expect_value(bit [11:0] address, bit [31:0] mask, bit [31:0] value, string what);
    bit [31:0] data;
    read(address, data);
    if ((data & mask) != (value & mask))
      fail($sformatf("%s: register %h reads %h, expected %h under mask %h", what, address, data, value, mask));
  endtask
endclass
