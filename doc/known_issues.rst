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
   :widths: 24 76

   * - Test
     - Reason
   * - ``perf_batch8``
     - Misses its cycle limit (see below).
   * - ``perf_step2``
     - The 2^16 forward job is exact, but Step 2 misses its read efficiency
       (see below).
   * - ``fault_cost_transpose`` seed 1
     - A double-bit error in a staged cbuf word of S2 (2^15 forward, latency
       200, 10 % backpressure) stages the tile again and reads 512 KB of S1
       output and factors twice, which adds 17,228 cycles against the limit of
       14,836 for one detected error. The same error in tbuf (seed 2) adds
       9,090 and passes.
   * - ``fault_cost_ntt_pass``
     - A double-bit error in a cbuf word replays the tile and adds 15,313
       cycles in S1 (seed 1) and 16,026 in S3 (seed 2) against 14,836. S1
       measured 14,706 before this round's changes to the read engine, the
       release gate and the datapath.
   * - ``rollback_cost_late_read``
     - One DECERR on one of the last source bursts of a one-tile 2^13 inverse
       coset job adds 16,001 cycles to its clean 17,263, over 14,836. The flag
       takes effect only at the tile's verdict after its whole drain, and the
       replay then reads and computes the tile again. ``fault_soak`` found the
       same with DECERR and SLVERR on R (15,888 and 15,652 cycles, runs outside
       CI).
   * - ``xpose_replay_overrun``
     - A double-bit tbuf error in the T0 transpose of a 2^16 job stages the
       tile again and reads all 8,192 of its source lines twice, where only
       the move and the drain should repeat. The added cycles (5,960) stay
       within the limit.
   * - ``xpose_s2_lockstep_reread``
     - A lockstep mismatch late in an S2 drain of a 2^15 job ends OK, but the
       resync restarts the whole job from its descriptor, which adds 57,378
       cycles against 14,836.
   * - ``fault_soak`` seed 1
     - The soak arms a flip of the primary read beat count 457 cycles into a
       2^8 batch 4 job, and the read block generator makes no request after
       that, so the flip never happens and the test reports that the fault
       never reached the engine. The job itself ends OK and exact. The test
       must arm the flip earlier.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 16 20 34

   * - Figure
     - Target
     - Measured
     - Reason
   * - Eight 2^14-point forward NTTs, ``make test`` (``perf_batch8``)
     - 63,078 cycles
     - 69,608 cycles
     - Landed fill rows no longer wait behind table rows, but the lanes still
       wait 3,962 cycles for fill chunks and 2,878 for twiddle entries. The
       16 reads of 1 KB that a port keeps open are held well past their 16
       beats, because the memory interleaves the beats of every open read, and
       table rows enter tbuf at half the port rate.
   * - Step 2 read efficiency at 2^16, ``make test`` (``perf_step2``)
     - 85 %
     - 75.7 % (4,095 KB in 43,279 cycles)
     - The staging reads run without a pause from the first tile to the last,
       so the overlap of tiles is not the limit. Every S2 read burst is
       shorter than 32 beats, and 16 open reads of at most 1 KB a port at
       200-cycle latency set the rate. The cure is one request per 4 KB tile
       row in T0, S2 and T3, landed as four 1 KB rows.
   * - One detected error in a decomposed job, ``make test``
       (``fault_cost_transpose``, ``fault_cost_ntt_pass``)
     - 14,836 cycles
     - 17,228 (S2 staging), 15,313 (S1), 16,026 (S3)
     - See the failing tests above.
   * - Timing at 533 MHz, ``make synth``
     - no failing path
     - see the README
     - ``cpn_rd`` meets the layout estimate with 5 ps to spare and
       ``cpn_wr`` misses by 35 ps. Still missing: ``cpn_cbuf`` -464 ps,
       ``cpn_tbuf`` -319 ps, ``cpn_pe_lane`` -240 ps at the unit run's
       effort (``make synth-lane`` meets), ``cpn_seq`` -230 ps (last
       measured before this round, the changes that brought it to -164 ps
       were taken back), ``cpn_reg`` -196 ps and ``cpn_chk`` -110 ps. Most of the remaining paths go from a
       unit input to a unit output in one cycle (the same-cycle ready rules of
       cbuf and tbuf, the lane arbiter in ``cpn_seq_arb``, the AXI4-Lite ready
       after reset in ``cpn_reg``), and the half-period port budget of the
       unit constraints leaves them no time.
   * - Line and branch coverage, ``make coverage``
     - 90 % of lines and branches
     - 90.6 % of lines, 75.8 % of branches, on 7 tests
     - The Verilator model runs about 33 cycles a second, so only seven short
       on-chip tests run in it, and no decomposed job. Functions that only
       compute parameters count as uncovered lines (``cpn_mul_kara``,
       ``cpn_mul_csa``, ``cpn_residue_csa``), and no exclusion file exists
       yet. Files with only continuous assignments have no coverage points.
   * - CI time, ``.ci/run``
     - about ten minutes for lint, test and elab, half an hour in all
     - lint 91 s, test 1,509 s, elab 6 s, formal 107 s, mutants 355 s,
       coverage 845 s (one run of ``.ci/run`` on a clean clone, eight cores)
     - ``make test`` is bound by the total simulation work (about 9,000
       core-seconds), mostly decomposed jobs of two to four minutes each,
       and the coverage build takes several minutes of C++ compilation.
   * - Residue check coverage, ``make fault-grade``
     - 99 % of the full fault list
     - 100.00 % on a sample of 20,000 of 289,268 faults
     - A run over the full list was started and stopped unfinished after
       2.5 hours on a loaded machine. The lane has changed since the sample
       was graded (held constant checks).

Features not built
------------------

- The lockstep shadow covers the block generators of ``cpn_rd`` and
  ``cpn_wr`` but not the port issuers (page splits, factor reads) or the
  write send path, and the release gate compares the cycle of a request, not
  its payload. A fault inside those paths is not caught by the lockstep. A
  flip of the read beat count has not been seen in simulation.
- A lockstep resync restarts the job from its kept descriptor, not from the
  last committed tile, so it can cost up to a whole job. The completion
  record of a restarted job counts retries and corrections of its last run
  only.
- Transpose passes read and write 1 KB bursts, not the 4 KB tile rows of the
  plan.
- cbuf codes carry a tile parity of zero, because cbuf commands carry no
  tile number, so a stale cbuf word from an earlier tile at the same position
  and step is caught by the tile sums, not by its code.
- No top-level test injects a fault into a held constant (p, mu, k, N^-1 or a
  staged factor). The unit tests of ``cpn_pe`` force them.
- ``make synth`` of the whole engine in one run did not fit this machine, so
  it runs unit by unit. ``make pnr``, the equivalence check of a routed
  netlist and the gate-level test from X were not run.
- ``decomp_sizes`` (2^17 and 2^18) runs outside CI. It was run once: both
  jobs ended OK and exact, in 262,180 and 495,529 cycles.

Weaknesses
----------

- The burst buffers and factor stores of ``cpn_wr`` and the landing rows of
  ``cpn_rd`` now sit in SRAM macros without ECC, so a single-bit error there
  is not corrected. The fault injector does not reach them.
- Those stores use 256-word macros with 2 to 16 words in use (144 macros in
  the two engines), which costs far more area than a register-file macro
  would.
- During a resync, a held read that the lockstep did not agree with is
  answered at the gate with zero data. A descriptor fetch answered that way
  has not been checked.
- The primary divergence hook flips the write address at a bit offset that
  is right only for 2^14-position tiles.
- ``agree`` of the release gate is combinational from the full lockstep
  compare into the engines' ready inputs and has not been synthesized.
- A staging-side fault in S2 stages tile t and stages tile t + 1 again from
  its first chunk, which is why one error there exceeds its limit.
- A transpose move cannot be stopped once started. After an abort,
  ``cpn_seq`` must wait for ``xm_busy`` to fall before tbuf is used again.
- The transpose read of cbuf is proved conflict-free at T = 4 only. At
  T = 16 k-induction was undecided and PDR ran 15 minutes without an answer,
  so it is covered by simulation of 12 tiles in ``tb_bank_access``.
- ``cpn_seq`` keeps a tile in its window for two cycles after its commit
  while ``cpn_rb`` already treats the slot as free, so a re-issue of a
  committed tile in those two cycles would be taken as a new tile. The commit
  gating proof states the case.
- A stop or a replay that falls between a drain factor read and the write
  that consumes it can hang the engine: the factor rows stay in ``cpn_rd``,
  ``rd_idle`` never rises, and the stop, the rewind and the soft reset wait
  for it. It concerns inverse coset jobs of more than one tile.
  ``rollback_factor_read`` plants faults in that window and passes, so the
  window was not hit there. A fix that issued the owed write across a stop,
  together with a count of fill products in flight in place of the settle
  timer, was taken back, because with it the 2^14 x 4 inverse job of
  ``rollback_slverr_tile1`` staged chunks before their fill products had
  landed and ended RETRY_LIMIT.
- The rewind after a replay waits for a fixed settle time after the last
  fill multiply grant, not for a count of products in flight. It would be
  wrong if the lane latency grew past it.
- A soft reset written during a lockstep resync may hang the engine: the
  resync waits to hand the job to ``cpn_seq``, which takes no job while it is
  halted, and the soft reset waits for the resync to end. It was found by
  reading the RTL and has no test.
- ``cpn_chk`` gives a tile's verdict only after its whole drain, and a cbuf
  ECC error flags every open tile of that half, so some replays are not
  needed, and a late read error costs a whole tile again.
- Residue checks mod 2^64 - 1 miss errors that are multiples of 2^64 - 1. A
  fault in the operand select of ``cpn_pe`` changes an operand and its
  residue alike, so only the tile checks can catch it. The sum identities
  only catch an intermediate error in the first block of a row.
- Forced lane values at or above p are not injected, because the lane's
  operand-range checker assumes fault-free operands.
- The CORRECTED count of a record counts every read of an upset word, so one
  flipped tbuf entry can give hundreds of corrections.
- ``fault_soak`` runs without jitter, stalls or reordering so that its clean
  and faulty runs can be compared, so it never combines faults with
  backpressure.
- The ``abort`` test accepts OK for an abort that comes 1,500 to 6,000 cycles
  into a two-tile job, which is looser than the specification's rule.
- Two bound assertions restate the RTL and cannot fail:
  ``a_move_no_table`` in ``cpn_tbuf_sva`` and ``a_half_free`` in
  ``cpn_cbuf_xr_sva``.
- The sequencer unit testbench answers drain factor reads without counting
  them, and compares ``wr_cmd_multiply`` with the signal it is driven from.
- The lockstep proof at T = 4 builds ``cpn_seq_tile``, which selects count
  bits above a 2^6 tile, and ``cpn_ls`` declares the agen wires at 16-lane
  widths. Both sit inside the proof's cut and are lowered to warnings there.
