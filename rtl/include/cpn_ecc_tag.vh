// Tag of one element over its four (72,64) codes.

// Codes 0 to 2 take the position, then the tile parity, half and step, and
// code 3 takes their XOR. Any tag difference then shows in two codes, so a
// single-bit error in one of them cannot hide a stale or misplaced word.
function [27:0] cpn_ecc_tag;
  input tag_tile;
  input tag_half;
  input [4:0] tag_step;
  input [13:0] tag_pos;
  reg [20:0] field;
  begin
    field = {tag_tile, tag_half, tag_step, tag_pos};
    cpn_ecc_tag = {field[20:14] ^ field[13:7] ^ field[6:0], field[20:0]};
  end
endfunction
