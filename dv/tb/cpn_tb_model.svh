// FIELD
class cpn_field;
  string name;
  elem_t p;
  logic [256:0] mu;
  int k;
  elem_t root_tile;  // primitive root of order 2^14
  int log_top;  // two-adicity of p, at most 28
  elem_t root_top;  // primitive root of order 2^log_top

  function elem_t root(int log_n);
    elem_t value;
    if (log_n > log_top) begin
      fail($sformatf("%s has no root of order 2^%0d", name, log_n));
      return 256'd0;
    end
    value = root_top;
    for (int i = log_n; i < log_top; i++) value = mod_mul(value, value, p);
    return value;
  endfunction

  function elem_t inverse_root(int log_n);
    elem_t exponent;
    exponent = (256'd1 << log_n) - 256'd1;
    return mod_pow(root(log_n), exponent, p);
  endfunction

  // N^-1 = p - (p - 1) / N, because N divides p - 1
  function elem_t n_inverse(int log_n);
    return p - ((p - 256'd1) >> log_n);
  endfunction

  // Entry e of the table for n = 2^log_n is w_n^bitrev(e) over log_n - 1 bits.
  function void build_table(int log_n, bit inverse, ref elem_t twiddles[]);
    int half;
    elem_t w;
    elem_t powers[];
    half = 1 << (log_n - 1);
    w = inverse ? inverse_root(log_n) : root(log_n);
    powers = new[half];
    powers[0] = 256'd1;
    for (int i = 1; i < half; i++) powers[i] = mod_mul(powers[i-1], w, p);
    twiddles = new[half];
    for (int e = 0; e < half; e++) twiddles[e] = powers[bit_reverse(e, log_n - 1)];
  endfunction

  // Step 2 factor (j1, k2) = w^(j1 k2) at j1 n2 + k2, with w the root of order N
  function void build_step2(int log_n, bit inverse, ref elem_t factors[]);
    int rows;
    int columns;
    elem_t w;
    elem_t row_root;
    elem_t value;
    rows = 1 << log_rows(log_n);
    columns = 1 << log_columns(log_n);
    w = inverse ? inverse_root(log_n) : root(log_n);
    factors = new[rows * columns];
    row_root = 256'd1;
    for (int j1 = 0; j1 < rows; j1++) begin
      value = 256'd1;
      for (int k2 = 0; k2 < columns; k2++) begin
        factors[j1*columns+k2] = value;
        value = mod_mul(value, row_root, p);
      end
      row_root = mod_mul(row_root, w, p);
    end
  endfunction
endclass

// VECTOR FILES
class cpn_vectors;
  string dir;
  cpn_field fields[$];
  cpn_field decomposed_fields[$];  // two-adicity of at least 18

  function new(string dir);
    this.dir = dir;
  endfunction

  static function bit read_value(int fd, output logic [511:0] value);
    int count;
    count = $fscanf(fd, "%h", value);
    return count == 1;
  endfunction

  function bit load_fields();
    return read_fields("fields.hex", "field", fields) && read_fields("fields_decomposed.hex", "wide", decomposed_fields);
  endfunction

  function bit read_fields(string file, string prefix, ref cpn_field list[$]);
    int fd;
    logic [511:0] value;
    int count;
    fd = $fopen({dir, "/", file}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/%s: run the test-vector script first", dir, file));
      return 0;
    end
    void'(read_value(fd, value));
    count = int'(value);
    for (int i = 0; i < count; i++) begin
      cpn_field field = new();
      bit ok;
      ok = read_value(fd, value);
      field.p = value[255:0];
      ok &= read_value(fd, value);
      field.mu = value[256:0];
      ok &= read_value(fd, value);
      field.k = int'(value);
      ok &= read_value(fd, value);
      field.root_tile = value[255:0];
      ok &= read_value(fd, value);
      field.log_top = int'(value);
      ok &= read_value(fd, value);
      field.root_top = value[255:0];
      field.name = $sformatf("%s%0d_%0db", prefix, i, field.k);
      if (!ok || field.log_top < CPN_LOG_TILE) begin
        fail($sformatf("%s/%s is short or malformed", dir, file));
        $fclose(fd);
        return 0;
      end
      if (field.root(CPN_LOG_TILE) != field.root_tile)
        fail($sformatf("%s: roots of order 2^14 and 2^%0d disagree", field.name, field.log_top));
      list.push_back(field);
    end
    $fclose(fd);
    return list.size() > 0;
  endfunction

  // Either list, by modulus
  function cpn_field find(elem_t p);
    foreach (fields[i]) if (fields[i].p == p) return fields[i];
    foreach (decomposed_fields[i]) if (decomposed_fields[i].p == p) return decomposed_fields[i];
    return null;
  endfunction

  function int set_count();
    int fd;
    logic [511:0] value;
    fd = $fopen({dir, "/sets.hex"}, "r");
    if (fd == 0) return -1;
    if (!read_value(fd, value)) value = 0;
    $fclose(fd);
    return int'(value);
  endfunction

  // The field of largest modulus
  function cpn_field widest(bit decomposed = 0);
    cpn_field best;
    best = decomposed ? decomposed_fields[0] : fields[0];
    foreach (fields[i]) if (!decomposed && fields[i].p > best.p) best = fields[i];
    foreach (decomposed_fields[i]) if (decomposed && decomposed_fields[i].p > best.p) best = decomposed_fields[i];
    return best;
  endfunction
endclass

// DESCRIPTOR
class cpn_desc;
  rand bit dir;
  rand bit coset;
  rand bit order;
  bit keep;
  rand bit [1:0] ctx;
  rand bit [4:0] log_n;
  rand bit [15:0] tag;
  rand bit [31:0] batch;
  bit [63:0] src;
  bit [63:0] scr;
  bit [63:0] dst;
  bit [63:0] twd;
  bit [63:0] cst;
  elem_t n_inv;
  desc_bits_t reserved;  // only bits in reserved fields are used
  int ring_index;
  longint unsigned src_bytes;  // buffers as allocated, for the read checks
  longint unsigned dst_bytes;
  longint unsigned twd_bytes;
  longint unsigned cst_bytes;

  constraint c_shape {
    log_n inside {[5 : 14]};
    log_n dist {
      [5 : 8] := 4,
      [9 : 11] := 3,
      [12 : 13] := 2,
      14 := 1
    };
    batch inside {[1 : 8]};
    (log_n >= 11) -> batch <= 2;
    (log_n >= 13) -> batch == 1;
  }

  function new();
    reserved = '0;
    ring_index = -1;
  endfunction

  function desc_bits_t pack();
    desc_bits_t bits;
    bits = reserved & ~used_mask();
    bits[CPN_D_DIR] = dir;
    bits[CPN_D_COSET] = coset;
    bits[CPN_D_ORDER] = order;
    bits[CPN_D_KEEP] = keep;
    bits[CPN_D_CTX_LSB+:CPN_D_CTX_W] = ctx;
    bits[CPN_D_LOGN_LSB+:CPN_D_LOGN_W] = log_n;
    bits[CPN_D_TAG_LSB+:CPN_D_TAG_W] = tag;
    bits[CPN_D_BATCH_LSB+:CPN_D_BATCH_W] = batch;
    bits[CPN_D_SRC_LSB+:64] = src;
    bits[CPN_D_SCR_LSB+:64] = scr;
    bits[CPN_D_DST_LSB+:64] = dst;
    bits[CPN_D_TWD_LSB+:64] = twd;
    bits[CPN_D_CST_LSB+:64] = cst;
    bits[CPN_D_NINV_LSB+:256] = n_inv;
    return bits;
  endfunction

  static function desc_bits_t used_mask();
    desc_bits_t mask;
    mask = '0;
    mask[5:0] = '1;
    mask[12:8] = '1;
    mask[383:16] = '1;
    mask[767:512] = '1;
    return mask;
  endfunction

  function int unsigned size();
    return 1 << log_n;
  endfunction

  function string show();
    return $sformatf(
        "desc{tag %04h %s%s %s N=2^%0d batch %0d ctx %0d keep %0d src %h dst %h twd %h cst %h scr %h ring %0d}",
        tag, dir ? "inverse" : "forward", coset ? " coset" : "", order ? "bitrev" : "natural",
        log_n, batch, ctx, keep, src, dst, twd, cst, scr, ring_index);
  endfunction
endclass

// REFERENCE MODEL
class cpn_model;

  // Radix-2 network, natural input, in place, results in bit-reversed positions
  static function void network(ref elem_t a[], input int log_n, ref elem_t twiddles[], input elem_t p);
    int size;
    int span;
    elem_t w;
    elem_t u;
    elem_t v;
    size = 1 << log_n;
    for (int s = log_n - 1; s >= 0; s--) begin
      span = 1 << s;
      for (int x = 0; x < size; x++) begin
        if (((x >> s) & 1) == 0) begin
          w = twiddles[x>>(s+1)];
          u = a[x];
          v = mod_mul(a[x+span], w, p);
          a[x] = mod_add(u, v, p);
          a[x+span] = mod_sub(u, v, p);
        end
      end
    end
  endfunction

  // Destination image of a whole job from its inputs
  static function void compute(input int log_n, input int batch, input bit inverse, input bit coset,
                               input bit order, input elem_t p, input elem_t n_inv, ref elem_t twiddles[],
                               ref elem_t factors[], ref elem_t source[], ref elem_t result[]);
    int size;
    elem_t row[];
    elem_t value;
    size = 1 << log_n;
    row = new[size];
    result = new[batch * size];
    for (int r = 0; r < batch; r++) begin
      for (int i = 0; i < size; i++) begin
        value = source[r*size+i];
        if (inverse) value = mod_mul(value, n_inv, p);
        if (coset && !inverse) value = mod_mul(value, factors[i], p);
        row[i] = value;
      end
      network(row, log_n, twiddles, p);
      for (int j = 0; j < size; j++) begin
        value = order ? row[j] : row[bit_reverse(j, log_n)];
        if (coset && inverse) value = mod_mul(value, factors[j], p);
        result[r*size+j] = value;
      end
    end
  endfunction

  // A decomposed job gives the plain transform. The model takes Bailey's
  // steps with the twiddle table and the Step 2 factors from memory (factor
  // (j1, k2) at j1 n2 + k2), so that it also follows the engine when a table
  // is not well formed.
  static function void compute_decomposed(input int log_n, input bit inverse, input bit coset, input bit order,
                                          input elem_t p, input elem_t n_inv, ref elem_t twiddles[],
                                          ref elem_t step2[], ref elem_t factors[], ref elem_t source[],
                                          ref elem_t result[]);
    int log_n1;
    int log_n2;
    int rows;
    int columns;
    int size;
    elem_t line[];
    elem_t matrix[];
    elem_t natural[];
    elem_t value;
    log_n1 = log_rows(log_n);
    log_n2 = log_columns(log_n);
    rows = 1 << log_n1;
    columns = 1 << log_n2;
    size = 1 << log_n;
    matrix = new[size];
    natural = new[size];

    // Rows j1 over j2, input index j1 + n1 j2, then the Step 2 factors
    line = new[columns];
    for (int j1 = 0; j1 < rows; j1++) begin
      for (int j2 = 0; j2 < columns; j2++) begin
        value = source[j1+rows*j2];
        if (inverse) value = mod_mul(value, n_inv, p);
        if (coset && !inverse) value = mod_mul(value, factors[j1+rows*j2], p);
        line[j2] = value;
      end
      network(line, log_n2, twiddles, p);
      for (int k2 = 0; k2 < columns; k2++)
      matrix[j1*columns+k2] = mod_mul(line[bit_reverse(k2, log_n2)], step2[j1*columns+k2], p);
    end

    // Columns k2 over j1, output index n2 k1 + k2
    line = new[rows];
    for (int k2 = 0; k2 < columns; k2++) begin
      for (int j1 = 0; j1 < rows; j1++) line[j1] = matrix[j1*columns+k2];
      network(line, log_n1, twiddles, p);
      for (int k1 = 0; k1 < rows; k1++) natural[columns*k1+k2] = line[bit_reverse(k1, log_n1)];
    end

    result = new[size];
    for (int j = 0; j < size; j++) begin
      value = order ? natural[bit_reverse(j, log_n)] : natural[j];
      if (coset && inverse) value = mod_mul(value, factors[j], p);
      result[j] = value;
    end
  endfunction

  // Descriptor rules of the interface specification
  static function bit [7:0] validate(cpn_desc d, bit ctx_valid, elem_t p);
    longint unsigned rows_times_n;
    if (d.log_n < 5 || d.log_n > 28) return CPN_ST_BAD_DESC;
    if (d.batch == 0) return CPN_ST_BAD_DESC;
    if (d.log_n > 14 && d.batch != 1) return CPN_ST_BAD_DESC;
    rows_times_n = longint'(d.batch) << d.log_n;
    if (rows_times_n > (64'd1 << 28)) return CPN_ST_BAD_DESC;
    if (bad_address(d.src) || bad_address(d.dst) || bad_address(d.twd)) return CPN_ST_BAD_DESC;
    if (d.log_n > 14 && bad_address(d.scr)) return CPN_ST_BAD_DESC;
    if (d.coset && bad_address(d.cst)) return CPN_ST_BAD_DESC;
    if (!ctx_valid) return CPN_ST_BAD_DESC;
    if (d.dir && d.n_inv >= p) return CPN_ST_BAD_DESC;
    return CPN_ST_OK;
  endfunction

  static function bit bad_address(bit [63:0] address);
    return address[63:48] != 0 || address[5:0] != 0;
  endfunction
endclass
