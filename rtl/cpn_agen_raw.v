// Read-after-write guard over the double-cycles still in the lane pipeline.
module cpn_agen_raw #(
    parameter integer LOG_TILE = 14,
    parameter integer LOG_SIZE = 5,   // tracked double-cycles, 2^LOG_SIZE
    parameter integer MARGIN   = 2    // cycles an entry outlives its lane output
) (
    input wire clk,
    input wire rst_n,

    // double-cycle issued
    input wire                push,
    input wire                push_half,
    input wire [LOG_TILE-2:0] push_word,
    input wire [LOG_TILE-2:0] push_window,

    // second lane cycle of a compute double-cycle left the pipeline
    input wire retire,

    // next double-cycle to issue, decided a cycle before its read
    input  wire                probe_half,
    input  wire [LOG_TILE-2:0] probe_word,
    input  wire [LOG_TILE-2:0] probe_window,
    output wire                hazard,

    output wire       full,
    output wire [1:0] busy   // entries per half
);

  localparam integer CW = LOG_TILE - 1;  // word index bits
  localparam integer SIZE = 1 << LOG_SIZE;

  // STATE
  reg     [    SIZE-1:0] entry_valid;
  reg     [    SIZE-1:0] entry_half;
  reg     [      CW-1:0] entry_word                   [0:SIZE-1];
  reg     [      CW-1:0] entry_window                 [0:SIZE-1];
  reg     [LOG_SIZE-1:0] write_ptr;
  reg     [LOG_SIZE-1:0] read_ptr;
  reg     [  MARGIN-1:0] retire_delay;

  wire                   pop = retire_delay[MARGIN-1];

  integer                i;

  // RETIRE DELAY
  // The write into the banks trails the lane output, so an entry is kept
  // MARGIN cycles longer than the pipeline holds it. A read may then issue
  // MARGIN + 1 cycles after the second lane cycle left the pipeline.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_delay <= {MARGIN{1'b0}};
    end else begin
      retire_delay[0] <= retire;
      for (i = 1; i < MARGIN; i = i + 1) begin
        retire_delay[i] <= retire_delay[i-1];
      end
    end
  end

  // ENTRIES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {SIZE{1'b0}};
      entry_half  <= {SIZE{1'b0}};
      write_ptr   <= {LOG_SIZE{1'b0}};
      read_ptr    <= {LOG_SIZE{1'b0}};
      for (i = 0; i < SIZE; i = i + 1) begin
        entry_word[i]   <= {CW{1'b0}};
        entry_window[i] <= {CW{1'b0}};
      end
    end else begin
      if (pop) begin
        entry_valid[read_ptr] <= 1'b0;
        read_ptr              <= read_ptr + 1'b1;
      end
      if (push) begin
        entry_valid[write_ptr]  <= 1'b1;
        entry_half[write_ptr]   <= push_half;
        entry_word[write_ptr]   <= push_word;
        entry_window[write_ptr] <= push_window;
        write_ptr               <= write_ptr + 1'b1;
      end
    end
  end

  // OVERLAP
  // Two double-cycles share a word when their base words agree on every bit
  // that neither window varies. The probe is made a cycle before the read, so
  // the entry that pops in this cycle no longer counts.
  wire [SIZE-1:0] leaving = {{(SIZE - 1) {1'b0}}, pop} << read_ptr;
  reg  [SIZE-1:0] overlap;
  reg  [     1:0] half_busy;
  always @(*) begin
    half_busy = 2'b00;
    for (i = 0; i < SIZE; i = i + 1) begin
      overlap[i] = entry_valid[i] && !leaving[i] && (entry_half[i] == probe_half) &&
          (((entry_word[i] ^ probe_word) & ~(entry_window[i] | probe_window)) == {CW{1'b0}});
      half_busy[entry_half[i]] = half_busy[entry_half[i]] | entry_valid[i];
    end
  end

  assign hazard = |overlap;
  assign full   = entry_valid[write_ptr] & ~leaving[write_ptr];
  assign busy   = half_busy;

endmodule
