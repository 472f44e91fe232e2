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

  localparam integer CHUNK_W = 16;
  localparam integer CHUNKS = RED_W / CHUNK_W;

  localparam [2:0] R_IDLE = 3'd0;
  localparam [2:0] R_ADD = 3'd1;
  localparam [2:0] R_SUB = 3'd2;
  localparam [2:0] R_CHECK = 3'd3;
  localparam [2:0] R_DOUBLE = 3'd4;
  localparam [2:0] R_DONE = 3'd5;

  reg [2:0] state_q;
  reg phase_q;  // 0 chunk sums, 1 carry resolve
  reg [RED_W-1:0] acc_q;
  reg [RED_W-1:0] shifted_p_q;
  reg [4:0] steps_q;
  reg [4:0] doublings_q;
  reg overflow_q;
  reg done_q;

  // The operands of the chunk sums are registers, chosen together with the step that
  // uses them, so that no state decode sits in front of the adders.
  reg [RED_W-1:0] a_operand_q;
  reg [RED_W-1:0] b_operand_q;
  reg carry_in_q;

  // CHUNK SUMS
  // Each 16-bit chunk is added with carry-in 0 and 1 so that the carries between chunks
  // are resolved in the next cycle. The operands hold through both phases, so the sums
  // are taken every cycle.
  reg [RED_W-1:0] sum0;
  reg [RED_W-1:0] sum1;
  reg [CHUNKS-1:0] carry0;
  reg [CHUNKS-1:0] carry1;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CHUNK_W+1:0] chunk_plus;  // carry-in 1 on bit 0, dropped after the add
  /* verilator lint_on UNUSEDSIGNAL */
  integer c;
  always @* begin
    for (c = 0; c < CHUNKS; c = c + 1) begin
      {carry0[c], sum0[CHUNK_W*c+:CHUNK_W]} =
          {1'b0, a_operand_q[CHUNK_W*c+:CHUNK_W]} + {1'b0, b_operand_q[CHUNK_W*c+:CHUNK_W]};
      chunk_plus = {1'b0, a_operand_q[CHUNK_W*c+:CHUNK_W], 1'b1} +
          {1'b0, b_operand_q[CHUNK_W*c+:CHUNK_W], 1'b1};
      {carry1[c], sum1[CHUNK_W*c+:CHUNK_W]} = chunk_plus[CHUNK_W+1:1];
    end
  end

  reg [ RED_W-1:0] sum0_q;
  reg [ RED_W-1:0] sum1_q;
  reg [CHUNKS-1:0] carry0_q;
  reg [CHUNKS-1:0] carry1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum0_q   <= {RED_W{1'b0}};
      sum1_q   <= {RED_W{1'b0}};
      carry0_q <= {CHUNKS{1'b0}};
      carry1_q <= {CHUNKS{1'b0}};
    end else begin
      sum0_q   <= sum0;
      sum1_q   <= sum1;
      carry0_q <= carry0;
      carry1_q <= carry1;
    end
  end

  // CARRY RESOLVE
  // The carries between chunks are found by a prefix of the chunk carries, so that no
  // select has to wait for a chain through every chunk.
  reg [CHUNKS-1:0] carry_gen;
  reg [CHUNKS-1:0] carry_prop;
  reg [RED_W-1:0] sum_full;
  reg [CHUNKS:0] carry_chain;
  integer span;
  integer r;
  always @* begin
    carry_gen  = carry0_q;
    carry_prop = carry1_q;
    for (span = 1; span < CHUNKS; span = span * 2) begin
      for (r = CHUNKS - 1; r >= span; r = r - 1) begin
        carry_gen[r]  = carry_gen[r] | (carry_prop[r] & carry_gen[r-span]);
        carry_prop[r] = carry_prop[r] & carry_prop[r-span];
      end
    end
    carry_chain[0] = carry_in_q;
    for (r = 0; r < CHUNKS; r = r + 1) begin
      carry_chain[r+1] = carry_gen[r] | (carry_prop[r] & carry_in_q);
      sum_full[CHUNK_W*r+:CHUNK_W] = carry_chain[r] ? sum1_q[CHUNK_W*r+:CHUNK_W] :
          sum0_q[CHUNK_W*r+:CHUNK_W];
    end
  end

  // A subtraction that does not borrow leaves the carry out set.
  wire no_borrow = carry_chain[CHUNKS];
  wire [RED_W-1:0] sub_kept = no_borrow ? sum_full : acc_q;
  wire [RED_W-1:0] double_kept = no_borrow ? sum_full : a_operand_q;
  wire [RED_W-1:0] shifted_p_half = shifted_p_q >> 1;

  // SEQUENCE
  // Every step but the first adds the complement of shifted_p_q with carry-in 1.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= R_IDLE;
      phase_q <= 1'b0;
      acc_q <= {RED_W{1'b0}};
      shifted_p_q <= {RED_W{1'b0}};
      steps_q <= 5'd0;
      doublings_q <= 5'd0;
      overflow_q <= 1'b0;
      done_q <= 1'b0;
      a_operand_q <= {RED_W{1'b0}};
      b_operand_q <= {RED_W{1'b0}};
      carry_in_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (state_q == R_IDLE) begin
        phase_q <= 1'b0;
        if (start) begin
          acc_q <= start_x;
          shifted_p_q <= {{(RED_W - WORD_W) {1'b0}}, p} << (STEPS - 1);
          steps_q <= STEPS[4:0];
          doublings_q <= doublings;
          overflow_q <= 1'b0;
          a_operand_q <= start_x;
          b_operand_q <= start_y;
          carry_in_q <= 1'b0;
          state_q <= R_ADD;
        end
      end else if (state_q == R_DONE) begin
        state_q <= R_IDLE;
      end else if (!phase_q) begin
        phase_q <= 1'b1;
      end else begin
        phase_q <= 1'b0;
        carry_in_q <= 1'b1;
        case (state_q)
          R_ADD: begin
            acc_q <= sum_full;
            a_operand_q <= sum_full;
            b_operand_q <= ~shifted_p_q;
            state_q <= R_SUB;
          end

          R_SUB: begin
            acc_q <= sub_kept;
            a_operand_q <= sub_kept;
            steps_q <= steps_q - 5'd1;
            if (steps_q == 5'd1) begin
              state_q <= R_CHECK;
            end else begin
              shifted_p_q <= shifted_p_half;
              b_operand_q <= ~shifted_p_half;
            end
          end

          // shifted_p_q is p again here, so a further subtraction that
          // succeeds means the sum exceeded the bound.
          R_CHECK: begin
            if (no_borrow) overflow_q <= 1'b1;
            a_operand_q <= {acc_q[RED_W-2:0], 1'b0};
            if (doublings_q == 5'd0) begin
              state_q <= R_DONE;
              done_q  <= 1'b1;
            end else begin
              state_q <= R_DOUBLE;
            end
          end

          R_DOUBLE: begin
            acc_q <= double_kept;
            a_operand_q <= {double_kept[RED_W-2:0], 1'b0};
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
