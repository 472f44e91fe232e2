// Index maps of the coefficient buffer, evaluated on constants only.

// A double-cycle's local index x = {k, e} (word k, element e) becomes the
// lane index i = {role, butterfly} by moving bit `span` of x to the top and
// keeping the other bits in order. cpn_cb_unmove gives x for a lane index.
function integer cpn_cb_move;
  input integer map_local;
  input integer map_span;
  input integer map_width;
  integer low;
  integer high;
  integer top;
  begin
    top = (map_local >> map_span) & 1;
    low = map_local & ((1 << map_span) - 1);
    high = map_local >> (map_span + 1);
    cpn_cb_move = (top << (map_width - 1)) | (high << map_span) | low;
  end
endfunction

function integer cpn_cb_unmove;
  input integer map_lane;
  input integer map_span;
  input integer map_width;
  integer low;
  integer high;
  integer top;
  begin
    top = (map_lane >> (map_width - 1)) & 1;
    low = map_lane & ((1 << map_span) - 1);
    high = (map_lane & ((1 << (map_width - 1)) - 1)) >> map_span;
    cpn_cb_unmove = (high << (map_span + 1)) | (top << map_span) | low;
  end
endfunction

// Word bit p of a double-cycle lands on bank bit p mod width, so the words
// of one double-cycle sit in the banks of their index rotated left by the
// shift and XORed with the bank of the base word.
function integer cpn_cb_rotl;
  input integer map_value;
  input integer map_amount;
  input integer map_width;
  integer map_bit;
  begin
    cpn_cb_rotl = 0;
    for (map_bit = 0; map_bit < map_width; map_bit = map_bit + 1) begin
      if (((map_value >> map_bit) & 1) != 0)
        cpn_cb_rotl = cpn_cb_rotl | (1 << ((map_bit + map_amount) % map_width));
    end
  end
endfunction

function integer cpn_cb_rotr;
  input integer map_value;
  input integer map_amount;
  input integer map_width;
  begin
    cpn_cb_rotr = cpn_cb_rotl(map_value, map_width - map_amount, map_width);
  end
endfunction
