// Serial reduction of a wide tile sum modulo p, then optional doublings.
module cpn_chk_reduce #(
    parameter integer WORD_W = 256,
    parameter integer STEPS  = 15,   // bound of the sum, in doublings of p
    parameter integer RED_W  = 288   // multiple of 32, above WORD_W + STEPS
) (
    input wire clk,
    input wire rst_n,

    input wire              start,
    input wire [ RED_W-1:0] start_x,   // the sum is start_x + start_y
    input wire [ RED_W-1:0] start_y,
    input wire [WORD_W-1:0] p,
    input wire [       4:0] doublings,

    output wire              done,     // one cycle
    output wire [WORD_W-1:0] result,
    output wire              overflow  // the sum was not below 2^STEPS p
);

  localparam integer CHUNKS = RED_W / 32;

  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_ADD = 3'd1;
  localparam [2:0] R_SUB = 3'd2;
  localparam [2:0] R_CHECK = 3'd3;
  localparam [2:0] R_DOUBLE = 3'd4;
  localparam [2:0] R_DONE = 3'd5;

  reg [2:0] state_q;
  reg phase_q;  // 0 chunk sums, 1 carry resolve
  reg [RED_W-1:0] acc_q;
  reg [RED_W-1:0] addend_q;
  reg [RED_W-1:0] shifted_p_q;
  reg [4:0] steps_q;
  reg [4:0] doublings_q;
  reg overflow_q;
  reg done_q;

  // CHUNK SUMS
  // Each 32-bit chunk is added with carry-in 0 and 1 so that the carry
  // between chunks resolves through a short mux chain in the next cycle.
  reg [RED_W-1:0] a_operand;
  reg [RED_W-1:0] b_operand;
  reg carry_in;
  always @* begin
    a_operand = acc_q;
    b_operand = ~shifted_p_q;
    carry_in  = 1'b1;
    if (state_q == R_ADD) begin
      b_operand = addend_q;
      carry_in  = 1'b0;
    end else if (state_q == R_DOUBLE) begin
      a_operand = {acc_q[RED_W-2:0], 1'b0};
    end
  end

  reg [RED_W-1:0] sum0_q;
  reg [RED_W-1:0] sum1_q;
  reg [CHUNKS-1:0] carry0_q;
  reg [CHUNKS-1:0] carry1_q;
  reg carry_in_q;
  reg [RED_W-1:0] a_keep_q;

  integer c;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum0_q <= {RED_W{1'b0}};
      sum1_q <= {RED_W{1'b0}};
      carry0_q <= {CHUNKS{1'b0}};
      carry1_q <= {CHUNKS{1'b0}};
      carry_in_q <= 1'b0;
      a_keep_q <= {RED_W{1'b0}};
    end else if (!phase_q) begin
      for (c = 0; c < CHUNKS; c = c + 1) begin
        {carry0_q[c], sum0_q[32*c+:32]} <= {1'b0, a_operand[32*c+:32]} + {1'b0, b_operand[32*c+:32]};
        {carry1_q[c], sum1_q[32*c+:32]} <= {1'b0, a_operand[32*c+:32]} + {1'b0, b_operand[32*c+:32]} + 33'd1;
      end
      carry_in_q <= carry_in;
      a_keep_q   <= a_operand;
    end
  end

  // CARRY RESOLVE
  reg [RED_W-1:0] sum_full;
  reg [CHUNKS:0] carry_chain;
  integer r;
  always @* begin
    carry_chain[0] = carry_in_q;
    for (r = 0; r < CHUNKS; r = r + 1) begin
      sum_full[32*r+:32] = carry_chain[r] ? sum1_q[32*r+:32] : sum0_q[32*r+:32];
      carry_chain[r+1]   = carry_chain[r] ? carry1_q[r] : carry0_q[r];
    end
  end

  // A subtraction that does not borrow leaves the carry out set.
  wire no_borrow = carry_chain[CHUNKS];

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= R_IDLE;
      phase_q <= 1'b0;
      acc_q <= {RED_W{1'b0}};
      addend_q <= {RED_W{1'b0}};
      shifted_p_q <= {RED_W{1'b0}};
      steps_q <= 5'd0;
      doublings_q <= 5'd0;
      overflow_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (state_q == R_IDLE) begin
        phase_q <= 1'b0;
        if (start) begin
          acc_q <= start_x;
          addend_q <= start_y;
          shifted_p_q <= {{(RED_W - WORD_W) {1'b0}}, p} << (STEPS - 1);
          steps_q <= STEPS[4:0];
          doublings_q <= doublings;
          overflow_q <= 1'b0;
          state_q <= R_ADD;
        end
      end else if (state_q == R_DONE) begin
        state_q <= R_IDLE;
      end else if (!phase_q) begin
        phase_q <= 1'b1;
      end else begin
        phase_q <= 1'b0;
        case (state_q)
          R_ADD: begin
            acc_q   <= sum_full;
            state_q <= R_SUB;
          end

          R_SUB: begin
            if (no_borrow) acc_q <= sum_full;
            steps_q <= steps_q - 5'd1;
            if (steps_q == 5'd1) state_q <= R_CHECK;
            else shifted_p_q <= shifted_p_q >> 1;
          end

          // shifted_p_q is p again here, so a further subtraction that
          // succeeds means the sum exceeded the bound.
          R_CHECK: begin
            if (no_borrow) overflow_q <= 1'b1;
            if (doublings_q == 5'd0) begin
              state_q <= R_DONE;
              done_q  <= 1'b1;
            end else begin
              state_q <= R_DOUBLE;
            end
          end

          R_DOUBLE: begin
            acc_q <= no_borrow ? sum_full : a_keep_q;
            doublings_q <= doublings_q - 5'd1;
            if (doublings_q == 5'd1) begin
              state_q <= R_DONE;
              done_q  <= 1'b1;
            end
          end

          default: state_q <= R_IDLE;
        endcase
      end
    end
  end

  assign done = done_q;
  assign result = acc_q[WORD_W-1:0];
  assign overflow = overflow_q;

endmodule
