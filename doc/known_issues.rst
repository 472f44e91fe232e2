Known issues
============

This is the one list of what does not work yet: failing tests, missed
targets, features not built, and weaknesses found by tests, proofs or
reasoning. Each line gives the reason. The failing top-level tests also stand
in ``dv/tests/known_issues.txt``, the test runner's copy, which runs them and
reports them without failing ``make test``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Reason
   * - ``perf_batch8``
     - Misses its cycle limit (see below).
   * - ``fault_lockstep``
     - Lockstep resync is not built. A mismatch is flagged, but the shadow is
       never restored, so the job and every later job end RETRY_LIMIT with
       LOCKSTEP error records until a soft reset.
   * - ``bad_input``
     - A source element or coset factor that is not below p still enters the
       fill multiply before the range verdict ends the job BAD_INPUT, so the
       lane checker's operand-range assertion fires. The records are right.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 18 18 34

   * - Figure
     - Target
     - Measured
     - Reason
   * - Eight 2^14-point forward NTTs, ``perf_batch8``
     - 63,078 cycles
     - 68,067 cycles
     - Tile 1 starts its middle stages about 4,000 cycles late, behind the
       twiddle table load and its own fill. Moving the table load alone made
       it worse, and the cause of the gap is not found yet.
   * - Diagnostic coverage of the residue checks, ``make fault-grade``
     - 99 %
     - 96.50 % (sample of 20,000 of 194,610 faults)
     - With p = 2^64 - 2^32 + 1 a quotient error that is a multiple of 2^32
       passes the multiply check, and Yosys merges operand and modulus
       registers with their residue registers at 64 bits. See the fault
       grading notes.

Features not built
------------------

- Transforms above 2^14 points: the T0, S1, S2, S3 and T3 passes, the tiled
  scratch layout, the Step 2 factors and the masked columns of odd log2 N.
  Such descriptors end with status BAD_DESC. The transpose scheduler is built
  and proved but not used.
- Lockstep quiesce and resync, and the AR and AW release gate. A mismatch is
  detected two cycles after the divergence and flags every open tile, but the
  shadow is not restored, so the job and every later job fail with
  RETRY_LIMIT until a soft reset. The shadow covers ``cpn_seq`` and
  ``cpn_agen`` only, not the address logic of ``cpn_rd`` and ``cpn_wr``.
- Reissue of bursts whose W beats came from a diverged primary, and
  restaging of a transpose tile from the pass's source (both settled in the
  tile commit protocol notes, both wait for the parts above).
- The twiddle table's validity is not cleared by a context write. Software
  must clear ``KEEP`` after changing a table or the context that built it.
- Line and branch coverage (``make coverage``) is not in CI. A Verilator
  build of the full testbench did not finish compiling in 30 minutes on this
  machine, mostly because of the 16 lanes of 256-bit arithmetic, so no
  coverage figure exists.
- ``make synth`` of the whole engine, ``make pnr``, the equivalence check of
  a routed netlist and the gate-level test from X were not run.

Weaknesses
----------

- A replay that arrives while an older tile drains was reworked, but no test
  reaches that path yet, because a tile's verdict only comes after its own
  drain.
- A scratch probe (not yet in the suite) ran a 2^14 x 4 inverse job with
  bit-reversed output and one SLVERR on a source burst of tile 1. The job
  ended RETRY_LIMIT with NTT_CHECK on every replay, where one replay should
  have made it exact. The same job with the error on tile 2 or 3 was exact.
- ``cpn_rb`` can take an issue to a slot in the cycle it retires that slot as
  a new tile, so the sequencer and ``cpn_rb`` can disagree about a re-issue
  and a tile could commit twice. The commit gating proof excludes this case
  by an assumption.
- ``cpn_chk`` gives a tile's verdict only after its whole drain, and a cbuf
  ECC error flags every open tile of that half, so some replays are not
  needed.
- The SECDED tag holds position and step but not the tile, so a word left by
  an earlier tile at the same position and step passes the check. A tag
  mismatch together with a single-bit error in the same code can be
  miscorrected.
- Residue checks mod 2^32 - 1 miss errors that are multiples of 2^32 - 1.
  The sum identities only catch an intermediate error in the first block of
  a row, so lane faults rely on the residue and range checks.
- The job's copies of p, mu, k and N^-1 in ``cpn_seq`` are covered by the
  lockstep compare, and the context words by a parity bit checked at the
  snapshot. The operand staging of the fill multiply in ``cpn_rd`` has no
  check of its own.
- The landing store of ``cpn_rd`` (256 Kbit) and the factor stores of
  ``cpn_wr`` (64 Kbit) are flops, not RAM macros. ``cpn_rd.v`` and
  ``cpn_wr.v`` hold more than 600 lines of logic.
- ``cpn_agen`` hard-codes 16 lanes and 2^14-point tiles, so the twiddle and
  lockstep proofs run at the shipped size, not at 4 lanes and 2^6 points.
- One 256-bit lane meets 533 MHz by the synthesis estimate with 0 ps to
  spare. The static timing report without buffering shows -212 ps on a
  16 x 16 tile whose operand register drives 22 loads.
- Forced lane values at or above p are not injected, because the lane's
  operand-range checker assumes fault-free operands.
