// Parity-check columns of the (72,64) SECDED code with a folded tag.

// Data bit i < 56 takes the i-th weight-3 column in lexicographic order and
// bits 56 to 63 take 8'h1F rotated left by i - 56, so every row sums 26 data
// bits. Tag bit j takes the even column 8'h03 << j. The seven tag columns are
// independent, so any tag difference gives a nonzero even syndrome, which the
// decoder never mistakes for a single-bit error.
function [7:0] cpn_secded_col;
  input integer column_index;
  integer a;
  integer b;
  integer c;
  integer n;
  begin
    cpn_secded_col = 8'h00;
    n = 0;
    for (a = 0; a < 8; a = a + 1) begin
      for (b = a + 1; b < 8; b = b + 1) begin
        for (c = b + 1; c < 8; c = c + 1) begin
          if (n == column_index) cpn_secded_col = (8'h01 << a) | (8'h01 << b) | (8'h01 << c);
          n = n + 1;
        end
      end
    end
    if (column_index >= 56)
      cpn_secded_col = (8'h1F << (column_index - 56)) | (8'h1F >> (64 - column_index));
  end
endfunction

function [63:0] cpn_secded_row;
  input integer row_index;
  integer i;
  reg [7:0] column;
  begin
    cpn_secded_row = 64'd0;
    for (i = 0; i < 64; i = i + 1) begin
      column = cpn_secded_col(i);
      cpn_secded_row[i] = ((column >> row_index) & 8'h01) != 8'h00;
    end
  end
endfunction

function [6:0] cpn_secded_tag_row;
  input integer row_index;
  integer j;
  begin
    cpn_secded_tag_row = 7'd0;
    for (j = 0; j < 7; j = j + 1) begin
      if (j == row_index || j + 1 == row_index) cpn_secded_tag_row[j] = 1'b1;
    end
  end
endfunction
