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
   * - ``fault_cost_transpose`` seed 1
     - A double-bit error in a staged cbuf word of S2 (2^15 forward, latency
       200, 10 % backpressure) hits the last tile of the pass. Its verdict
       comes only after its drain, so the wasted drain, the restage of 1 MB
       of S1 output and factors, the move and the drain run one after
       another and add 15,658 cycles against the limit of 14,836. The same
       error in tbuf (seed 2) passes.
   * - ``xpose_s2_lockstep_reread``
     - A lockstep mismatch late in an S2 drain of a 2^15 job ends OK, but the
       resync restarts the whole job from its descriptor, which adds 54,902
       cycles against 14,836.
   * - ``ecc_axi_store``
     - Every job ends OK and exact, but the records differ from the
       specification. A one-bit flip in a write burst buffer is corrected
       without a trace in the record (seed 1), because ``cpn_chk`` has no
       write-side ECC inputs. Two-bit flips in a landing row and in a write
       burst buffer are replayed once but reported as an R response error
       (kind 7) and a B response error (kind 8) instead of ECC_UNCORR (seed 2).
   * - ``fault_soak`` seed 1
     - Its primary flips now reach the engine, and one of its four faults, a
       DECERR on R in a forward coset bit-reversed 2^11 batch of 4, adds
       15,220 cycles against 14,836.
   * - ``fault_soak`` seed 2
     - A shadow divergence in an inverse coset 2^15 job ends OK and exact
       after a resync, but the checker assertion ``a_close_open`` of
       ``cpn_chk`` fires: ``cpn_chk`` is asked to close a tile slot that it
       does not hold open after the resync cleared the sequencer.
   * - ``fault_soak`` seed 11 (outside CI)
     - With ``+SOAK_KINDS=16 +SOAK_JOBS=3`` the primary read beat count is
       flipped in an inverse coset 2^10 job. The release gate answers the
       diverged read of 32 beats with zero data, and the drain multiply of
       ``cpn_wr`` is left holding 16 staged factor rows with no burst to use
       them. The write engine never reports idle, so the sequencer stop and
       the lockstep quiesce wait for it and no completion record comes. The
       write engine needs a discard input, driven during the quiesce, that
       clears its staged factor rows.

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
     - 72,463 cycles
     - The lanes wait 5,131 cycles for twiddle entries and 3,832 for fill
       chunks. A tbuf table beat now waits in any cycle after a twiddle
       read, which closed a 319 ps timing miss in tbuf but slows table loads
       that overlap compute. The 16 reads of 1 KB that a port keeps open for
       fills are held well past their 16 beats, because the memory
       interleaves the beats of every open read. Each AR now waits three
       cycles at the release gate. The figure was 69,608 cycles before this
       round.
   * - One detected error, ``make test`` (``fault_cost_transpose`` seed 1,
       ``xpose_s2_lockstep_reread``, ``fault_soak`` seed 1)
     - 14,836 cycles
     - 15,658 (S2 staging), 54,902 (lockstep resync), 15,220 (DECERR on R
       in a 2^11 batch)
     - See the failing tests above.
   * - Timing at 533 MHz, ``make synth-unit-<unit>``
     - no failing path
     - see the README
     - Missed by ``cpn_chk`` (-256 ps), ``cpn_pe_lane`` (-240 ps at the unit
       run's effort, ``make synth-lane`` meets), ``cpn_seq`` (-180 ps),
       ``cpn_wr`` (-52 ps before repair, the layout estimate meets with
       12 ps) and ``cpn_tbuf`` (-13 ps). ``cpn_rd`` met before the 4 KB reads
       and its ECC were added and was not run again. ``cpn_cbuf`` (8 ps to
       spare, 15 ps by the layout estimate) and ``cpn_reg`` (10 ps, 30 ps)
       now meet; they missed by 277 ps and 196 ps. In cbuf the transpose move
       is registered before the pairing and the bank commands of a read phase
       once more, so a move takes 1,034 cycles instead of 1,032
       (``CPN_CB_XMOVE_LAT``); ``sw_ready`` is a register that takes a burst
       refused in the cycle before once its own half is free, and a new burst
       only when both halves are free, which held 2,798 of the 4,096 bursts
       of ``perf_batch8`` for a cycle; the bank commands of a
       compute read are worked out in its second port stage and those of a
       gather in a cycle of its own (``CPN_CB_SR_LAT`` 7 to 8). The cpn_reg
       miss was ``rst_n`` straight to the AXI4-Lite readies. They now come
       from a register that rises at the first edge after the release, so an
       access offered in the first cycle after the release is taken at the
       second edge. The ``cpn_seq`` misses run from the halt input to the job
       handshake and through the lane arbiter, whose issue outputs leave in
       the cycle the cbuf operands reach the PE. The ``cpn_chk`` misses are
       the chunk sums, whose operands are selected by the state decode in
       front of 32-bit adders.
   * - Line and branch coverage, ``make coverage``
     - 90 % of lines and branches, in CI
     - not measured on this tree, and not in ``make ci``
     - The Verilator build of the current testbench needs one compiler
       process of over 11 GB and was killed for lack of memory on the
       eight-core, 23 GB machine, both beside ``make test`` and alone with
       four jobs, so ``make coverage`` was taken out of ``make ci``. On the
       tree before this round's RTL changes it gave 95.5 % of lines and
       92.6 % of branches with ``decomp_smoke`` added (``COV_EXTRA``), and
       91.5 % and 85.5 % on the seven CI tests, with nine functions that only
       size parameters excluded (``dv/coverage_exclusions.txt``).
   * - CI time, ``.ci/run``
     - about ten minutes for lint, test and elab, half an hour in all
     - lint 98 s, test 2,220 s, elab 7 s, formal 1,105 s, mutants 468 s (one
       run of ``.ci/run`` on a clean clone, eight cores, with the coverage
       build beside it)
     - ``make test`` is bound by the total simulation work, mostly decomposed
       jobs of two to four minutes each, and the coverage build takes several
       minutes of C++ compilation. The simulator's two-state fast form roughly
       halves a run, but it is not used because it is not known whether it
       keeps the four-state check of registers that reset does not set.
   * - Residue check coverage, ``make fault-grade``
     - 99 % of the full fault list
     - 100.00 % on a sample of 2,000 of 289,468 faults (95 % interval 99.57
       to 100 %), both primes
     - The full list was not graded. The sample of 2,000 took 14 minutes on
       four cores of the shared machine, so the full list needs about 30
       hours of such cores. The last sample of 20,000 (100.00 %) predates the
       held constant checks of the lane.

Features not built
------------------

- The lockstep shadow covers the block generators of ``cpn_rd`` and
  ``cpn_wr`` but not the port issuers (page splits, factor reads) or the
  write send path, and the release gate compares the cycle of a request, not
  its payload. A fault inside those paths is not caught by the lockstep.
- A lockstep resync restarts the job from its kept descriptor, not from the
  last committed tile, so it can cost up to a whole job. A restore from the
  checkpoint needs a resume input in ``cpn_seq_tile``, ``cpn_seq_pass_xpose``,
  ``cpn_seq_pass`` and ``cpn_rb``, reissue of diverged write bursts from the
  buffer in ``cpn_wr``, and drain sums kept per burst in ``cpn_chk``.
- Transpose passes read 4 KB tile rows, but the T3 drain factors are read,
  and every pass writes, in 1 KB bursts.
- cbuf can fold a tile parity into its SECDED tag, but the tile bits are not
  driven yet (``cpn_agen``, ``cpn_rd_dlv`` and ``cpn_wr_gather`` must supply
  bit 1 of the tile's slot), so the top level ties them to zero. A stale cbuf
  word from an earlier tile at the same position and step is caught by the
  tile sums, not by its code.
- ``fault_held_const`` flips a lane's held p at the top level. Faults in the
  other held constants (mu, k, N^-1 and the staged factors of the read
  engine) are forced only in the unit tests.
- The write engine's corrections are not counted in the job record, and an
  uncorrectable word there is recorded under the BRESP error kind, because
  ``cpn_chk`` has no write-side ECC inputs.
- ``make synth`` of the whole engine in one run did not fit this machine, so
  it runs unit by unit. ``make pnr``, the equivalence check of a routed
  netlist and the gate-level test from X were not run.
- ``decomp_sizes`` (2^17 and 2^18) runs outside CI. It was run once, before
  this round's changes: both jobs ended OK and exact, in 262,180 and 495,529
  cycles.

Weaknesses
----------

- The AXI engines' stores use 256-word macros: the read engine's 64-word
  landing banks take 128 macros and the write engine's stores of 2 to 16
  words take 90. A mapping of stores up to 64 words onto
  ``fakeram7_64x256`` and ``fakeram7_64x28`` was tried in ``cpn_ram_sp``
  (about 137,000 instead of 248,000 um^2 of macros in ``cpn_wr`` by the
  Liberty areas), but it was not taken in, because the models of those
  macros come as SystemVerilog files that the lint and elaboration steps do
  not read yet.
- A double-bit word in a write burst buffer still goes out to memory. Its
  tile is flagged and drained again on replay, so memory holds the wrong
  word until then.
- During a resync, a held read that the lockstep did not agree with is
  answered at the gate with zero data. A descriptor fetch answered that way
  has not been checked.
- Every AR and AW waits three cycles at the release gate, and four when
  requests come back to back.
- The primary divergence hook flips the write address at a bit offset that
  is right only for 2^14-position tiles.
- A tbuf ECC error in a transpose pass flags every open tile, so the younger
  tile repeats its move and drain too and the record counts two retries
  (``xpose_replay_overrun``, ``fault_cost_transpose`` seed 2).
- A fill read error or an uncorrectable cbuf word replays an NTT tile at
  once. Other flags, transpose tiles and errors that arrive while a replay
  waits for its reissue act at the verdict after the drain. A cbuf ECC error
  replays the oldest tile of its half without a verdict, so it can rewind a
  draining older tile together with the computing one.
- The commit gating proof ties the early error inputs of ``cpn_rb`` to zero,
  so early replays are checked only by ``cpn_rb_sva`` in simulation. It
  assumes that no tile is issued to a slot in the cycle of its commit or the
  next one, which ``cpn_rb_sva`` asserts in simulation.
- The count of fill products in flight drops when a product leaves the
  lanes, a few cycles before it is written into cbuf. A replayed fill needs a
  whole read round trip first, so the gap is not reached.
- The transpose read of cbuf is proved conflict-free at T = 4 only. At
  T = 16 k-induction was undecided and PDR ran 15 minutes without an answer,
  so it is covered by simulation of 12 tiles in ``tb_bank_access``.
- Residue checks mod 2^64 - 1 miss errors that are multiples of 2^64 - 1. A
  fault in the operand select of ``cpn_pe`` changes an operand and its
  residue alike, so only the tile checks can catch it. The sum identities
  only catch an intermediate error in the first block of a row.
- Forced lane values at or above p are not injected, because the lane's
  operand-range checker assumes fault-free operands.
- The CORRECTED count of a record counts every read of an upset tbuf or
  cbuf word, so one flipped tbuf entry can give hundreds of corrections.
- ``fault_soak`` runs without jitter, stalls or reordering so that its clean
  and faulty runs can be compared. ``fault_soak_bp`` adds them but makes no
  cost check.
- The ``abort`` test fails when the abort meets the job's last data write,
  where the specification fixes no single outcome.
- Two bound assertions restate the RTL and cannot fail:
  ``a_move_no_table`` in ``cpn_tbuf_sva`` and ``a_half_free`` in
  ``cpn_cbuf_xr_sva``.
- The sequencer unit testbench answers drain factor reads without counting
  them, and compares ``wr_cmd_multiply`` with the signal it is driven from.
- The lockstep proof at T = 4 builds ``cpn_seq_tile``, which selects count
  bits above a 2^6 tile, and ``cpn_ls`` declares the agen wires at 16-lane
  widths. Both sit inside the proof's cut and are lowered to warnings there.
