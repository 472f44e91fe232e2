# Capuchin-NTT

Capuchin-NTT is a number theoretic transform engine for zero-knowledge
provers. It transforms vectors over a prime field chosen at run time, with a
modulus below 2^256, using 16 butterfly lanes, one shared twiddle table, two
512-bit AXI4 managers and an AXI4-Lite register port. Every tile of results is
checked before it is committed, and a tile that fails a check is recomputed.
The RTL is Verilog-2005, module prefix `cpn_`, top level `cpn_ntt`.

```
             AXI4-Lite                         irq_done  irq_error
                 |                                  ^       ^
         +-------v----------------------------------+-------+------+
         | cpn_reg  registers, contexts, rings, error FIFO          |
         +---+------------------------------^-----------------------+
             | job + context                | job end
         +---v------------------------------+---+    +-----------+
         | cpn_seq  tiles, chunks, PE issue     |<==>| cpn_ls    |
         +-+---------+--------------+-------+---+    | shadow of |
           |         |              |       |        | seq, agen |
     +-----v--+  +---v----+   +-----v--+  +-v-----+  +-----------+
     | cpn_rd |  |cpn_agen|   | cpn_wr |  |cpn_rb |<-- cpn_chk
     +--+--+--+  +-+----+-+   +--+--+--+  +-------+    tile sums,
        |  |       |    |        |  |                  flags
        |  |  +----v-+ +v------+ |  |
        |  +->|cbuf  | |tbuf   | |  |
        |     |2 x 32| |16     | |  |
        |     |banks | |banks  | |  |
        |     +--+---+ +--+----+ |  |
        |        |        |      |  |
        |     +--v--------v---+  |  |
        |     | cpn_pe        |<-+  |
        |     | 16 lanes      |     |
        |     +---------------+     |
        v                           v
   m0/m1 AR, R                 m0/m1 AW, W, B
```

## Features on main

- On-chip transforms of 2^5 to 2^14 points per row: forward, inverse and
  coset, natural or bit-reversed output, batches of rows packed into tiles of
  2^14 positions.
- Transforms of 2^15 to 2^28 points by Bailey's decomposition through
  memory: a transpose pass (T0), row NTTs (S1), the Step 2 multiply fused
  with a tile transpose (S2), row NTTs (S3) and, for natural output, a final
  transpose (T3), over a tiled layout of 128 x 128-element tiles. Jobs of
  2^15 and 2^16 points run exactly in `make test`, forward, inverse and coset,
  in both output orders.
- Run-time prime fields of up to 256 bits in four contexts, with Barrett
  reduction on a Karatsuba multiplier built from 16 x 16 partial products.
- Descriptor and completion rings in memory, error record FIFO, counters,
  done and error interrupts, abort and soft reset.
- Two AXI4 managers with 16 outstanding bursts per port and direction,
  out-of-order responses and interleaved read data. Transpose passes read
  one 4 KB tile row per request.
- Error detection: SECDED (72,64) with a non-stored tag of position, step,
  buffer half and tile parity in both buffers (a tag mismatch is never
  corrected), SECDED on the landing rows of the read engine and on
  the burst buffers and factor stores of the write engine, residue checks mod 2^64 - 1 and range checks on every lane
  result, the two sum identities per NTT tile, a position-weighted residue
  checksum per transpose tile, range checks of inputs, twiddles and Step 2
  factors (an element not below p is landed as zero and never reaches a
  lane), parity checks of the held constants in the lanes and in the fill
  multiply, and a lockstep shadow of the sequencer, the address generators,
  the transpose move scheduler and the AR and AW issue paths of both AXI
  engines, from the block generators to the requests at the ports.
- Tile replay up to a programmable retry limit, in every pass (a transpose
  tile is staged again from the pass's source, or only moved and drained
  again when its staged copy is intact), then a failed job with its
  completion record and error records, and the next descriptor runs. A fill
  read error or an uncorrectable cbuf word replays its NTT tile at once
  instead of after its drain, and an uncorrectable cbuf word that a
  transpose move reads stages its tile again at once. A
  context write clears the cached twiddle table.
- Cached twiddle table upsets: a corrected table word is written back and
  counted once, and a two-bit table word clears the table, which is reloaded
  before the tile is replayed. Corrections and uncorrectable words in the
  AXI engines' stores are counted and reported as ECC errors in the record.
- Lockstep resync: after a mismatch the engine quiesces, clears both copies
  of the sequencer and restores them from the rollback checkpoint, so the job
  resumes at the oldest uncommitted tile of its pass. A transpose tile whose
  staging was answered whole and clean keeps it and is only moved and
  drained again, and so does a row tile whose drain had begun, while the
  next tile of its half has sent no fill. A mismatch in a port request that
  the release gate let out in the compared cycle or in the two after it
  restarts the job from its descriptor instead, because such a request may
  already have left its port. The job's record counts the replays and
  corrections of every run. Every AR and AW
  waits three cycles at its port (four back to back) until the registered
  lockstep verdict agrees up to the cycle it was first offered in and the
  shadow has made the same request (ID, address, length, size, burst).

A restore replays a draining row tile from its fill once the next tile of its
half has begun to fill, and the shadow of the AXI issue paths takes some of
its inputs from the primary. These and every
other gap are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Using it

```
make ci          # vectors, lint, test, elab, formal and mutants: the test command of CI
make test        # unit tests and dv/tests/list.txt, TESTS="smoke pe" picks some
make regress     # the long runs of dv/tests/regress.txt (outside CI)
make coverage    # line and branch coverage of the RTL in Verilator
make model       # Murphi models of the tile commit protocol (outside CI)
make synth       # every unit in ASAP7 at 533 MHz, unit by unit (outside CI)
make synth-lane  # one 256-bit lane in ASAP7 at 533 MHz (outside CI)
make fault-grade # stuck-at grading of a 64-bit lane, full list (outside CI, 43 minutes with JOBS=2)
```

`.ci/run` installs what the targets need on a fresh machine and runs
`make ci`. The proprietary simulator, synthesis, layout and equivalence tools
are named only in [tools/](tools/README.rst), which also gives their versions.

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `cpn_ntt.f` file list, `include/` shared constants, `sva/` bound checkers (`cpn_ntt_sva.f`) |
| `dv/tb/` | class-based top-level testbench and reference model |
| `dv/unit/` | unit testbenches of the hardest units |
| `dv/tests/` | top-level test list and the runner's list of known failing tests |
| `dv/scripts/` | test-vector script (galois) |
| `dv/mutants/` | table of deliberate one-line test bugs |
| `dv/fault/` | stuck-at fault grading |
| `formal/` | SymbiYosys proofs |
| `model/` | Murphi models |
| `doc/` | specification (`interface.rst`), architecture, commit protocol, review, verification plan, proofs, fault grading, known issues |
| `sw/` | C register header |
| `syn/` | constraints |
| `tools/` | tool include and synthesis script |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| One 256-bit lane, ASAP7 slow corner | 533 MHz (1,876 ps) | met with 7 ps to spare by the synthesis estimate, 412,134 cells (measured before the held constant checks were added) | `make synth-lane` |
| Each unit, ASAP7 slow corner, unit constraints | 533 MHz (1,876 ps) | met by the layout estimate: `cpn_agen` (7 ps; 25 ps before repair), `cpn_rd` (53 ps; -410 ps before repair), `cpn_ls` (10 ps with the shadow of the AXI issue paths; -219 ps before repair), `cpn_tbuf` (7 ps; -49 ps before repair), `cpn_cbuf` (2 ps; 91 ps before repair), `cpn_reg` (5 ps; -26 ps before repair), `cpn_chk` (4 ps; -13 ps before repair), `cpn_seq` (23 ps; -122 ps before repair), the lane-free part of `cpn_pe` (386 ps); `cpn_wr` (20 ps; -226 ps before repair); missed: `cpn_pe_lane` -240 ps, `cpn_rb` -52 ps by the layout estimate (-53 ps on the tree before the kept row tile) | `make synth-unit-<unit>` (one unit each), `make synth` |
| Flop arrays over 4,096 bits | none | none reported in `cpn_rd` and `cpn_chk`; `cpn_wr` reports three pipeline registers of its datapath (listed in the known issues) | `make synth-unit-<unit>` |
| Array time of one 2^14-point tile | 7,168 cycles | stages run at 512 cycles each, 16,913 cycles from doorbell to record for a lone tile | `make test` (`unit agen`), `make regress` (`perf_tile`) |
| Eight 2^14-point forward NTTs, latency 200, 10 % backpressure | 63,078 cycles | 68,419 cycles (missed): 57,344 compute, 3,689 waiting for fill chunks, 4,171 draining the last tile, 1,161 waiting for twiddle entries, 1,512 with the read slot held for a fill or drain, 256 held by the read-after-write guard | `make test` (`perf_batch8`) |
| Step 2 read efficiency, 2^16 forward, latency 200, 10 % backpressure | 85 % | 89.8 % (4,094 KB in 36,496 cycles) | `make test` (`perf_step2`) |
| Cycles added by one detected error, on-chip job | 14,836 | 8,434 for one read error in `fault_cost`; 4,714 for a DECERR on a late source burst of a one-tile job; 4,952 for a DECERR on R and 11,680 for a forced lane result in `fault_soak` seed 1; 14,166 and 13,082 for a lockstep restore in tile 4 of an 8-tile batch (seeds 1 and 3; seed 2 ends RETRY_LIMIT on this tree, a known issue); 10,194 and 9,715 for a port request upset held at the release gate, late in a 2 x 2^14 job; 12,645 for two restores in a 4 x 2^14 batch (limit 29,672) | `make test` (`fault_cost`, `fault_soak` seed 1), `make regress` (`rollback_cost_late_read`, `lockstep_cost_batch`, `lockstep_held_request`, `lockstep_restore_twice`) |
| Cycles added by one detected error, decomposed job | 14,836 | 6,749 (S1 cbuf), 9,068 (S3 cbuf), 10,061 (S2 staging), 6,244 (S2 tbuf) and 6,247 (T0 tbuf); lockstep restores: 8,150 late in an S2 drain, 5,556 in S3, 2,840 and 364 in T0, 1,686 and 1,846 in T3; 21,798 for a lockstep mismatch in S1, which now restarts the job (missed, a known issue) | `make regress` (`fault_cost_ntt_pass`, `fault_cost_transpose`, `xpose_replay_overrun`, `xpose_s2_lockstep_reread`, `lockstep_cost_pass`, `lockstep_restore_xpose`) |
| Residue check coverage of stuck-at faults, 64-bit lane | 99 % | 100.00 % of the full list of 289,468 faults (222,964 classes, 2,048 patterns, both primes), no miss, 43 minutes on two processes | `make fault-grade JOBS=2 FAULT_STOP=2580` (did not stop) |
| Line and branch coverage of the RTL | 90 % | 95.2 % of lines and 91.7 % of branches on a tree two rounds of RTL changes old (not run again since), with `decomp_smoke` beside seven short tests; outside `make ci` (about 14 minutes on two cores) | `make coverage` |
| Decomposed pass addresses, 2^15, 2^16, 2^27 and 2^28 | every burst as specified | 225,280 bursts checked | `make test` (`unit addr`) |
| Tile commit and buffer half models | complete without error | both complete | `make model` |

`make synth` runs unit by unit from one script and one constraint file,
because the whole engine in one run did not fit this machine. It was not
placed or routed. Units not listed above were last synthesized before this
round of changes. The 2^17 and 2^18 jobs of `decomp_sizes` run under
`make regress`, outside CI.

## Known issues

Failing tests, missed targets and features not built are listed in
[doc/known_issues.rst](doc/known_issues.rst).
