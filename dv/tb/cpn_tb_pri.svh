  // PRIMARY DIVERGENCE
  bit pri_armed;  // set by a test, cleared by the hook when it flips
  int unsigned pri_kind;  // 0 read beat counter, 1 read burst address, 2 write burst address, 3 sequencer state
  longint unsigned pri_after;  // earliest cycle of the flip
  int unsigned pri_forced;  // flips applied
  longint unsigned pri_forced_cycle;
  int unsigned pri_bit_lo = 0;  // address bits the hook may flip (kinds 1 and 2)
  int unsigned pri_bit_hi = 47;
  longint unsigned pri_addr_before;  // burst address before and after the flip (kinds 1 and 2)
  longint unsigned pri_addr_after;
  int unsigned pri_misplaced;  // flips that did not land on the address alone
