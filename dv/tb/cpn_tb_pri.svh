  // PRIMARY DIVERGENCE
  bit pri_armed;  // set by a test, cleared by the hook when it flips
  // 0 read beat counter, 1 read burst address, 2 write burst address, 3 sequencer state, 4 read
  // issuer address (a port issuer's block, after the block generator), 5 write send address (the
  // send register, after the burst contexts), 6 descriptor fetch address (a port issuer's fetch block),
  // 7 the write engine's AW address while the release gate holds its copy, 8 the shadow's
  // AW register in the cycle its AW is first offered
  int unsigned pri_kind;
  longint unsigned pri_after;  // earliest cycle of the flip
  int unsigned pri_forced;  // flips applied
  longint unsigned pri_forced_cycle;
  longint unsigned pri_wrong_addr;  // kinds 4 to 6: the address the upset request carries
  int unsigned pri_wrong_port;
  bit pri_watch;  // kinds 4 to 6: the upset request is being watched for
  int unsigned pri_wrong_offered;  // cycles the engine offered it to the release gate
  int unsigned pri_wrong_taken;  // times the port took it
  int unsigned pri_bit_lo = 0;  // address bits the hook may flip (kinds 1 and 2)
  int unsigned pri_bit_hi = 47;
  longint unsigned pri_addr_before;  // burst address before and after the flip (kinds 1 and 2)
  longint unsigned pri_addr_after;
  int unsigned pri_misplaced;  // flips that did not land on the address alone
  longint unsigned pri_escape_lo;  // kind 7: an AW in [lo, hi) is sent pri_escape_back bytes lower
  longint unsigned pri_escape_hi;
  longint unsigned pri_escape_back;
  longint unsigned pri_escape_from;  // kind 7: the address the escaped AW had and got
  longint unsigned pri_escape_to;
  int unsigned ls_restores;  // resyncs that restored the checkpoint

  // RELEASE GATE COPIES
  bit gate_armed;  // set by a test, cleared by the hook when it flips
  int unsigned gate_channel;  // 0 AR, 1 AW, 2 the write engine's AW ID as it is first offered, 3 table validity
  int unsigned gate_copies;  // copies of the request register upset, 1 or 2
  int unsigned gate_copy;  // with one copy, which (0 to 2)
  bit gate_at_handshake;  // in the cycle the port takes the request, else while it waits for ready
  longint unsigned gate_lo;  // only a request whose address lies in [lo, hi)
  longint unsigned gate_hi;
  longint unsigned gate_to_lo;  // the address bit flipped keeps it in [to_lo, to_hi)
  longint unsigned gate_to_hi;
  int unsigned gate_forced;
  int unsigned gate_port;
  int unsigned gate_bit;
  longint unsigned gate_addr_before;
  longint unsigned gate_addr_after;
  int unsigned gate_id_port;  // lockstep_held_id: the port whose held AW had its ID upset
