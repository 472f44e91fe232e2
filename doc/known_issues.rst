Known issues
============

This is the one list of what does not work yet: failing tests, missed
targets, features not built, and weaknesses found by tests, proofs, review or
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
   * - ``perf_step2``
     - The 2^16 forward job is exact, but Step 2 misses its read efficiency
       (see below).
   * - ``fault_lockstep``
     - Lockstep resync is not built. A mismatch is flagged, but the shadow is
       never restored, so the job and every later job end RETRY_LIMIT with
       LOCKSTEP error records until a soft reset.
   * - ``bad_input``
     - A source element or coset factor that is not below p still enters the
       fill multiply before the range verdict ends the job BAD_INPUT, so the
       lane checker's operand-range assertion fires. The records are right.
   * - ``decomp_bad_input``
     - Both jobs end with the right status (BAD_TABLE for a Step 2 factor not
       below p, BAD_INPUT for such a source element), but the element still
       enters the fill multiply, as in ``bad_input``.
   * - ``decomp_faults`` seed 7
     - The forced lane result during the Step 2 multiply is never applied: the
       testbench's lane hook waits for four consecutive cycles of live
       operands, which the staging multiplies of S2 do not give. The job ends
       OK and exact, but the fault never reached the engine. Seeds 1 to 6
       (SRAM flips in staging and tbuf, SLVERR on a tiled read and on a Step 2
       factor read) pass.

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
     - 69,680 cycles
     - The lanes wait 4,265 cycles for fill chunks, 2,669 for twiddle
       entries and 1,384 for a read slot held by a fill or drain. With 16
       open 1 KB reads a port, fills run at about 100 B a cycle at 200-cycle
       latency, not the 115 the budget assumes. Table rows enter tbuf at
       about half the port rate, and ``cpn_rd`` launches landed rows in order
       per port, so fill rows that landed behind a table row wait for it.
       Fill and table rows need separate launch queues. Alternating table and
       fill chunks gained about 600 cycles but made one detected error in
       ``fault_cost`` cost 16,229 cycles, over its limit, so it was taken out.
   * - Step 2 read efficiency at 2^16, ``perf_step2``
     - 85 %
     - 75.3 % (4,095 KB in 43,501 cycles)
     - The move of tile t + 1 into tbuf waits for tile t to commit, because
       tbuf belongs to the oldest uncommitted tile, and staging and drains use
       1 KB bursts. Pass times of the 2^16 job: T0 29,795, S1 30,762,
       S2 49,790, S3 30,769 and T3 29,101 cycles.
   * - Timing at 533 MHz, ``make synth``
     - no failing path
     - every unit except the lane-free part of ``cpn_pe`` misses, worst
       -393 ps
     - The failing paths are listed per unit by ``make synth`` (see the
       README). Some come from the half-period port budget of the unit
       constraints on paths that go straight from an input to an output.
   * - CI time of ``make lint``, ``make test`` and ``make elab``
     - about ten minutes
     - about 16 minutes (80 s, 860 s and 6 s on eight cores)
     - The 2^15 and 2^16 decomposed jobs take two to four minutes each in the
       simulator. ``make formal`` (144 s) and ``make mutants`` (244 s) bring
       ``make ci`` to about 22 minutes, within the half hour.
   * - Diagnostic coverage of the residue checks, ``make fault-grade``
     - 99 % of the full fault list
     - 100.00 % on a sample of 20,000 of 289,268 faults
     - Met on the sample. The full list was not graded, because it takes
       about 2.2 hours on two workers.

Features not built
------------------

- Lockstep quiesce and resync, and the AR and AW release gate. A mismatch is
  detected two cycles after the divergence and flags every open tile, but the
  shadow is not restored, so the job and every later job fail with
  RETRY_LIMIT until a soft reset. The shadow covers ``cpn_seq`` (with the
  pass sequencer and the transpose tile loop) and ``cpn_agen``, not the
  address logic of ``cpn_rd`` and ``cpn_wr`` and not the transpose move
  scheduler, whose inputs in the shadow are tied off.
- Reissue of bursts whose W beats came from a diverged primary (settled in
  the tile commit protocol notes, waits for the resync).
- Transpose passes read and write 1 KB bursts, not the 4 KB tile rows of the
  plan.
- Line and branch coverage (``make coverage``) is not in CI. A Verilator
  build of the full testbench did not finish: 7 of 219 objects were compiled
  after 20 minutes at ``-O0`` on a loaded machine, so no coverage figure
  exists.
- ``make synth`` of the whole engine in one run did not fit this machine (11 GB
  after 12.5 minutes, still in its first step), so it runs unit by unit.
  ``make pnr``, the equivalence check of a routed netlist and the gate-level
  test from X were not run.
- ``decomp_sizes`` (2^17 and 2^18) is in the test list but marked to run
  outside CI, and was not run.

Weaknesses
----------

- A stop or a replay that falls between a drain factor read and the write
  that consumes it can hang the engine: the factor rows stay in ``cpn_rd``,
  ``rd_idle`` never rises, and the stop, the rewind and the soft reset wait
  for it. It concerns inverse coset jobs of more than one tile (the drain of
  ``cpn_seq_tile`` and of T3 in the transpose tile loop). It was found by
  review, and no test reaches it yet, because the fault tests of inverse
  coset jobs use a single tile.
- Storage over 4,096 bits is still in flops: the landing stores of
  ``cpn_rd`` (two of 131,072 bits), the factor store of ``cpn_wr_mul``
  (65,536 bits), ``b_data`` of ``cpn_wr`` (32,768 bits) and ``acc_q`` of
  ``cpn_chk`` (7,936 bits). ``cpn_wr.v`` still holds about 630 lines of logic.
- The cbuf transpose read selects each element through a 32:1 bank mux and a
  half select straight after the RAM outputs of 64 macros, in one cycle. It
  is unlikely to meet 533 MHz and needs a register after the bank read.
- A staging-side fault in S2 restages tile t and stages tile t + 1 again from
  its first chunk. With 10 % backpressure that can cost about 15,000 cycles,
  above the 14,836 allowed for one error. It has not been measured.
- A transpose move cannot be stopped once started. After an abort,
  ``cpn_seq`` must wait for ``xm_busy`` to fall before tbuf is used again.
- The transpose read of cbuf is proved conflict-free at T = 4 only. At
  T = 16 k-induction was undecided and PDR ran 15 minutes without an answer,
  so it is covered by simulation of 12 tiles in ``tb_bank_access``.
- ``cpn_seq`` keeps a tile in its window for two cycles after its commit while
  ``cpn_rb`` already treats the slot as free, so a re-issue of a committed
  tile in those two cycles would be taken as a new tile. The commit gating
  proof states the case.
- The lockstep proof at T = 4 builds ``cpn_seq_tile``, which selects count
  bits above a 2^6 tile, and ``cpn_ls`` declares the agen wires at 16-lane
  widths. Both sit inside the proof's cut and are lowered to warnings there.
- The rewind after a replay waits for a fixed settle time after the last
  fill multiply grant, not for a count of products in flight. It would be
  wrong if the lane latency grew past it.
- ``cpn_chk`` gives a tile's verdict only after its whole drain, and a cbuf
  ECC error flags every open tile of that half, so some replays are not
  needed.
- The SECDED tag holds position and step but not the tile, so a word left by
  an earlier tile at the same position and step passes the check. A tag
  mismatch together with a single-bit error in the same code can be
  miscorrected.
- Residue checks mod 2^64 - 1 miss errors that are multiples of 2^64 - 1. A
  fault in the operand select of ``cpn_pe`` changes an operand and its
  residue alike, so only the tile checks can catch it. The sum identities
  only catch an intermediate error in the first block of a row.
- The job's copies of p, mu, k and N^-1 in ``cpn_seq`` are covered by the
  lockstep compare, and the context words by a parity bit checked at the
  snapshot. The operand staging of the fill multiply in ``cpn_rd`` has no
  check of its own.
- Forced lane values at or above p are not injected, because the lane's
  operand-range checker assumes fault-free operands.
- Two bound assertions restate the RTL and cannot fail:
  ``a_move_no_table`` in ``cpn_tbuf_sva`` and ``a_half_free`` in
  ``cpn_cbuf_xr_sva``.
- The sequencer unit testbench answers drain factor reads without counting
  them, and compares ``wr_cmd_multiply`` with the signal it is driven from.
- The residue trees added to ``cpn_pe`` ahead of the operand select were not
  timed at array level.
