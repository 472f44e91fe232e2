// Reissue reports: BRESP reissues of both ports counted per tile slot, sent one a cycle.
module cpn_wr_retry (
    input wire clk,
    input wire rst_n,

    input wire [1:0] reissue,  // a port each
    input wire [1:0] reissue_slot0,
    input wire [1:0] reissue_slot1,

    output reg       retry_valid,
    output reg [1:0] retry_slot
);

  integer i;

  // Both ports can reissue in one cycle and a report carries one, so every tile slot
  // counts the reports it still has to send.
  reg [5:0] pending[0:3];
  reg [1:0] added[0:3];
  reg [3:0] waiting;
  reg [1:0] pick;

  always @(*) begin
    pick = 2'd0;
    for (i = 0; i < 4; i = i + 1) begin
      added[i] = {1'b0, reissue[0] & (reissue_slot0 == i[1:0])} +
          {1'b0, reissue[1] & (reissue_slot1 == i[1:0])};
      waiting[i] = pending[i] != 6'd0;
    end
    for (i = 3; i >= 0; i = i - 1) if (waiting[i]) pick = i[1:0];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_valid <= 1'b0;
      retry_slot  <= 2'd0;
      for (i = 0; i < 4; i = i + 1) pending[i] <= 6'd0;
    end else begin
      retry_valid <= |waiting;
      retry_slot  <= pick;
      for (i = 0; i < 4; i = i + 1) begin
        pending[i] <= pending[i] + {4'd0, added[i]} - {5'd0, waiting[i] & (pick == i[1:0])};
      end
    end
  end

endmodule
