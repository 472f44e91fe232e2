// Triplicated AR or AW register of the release gate, voted bit by bit at the port.
module cpn_ls_hold #(
    parameter integer FIELDS_W = 65  // ID, address, length, size and burst
) (
    input wire clk,
    input wire rst_n,

    // engine side
    input  wire                eng_valid,
    output wire                eng_ready,
    input  wire [FIELDS_W-1:0] eng_fields,

    // port side
    output wire                port_valid,
    input  wire                port_ready,
    output wire [FIELDS_W-1:0] port_fields,

    // verdicts of the gate
    input  wire agree,       // the lockstep agreed up to the primary's cycle two back
    input  wire release_ok,  // the held request may be offered from the next cycle
    input  wire drop,        // the gate takes the held request without the port
    output wire waiting,     // captured and not offered
    output wire ripe,        // the shadow's copy can be compared
    output wire clean,       // the lockstep agreed when the request was two cycles old

    // backstop
    input wire [FIELDS_W:0] shadow_req,  // the shadow's request, valid on top
    input wire req_same,  // the compare finds this request alike in both copies
    output wire [FIELDS_W-1:0] sent_fields,  // the request taken in the cycle before
    output wire escape  // it differs from the shadow's and the compare saw nothing
);

  localparam integer HELD = FIELDS_W + 4;
  localparam integer VALID = FIELDS_W + 3;
  localparam integer CLEAN = FIELDS_W + 2;
  localparam integer AGE = FIELDS_W;
  localparam integer STATE_W = FIELDS_W + 5;
  localparam integer SENT_W = FIELDS_W + 1;

  // REQUEST COPIES
  // All three copies take the same next state, which is made from the voted
  // state, so an upset copy is outvoted at once and written over in the next
  // cycle. Synthesis joins equal registers, so the copies carry keep.
  (* keep *) reg [STATE_W-1:0] copy0_q;
  (* keep *) reg [STATE_W-1:0] copy1_q;
  (* keep *) reg [STATE_W-1:0] copy2_q;
  wire [STATE_W-1:0] voted = (copy0_q & copy1_q) | (copy1_q & copy2_q) | (copy0_q & copy2_q);

  wire v_held = voted[HELD];
  wire v_valid = voted[VALID];
  wire v_clean = voted[CLEAN];
  wire [1:0] v_age = voted[AGE+:2];
  wire [FIELDS_W-1:0] v_fields = voted[FIELDS_W-1:0];

  wire handshake = v_valid & port_ready;
  wire taken = v_held & handshake;
  wire capture = ~v_held & eng_valid;
  wire dropped = v_held & ~v_valid & drop;
  wire v_ripe = v_age[1];
  wire offer = v_held & ~v_valid & v_ripe & release_ok & ~drop;

  reg [STATE_W-1:0] next;
  always @* begin
    next = voted;
    if (capture) begin
      next[HELD] = 1'b1;
      next[AGE+:2] = 2'd1;
      next[CLEAN] = 1'b0;
      next[FIELDS_W-1:0] = eng_fields;
    end else if (taken || dropped) begin
      next[HELD]   = 1'b0;
      next[AGE+:2] = 2'd0;
    end else if (v_held && !v_valid && v_age != 2'd3) begin
      next[AGE+:2] = v_age + 2'd1;
      if (v_age == 2'd2) next[CLEAN] = agree;
    end
    if (v_valid) next[VALID] = ~port_ready;
    else next[VALID] = offer;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy0_q <= {STATE_W{1'b0}};
      copy1_q <= {STATE_W{1'b0}};
      copy2_q <= {STATE_W{1'b0}};
    end else begin
      copy0_q <= next;
      copy1_q <= next;
      copy2_q <= next;
    end
  end

  assign eng_ready = taken | dropped;
  assign port_valid = v_valid;
  assign port_fields = v_fields;
  assign waiting = v_held & ~v_valid;
  assign ripe = v_ripe;
  assign clean = (v_age == 2'd2) ? agree : v_clean;

  // BACKSTOP
  // The request as it left is captured at the handshake, in three copies as
  // well, and compared in the next cycle with the shadow's, which still
  // offers it then. A difference that the compare of the primary's request
  // also shows is an upset of either copy of the sequencer, which the
  // lockstep restores. Only a difference in the voted request itself is
  // reported here.
  (* keep *)reg  [SENT_W-1:0] sent0_q;
  (* keep *)reg  [SENT_W-1:0] sent1_q;
  (* keep *)reg  [SENT_W-1:0] sent2_q;
  wire [SENT_W-1:0] sent = (sent0_q & sent1_q) | (sent1_q & sent2_q) | (sent0_q & sent2_q);
  wire [SENT_W-1:0] sent_next = {handshake, handshake ? v_fields : sent[FIELDS_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent0_q <= {SENT_W{1'b0}};
      sent1_q <= {SENT_W{1'b0}};
      sent2_q <= {SENT_W{1'b0}};
    end else begin
      sent0_q <= sent_next;
      sent1_q <= sent_next;
      sent2_q <= sent_next;
    end
  end

  assign sent_fields = sent[FIELDS_W-1:0];
  assign escape = sent[FIELDS_W] & req_same & (shadow_req != {1'b1, sent[FIELDS_W-1:0]});

endmodule
