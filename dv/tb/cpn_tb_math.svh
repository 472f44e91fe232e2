// MODULAR ARITHMETIC
function automatic elem_t mod_mul(elem_t a, elem_t b, elem_t p);
  logic [511:0] product;
  product = {256'd0, a} * {256'd0, b};
  product = product % {256'd0, p};
  return product[255:0];
endfunction

function automatic elem_t mod_add(elem_t a, elem_t b, elem_t p);
  logic [256:0] sum;
  sum = {1'b0, a} + {1'b0, b};
  if (sum >= {1'b0, p}) sum = sum - {1'b0, p};
  return sum[255:0];
endfunction

function automatic elem_t mod_sub(elem_t a, elem_t b, elem_t p);
  logic [256:0] difference;
  if (a >= b) return a - b;
  difference = {1'b0, a} + {1'b0, p} - {1'b0, b};
  return difference[255:0];
endfunction

function automatic elem_t mod_pow(elem_t base, elem_t exponent, elem_t p);
  elem_t result;
  result = 256'd1;
  for (int i = 255; i >= 0; i--) begin
    result = mod_mul(result, result, p);
    if (exponent[i]) result = mod_mul(result, base, p);
  end
  return result;
endfunction

function automatic int unsigned bit_reverse(int unsigned value, int bits);
  int unsigned result;
  result = 0;
  for (int i = 0; i < bits; i++) result = (result << 1) | ((value >> i) & 1);
  return result;
endfunction

// RANDOM VALUES
function automatic elem_t random_bits();
  elem_t value;
  for (int i = 0; i < 8; i++) value[32*i+:32] = $urandom;
  return value;
endfunction

function automatic line_t random_line();
  line_t value;
  for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom;
  return value;
endfunction

function automatic elem_t random_below(elem_t p);
  logic [511:0] wide;
  wide = random_line();
  wide = wide % {256'd0, p};
  return wide[255:0];
endfunction

// A value at or above p, at most 2^256 - 1
function automatic elem_t random_not_below(elem_t p);
  elem_t room;
  elem_t offset;
  room = ~p;
  offset = (room == 0) ? 256'd0 : random_bits() % (room + 256'd1);
  return p + offset;
endfunction

// DECOMPOSED GEOMETRY
// N = n1 n2 with n1 = 2^ceil(L/2) rows and n2 = 2^floor(L/2) columns
localparam longint unsigned STEP2_OFFSET = 256 * 1024;  // Step 2 factors, bytes after the twiddle base
localparam int TILE_SIDE = 128;

function automatic int log_rows(int log_n);
  return (log_n + 1) / 2;
endfunction

function automatic int log_columns(int log_n);
  return log_n / 2;
endfunction

// Element offset of (r, c) in the tiled layout of a matrix with the given columns
function automatic longint unsigned tiled_offset(int r, int c, int columns);
  longint unsigned tile;
  tile = longint'(r / TILE_SIDE) * longint'(columns / TILE_SIDE) + longint'(c / TILE_SIDE);
  return tile * TILE_SIDE * TILE_SIDE + longint'(r % TILE_SIDE) * TILE_SIDE + longint'(c % TILE_SIDE);
endfunction
