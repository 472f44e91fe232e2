// Memory layouts shared by the read and write engines.

// LAYOUTS
// Element index of a row-major matrix with 2^log_cols columns, placed in the tiled layout.
// With power-of-two sizes the tile function only moves the low seven row bits below the
// upper column bits.
function automatic [29:0] cpn_tiled_offset;
  input [29:0] element;
  input [4:0] log_cols;
  reg [29:0] column_mask;
  reg [29:0] upper_mask;
  reg [29:0] row_low;
  reg [29:0] column_high;
  begin
    column_mask = ~(30'h3FFF_FFFF << log_cols);
    upper_mask = 30'h3FFF_FFFF << (log_cols + 5'd7);
    row_low = (element >> log_cols) & 30'd127;
    column_high = (element & column_mask) >> 7;
    cpn_tiled_offset = (element & upper_mask) | (column_high << 14) | (row_low << 7) |
        (element & 30'd127);
  end
endfunction

// Row r of the matrix goes to row bitrev(r) over log_rows bits, columns in place.
function automatic [29:0] cpn_bitrev_rows_offset;
  input [29:0] element;
  input [4:0] log_cols;
  input [4:0] log_rows;
  reg [29:0] row;
  reg [13:0] row_reversed;
  integer k;
  begin
    row = element >> log_cols;
    for (k = 0; k < 14; k = k + 1) row_reversed[k] = row[13-k];
    cpn_bitrev_rows_offset = ({16'd0, row_reversed >> (5'd14 - log_rows)} << log_cols) |
        (element & ~(30'h3FFF_FFFF << log_cols));
  end
endfunction

// TRANSPOSE BLOCKS
// Element offset of position 128 r + c of the 128 x 128 block (grid_row, grid_column) in a
// matrix of 2^log_cols columns, linear or tiled.
function automatic [29:0] cpn_block_offset;
  input [15:0] grid_row;
  input [15:0] grid_column;
  input [13:0] position;
  input [4:0] log_cols;
  input tiled;
  reg [29:0] row;
  reg [29:0] column;
  reg [15:0] tile;
  begin
    row = {7'd0, grid_row, position[13:7]};
    column = {7'd0, grid_column, position[6:0]};
    tile = (grid_row << (log_cols - 5'd7)) | grid_column;
    cpn_block_offset = tiled ? {tile, position} : ((row << log_cols) | column);
  end
endfunction
