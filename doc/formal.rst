Formal proofs
=============

We prove the properties that random simulation is most likely to miss: bank
conflicts in the coefficient, twiddle and transpose accesses, the commit
gating and window order of ``cpn_rb``, and the detection latency of the
lockstep compare in ``cpn_ls``. Each group has one SymbiYosys job in
``formal/`` (``bank_access``, ``commit_gate``, ``lockstep``) with one harness
file beside it. Yosys reads the RTL and the harness through its built-in
SystemVerilog frontend, so every proven property is a clocked
``assert property`` of one expression. The harness keeps whatever history an
implication would need in its own registers.

Expected values never come from the design. The bank of a word, the word held
by a bank address, the lane positions of a double-cycle and the transposed
index are written in the harnesses from their definitions: the XOR bank rule,
the span move of the double-cycle and Equation 2 of the RENTT paper (Section
4.2). The tile window of ``cpn_rb`` is followed by a model of its own, and
divergence in ``cpn_ls`` is judged against the harness's own two-cycle
history of the primary outputs.

Every property also runs as a concurrent assertion in the simulator. The
testbenches in ``formal/formal_tb.sv`` (``tb_bank_access``, ``tb_lockstep``,
``tb_commit_gate``) drive the same harnesses with legal random stimulus. There
the one-expression assertions run as they are, and the properties that are
naturally implications are also written with ``|->``, ``|=>`` and
``##[m:n]``. Each testbench has a cycle watchdog and fails unless every kind
of event it exists for (twiddle read, transpose tile, forced divergence and
its detection, commit, replay, job failure) happened at least once.

Properties
----------

Coefficient buffer (``formal_cbuf_map``, ``formal_cbuf_burst``):

* For every legal request (window of log2(2T) word bits at any shift, span
  bit at any position, base with the window clear) each bank serves exactly
  one word of the request, and it is the word that the XOR rule places in
  that bank at that address. The 2T words of a double-cycle therefore sit in
  2T distinct banks.
* The read path (XOR network and lane permutation, as in ``cpn_cbuf_rd``)
  gives every lane element the position it expects, and ``cpn_cbuf_lane_pos``
  tags it with the same position and word index.
* The write path (bank permutation and XOR network, as in ``cpn_cbuf_wb``)
  puts both positions of every bank at the word that bank holds.
* A stream write of T aligned words (``cpn_cbuf_sw``, SECDED encoders
  included) enables exactly the banks of the words in the write mask, each at
  the address that holds its word, with that word's data.

For twiddle reads (``formal_twiddle``) we prove that in every cycle with
``tr_valid`` any two lanes of ``cpn_agen`` ask for the same twiddle entry or
for entries in different tbuf banks (entry e in bank e mod T). Commands, holds, flushes and
write-backs are free, with the stage inside the row.

For the transpose (``formal_xpose``) we prove that in every move of
``cpn_agen_xpose`` the T reads use distinct banks, the T writes use distinct banks, and every write goes to
the transposed position of its read. With ``TRACK`` set, a symbolic source
location and a symbolic destination location are each touched exactly once
per tile, the tile takes exactly 2^(k-t) moves whatever ``ready`` does, and
the scheduler is idle after the last one.

The transpose read of a staged half (``formal_xpose_read``) feeds the
scheduler's moves through the pairing and bank slices of the cbuf transpose
read (``cpn_cbuf_xr_pair``, ``cpn_cbuf_xr_bank``). Its reorder buffer is two
moves deep: the moves of a pair are read in two phases, lanes below T / 2 of
both moves first. We prove that:

* every request of a phase is served by the bank that the XOR rule gives for
  its word, at the address of that word, so requests that meet in a bank ask
  for the same word;
* phases alternate, and a symbolic staged position is read exactly once per
  tile.

Whether a half is free is a free input in every cycle.

Commit gating (``formal_commit_gate``):

* A commit goes to the oldest tile of the window, only after a result with
  the pass bit and no flag other than a corrected ECC error, and never after
  the job failed.
* A passed oldest tile commits within two cycles.
* Every result that fails a taken tile gets one decision (replay or job
  failure) in the next cycle. A replay goes only to such a tile, and a tile is
  replayed fewer than ``retry_limit`` times.
* Replays and drain bursts reissued after a BRESP error together never charge
  a tile more than ``retry_limit`` times unless the job fails.
* The job fails at most once.

The environment issues tiles to free slots, at most four, never in the cycle
of a job start, and changes ``retry_limit`` only with a job start. Write
reissues name an issued tile. Results, flags and software errors are free. The task ``rb_reopen`` also lets the
sequencer issue any window tile again to its own slot once a replay was
decided in the job, which covers the rewind of ``cpn_seq``, except a tile
whose commit is already decided (see below).

For the lockstep (``formal_lockstep``) the proof script cuts the outputs of the
shadow units, so ``shadow_out`` is a free value in every cycle and the proof
holds for any shadow behaviour.

* A divergence in a compared cycle (from the fourth cycle after reset or
  after a clear) raises ``mismatch`` two cycles later unless a clear comes
  between.
* ``mismatch`` stays asserted until a clear, drops in the cycle after a
  clear, is low after reset, and only rises two cycles after a divergence.
* The shadow units receive the primary inputs exactly two cycles late.

Configurations and results
--------------------------

Run times are wall clock on a 2-core machine, one task at a time. PDR times
varied by up to three times between runs of the same task. A proof by
k-induction or by PDR holds for every depth. The depth column gives the
induction length for k-induction. The combinational harnesses carry
registers only because Yosys samples clocked assertions through a flop.

.. list-table::
   :header-rows: 1
   :widths: 18 22 14 10 10 26

   * - Task
     - Configuration
     - Engine
     - Depth
     - Time
     - Result
   * - ``bank_access cbuf_map_t4``
     - T = 4, n = 2^6 (8 banks, 5-bit words)
     - abc pdr
     - full
     - 21 s
     - pass
   * - ``bank_access cbuf_burst_t4``
     - T = 4, n = 2^6
     - smtbmc yices
     - k = 2
     - 8 s
     - pass
   * - ``bank_access cbuf_burst_t16``
     - T = 16, n = 2^14
     - smtbmc yices
     - k = 2
     - 52 s
     - pass
   * - ``bank_access twiddle_t16``
     - T = 16, n = 2^14
     - abc pdr
     - full
     - 17 s
     - pass
   * - ``bank_access xpose_t4``
     - T = 4, n = 2^6 (8 x 8 tile)
     - abc pdr
     - full
     - 3 s
     - pass
   * - ``bank_access xpose_t16``
     - T = 16, n = 2^14, TRACK = 0
     - smtbmc yices
     - k = 2
     - 2 s
     - pass
   * - ``bank_access xread_t4``
     - T = 4, n = 2^6 (8 x 8 tile), reorder depth two moves
     - abc pdr
     - full
     - 10 s
     - pass
   * - ``lockstep ls_selftest``
     - self-test build, 8 inputs, 9 outputs
     - smtbmc yices
     - k = 10
     - 1 s
     - pass
   * - ``lockstep ls_t16``
     - shadow build, T = 16, n = 2^14, 2,088 inputs, 1,807 outputs
     - smtbmc yices
     - k = 6
     - 82 s
     - pass
   * - ``commit_gate rb``
     - 4 slots, retry limit 0 to 15
     - abc pdr
     - full
     - 62 s
     - pass
   * - ``commit_gate rb_reopen``
     - as above, with tiles issued again
     - abc pdr
     - full
     - 138 s
     - pass

The testbenches ran with seed 1 (and ``tb_bank_access`` and ``tb_lockstep``
also with seed 2):

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Testbench
     - Activity
     - Result
   * - ``tb_bank_access``
     - 13,824 cycles with every legal full-size map request, 868 twiddle
       reads, 518 transpose tiles at T = 4 and 12 at T = 16, and 532 tile
       reads through the transpose read slices (seed 1)
     - pass
   * - ``tb_lockstep``
     - 20,000 cycles with 317 forced divergences and 181 mismatches raised.
       The other divergences fell in a settle window, a clear or a reset, or
       forced a bit to the value it had.
     - pass
   * - ``tb_commit_gate``
     - 40,000 cycles with 1,337 commits, 421 replays and 64 job failures
     - Fails on the bound checker ``cpn_rb_sva`` (``a_decision_made``),
       whose window model marks the job failed a cycle after ``fail_valid``.
       The harness assertions pass.

Some units can't be built at T = 4 and n = 2^6, so their proofs run at the
smallest size the RTL supports:

* ``cpn_agen`` fixes 16 lanes and a 2^14 tile in its stage table (the shift
  and span bit of each stage), the 5-bit butterfly index and the lane number
  ``l[3:0]``. The twiddle proof is therefore at T = 16. Taking the window
  width log2(2T) and the stage table from ``LANES`` and ``LOG_TILE`` would
  allow T = 4.
* ``cpn_seq`` selects chunk bits ``count[LOG_TILE:11]``, so the shadow build
  of ``cpn_ls`` elaborates only from a 2^11 tile up. The compare logic does
  not depend on T or n, only on the output width, so the proof runs on the
  shipped widths and on the self-test build.
* ``cpn_cbuf`` and ``cpn_tbuf`` as a whole use 256-bit SECDED codes with a
  14-bit position tag. Their bank slices are parameterized and are proven at
  both sizes, except the full-size coefficient map (next section).

What is not proven
------------------

* The full-size coefficient map (T = 16, 13-bit words) ran past ten minutes
  with both k-induction and PDR. ``tb_bank_access`` applies all 13,824 legal
  requests of that size (2^8 bases, 9 shifts, 6 spans) with the same
  assertions, which is exhaustive for this combinational logic.
* The harness wires the proven slices of ``cpn_cbuf_rd`` and ``cpn_cbuf_wb``
  together as those files do. The pipeline registers between them, the
  SECDED decode and the half arbitration are left to the buffer's own
  testbench.
* The tbuf side of twiddle delivery (a lane reading entry e gets the word
  written for e) is not proven, only that the lanes of one cycle never meet
  in a bank with different entries.
* ``TRACK`` (exactly once per tile, tile length) is proven only at T = 4. At
  T = 16 PDR had not finished after four minutes, so the per-move properties
  are proven alone there.
* The transpose read is proven only at T = 4. At T = 16, k-induction to depth
  2 was left undecided by an unreachable pair state, and PDR had not finished
  after 15 minutes, so there is no task for it. The schedule is fixed, so every T = 16 tile that ``tb_bank_access`` runs
  applies all 512 pairs with the same assertions.
* The proofs cover the scheduler and the bank slices of the transpose read,
  not the SECDED decode and the move assembly in ``cpn_cbuf_xr``, which the
  transpose unit testbench checks.
* With the shadow units cut, the lockstep proof covers the compare, the
  settle window and the input delay line. It does not show that a given fault
  inside the primary reaches the compared outputs.
* The window model of ``cpn_rb`` follows the tile commit protocol, not
  ``cpn_seq``. Result, tag, error record and counter contents are not checked.
  In the cycle before a commit, ``cpn_rb`` takes an issue to the committing
  slot as a new tile (its head has already moved), while the sequencer only
  learns of the commit a cycle later. The environment therefore never issues
  a tile again in that cycle.

Running
-------

``make formal`` runs every task of the three jobs into ``build/formal/`` and
then the three testbenches. Any task that fails, errors or is left undecided,
and any testbench that fails, fails the target.
