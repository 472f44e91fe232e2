// Unit test of the (72,64) SECDED code and the tagged element code.
module tb_secded;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  int          errors = 0;
  localparam int ERROR_LIMIT = 10;
  int          checks = 0;

  // DUT: ONE CODE
  logic [63:0] data;
  logic [ 6:0] tag_write;
  logic [ 6:0] tag_read;
  logic [71:0] code;
  logic [71:0] code_read;
  logic [63:0] data_out;
  logic        corr;
  logic        uncorr;

  cpn_secded_enc u_enc (
      .data(data),
      .tag (tag_write),
      .code(code)
  );

  cpn_secded_dec u_dec (
      .clk   (clk),
      .code  (code_read),
      .tag   (tag_read),
      .data  (data_out),
      .corr  (corr),
      .uncorr(uncorr)
  );

  // DUT: ONE ELEMENT
  logic [255:0] elem;
  logic         tile_write;
  logic         half_write;
  logic [ 13:0] pos_write;
  logic [  4:0] step_write;
  logic         tile_read;
  logic         half_read;
  logic [ 13:0] pos_read;
  logic [  4:0] step_read;
  logic [287:0] elem_code;
  logic [287:0] elem_code_read;
  logic [255:0] elem_out;
  logic         elem_corr;
  logic         elem_uncorr;

  cpn_ecc_enc u_elem_enc (
      .data(elem),
      .tile(tile_write),
      .half(half_write),
      .pos (pos_write),
      .step(step_write),
      .code(elem_code)
  );

  cpn_ecc_dec u_elem_dec (
      .clk   (clk),
      .code  (elem_code_read),
      .tile  (tile_read),
      .half  (half_read),
      .pos   (pos_read),
      .step  (step_read),
      .data  (elem_out),
      .corr  (elem_corr),
      .uncorr(elem_uncorr)
  );

  // WATCHDOG
  int cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 400000) begin
      $error("watchdog: test did not finish");
      $finish;
    end
    if (errors >= ERROR_LIMIT) $fatal(1, "stopped at %0d errors", errors);
  end

  // CHECKS
  // kind: 0 clean, 1 one flip, 2 uncorrectable
  task automatic check_code(input logic [71:0] flips, input logic [6:0] expected_tag,
                            input int kind, input string what);
    @(negedge clk);
    tag_read  = expected_tag;
    code_read = code ^ flips;
    @(negedge clk);
    checks++;
    case (kind)
      0:
      if (data_out !== data || corr !== 1'b0 || uncorr !== 1'b0) begin
        errors++;
        $error("%s: clean code gave data %h corr %b uncorr %b", what, data_out, corr, uncorr);
      end
      1:
      if (data_out !== data || corr !== 1'b1 || uncorr !== 1'b0) begin
        errors++;
        $error("%s: single flip %h gave data %h corr %b uncorr %b", what, flips, data_out, corr,
               uncorr);
      end
      default:
      if (uncorr !== 1'b1 || corr !== 1'b0) begin
        errors++;
        $error("%s: flips %h tag %h gave corr %b uncorr %b", what, flips, expected_tag ^ tag_write,
               corr, uncorr);
      end
    endcase
  endtask

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  initial begin
    // EXHAUSTIVE SINGLE AND DOUBLE FLIPS, ALL TAG DIFFERENCES
    for (int vector = 0; vector < 4; vector++) begin
      data = (vector == 0) ? 64'd0 : (vector == 1) ? '1 : random64();
      tag_write = 7'($urandom);
      check_code('0, tag_write, 0, "clean");
      for (int first = 0; first < 72; first++) begin
        check_code(72'd1 << first, tag_write, 1, "single");
        for (int second = first + 1; second < 72; second++)
        check_code((72'd1 << first) | (72'd1 << second), tag_write, 2, "double");
      end
      for (int difference = 1; difference < 128; difference++)
      check_code('0, tag_write ^ 7'(difference), 2, "wrong tag");
    end

    // RANDOM CODES
    for (int trial = 0; trial < 3000; trial++) begin
      int first;
      int second;
      data = random64();
      tag_write = 7'($urandom);
      first = $urandom_range(71);
      second = (first + 1 + $urandom_range(70)) % 72;
      check_code('0, tag_write, 0, "random clean");
      check_code(72'd1 << first, tag_write, 1, "random single");
      check_code((72'd1 << first) | (72'd1 << second), tag_write, 2, "random double");
      check_code('0, tag_write ^ 7'($urandom_range(127, 1)), 2, "random wrong tag");
    end

    // ELEMENTS: FLIPS, WRONG POSITION, STEP, HALF OR TILE
    // Cases 3 to 6 change one tag field, and case 7 changes a random set of
    // tag bits and adds one flip anywhere. Every case from 2 on must be
    // uncorrectable and never corrected.
    for (int trial = 0; trial < 6000; trial++) begin
      int kind;
      int flip_bit;
      int code_index;
      logic [287:0] flips;
      logic [20:0] tag_flips;
      elem = {random64(), random64(), random64(), random64()};
      tile_write = 1'($urandom);
      half_write = 1'($urandom);
      pos_write = 14'($urandom);
      step_write = 5'($urandom_range(19));
      tile_read = tile_write;
      half_read = half_write;
      pos_read = pos_write;
      step_read = step_write;
      flips = '0;
      kind = $urandom_range(7);
      case (kind)
        1: flips[$urandom_range(287)] = 1'b1;
        2: begin
          code_index = $urandom_range(3);
          flip_bit = $urandom_range(71);
          flips[72*code_index+flip_bit] = 1'b1;
          flips[72*code_index+(flip_bit+1+$urandom_range(70))%72] = 1'b1;
        end
        3: pos_read = pos_write ^ (14'd1 << $urandom_range(13));
        4: step_read = step_write ^ (5'd1 << $urandom_range(4));
        5: half_read = !half_write;
        6: tile_read = !tile_write;
        7: begin
          tag_flips = 21'($urandom);
          if ($urandom_range(1) != 0) tag_flips = 21'd1 << $urandom_range(20);
          if (tag_flips == '0) tag_flips = 21'd1 << 20;
          {tile_read, half_read, step_read, pos_read} = {tile_write, half_write, step_write, pos_write} ^
              tag_flips;
          flips[$urandom_range(287)] = 1'b1;
        end
        default: ;
      endcase
      if (kind == 3 && $urandom_range(1) != 0) pos_read = 14'($urandom);
      if (kind == 3 && pos_read == pos_write) pos_read = pos_write ^ 14'd1;
      @(negedge clk);
      elem_code_read = elem_code ^ flips;
      @(negedge clk);
      checks++;
      if (kind == 0 && (elem_out !== elem || elem_corr || elem_uncorr)) begin
        errors++;
        $error("element clean: corr %b uncorr %b", elem_corr, elem_uncorr);
      end
      if (kind == 1 && (elem_out !== elem || !elem_corr || elem_uncorr)) begin
        errors++;
        $error("element single flip: corr %b uncorr %b", elem_corr, elem_uncorr);
      end
      if (kind >= 2 && (elem_uncorr !== 1'b1 || elem_corr !== 1'b0)) begin
        errors++;
        $error("element case %0d: corr %b uncorr %b, pos %h/%h step %h/%h half %b/%b tile %b/%b",
               kind, elem_corr, elem_uncorr, pos_write, pos_read, step_write, step_read, half_write,
               half_read, tile_write, tile_read);
      end
    end

    // ELEMENTS: EVERY ONE-BIT TAG CHANGE WITH EVERY FLIP
    // A tag difference together with a single-bit error in any code must be
    // uncorrectable.
    elem = {random64(), random64(), random64(), random64()};
    {tile_write, half_write, step_write, pos_write} = 21'($urandom);
    for (int tag_bit = 0; tag_bit < 21; tag_bit++) begin
      {tile_read, half_read, step_read, pos_read} = {tile_write, half_write, step_write, pos_write} ^
          (21'd1 << tag_bit);
      for (int flip_bit = 0; flip_bit < 288; flip_bit++) begin
        @(negedge clk);
        elem_code_read = elem_code ^ (288'd1 << flip_bit);
        @(negedge clk);
        checks++;
        if (elem_uncorr !== 1'b1 || elem_corr !== 1'b0) begin
          errors++;
          $error("tag bit %0d with flip %0d: corr %b uncorr %b", tag_bit, flip_bit, elem_corr,
                 elem_uncorr);
        end
      end
    end

    if (errors == 0 && checks > 0) $display("PASS: %0d checks", checks);
    else $error("FAIL: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
