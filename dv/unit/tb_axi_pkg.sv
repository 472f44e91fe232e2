package tb_axi_pkg;

  // SHARED MEMORY
  // Lines never written read back as a hash of their address.
  bit [511:0] mem[longint unsigned];

  function automatic bit [63:0] mix(longint unsigned value);
    bit [63:0] x;
    x = value * 64'h9E37_79B9_7F4A_7C15 + 64'h632B_E59B_D9B4_E019;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    return x ^ (x >> 32);
  endfunction

  function automatic bit [511:0] read_line(longint unsigned line);
    bit [511:0] value;
    if (mem.exists(line)) return mem[line];
    for (int k = 0; k < 8; k++) value[64*k+:64] = mix({line, 3'(k)});
    return value;
  endfunction

  function automatic bit [255:0] element(longint unsigned addr);
    bit [511:0] line;
    line = read_line(addr >> 6);
    return addr[5] ? line[511:256] : line[255:0];
  endfunction

  // ERROR INJECTION AND COUNTS
  int r_err_pct = 0;
  int b_err_pct = 0;
  int ready_pct = 90;
  int latency_max = 40;
  bit aw_after_w = 0;  // the memory takes an AW only after a W beat of its burst
  int b_err_count[longint unsigned];  // by AW address
  longint unsigned record_addr = '1;
  int data_writes_open = 0;
  int ar_count[2];
  int r_last_count[2];
  int aw_count[2];
  int b_count[2];
  int w_lead_count[2];  // W beats that came ahead of their AW
  int r_interleaved = 0;
  int out_of_order = 0;

  // CHECK FAILURES
  int errors = 0;
  localparam int ERROR_LIMIT = 10;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= ERROR_LIMIT) $fatal(1, "stopped at %0d errors", errors);
  endfunction

endpackage
