  // PRIMARY DIVERGENCE
  bit pri_armed;  // set by a test, cleared by the hook when it flips
  int unsigned pri_kind;  // 0 read beat counter, 1 read burst address, 2 write burst address, 3 sequencer state
  longint unsigned pri_after;  // earliest cycle of the flip
  int unsigned pri_forced;  // flips applied
  longint unsigned pri_forced_cycle;
