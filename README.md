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
  one 4 KB tile row per request and, like every pass, write in 1 KB bursts.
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
  next tile of its half has sent no fill. The last two tiles of a pass of
  whole 2^14 rows drain while they compute, so the last one is never kept
  and the one before it only once its compute has ended. The job's record counts the
  replays and corrections of every run. Every AR and AW waits three cycles
  at its port (four back to back) until the lockstep agrees up to the cycle
  before it was first offered and the shadow has made the same request (ID,
  address, length, size, burst). The release gate then offers its own copy
  of the request, held in three registers voted at the port, so an upset
  after the compare never leaves, and every mismatch is restored from the
  checkpoint. A request that leaves different all the same (two upsets) is
  caught by a compare of what the port took: a read is replayed, and a write
  ends the job ESCAPED with its address in the error record.
- Port data and slot state: R data is coded at the pins, before its first
  register, and W beats keep their code up to the registers that drive the
  pins, where each beat is checked against the burst that its AW named
  (buffer, allocation, beat and tile slot), so a failing beat flags its tile.
  Both engines' slot and ID state is set free at the end of every quiesce,
  and the shadow keeps its own map of the read engine's free slots.
- The cached twiddle table carries its load generation in its code, so a
  word left by the previous table load fails as a tag mismatch.
- Job state outside the shadow: the held descriptor carries parity (a
  failure ends the job DESC_ERROR), the ring pointers and the addresses made
  from them are held in three voted copies and the ring registers carry
  parity (a failure stops the engine with ``STATUS.FATAL`` until a reset),
  error records carry parity (``CORRUPT``) and a completion record that fails
  its check is written RECORD_ERROR.

Some paths still lack a check that the tile sums cannot stand in for. The
Step 2 twiddles and the coset factors carry no position tag, so an upset
read pointer of a factor staging can still end a job OK with wrong data, and
so can an upset row count of a read landing slot. A restore replays a
draining row tile from its fill once the next tile of its half has begun to
fill, and the shadow of the write issue path takes some of its inputs from
the primary. These and every other gap are listed in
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
make pnr         # layout of each unit at both corners, one at a time (outside CI)
make equiv       # each routed netlist proved equal to its RTL (outside CI)
make engine-timing # the unit netlists stitched and timed as one engine (outside CI)
make gate        # smoke on each unit netlist under the RTL of the others (outside CI)
make signoff     # synth, engine-timing, pnr, equiv and gate in one call (outside CI)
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
| `syn/` | constraints, whole-engine timing script, output checker of the gate-level runs |
| `pnr/` | layout configuration, constraints and report reader for the OpenROAD flow scripts |
| `tools/` | tool include, synthesis and equivalence scripts |

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Units that meet 533 MHz by the synthesis estimate of the layout, slow corner, unit constraints | every unit | on the RTL as landed, every unit changed in it meets: `cpn_ls` 7 ps, `cpn_wr` 20 ps, `cpn_rd` 67 ps, `cpn_reg` 5 ps, `cpn_tbuf` 8 ps, `cpn_seq` 26 ps, `cpn_ntt` 2 ps; the units it left alone were last run on commit 942fffa: `cpn_agen` 7 ps, `cpn_cbuf` 3 ps, `cpn_chk` 4 ps met, and `cpn_rb`, `cpn_pe_lane` and the lane-free part of `cpn_pe` missed (rows below) | `make synth-unit-<unit>`, `make synth` |
| Slack of `cpn_pe_lane`, synthesis estimate | 0 ps or more | -190 ps (missed: the unit run takes medium effort, where `make synth-lane` takes high) | `make synth` |
| Slack of `cpn_wr`, synthesis estimate | 0 ps or more | 20 ps on the RTL as landed, where `ls_record_take` is a register; -35 ps on commit 942fffa, from the input `cw_req_valid` straight to the output `ls_record_take` | `make synth-unit-cpn_wr` |
| Slack of `cpn_rb`, synthesis estimate | 0 ps or more | -52 ps (missed: from the input `stage_clean` straight to the output `ckpt_keep`, as above) | `make synth` |
| Slack of the lane-free part of `cpn_pe`, synthesis estimate | 0 ps or more | -91 ps (missed, though 386 ps before repair: the estimate counts wires and a buffer at each of its 37,836 port bits, which the figure before repair leaves out) | `make synth` |
| Register variables over 4,096 bits | none | 16 pipeline vectors in `cpn_rd`, `cpn_wr`, `cpn_cbuf`, `cpn_tbuf` and `cpn_pe_lane` (missed, listed in `build/synth/report.md`) | `make synth` |
| Units laid out that reach every net routed, no router DRC violation and no negative setup or hold slack at WC and BC, 533 MHz | every unit | 4 of the 7 laid out (`cpn_seq`, `cpn_agen`, `cpn_reg`, `cpn_pe_lane` at 64 bits); missed by `cpn_rb`, `cpn_wr` and `cpn_ls` (rows below); `cpn_rd`, `cpn_tbuf`, `cpn_chk` and `cpn_cbuf` not laid out for lack of time | `make pnr` |
| Worst setup slack of `cpn_rb` after layout, WC | 0 ps or more | -86 ps (missed: `stage_clean` to `ckpt_keep`, a path from input to output) | `make pnr` |
| Worst setup slack of `cpn_wr` (64 bits) after layout, WC | 0 ps or more | -82 ps (missed: `cw_req_valid` to `ls_record_take`, a path from input to output) | `make pnr` |
| Worst hold slack of `cpn_ls` after layout, WC | 0 ps or more | -185 ps (missed: port `pri_out` into `out_d1_q`; hold repair stopped at its buffer limit with 5,749 ports 50 ps after the ideal edge and the flops 230 ps down the clock tree) | `make pnr` |
| Routed netlists proved equal to their RTL | every one laid out | 6 of the 7 laid out; `cpn_ls` ended without an answer (missed: a register that drives the shadow's resets has no partner under the control rule) | `make equiv` |
| Failing paths between units, whole engine stitched from the unit netlists, slow corner | none | not measured (missed: the stitched engine of about 2.6 million cells ran out of the 11 GB the timer was allowed) | `make engine-timing` |
| Unit netlists that pass `smoke` from X under the RTL of the other units, control outputs known after reset | every unit | 11 of 11, with the RAM macros on models of our own | `make gate` |
| Array time of one 2^14-point tile | 7,168 cycles | stages run at 512 cycles each, 16,913 cycles from doorbell to record for a lone tile | `make test` (`unit agen`), `make regress` (`perf_tile`) |
| Eight 2^14-point forward NTTs, latency 200, 10 % backpressure | 63,078 cycles | 67,623 cycles on the landed tree (missed); on the tree of the drain change, 67,700 cycles: 57,344 compute, 3,689 waiting for fill chunks, 3,143 draining the last tile, 1,161 waiting for twiddle entries, 1,822 with the read slot held for a fill or drain, 256 held by the read-after-write guard | `make test` (`perf_batch8`) |
| Step 2 read efficiency, 2^16 forward, latency 200, 10 % backpressure | 85 % | 89.8 % (4,094 KB in 36,496 cycles) | `make test` (`perf_step2`) |
| Cycles added by one detected error, on-chip job | 14,836 | 8,434 for one read error in `fault_cost`; 4,714 for a DECERR on a late source burst of a one-tile job; 4,952 for a DECERR on R and 11,680 for a forced lane result in `fault_soak` seed 1; 14,165, 9,494 and 13,083 for a lockstep restore in tile 4 of an 8-tile batch (seeds 1 to 3) and 4,963, 4,758, 5,679 and 5,955 for one at 30, 50, 75 and 88 % of it (seeds 4 to 7); 10,204 and 9,717 for a port request upset held at the release gate, late in a 2 x 2^14 job; 12,670 for two restores in a 4 x 2^14 batch (limit 29,672) | `make test` (`fault_cost`, `fault_soak` seed 1, `lockstep_cost_batch` seed 4), `make regress` (`rollback_cost_late_read`, `lockstep_cost_batch`, `lockstep_held_request`, `lockstep_restore_twice`) |
| Cycles added by one detected error, decomposed job | 14,836 | 6,749 (S1 cbuf), 9,068 (S3 cbuf), 10,061 (S2 staging), 6,244 (S2 tbuf) and 6,247 (T0 tbuf); lockstep restores: 8,150 late in an S2 drain, 5,556 in S3, 2,840 and 364 in T0, 1,686 and 1,846 in T3; 4,044 for a lockstep mismatch in S1 | `make regress` (`fault_cost_ntt_pass`, `fault_cost_transpose`, `xpose_replay_overrun`, `xpose_s2_lockstep_reread`, `lockstep_cost_pass`, `lockstep_restore_xpose`) |
| Residue check coverage of stuck-at faults, 64-bit lane | 99 % | 100.00 % of the full list of 289,468 faults (222,964 classes, 2,048 patterns, both primes), no miss, 43 minutes on two processes | `make fault-grade JOBS=2 FAULT_STOP=2580` (did not stop) |
| Line and branch coverage of the RTL, in CI | 90 % | 93.6 % of lines and 90.9 % of branches on the RTL as landed (commit 3cfa54f), with `decomp_smoke` beside seven short tests; below 90 % by unit: `cpn_ls` (79.8 % and 68.2 %), `cpn_seq` (86.4 % and 86.1 %), `cpn_reg` (87.8 % and 83.8 %), `cpn_rb` branches (83.0 %), `cpn_drain_chunk` (53.8 % and 33.3 %) and the include functions; outside `make ci`, so missed (7 minutes of build and about 6 of runs on six loaded cores) | `make coverage` |
| CI time on two cores, coverage included | 30 minutes | 37 minutes (2,205 s) without coverage on commit 3cfa54f (missed) | `make ci` |
| Decomposed pass addresses, 2^15, 2^16, 2^27 and 2^28 | every burst as specified | 225,280 bursts checked | `make test` (`unit addr`) |
| Tile commit and buffer half models | complete without error | both complete | `make model` |

`make synth` runs unit by unit from one script and one constraint file,
because the whole engine in one run did not fit this machine. `make pnr`
lays out `cpn_rd`, `cpn_wr`, `cpn_tbuf`, `cpn_chk`, `cpn_cbuf` and the lane
with narrower words (128 bits for `cpn_rd`, 64 for the rest), because at
full size they hold over 200,000 cells each, and leaves out `cpn_pe` and
`cpn_ntt`, whose lanes and units are black boxes. The sign-off figures above
were measured on commit 942fffa; the verification plan gives the runs in
detail. The 2^17 and 2^18 jobs of `decomp_sizes` run under `make regress`,
outside CI.

## Known issues

Failing tests, missed targets and features not built are listed in
[doc/known_issues.rst](doc/known_issues.rst).
