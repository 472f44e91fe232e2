// FIELD
class cpn_field;
  string name;
  elem_t p;
  logic [256:0] mu;
  int k;
  elem_t root_tile;  // primitive root of order 2^14

  function elem_t root(int log_n);
    elem_t value;
    value = root_tile;
    for (int i = log_n; i < CPN_LOG_TILE; i++) value = mod_mul(value, value, p);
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
endclass

// VECTOR FILES
class cpn_vectors;
  string dir;
  cpn_field fields[$];

  function new(string dir);
    this.dir = dir;
  endfunction

  static function bit read_value(int fd, output logic [511:0] value);
    int count;
    count = $fscanf(fd, "%h", value);
    return count == 1;
  endfunction

  function bit load_fields();
    int fd;
    logic [511:0] value;
    int count;
    fd = $fopen({dir, "/fields.hex"}, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s/fields.hex: run the test-vector script first", dir));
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
      field.name = $sformatf("field%0d_%0db", i, field.k);
      if (!ok) begin
        fail($sformatf("%s/fields.hex is short", dir));
        $fclose(fd);
        return 0;
      end
      fields.push_back(field);
    end
    $fclose(fd);
    return fields.size() > 0;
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

  // The field of largest bit length
  function cpn_field widest();
    cpn_field best;
    best = fields[0];
    foreach (fields[i]) if (fields[i].p > best.p) best = fields[i];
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
