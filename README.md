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
  out-of-order responses and interleaved read data.
- Error detection: SECDED (72,64) with a non-stored position and step tag in
  both buffers, residue checks mod 2^64 - 1 and range checks on every lane
  result, the two sum identities per NTT tile, a position-weighted residue
  checksum per transpose tile, range checks of inputs, twiddles and Step 2
  factors, and a lockstep shadow of the sequencer and address generators.
- Tile replay up to a programmable retry limit, in every pass (a transpose
  tile is staged again from the pass's source, or only moved and drained
  again when its staged copy is intact), then a failed job with its
  completion record and error records, and the next descriptor runs. A
  context write clears the cached twiddle table.

Lockstep resync is not built: after a lockstep mismatch every job fails until
a soft reset. This and every other gap is listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Using it

```
make ci          # lint, test, elab, formal and mutants: the test command of CI
make test        # unit and top-level tests, TESTS="smoke pe" picks some
make model       # Murphi models of the tile commit protocol (outside CI)
make synth       # every unit in ASAP7 at 533 MHz, unit by unit (outside CI)
make synth-lane  # one 256-bit lane in ASAP7 at 533 MHz (outside CI)
make fault-grade # stuck-at grading of a 64-bit lane (outside CI)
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
| One 256-bit lane, ASAP7 slow corner | 533 MHz (1,876 ps) | met with 7 ps to spare by the synthesis estimate, 412,134 cells | `make synth-lane` |
| Each unit, ASAP7 slow corner, unit constraints | 533 MHz (1,876 ps) | missed in every unit but the lane-free part of `cpn_pe`: worst slack -393 ps (`cpn_tbuf`), -350 ps (`cpn_rd`), -277 ps (`cpn_cbuf`), -261 ps (`cpn_pe_lane`), -230 ps (`cpn_seq`), -222 ps (`cpn_wr`), -219 ps (`cpn_chk`), -196 ps (`cpn_reg`) | `make synth` |
| Array time of one 2^14-point tile | 7,168 cycles | stages run at 512 cycles each, 17,426 cycles from doorbell to record for a lone tile | `make test` (`unit agen`, `perf_tile`) |
| Eight 2^14-point forward NTTs, latency 200, 10 % backpressure | 63,078 cycles | 69,680 cycles (missed) | `make test` (`perf_batch8`) |
| Step 2 read efficiency, 2^16 forward, latency 200, 10 % backpressure | 85 % | 75.3 % (missed) | `make test` (`perf_step2`) |
| Cycles added by one detected error, on-chip job | 14,836 | 13,837 | `make test` (`fault_cost`) |
| Residue check coverage of stuck-at faults, 64-bit lane | 99 % | 100.00 % on a sample of 20,000 of 289,268 faults, both primes | `make fault-grade` |
| Decomposed pass addresses, 2^15, 2^16, 2^27 and 2^28 | every burst as specified | 225,280 bursts checked | `make test` (`unit addr`) |
| Tile commit and buffer half models | complete without error | both complete | `make model` |

`make synth` runs unit by unit from one script and one constraint file,
because the whole engine in one run did not fit this machine. It was not
placed or routed, and the cost of one detected error in a decomposed job was
not measured.

## Known issues

Failing tests, missed targets and features not built are listed in
[doc/known_issues.rst](doc/known_issues.rst).
