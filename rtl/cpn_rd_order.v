// Read row queues: landed fill and table rows per port, and drain factor rows in request order.
module cpn_rd_order (
    input wire clk,
    input wire rst_n,

    // landed rows, a fill queue and a table queue per port
    input  wire [1:0] rf_push,
    input  wire [1:0] rf_push_table,
    input  wire [5:0] rf_push_row0,   // {slot, row}
    input  wire [5:0] rf_push_row1,
    input  wire [1:0] rf_pop_fill,
    input  wire [1:0] rf_pop_table,
    output wire [5:0] fill_head0,
    output wire [5:0] fill_head1,
    output wire [1:0] fill_queued,
    output wire [3:0] table_head0,    // slot, a table block has one row
    output wire [3:0] table_head1,
    output wire [1:0] table_queued,

    // drain factor rows: the port of each request at dispatch, its row when it fires
    input  wire       fo_push,
    input  wire       fo_port,
    input  wire [1:0] fq_push,
    input  wire [3:0] fq_row0,
    input  wire [3:0] fq_row1,
    input  wire       fct_pop,
    output wire [4:0] fct_index,  // {port, row} of the oldest factor request
    output wire       fct_queued  // that request has fired
);

  integer       i;

  // READY QUEUES
  // Queue q holds port q[0], table rows when q[1] is set. A fill queue is as deep as the
  // landing rows of a port, a table queue as its slots.
  reg     [5:0] fill_mem                                [0:127];
  reg     [3:0] table_mem                               [ 0:31];
  reg     [5:0] rf_wp                                   [  0:3];
  reg     [5:0] rf_rp                                   [  0:3];
  reg     [6:0] rf_count                                [  0:3];
  wire    [3:0] queue_push;
  wire    [3:0] queue_pop = {rf_pop_table, rf_pop_fill};

  assign queue_push = {rf_push & rf_push_table, rf_push & ~rf_push_table};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < 4; i = i + 1) begin
        rf_wp[i] <= 6'd0;
        rf_rp[i] <= 6'd0;
        rf_count[i] <= 7'd0;
      end
    end else begin
      for (i = 0; i < 4; i = i + 1) begin
        if (queue_push[i]) rf_wp[i] <= rf_wp[i] + 6'd1;
        if (queue_pop[i]) rf_rp[i] <= rf_rp[i] + 6'd1;
        rf_count[i] <= rf_count[i] + {6'd0, queue_push[i]} - {6'd0, queue_pop[i]};
      end
    end
  end

  always @(posedge clk) begin
    if (queue_push[0]) fill_mem[{1'b0, rf_wp[0]}] <= rf_push_row0;
    if (queue_push[1]) fill_mem[{1'b1, rf_wp[1]}] <= rf_push_row1;
    if (queue_push[2]) table_mem[{1'b0, rf_wp[2][3:0]}] <= rf_push_row0[5:2];
    if (queue_push[3]) table_mem[{1'b1, rf_wp[3][3:0]}] <= rf_push_row1[5:2];
  end

  assign fill_head0   = fill_mem[{1'b0, rf_rp[0]}];
  assign fill_head1   = fill_mem[{1'b1, rf_rp[1]}];
  assign table_head0  = table_mem[{1'b0, rf_rp[2][3:0]}];
  assign table_head1  = table_mem[{1'b1, rf_rp[3][3:0]}];
  assign fill_queued  = {rf_count[1] != 7'd0, rf_count[0] != 7'd0};
  assign table_queued = {rf_count[3] != 7'd0, rf_count[2] != 7'd0};

  // DRAIN FACTOR ORDER
  // The port queue also holds the two requests still in the issuers, so it is deeper than
  // the 32 slots.
  reg [63:0] fo_mem;
  reg [ 5:0] fo_wp;
  reg [ 5:0] fo_rp;
  reg [ 6:0] fo_count;
  reg [ 3:0] fq_mem      [0:31];
  reg [ 3:0] fq_wp       [ 0:1];
  reg [ 3:0] fq_rp       [ 0:1];
  reg [ 4:0] fq_count    [ 0:1];
  reg        head_port;
  reg [ 3:0] head_row;
  reg        head_queued;

  assign fct_index  = {head_port, head_row};
  assign fct_queued = head_queued;

  // NEXT HEAD
  // The head of the oldest factor request is registered because its two queue
  // reads lay on the path into the landing store address. A write into the
  // entry that becomes the head is taken from the write port.
  reg [3:0] fq_rp_next[0:1];
  reg [4:0] fq_count_next[0:1];
  wire [5:0] fo_rp_next = fo_rp + {5'd0, fct_pop};
  wire [6:0] fo_count_next = fo_count + {6'd0, fo_push} - {6'd0, fct_pop};
  wire head_port_next = (fo_push && fo_wp == fo_rp_next) ? fo_port : fo_mem[fo_rp_next];
  wire [3:0] head_rp_next = fq_rp_next[head_port_next];
  wire [3:0] fq_row_next = head_port_next ? fq_row1 : fq_row0;
  wire head_write = fq_push[head_port_next] && fq_wp[head_port_next] == head_rp_next;
  wire [3:0] head_row_next = head_write ? fq_row_next : fq_mem[{head_port_next, head_rp_next}];

  always @(*) begin
    for (i = 0; i < 2; i = i + 1) begin
      fq_rp_next[i] = fq_rp[i] + {3'd0, fct_pop && head_port == i[0]};
      fq_count_next[i] = fq_count[i] + {4'd0, fq_push[i]} - {4'd0, fct_pop && head_port == i[0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fo_wp <= 6'd0;
      fo_rp <= 6'd0;
      fo_count <= 7'd0;
      head_port <= 1'b0;
      head_row <= 4'd0;
      head_queued <= 1'b0;
      for (i = 0; i < 2; i = i + 1) begin
        fq_wp[i] <= 4'd0;
        fq_rp[i] <= 4'd0;
        fq_count[i] <= 5'd0;
      end
    end else begin
      if (fo_push) fo_wp <= fo_wp + 6'd1;
      fo_rp <= fo_rp_next;
      fo_count <= fo_count_next;
      head_port <= head_port_next;
      head_row <= head_row_next;
      head_queued <= (fo_count_next != 7'd0) & (fq_count_next[head_port_next] != 5'd0);
      for (i = 0; i < 2; i = i + 1) begin
        if (fq_push[i]) fq_wp[i] <= fq_wp[i] + 4'd1;
        fq_rp[i] <= fq_rp_next[i];
        fq_count[i] <= fq_count_next[i];
      end
    end
  end

  always @(posedge clk) begin
    if (fo_push) fo_mem[fo_wp] <= fo_port;
    if (fq_push[0]) fq_mem[{1'b0, fq_wp[0]}] <= fq_row0;
    if (fq_push[1]) fq_mem[{1'b1, fq_wp[1]}] <= fq_row1;
  end

endmodule
