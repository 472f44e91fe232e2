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
   * - ``ecc_stale_tile``
     - A stale cbuf word of tile 0 read by tile 2 (2^14 forward batch of
       three) ends OK and exact after one replay, but it is caught by the
       tile sums (NTT_CHECK, kind 4), not by its code (ECC_UNCORR, kind 1),
       because the tile parity of the cbuf SECDED tags is not driven yet
       (see "Features not built").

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
     - 68,371 cycles
     - The lanes wait 3,619 cycles for fill chunks and 1,179 for twiddle
       entries, the last tile drains for 4,192 and the read slot is held
       for a fill or drain for 1,500. tbuf no longer holds the table back,
       because its write queues take the beats nearly at full rate beside
       the twiddle reads, so the twiddle waits left come from the table's
       reads, which share the ports with the first tile's fill. The 16
       reads of 1 KB that a port keeps open for fills are held well past
       their 16 beats, because the memory interleaves the beats of every
       open read. Each AR waits three cycles at the release gate. The figure
       was 72,463 cycles before the tbuf write queues.
   * - One detected error, ``make test`` (``fault_cost_transpose`` seed 1)
     - 14,836 cycles
     - 15,658 (S2 staging)
     - See the failing tests above.
   * - One lockstep mismatch in a row pass, latency 200, 10 % backpressure,
       measured with the lockstep hook of ``fault_lockstep`` (no test in the
       lists measures it yet)
     - 14,836 cycles
     - 8 x 2^14 batch with the flip at 30 %, 50 % and 75 % of the clean
       job: 15,160, 12,995 and 17,210. 2^15 late in a drain of S1: 14,497,
       of S3: 14,926
     - The restore replays the draining tile from its fill, so it loses the
       whole life of that tile (see "Features not built"). Every run ended
       OK and exact with one LOCKSTEP record.
   * - Timing at 533 MHz, ``make synth-unit-<unit>``
     - no failing path
     - see the README
     - Missed by ``cpn_chk`` (-256 ps), ``cpn_pe_lane`` (-240 ps at the unit
       run's effort, ``make synth-lane`` meets), ``cpn_seq`` (-180 ps),
       and ``cpn_wr`` (-52 ps before repair, the layout estimate meets with
       12 ps). ``cpn_tbuf`` meets with 0.4 ps before repair and 3 ps by the
       layout estimate. ``cpn_rd`` met before the 4 KB reads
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
     - 95.2 % of lines and 91.7 % of branches, outside CI, on the tree before
       this round's RTL changes
     - The build now fits in under 1.3 GB a process, but ``make coverage``
       takes about 14 minutes on two cores, which the CI budget does not
       leave, so it runs outside ``make ci``. It was not run again after this
       round's RTL changes. Under Verilator ``fault_pe`` seed 2 cannot solve a
       descriptor constraint, ``decomp_cbuf_double`` and
       ``xpose_cbuf_double_restage`` seed 1 read no flipped staged word, and
       ``ecc_axi_store`` seed 1 crashes the model, although all four pass in
       the simulator.
   * - CI time on two cores, ``make ci``
     - 75 minutes, with a third of it in hand (50 minutes)
     - about 48 minutes, estimated from the processor time of a complete run
       on six cores (1,238 s elapsed there); no complete two-core run
     - ``make test`` is most of it (about 1,860 s on two cores), bound by
       the simulation of decomposed jobs and fault runs. Each run compiles
       the testbench again, because the simulator keeps no compiled image
       for a run from a random start state. The shares leave the test step
       about 3 % to spare, so a slower two-core machine may fail it on its
       share while the whole still fits the limit.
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

- The lockstep shadow copies the AR and AW issue paths of both engines, and
  an AR or AW leaves its port only once the shadow has made the same request
  (valid, ID, address, length, size and burst) in the cycle it was first
  offered. The copies cover the read block generator, the dispatch to the
  ports and both port issuers (page splits, coset factor segments, drain
  factor and descriptor reads, the AR ID pick and the AR registers), and on
  the write side the burst generator, the port and slot choice, the slot
  table with its reissue contexts, the burst contexts and the send path with
  its AW registers, completion records included. ``lockstep_issuer_addr``
  upsets one address in a port issuer and one in the send path. The
  following are not covered.

  - The shadow takes the read engine's free landing slots from the primary.
    A fault that frees a busy landing slot gives the same AR ID in both
    copies, and that ID can be reused while its read is outstanding.
  - The segment context that a port issuer hands to the landing rows (head
    row, beat offset, word, entry) is not compared, only the AR itself. A
    fault there is left to the SECDED tags and the tile sums.
  - The write copy takes from the primary the times at which bursts and
    reissues take a buffer, the buffer at the send pointer is ready and a
    completion record is taken, together with AW ready, the B responses and
    the preferred port. A fault that only changes when a burst goes (a buffer
    sent before it is gathered, for example) is not seen. W beats are not
    compared.
  - The issue path copies are reset at the clear of a resync only when the
    primary's issue paths are idle then. A clear that finds them busy (none
    is known) leaves an upset of the copies' slot or queue state in place,
    and every later job would mismatch until the next clear. Only one such
    upset is tested (``fault_lockstep`` seed 3, the send-ready input of the
    write copy). Without the reset its first job ends RETRY_LIMIT.
  - The descriptor fetch and completion record addresses come from
    ``cpn_reg``, which has no shadow, and both copies take them as inputs.
  - The compare is registered, so an upset of an AR or AW register, or of
    the port wires, after the request was compared leaves with the request.
    That window is the three cycles before the request is let out and any
    cycles it then waits for ready. The compare flags the upset two cycles
    later and the job is restored from its checkpoint, but the access has
    reached memory. The restore writes only the uncommitted tiles again, so
    a write that escaped onto a committed tile or onto the output of an
    earlier pass is not repaired (a restart from the descriptor repaired
    both).
  - A held write whose ID was upset is answered OKAY at the gate with that
    ID. No test upsets an ID.
- A lockstep restore replays every uncommitted row tile (on-chip, S1 and S3)
  from its fill. A row tile in its drain does not keep its buffer and check
  result, which would need reissue of the diverged write bursts from the
  buffer in ``cpn_wr`` and drain sums kept per burst in ``cpn_chk``. A
  mismatch late in a drain therefore costs the tile's whole fill, compute and
  drain again (see "Missed targets").
- Transpose passes read 4 KB tile rows, but the T3 drain factors are read,
  and every pass writes, in 1 KB bursts.
- cbuf can fold a tile parity into its SECDED tag, but the tile bits are not
  driven yet (``cpn_agen``, ``cpn_rd_dlv`` and ``cpn_wr_gather`` must supply
  bit 1 of the tile's slot), so the top level ties them to zero. A stale cbuf
  word from an earlier tile at the same position and step is caught by the
  tile sums, not by its code.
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
- From a mismatch until the restore, ``cpn_rb`` takes no verdict and no
  software error. A bad input, table entry or held constant reported in that
  time is found again only because the replay reads it again. A transpose
  tile is kept through a restore only when ``cpn_chk`` saw no staging-side
  flag for its slot and no software error came during the hold. Whether its
  staging was answered whole is counted in ``cpn_rb`` from the read engine's
  chunk answers by slot.
- A restore whose checkpoint lies at the end of an S1 or S3 pass, or of an
  on-chip job, loads that pass's twiddle table once more before it moves on,
  because the tile walker starts every row pass with its table.
- No test restores a job more than once, restores in T0 or T3, or keeps a
  transpose tile whose staging saw a flag.
- Every AR and AW waits three cycles at the release gate, and four when
  requests come back to back.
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
  whole read round trip first, so the gap is not reached in cbuf. The last
  products of the old attempt can still be tapped into the check sums around
  the reopen, so ``cpn_chk`` drops every beat tapped before a slot opens
  (``fault_soak`` seed 1 replayed its tile a second time for such a beat).
- The transpose read of cbuf is proved conflict-free at T = 4 only. At
  T = 16 k-induction was undecided and PDR ran 15 minutes without an answer,
  so it is covered by simulation of 12 tiles in ``tb_bank_access``.
- Residue checks mod 2^64 - 1 miss errors that are multiples of 2^64 - 1. A
  fault in the operand select of ``cpn_pe`` changes an operand and its
  residue alike, so only the tile checks can catch it. The sum identities
  only catch an intermediate error in the first block of a row.
- ``cpn_tbuf`` meets 533 MHz by 0.4 ps before repair. Its longest paths run
  from the table beat inputs through the SECDED encoders into the write
  queues, and from the bank outputs through the queue select into the
  decoders. A port register for the beat would give the first path a cycle,
  but the queue select of the twiddle reads would then have to cover it too.
- The CORRECTED count of a record counts every read of an upset cbuf word
  or transposed tbuf word, because those are not written back. A cached
  twiddle table word is written back and counted once, except in the two
  cases that the specification lists under "Errors and outcomes": upset
  words in several banks corrected by the twiddle reads of one cycle count
  once together, and the other words count again at their next read (one
  short for a word the job does not read again); and while one word's
  write-back is owed, which can last as long as the twiddle reads keep its
  bank, every read of another upset word counts. tbuf holds one word for
  write-back at a time.
- A two-bit error in a cached table word of an S3 tile is reported with
  NTT_CHECK beside ECC_UNCORR in the record's flags (``table_double_s3``),
  while the same error in an on-chip batch shows ECC_UNCORR alone
  (``table_double_batch``). The specification lets one tile record carry
  several kinds, so the tests accept the tile check kinds beside
  ECC_UNCORR.
- ``fault_soak`` runs without jitter, stalls or reordering so that its clean
  and faulty runs can be compared. ``fault_soak_bp`` adds them but makes no
  cost check.
- The operand checker of ``cpn_pe_sva`` assumes operands below p. A lane
  result forced at or above p is written back and read by other lanes in the
  next stages of its tile, so ``fault_pe_range`` switches the check off for
  that tile's window slot from the fault until its replay, not only for the
  forced lane and the cycles of the fault. The staged N^-1 and factor flips
  of ``fault_held_const`` clear a set bit, so the value stays below p; a flip
  that raises a staged value to p or above would need the same waiver for
  the rest of the job and is not injected.
- ``a_table_word`` of ``cpn_tbuf_table_sva`` does not compare a lane whose
  entry is written by a beat taken in the cycle of the read, and forgets the
  table at a reset although the banks keep it.
- The sequencer unit testbench gives no PE results, so it runs on-chip jobs
  of 2^9 to 2^13 points only: a job of whole 2^14 rows drains each chunk as
  its stage 13 lands and hangs there.
- ``lockstep_addr_pass`` ends the decomposed job with a soft reset after the
  write address divergence, so the job's restore from its checkpoint is not
  run to its end in that case.
- Several bound assertions written with the table write queues, the scrub,
  the drain queue, the release gate compare and the drain multiply discard
  restate the equations they check and cannot catch a design error:
  ``a_write_free``, ``a_write_one``, ``a_queue_first_free``,
  ``a_scrub_first_free``, ``a_scrub_done``, ``a_drain_wait`` and
  ``a_drain_free`` in ``cpn_tbuf_sva``, ``a_req_match`` in ``cpn_ls_sva``,
  and ``discard_empty`` and ``new_burst_staged`` in ``cpn_wr_mul_sva``. The
  checks of these units that carry weight are ``a_scrub_bound``,
  ``a_move_no_queue``, ``a_xc_alone`` and ``a_table_word``.
- The shadow's issue paths are reset by a register output (``issue_rst_n`` in
  ``cpn_ls_addr``), as the shadow itself is (``shadow_rst_n``). Both need
  recovery and removal timing and a test-mode override.
- ``cpn_tbuf`` accepts a table queue depth of 1 by its parameter comment, but
  only depths of 2 and more index the queue correctly. The engine builds 2.
- The correction backlog of ``cpn_chk`` saturates at 255, and a write burst
  buffer word is counted again each time its burst is reissued.
- A tbuf drain read may take a forwarded table word from the write queue. No
  pass has table beats queued while a transpose tile drains
  (``a_move_no_queue``), so this is not reached.
- ``cpn_ls_wr`` repeats the slot table, port choice and send register logic
  of ``cpn_wr`` and ``cpn_wr_send`` as a copy of its own instead of a second
  instance of the same modules, and the ``port_request`` function stands in
  both ``cpn_ntt`` and ``cpn_ls_addr``. A fix to one copy must be made in the
  other by hand.
- The lockstep proof at T = 4 builds ``cpn_seq_tile``, which selects count
  bits above a 2^6 tile, and ``cpn_ls`` declares the agen wires at 16-lane
  widths. Both sit inside the proof's cut and are lowered to warnings there.
