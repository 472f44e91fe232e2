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
   * - ``lockstep_cost_batch`` seed 2 (``make regress``)
     - The primary sequencer state (bit 2) is upset while tile 4 of an
       8 x 2^14 forward batch computes, so the primary halts a cycle before
       the shadow, which takes one more stage command (the first stage of
       tile 5). The clear of the resync leaves ``rec_half`` and ``rec_slot``
       of ``cpn_seq_stage`` as they were, and they differ between the copies
       until the next stage command is taken. They drive the stream hold and
       the flush of ``cpn_agen``, which are compared, so every restore is
       followed by another mismatch and the job ends RETRY_LIMIT after four
       LOCKSTEP records. A fix that zeroes them, and the read and write
       command fields, a cycle after the clear passed this seed (9,493 cycles
       added) with ``cpn_seq`` still meeting 533 MHz, but it came after the
       final CI run of this tree and is not in it.
   * - ``lockstep_cost_pass`` seed 1 (``make regress``)
     - The lockstep hook flips bit 8 of the primary outputs as compared, in
       S1 of a 2^15 forward job. That bit is bit 3 of the length of the AR
       that port 0 offers, and the gate lets that AR out in the next cycle,
       because its own compare two cycles before agreed. The lockstep cannot
       tell this from an upset of the real AR register after its compare, so
       it restarts the job from its descriptor, as both the old and the new
       restart rule do. The restart runs T0 again and adds 21,798 cycles
       against the limit of 14,836. The run that passed on the branch of the
       kept row tile flipped another bit (bit 670), because the hook's draws
       moved when a process was added to the testbench. A restart that
       resumes at a checkpoint before the request's pass, instead of at T0,
       would be needed to meet the limit.
   * - ``decomp_smoke`` seed 2
     - The transpose passes do not write whole 4 KB tile rows yet (see
       "Features not built"). With every base on a 4 KB page and
       ``+WRITE_ROWS=1``, which asks the burst shape check for tile-row
       writes, every tile row is read in one burst of 64 beats, but T0, S2
       and T3 write 3,072 bursts of 16 beats. The data is exact.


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
     - 68,419 cycles
     - The lanes wait 3,689 cycles for fill chunks and 1,161 for twiddle
       entries, the last tile drains for 4,171, the read slot is held
       for a fill or drain for 1,512 and the read-after-write guard holds
       reads for 256. Registering the completion record take, which keeps
       the record request off the write engine's outputs, added one cycle
       (68,418 before). The tree before the compute reads were decided a cycle
       early took 68,372 cycles (fill chunks 3,619, twiddle entries 1,179,
       last drain 4,192, read slot 1,500), so those 46 cycles come from a
       hold acting one read slot later and from stage commands taken on odd
       cycles. tbuf no longer holds the table back,
       because its write queues take the beats nearly at full rate beside
       the twiddle reads, so the twiddle waits left come from the table's
       reads, which share the ports with the first tile's fill. The 16
       reads of 1 KB that a port keeps open for fills are held well past
       their 16 beats, because the memory interleaves the beats of every
       open read. Each AR waits three cycles at the release gate. The figure
       was 72,463 cycles before the tbuf write queues.
   * - One lockstep mismatch in a row pass, latency 200, 10 % backpressure,
       measured with the lockstep hook of ``fault_lockstep`` (no test in the
       lists measures it yet)
     - 14,836 cycles
     - 8 x 2^14 batch with the flip at 30 %, 50 % and 75 % of the clean
       job: 15,160, 12,995 and 17,210. 2^15 late in a drain of S1: 14,497,
       of S3: 14,926. Measured before the restore kept the twiddle table and
       a computed tile, and not measured again.
     - A mismatch late in a drain still replays the draining tile from its
       fill (see "Features not built"), so it loses the whole life of that
       tile. Every run ended OK and exact with one LOCKSTEP record.
   * - One lockstep mismatch in a port request that the gate let out,
       ``make regress`` (``lockstep_escaped_write``, a forward 2 x 2^14 job)
     - 14,836 cycles
     - 35,085 cycles for the job, whose mismatch came 14,945 cycles after
       it was started
     - The mismatch restarts the job from its descriptor, so everything
       done before it is done again. With the checkpoint restore the same
       job took 29,677 cycles but ended OK with 32 wrong elements. A
       mismatch in a request that the gate held is restored and meets the
       limit (``lockstep_held_request``: 13,270 and 12,765 cycles added
       four fifths into the same job).
   * - Timing at 533 MHz, ``make synth-unit-<unit>``
     - no failing path
     - see the README
     - Missed by ``cpn_pe_lane`` (-240 ps at the unit
       run's effort, ``make synth-lane`` meets). ``cpn_wr`` now meets with
       20 ps by the layout estimate and misses by 226 ps before repair, with
       56 failing endpoints, nearly all from ``log_cols_q`` into
       ``s2_offset`` in ``cpn_wr_addr``, and 87 ps from ``u_send.aw_valid``
       (fanout 37) into the W queue counts. It missed by 39 ps by the layout estimate (-116 ps
       before repair) on the path from the input ``cw_req_valid`` straight
       to the output ``ls_record_take``, which is now registered: a
       completion record is captured as it is taken and acted on a cycle
       later. ``cpn_agen`` now meets
       with 7 ps by the layout estimate and 25 ps before repair, where it
       missed by 59 ps from the ``hold`` and ``flush`` inputs to the cbuf
       read and transpose move outputs. It decides each compute read in the
       cycle before the read slot and sends it from registers, together with
       ``done``, and the transpose scheduler stops on the flush of the cycle
       before. A hold or flush therefore acts on the read slot that follows
       the cycle it is seen in, a stage command offered during a flush is
       taken and dropped, a command taken on an odd cycle while the
       generator is idle starts two cycles later than before, and
       ``xm_done`` comes a cycle after the last tbuf write, so a move now
       takes 1,035 cycles from ``xm_start`` to ``xm_done``. The tightest ``cpn_agen`` path is now the live mask of
       the next read. ``cpn_rd`` now meets with 53 ps by the layout
       estimate (-29 ps before) and misses by 410 ps before repair (-347 ps
       before), from the R IDs through the beat placement into the row
       queue counts. Its block generator takes the pass configuration and
       the tile row and column into registers with each command, the head of
       the drain factor order is registered, and the lockstep valids of the
       chunk command and the descriptor fetch are formed outside the unit,
       none of which changes a cycle. ``cpn_ls`` with both changes meets with
       15 ps by the layout estimate and misses by 209 ps before repair, in
       its copy of the sequencer. ``cpn_rb`` misses by 52 ps by the layout
       estimate and before repair (53 ps on the tree before the kept row
       tile), from the ``stage_clean``
       input to the ``ckpt_keep`` output, which the unit constraints give half
       a period each. ``cpn_tbuf`` meets with
       7 ps by the layout estimate and misses by 49 ps before repair (it met
       with 0.4 ps before the count of corrected words), from the queue
       forward of a bank into a decoder. ``cpn_chk`` meets with 4 ps by the layout
       estimate and misses by 13 ps before repair, where it missed by 256 ps.
       Its two changes of this round gave 33 ps and 24 ps each on its own
       tree, so its margin is now thin. These two units were synthesized
       again on the merged tree, and the other figures here come from the
       tree of the change that last touched each unit.
       ``cpn_cbuf`` (91 ps to spare, 2 ps by the layout estimate, from a
       transpose read position into a decoder) now meets, where it missed by
       277 ps. ``cpn_reg`` meets with 5 ps by the
       layout estimate and misses by 26 ps before repair, from the error
       record input to the error FIFO. The tree before the held sequencer
       end gave 19 ps by the layout estimate in the same run. In cbuf the transpose move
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
       second edge. ``cpn_seq`` now meets with 23 ps by the layout estimate
       (it missed by 182 ps, and met with 30 ps before the kept row tile) and
       misses by 122 ps before repair, from the input ``chk_corr_inc`` to
       the corrected count. Its tightest path by the layout estimate runs
       from ``replay_tile`` through the kept stage of a rewind to
       ``ag_flush``. ``cpn_ls``, which holds a copy of it, meets with 10 ps
       and misses by 219 ps before repair, from the row length of the tile
       walk to the fill chunks of the stage walk. Its lane arbiter registers the
       issue of the next cycle, with ``cpn_agen`` offering its compute a
       cycle ahead, and its job handshake, stream hold and end record come
       from registers. In ``cpn_chk`` no add runs
       over more than 16 bits in a cycle: the reduction takes its operands
       from registers set with the step and adds 16-bit chunks, the trees and
       the tile sums add limb halves and take their carries a cycle later, and
       the transpose checksums resolve residues in halves. The verdicts come
       in the same cycles as before.
   * - Line and branch coverage, ``make coverage``
     - 90 % of lines and branches, in CI
     - 95.2 % of lines and 91.7 % of branches, outside CI, on a tree two rounds
       of RTL changes old
     - The build now fits in under 1.3 GB a process, but ``make coverage``
       takes about 14 minutes on two cores, which the CI budget does not
       leave, so it runs outside ``make ci``. It was not run again after the last
       two rounds of RTL changes. Under Verilator ``fault_pe`` seed 2 cannot solve a
       descriptor constraint, ``decomp_cbuf_double`` and
       ``xpose_cbuf_double_restage`` seed 1 read no flipped staged word, and
       ``ecc_axi_store`` seed 1 crashes the model, although all four pass in
       the simulator.
   * - CI time on two cores, ``make ci``
     - 75 minutes, with a third of it in hand (50 minutes)
     - Missed: the step shares, with their margins, add up to about 56
       minutes. About 50 minutes are expected on two cores for this tree,
       but only as an estimate. No complete two-core run of the tree as
       landed was made (one was stopped when other work on the machine held
       its simulations back), and the eight-core run took 25 minutes.
     - ``make test`` is most of it (about 2,100 s on two cores), bound by
       the simulation of decomposed jobs and fault runs. Each run compiles
       the testbench again, because the simulator keeps no compiled image
       for a run from a random start state. The shares can come down to
       50 minutes once a complete two-core run confirms the estimate.
       The figures are in "Continuous integration" of the verification
       notes.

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
    fault there is left to the SECDED tags and the tile sums. An upset of
    the row beat count in the landing rows themselves is not seen at all,
    and a count above 16 holds its landing slot for good, so the resync that
    follows never finds the read engine idle. The port issuer takes a count
    outside 1 to 16 from the block generator as 16 for that reason, which
    covers the upsets that the compare flags.
  - The write copy takes from the primary the times at which bursts and
    reissues take a buffer, the buffer at the send pointer is ready and a
    completion record is taken, together with AW ready, the B responses and
    the preferred port. A fault that only changes when a burst goes is not
    seen by the lockstep. Every W beat is checked at the pins against the
    burst that its AW ID names instead, so a non-multiply burst sent before
    it is gathered flags its tile (``wbeat_check`` +CASE=1). A drain
    multiply burst sent early leaves the factors of its store untaken, and
    the bursts after it may then be multiplied by the wrong factors. No test
    covers that case.
  - The issue path copies are reset at the clear of a resync only when the
    primary's issue paths are idle then. A clear that finds them busy (none
    is known) leaves an upset of the copies' slot or queue state in place,
    and every later job would mismatch until the next clear. Only one such
    upset is tested (``fault_lockstep`` seed 3, the send-ready input of the
    write copy). Without the reset its first job ends RETRY_LIMIT. The
    write engine's own slot table is reset at the same clear when no write
    burst is outstanding by its count of AW and B handshakes, and its idle
    no longer waits for every slot to read free
    (``lockstep_slot_free_wr``). A busy slot marked free is not tested, and
    the count itself has no check.
  - The descriptor fetch and completion record addresses come from
    ``cpn_reg``, which has no shadow, and both copies take them as inputs.
  - The compare is registered, so an upset of an AR or AW register, or of
    the port wires, after the request was compared leaves with the request.
    That window is the three cycles before the request is let out and any
    cycles it then waits for ready. The compare flags the upset two cycles
    later, and because the first difference lies in a request that the gate
    let out in that window, the job is restarted from its descriptor, which
    writes every pass again (``lockstep_escaped_write``). A difference in a
    request that the gate held throughout is restored from the checkpoint
    (``lockstep_held_request``). The restart cannot tell which copy was
    upset, so a shadow upset of a request already let out, whose primary
    copy was right, also restarts the job, and such a mismatch late in a
    long job costs the whole run so far, well over the one-error limit. An
    upset of
    an AR or AW that waits for ready also changes it while it is offered,
    which breaks the AXI rule that a request is stable until taken.
  - A held write whose ID was upset is answered OKAY at the gate with that
    ID. No test upsets an ID.
- A lockstep restore keeps a draining row tile (on-chip, S1 and S3) only
  while its half is intact, that is until the next tile of the same half
  sends its first fill command. In an 8 x 2^14 batch at latency 200 that
  command goes out 1,400 to 1,800 cycles after the tile's first drain write,
  because the fill waits only for the drain chunks it overwrites. A later
  mismatch replays the tile from its fill, which costs its whole fill,
  compute and drain again (see "Missed targets"). Keeping it then would need
  the answered chunks' drain sums kept and only the unanswered bursts
  written again, or the next fill held until the commit, which would slow
  every batch.
- A row tile kept through a restore keeps every flag of its slot except
  LOCKSTEP, also the drain-side flags of the cleared run (a BRESP error or a
  burst buffer ECC error, for example), so such a tile is drained and then
  replayed from its fill. No test flags a tile before a restore.
- The twiddle table is kept through a resync clear when it was valid, and
  the restored on-chip job uses it without a load. The choice is made by
  each sequencer copy from its own validity, so an upset of that bit in one
  copy only shows as a mismatch of the table reads after the restore, and
  the job then ends RETRY_LIMIT once its resyncs are spent.
- Transpose passes read their elements and factors, the T3 drain factors
  included, in 4 KB tile rows, but every pass still writes in 1 KB bursts.
  A 4 KB write needs the write engine's buffers, its drain multiply's factor
  staging and stores, its gather, slot table, send path and their lockstep
  copy to hold 64 beats a burst instead of 16, with the buffers and the
  factor staging in RAM macros.
- ``make synth`` of the whole engine in one run did not fit this machine, so
  it runs unit by unit. ``make pnr``, the equivalence check of a routed
  netlist and the gate-level test from X were not run.
- ``decomp_sizes`` (2^17 and 2^18) runs outside CI. It was run once, two rounds of
  changes ago: both jobs ended OK and exact, in 262,180 and 495,529 cycles.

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
- The synthesis summary of ``cpn_wr`` still lists three register variables
  over 4,096 bits. They are pipeline registers of the 16-lane datapath, not
  stores: the gathered cbuf row ``u_gather.row_data`` (8,192 flops) and the
  coded halves ``u_buf.upper_q`` and ``u_buf.pe_data_q`` (4,608 each) on their
  way into the burst buffers. The W output queues hold coded beats and are
  one array a port (2,304 flops each).
- A double-bit word in a write burst buffer still goes out to memory. Its
  tile is flagged and drained again on replay, so memory holds the wrong
  word until then. The same holds for a W beat that fails its check at the
  pins.
- The inverse coset factors of the T3 drain carry no position. An upset of
  a read pointer of the factor staging or of the factor stores in
  ``cpn_wr_mul`` multiplies coefficient i by factor i + 1, every multiply is
  right for its operands, and the job ends OK with wrong data. No test
  covers it.
- The W beat check at the pins sees a beat from the wrong buffer or beat
  position, but the W stream registers that choose the beats (the buffer,
  beat and end of the stream, the W queue entries and the ``WLAST`` bits)
  also decide how many beats a burst sends and which buffer is freed at its
  end. An upset there flags the tile but can send a burst of the wrong
  length, which breaks AXI, or free the wrong buffer, which stops the write
  engine. Only a one-cycle upset of the buffer select of a beat read is
  tested (``wbeat_check`` +CASE=0). The pin side's own W queue pointer and
  beat count are not checked either. An upset there fails the check of
  every later beat of its port until the port has no burst left on its W
  path, where the pin side is realigned with the W queue. The tiles flagged
  until then are replayed. No test upsets them.
- During a resync, a held read that the lockstep did not agree with is
  answered at the gate with zero data, and a held write is dropped and
  answered OKAY. A descriptor fetch outstanding while a mismatch stands, and
  a completion record write outstanding during a resync, are made again
  afterwards. The same holds while a job over its ``RETRY_LIMIT`` of
  restores is failed, when the gate drops held writes without a resync, and
  the end of that job is then held in the register block until the record
  before it has been written again. A record write met by a mismatch with
  no job open is dropped and made again too, because the clear that
  follows would leave the shadow without the request
  (``lockstep_record_held_limit``). Seeds 3 and 4 aim at the release gate
  window by the cycles of a clean run of the same jobs, so they may miss it
  after a timing change.
- A LOCKSTEP error record counts restores in ``RETRY``, so the first has 1,
  while the first record of a replayed tile has 0. Its ``PASS`` and ``TILE``
  name the tile the job resumes at. The tests check the tag, kind, pass,
  index and ``FINAL`` of a LOCKSTEP record and print its tile and retry.
  Where a mismatch meets the fetch of the next descriptor, the specification
  does not say which job's record it is, so ``lockstep_fetch_gate`` takes
  either, with the other job clean.
- The burst shape check tells passes apart by area only. Reads of the
  twiddle table and of forward coset factors, for which the specification
  gives no shape, are checked only for page crossing.
- The 4 KB drain factor reads made T3 of an inverse coset job slower: 29,824
  instead of 28,420 cycles at the ports at 2^15 (``decomp_inverse_coset``
  seed 1) and 54,024 instead of 52,886 at 2^16
  (``xpose_t3_inverse_coset_order`` seed 1). The drain multiply takes the
  factor rows in order, and we think the cause is that the memory model
  interleaves the beats of every open read, so the last 1 KB row of a 4 KB
  read lands long after its first. On the present tree T3 takes 29,955
  and 55,477 cycles at the ports. Writing the factors into the store as they
  arrive, which lets the factors of up to four bursts be taken ahead of the
  multiply, saved 123 and 593 cycles of that pass, and 504 in
  ``xpose_t3_inverse_coset_order`` seed 2 (29,137 cycles). It cost 454 in
  the 2^16 inverse coset job of ``decomp_random`` seed 1 (58,677 instead of
  58,223 cycles), which was not looked into. A burst that waits for its
  factors now asks for the lanes four cycles after its last factor beat is
  taken instead of one, factor beats are taken only for a burst that holds a
  buffer, and a staged half waits for a cycle without a store read.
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
- Two restores in one batch, restores in T0 and T3 and the restore of a
  transpose tile whose staged word was flagged a few cycles before run only
  in ``make regress`` (``lockstep_restore_twice``,
  ``lockstep_restore_xpose``, ``lockstep_xpose_flagged``). No test restores
  a decomposed job twice. ``lockstep_xpose_flagged`` checks the outcome, not
  that the flagged tile is staged again, although both of its runs read the
  tile's 512 KB again. The tests take the resume tile from the writes
  answered OKAY at the ports when the LOCKSTEP record is pushed, which is a
  few cycles after the mismatch and before the owed bursts are finished, so
  a tile whose last B arrives in between would be named wrongly by the
  test.
- The clear of a restore zeroes the stage command of ``cpn_seq_stage`` but
  keeps the slot and half of the last command that ``cpn_agen`` took,
  because clearing them cost the rewind flush decode of ``cpn_seq`` its
  23 ps. ``cpn_agen`` takes and drops a command offered during a flush, so
  after an upset of the primary the copies can hold different slots there.
  A rewind before the first stage command of the restored job (a kept row
  tile whose drain fails, for example) would then flush in one copy only and
  cost a second restore. No test reaches this.
- The lockstep compare sees the fields of every sequencer command and
  window event also while its valid is low, and a clear does not zero all
  of them. A field that only the diverged copy loaded before a restore
  gives a mismatch after every restore, as the stage command did in
  ``lockstep_mid_drain``. Only the stage command is zeroed by the clear.
- Every AR and AW waits three cycles at the release gate, and four when
  requests come back to back.
- A fill read error or an uncorrectable cbuf word replays an NTT tile at
  once, and so does an uncorrectable cbuf word that the move of a transpose
  tile reads, which stages the tile again. Other flags, the other errors of
  transpose tiles and errors that arrive while a replay waits for its
  reissue act at the verdict after the drain. A cbuf ECC error
  replays the oldest tile of its half without a verdict, so it can rewind a
  draining older tile together with the computing one.
- The job handshake of ``cpn_seq`` is a register, so a descriptor offered in
  the first cycle of a halt (a soft reset or a resync) is still taken. It is
  stopped before its first command. No test aims at that cycle.
- The lane arbiter grants a multiply a cycle after it sees the request, so
  it relies on ``cpn_rd`` and ``cpn_wr`` holding a request until it is
  granted. ``cpn_rd_sva`` asserts this of the fill multiply. Of the drain
  multiply only the result is checked, by ``grant_on_request`` and
  ``multiply_tag`` of ``cpn_seq_sva`` in simulation, and no proof covers
  either.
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
- The residue check coverage of 99 % is met on the full list of the 64-bit
  lane: ``make fault-grade JOBS=2 FAULT_STOP=2580`` graded all 289,468
  stem stuck-at faults (222,964 classes, 115,938 of them simulated, 2,048
  patterns, both primes) in 43 minutes and flagged all 128,145 that change
  an output, with no miss. 17 of them still leave some later wrong results
  unflagged (slips), which are not listed by net. Fanout-branch faults, the
  256-bit lane and the netlist of the ASAP7 synthesis were not graded.
- Residue checks mod 2^64 - 1 miss errors that are multiples of 2^64 - 1. A
  fault in the operand select of ``cpn_pe`` changes an operand and its
  residue alike, so only the tile checks can catch it. The sum identities
  only catch an intermediate error in the first block of a row.
- ``cpn_tbuf`` misses 533 MHz by 49 ps before repair. Its longest paths run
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
- A two-bit error in a transposed tbuf word goes out as zero and also fails
  the transpose checksum of its tile, so the record shows XPOSE_CHECK beside
  ECC_UNCORR (flags 0x0022 in ``fault_cost_transpose`` seed 2,
  ``xpose_replay_overrun`` and ``decomp_faults`` seed 4), with one retry.
- The corrected words of a cbuf read are counted by 256-bit element,
  each under its own code, so a cbuf bank word whose two elements both hold a
  single-bit error counts twice. The fault tests upset one bit a bank word
  and do not reach that case.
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
- The transpose read of cbuf expects the tile parity of the last fill or
  staging write of its half, because the move command carries no tile
  number. A stale staged word is flagged once any write of the moved tile
  has reached the half, but a tile none of whose staging writes arrive is
  read against the parity of the tile before it and is left to the
  transpose checksum.
- The cbuf tile parity tells a tile only from the tiles next to it in the
  same half of one pass. The first tile of a half in a pass or job can carry
  the parity of the last tile of that half before it (tile 0 after a pass or
  batch of one or two tiles, for example), so a stale word left from there
  at the same position and step is caught by the tile sums, not by its code.
- A tbuf scrub is checked only to within eight idle cycles
  (``a_scrub_bound``), not to its first free bank cycle, and
  ``a_beat_ready`` takes the scrub writes from inside ``cpn_tbuf``
  (``scrub_here``).
- No test of the CI list sends a tbuf drain read while a twiddle read or a
  transpose write holds the banks, so the wait of the drain queue is not
  exercised there. A drain read sent beside either, or held a cycle longer
  for either when it was offered at the port, went unnoticed by
  ``decomp_random``.
- No test of the CI list stages drain factors or issues a multiply burst
  while ``cpn_wr_mul`` discards writes: a staging count kept across a
  discard, or stale factors issued during one, went unnoticed by
  ``fault_lockstep`` and ``fault_soak``.
- The lockstep hook picks its bit from the simulator's random stream, so
  the fault that a seed of ``lockstep_cost_pass`` and the other hook tests
  injects changes when a process is added to the testbench. A figure from
  one tree and the same seed on another may come from different faults.
- The shadow's issue paths are reset by a register output (``issue_rst_n`` in
  ``cpn_ls_addr``), as the shadow itself is (``shadow_rst_n``). Both need
  recovery and removal timing and a test-mode override.
- With a table queue depth of 1 (``TQ_DEPTH``), ``cpn_tbuf`` takes a table
  beat only every other cycle. ``tb_cbuf`` expects a beat every cycle and
  fails at that depth. The engine builds 2 and no list builds 1. With the
  default set to 1, ``smoke``, ``table_single_many`` and ``tb_xpose`` passed.
- The correction backlog of ``cpn_chk`` moves blocks of 256 to a 16-bit
  spill count, so it drops events only after about 2^24 in excess of one a
  cycle. A write burst buffer word is counted again each time its burst is
  reissued.
- The transpose checksum pipes of ``cpn_chk`` do not drop the beats that they
  hold when a slot opens again, unlike the tile sum trees. A staging or
  drain beat of an old attempt tapped with a replay's open or in the four
  cycles before it is added to the new attempt's sum, which would fail a
  clean tile once more. No test aims at that timing.
- The fill tap of ``cpn_chk`` takes the row mask from a register, so the row
  length of a pass must be stable in the cycle before each fill beat.
  ``a_fill_row_mask`` of ``cpn_chk_sva`` checks this in simulation only.
- Synthesis slacks of ``cpn_chk`` move by tens of picoseconds between runs
  of nearly the same RTL. The end-around add of a beat's transpose checksum
  went from +45 ps to -48 ps when only the first tree registers were split
  into two arrays (it now has a faster adder), so the margin of 49 ps may not
  hold after further changes.
- A tbuf drain read may take a forwarded table word from the write queue. No
  pass has table beats queued while a transpose tile drains
  (``a_move_no_queue``), so this is not reached.
- The parallel prefix of group carries is written twice, in ``cpn_chk_eac``
  and ``cpn_chk_reduce``, instead of once in a module of its own.
- ``cpn_ls_wr`` repeats the slot table, port choice and send register logic
  of ``cpn_wr`` and ``cpn_wr_send`` as a copy of its own instead of a second
  instance of the same modules, and the ``port_request`` function stands in
  both ``cpn_ntt`` and ``cpn_ls_addr``. A fix to one copy must be made in the
  other by hand.
- The lockstep proof at T = 4 builds ``cpn_seq_tile``, which selects count
  bits above a 2^6 tile, and ``cpn_ls`` declares the agen wires at 16-lane
  widths. Both sit inside the proof's cut and are lowered to warnings there.
