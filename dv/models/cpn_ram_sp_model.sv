// Simulation model of the single-port RAM with a fault-injection backdoor.
module cpn_ram_sp_model #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 576
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  // RANDOM START
  initial begin
    for (int word = 0; word < DEPTH; word++) begin
      for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
        logic [31:0] value;
        value = $urandom;
        for (int bit_index = 0; bit_index < 32 && chunk + bit_index < WIDTH; bit_index++)
        mem[word][chunk+bit_index] = value[bit_index];
      end
    end
  end

  // The output goes unknown on every cycle without a read, so that a reader
  // that samples at the wrong time sees X rather than plausible data.
  always @(posedge clk) begin
    if (en && we) begin
      mem[addr] <= wdata;
      rdata <= 'x;
    end else if (en) begin
      rdata <= mem[addr];
    end else begin
      rdata <= 'x;
    end
  end

  // BACKDOOR
  function automatic void flip_bit(logic [$clog2(DEPTH)-1:0] word,
                                   logic [$clog2(WIDTH)-1:0] bit_index);
    mem[word][bit_index] = ~mem[word][bit_index];
  endfunction

  function automatic logic [WIDTH-1:0] peek(logic [$clog2(DEPTH)-1:0] word);
    return mem[word];
  endfunction

  function automatic void poke(logic [$clog2(DEPTH)-1:0] word, logic [WIDTH-1:0] value);
    mem[word] = value;
  endfunction

endmodule
