Capuchin-NTT interface specification
====================================

Capuchin-NTT computes number theoretic transforms of 2^5 to 2^28 points over a
prime field chosen at run time, with a modulus below 2^256. Software describes
each transform in a 128-byte descriptor in a ring in memory, and the engine
answers each descriptor with a 64-byte completion record in a second ring. The
engine reads and writes memory through two AXI4 managers and is configured
through an AXI4-Lite subordinate. This page gives everything that can be seen
at those ports. The numbers here are the ones verification uses, and each is
given once.

We write ``N = 2^L`` for the transform size, ``p`` for the modulus and ``k``
for the bit length of ``p``. Memory addresses are byte addresses, and all
multi-byte values in memory and registers are little-endian.

Ports
-----

The engine has one clock and one reset. Every port is synchronous to ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Use
   * - ``clk``
     - in
     - 1
     - Engine clock, 533 MHz in the reference flow
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low, released synchronously by the integrator
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``, ``s_axil_r*``
     - 
     - 
     - AXI4-Lite subordinate: 12-bit ``awaddr``/``araddr``, 3-bit ``awprot``/``arprot`` (ignored), 32-bit ``wdata``/``rdata``, 4-bit ``wstrb``, 2-bit ``bresp``/``rresp``
   * - ``m0_*``, ``m1_*``
     - 
     - 
     - Two AXI4 managers, each with ``aw``, ``w``, ``b``, ``ar`` and ``r`` channels
   * - ``mX_awid``, ``mX_arid``, ``mX_bid``, ``mX_rid``
     - 
     - 4
     - Transaction ID
   * - ``mX_awaddr``, ``mX_araddr``
     - out
     - 48
     - Burst start address, always a multiple of 64
   * - ``mX_awlen``, ``mX_arlen``
     - out
     - 8
     - Beats minus one, at most 63 (4 KB)
   * - ``mX_awsize``, ``mX_arsize``
     - out
     - 3
     - Always 6 (64 bytes a beat)
   * - ``mX_awburst``, ``mX_arburst``
     - out
     - 2
     - Always INCR
   * - ``mX_wdata``, ``mX_rdata``
     - 
     - 512
     - Beat data
   * - ``mX_wstrb``
     - out
     - 64
     - Always all ones
   * - ``mX_wlast``, ``mX_rlast``
     - 
     - 1
     - Last beat of a burst
   * - ``mX_bresp``, ``mX_rresp``
     - in
     - 2
     - OKAY, SLVERR or DECERR. EXOKAY is taken as an error, because the engine makes no exclusive access
   * - ``irq_done``
     - out
     - 1
     - Level, ``IRQ_STATUS.DONE & IRQ_ENABLE.DONE``
   * - ``irq_error``
     - out
     - 1
     - Level, ``IRQ_STATUS.ERROR & IRQ_ENABLE.ERROR``

The managers have no lock, cache, protection, QoS, region or user signals. The
fabric should treat their requests as normal, non-secure, non-modifiable data
accesses.

AXI4 manager behaviour
~~~~~~~~~~~~~~~~~~~~~~

- Both managers reach the same memory. The engine may send any burst on either
  port, and nothing is ordered between the two ports.
- Each port has at most 16 read bursts and 16 write bursts outstanding, and
  uses IDs 0 to 15. An ID is not reused on a port and direction until its
  earlier burst has been answered, so responses may come back in any order
  across IDs and read data of different IDs may interleave.
- A burst never crosses a 4 KB boundary. Fills and drains of on-chip jobs use
  1 KB bursts. A descriptor fetch is one burst of two beats, or two one-beat
  bursts where the slot crosses a 4 KB boundary (a ring base that is a
  multiple of 64 but not of 128). A completion record is one beat.
- In the transpose passes T0, S2 and T3 every read of elements or factors
  takes one whole tile row of 128 elements (4 KB) in one burst, or in two
  where the row crosses a 4 KB boundary. The NTT passes S1 and S3 read in
  1 KB bursts.
- Every pass writes in 1 KB bursts of 16 beats, the transpose passes
  included, so a 4 KB tile row of T0, S2 or T3 is written as four bursts.
  A write burst is cut only where it would cross a 4 KB boundary.
- W beats are sent in AW order on each port. The engine may send a W beat
  before its AW has been accepted.
- Every burst is answered exactly once. The engine takes every R beat and
  every B response that belongs to a burst it issued, including after an
  abort, a failed job or a soft reset request.
- An R beat or B response with an ID that has nothing outstanding is a fabric
  error. The engine's behaviour is then undefined.

Clock, reset and soft reset
---------------------------

``rst_n`` resets the whole engine, registers included. It may only be asserted
together with the reset of the connected fabric and memory, because the engine
forgets its outstanding bursts. While ``rst_n`` is low, every ready and valid
output is low, so no port accepts or offers a transfer. The AXI4-Lite readies
rise at the first rising edge of ``clk`` after ``rst_n`` is released, so a
request offered in the first cycle is taken at the second edge and answered
normally.

A soft reset (``CTRL.SOFT_RESET``) clears the engine without disturbing the
fabric. It proceeds as follows:

1. ``STATUS.RESETTING`` is set. The engine fetches no further descriptor and
   makes no new request. A request that it made before the write was taken
   may still be offered at its port until the port takes it. A running job
   stops and writes no completion record.
2. Every burst already requested is finished: owed W beats are sent, and
   every R beat and B response is taken and discarded.
3. When nothing is outstanding, the engine state is cleared in one cycle and
   ``STATUS.RESETTING`` returns to 0.

The clear sets the ring pointers (``DRING_HEAD``, ``DRING_TAIL``, ``CRING_HEAD``,
``CRING_TAIL``) to 0 and the completion phase to 1, clears the counters, the
error record FIFO, ``STATUS.ERR_OVERFLOW``, ``STATUS.FATAL``, ``IRQ_STATUS`` and
the cached twiddle table. It keeps ``CTRL.ENABLE``, ``RETRY_LIMIT``, ``IRQ_ENABLE``, the
ring bases and sizes and the four field contexts. The AXI4-Lite port keeps
answering during a soft reset. Writes to the four ring pointers while
``STATUS.RESETTING`` is 1 are ignored, and every other write takes effect.

Abort (``CTRL.ABORT``) stops the running job in the same way. The engine
makes no new request for it, finishes every burst already requested, writes
the job's completion record with status ABORTED and goes on with the next
descriptor. An abort acts on a job from its handoff to the sequencer,
shortly after its validation, until its last burst has been answered. At any
other time it has no effect, also while a fetched job waits for the job
before it and while a finished job's record waits for ring room.

Registers
---------

Registers are 32 bits wide at 4-byte aligned offsets. Partial writes (``wstrb``
not all ones) write only the enabled bytes. Reads and writes of offsets not
listed here answer OKAY, reads return 0 and writes are ignored. Bits that
are not listed read as 0 and ignore writes. ``awprot`` and
``arprot`` are ignored. The engine accepts one write and one read at a time
and takes AW and W in either order.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x43504E01
     - Block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - Bit 0 ``ENABLE``: fetch descriptors. Bit 1 ``ABORT`` and bit 2 ``SOFT_RESET``: write 1 to request, read as 0
   * - 0x008
     - ``STATUS``
     - RO
     - 0x20
     - Bit 0 ``BUSY`` (from the end of a descriptor's validation until its completion record has been answered, 0 while ``FATAL`` is set), bit 1 ``RESETTING``, bit 2 ``ERR_PENDING`` (FIFO not empty), bit 3 ``ERR_OVERFLOW`` (sticky until soft reset), bit 4 ``CRING_FULL`` (the completion ring is full, whether or not a record waits), bit 5 ``FETCH_STOPPED`` (``ENABLE`` is 0, no descriptor fetch is under way and no job runs), bit 6 ``FATAL`` (the ring state failed its check, sticky until soft reset, see Ring state errors)
   * - 0x00C
     - ``RETRY_LIMIT``
     - RW
     - 3
     - Bits 3:0, replays allowed per tile
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Bit 0 ``DONE``, bit 1 ``ERROR``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Bit 0 ``DONE``, bit 1 ``ERROR``
   * - 0x020
     - ``DRING_BASE_LO``
     - RW
     - 0
     - Descriptor ring base bits 31:6, bits 5:0 read as 0
   * - 0x024
     - ``DRING_BASE_HI``
     - RW
     - 0
     - Descriptor ring base bits 47:32 in bits 15:0
   * - 0x028
     - ``DRING_LOG_SIZE``
     - RW
     - 1
     - Bits 4:0, ring of 2^s descriptors, s from 1 to 16 (other values read back clamped)
   * - 0x02C
     - ``DRING_TAIL``
     - RW
     - 0
     - Bits 15:0, doorbell: index of the next free descriptor slot
   * - 0x030
     - ``DRING_HEAD``
     - RO
     - 0
     - Index of the next descriptor the engine fetches
   * - 0x040
     - ``CRING_BASE_LO``
     - RW
     - 0
     - Completion ring base bits 31:6, bits 5:0 read as 0
   * - 0x044
     - ``CRING_BASE_HI``
     - RW
     - 0
     - Completion ring base bits 47:32 in bits 15:0
   * - 0x048
     - ``CRING_LOG_SIZE``
     - RW
     - 1
     - Bits 4:0, ring of 2^s records, s from 1 to 16 (other values read back clamped)
   * - 0x04C
     - ``CRING_HEAD``
     - RW
     - 0
     - Bits 15:0, index of the next record software will consume
   * - 0x050
     - ``CRING_TAIL``
     - RO
     - 0
     - Index of the next record the engine writes
   * - 0x060
     - ``JOBS_OK``
     - RO
     - 0
     - Jobs ended with status OK (wraps)
   * - 0x064
     - ``JOBS_FAILED``
     - RO
     - 0
     - Jobs ended with any other status (wraps)
   * - 0x068
     - ``ECC_CORRECTED``
     - RO
     - 0
     - Corrected single-bit errors (wraps)
   * - 0x06C
     - ``TILE_RETRIES``
     - RO
     - 0
     - Tile replays and write burst reissues (wraps)
   * - 0x070
     - ``BUSY_CYCLES_LO``
     - RO
     - 0
     - Cycles with ``STATUS.BUSY`` set, bits 31:0
   * - 0x074
     - ``BUSY_CYCLES_HI``
     - RO
     - 0
     - Bits 63:32, as latched by the last read of ``BUSY_CYCLES_LO``
   * - 0x080
     - ``ERR_LEVEL``
     - RO
     - 0
     - Records in the error FIFO, 0 to 16
   * - 0x084 to 0x090
     - ``ERR_W0`` to ``ERR_W3``
     - RO
     - 0
     - Oldest error record, bits 31:0 to 127:96, 0 when the FIFO is empty
   * - 0x094
     - ``ERR_POP``
     - WO
     - 
     - Any write removes the oldest record
   * - 0x100 + 0x80 c
     - ``CTX_P`` of context c
     - RW
     - 0
     - Eight words, p bits 31:0 first
   * - 0x120 + 0x80 c
     - ``CTX_MU``
     - RW
     - 0
     - Nine words, mu bits 31:0 first, bit 256 in bit 0 of the ninth
   * - 0x144 + 0x80 c
     - ``CTX_K``
     - RO
     - 0
     - Bits 8:0, bit length of p, derived by the engine
   * - 0x148 + 0x80 c
     - ``CTX_VALID``
     - RW
     - 0
     - Bit 0, set by software after loading p and mu, cleared by any write to ``CTX_P`` or ``CTX_MU`` that enables at least one byte

``CTX_K`` follows a write of ``CTX_P`` within 8 cycles. Software never needs
to wait for it, because a descriptor that uses the context is validated long
after that.

Field contexts
~~~~~~~~~~~~~~

Four contexts (0 to 3) each hold a modulus. Software loads ``p`` (odd,
``3 <= p < 2^256``) and ``mu = floor(4^k / p)``, which has ``k + 1`` bits, and
then sets ``CTX_VALID``. The engine derives ``k`` and does not check that
``p`` is prime or that ``mu`` is right. Every context word and ``CTX_K`` are
stored with a check bit, which is compared when a descriptor that uses the
context is validated. A failed compare ends that job with CONST_ERROR, and
because the context keeps the upset word, every later job on it ends the same
way until software writes the context again. A job copies its context when its descriptor is validated, and a
later write to the context does not affect that job. Because a write to
``CTX_P`` or ``CTX_MU`` clears ``CTX_VALID``, a job never sees half of a
rewrite: it sees the old values, the new ones, or an invalid context.

Descriptor ring
---------------

The descriptor ring holds 2^s slots of 128 bytes at ``DRING_BASE``. The ring is
empty when ``DRING_HEAD == DRING_TAIL``, so it holds at most 2^s - 1 pending
descriptors. Software writes descriptors into free slots and then writes
``DRING_TAIL``. While ``CTRL.ENABLE`` is 1, the engine fetches the descriptor
at ``DRING_HEAD``, advances ``DRING_HEAD`` and runs it. Jobs run one at a time,
in ring order. The engine does not write the descriptor ring. A tail written
while the engine is busy is taken at its next fetch. Clearing
``CTRL.ENABLE`` stops further fetches, and the running job still runs. A
descriptor read that the engine has not yet issued is withdrawn, and the same
ring slot is read once ``ENABLE`` is set again. A read already issued
completes, and its descriptor runs.

Descriptor format
~~~~~~~~~~~~~~~~~

Bit numbers count from bit 0 of byte 0 of the descriptor.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``DIR``
     - 0 forward, 1 inverse
   * - 1
     - ``COSET``
     - Multiply by the coset table (on the input when forward, on the output when inverse)
   * - 2
     - ``ORDER``
     - 0 natural output, 1 bit-reversed output
   * - 3
     - ``KEEP``
     - The twiddle table has not changed since the previous job, so a cached copy may be used
   * - 5:4
     - ``CTX``
     - Field context
   * - 12:8
     - ``LOG_N``
     - L, from 5 to 28
   * - 31:16
     - ``TAG``
     - Copied into the completion record and error records
   * - 63:32
     - ``BATCH``
     - Number of rows, at least 1, exactly 1 when L > 14
   * - 127:64
     - ``SRC``
     - Source vector base
   * - 191:128
     - ``SCRATCH``
     - Scratch base, N elements, used only when L > 14
   * - 255:192
     - ``DST``
     - Destination base
   * - 319:256
     - ``TWIDDLE``
     - Twiddle table base
   * - 383:320
     - ``COSET_BASE``
     - Coset table base, used only when ``COSET`` is 1
   * - 767:512
     - ``N_INV``
     - N^-1 mod p, used only when ``DIR`` is 1
   * - 7:6, 15:13, 511:384, 1023:768
     - reserved
     - Written as zero, ignored

A descriptor is invalid, and ends with status BAD_DESC, when any of these
holds:

- ``LOG_N`` is below 5 or above 28;
- ``BATCH`` is 0, or ``BATCH`` is not 1 when ``LOG_N`` is above 14, or
  ``BATCH x N`` exceeds 2^28;
- an address it uses has a bit set in 63:48 or in 5:0;
- the context's ``CTX_VALID`` is 0;
- ``DIR`` is 1 and ``N_INV`` is not below p.

An invalid descriptor reads and writes no memory other than its completion
record. If either beat of the descriptor fetch returns an error response, the
job ends with status FETCH_ERROR and a completion record whose tag is 0.

The engine keeps a check bit for every 32-bit word of a fetched descriptor and
checks the words from the fetch until the cycle after the sequencer has taken
the job. A descriptor that fails the check ends its job with status
DESC_ERROR, tag 0 in the completion record and in its final error record, and
the next descriptor runs. A failure found before the handoff reads no data
and writes no memory other than the completion record. One found in the
handoff cycle aborts the job in the next cycle, before it has written any
memory, and its bursts are finished as for ``CTRL.ABORT``. The job is not fetched again, because
software may already have reused the slot once ``DRING_HEAD`` passed it.

Completion ring and record
--------------------------

The completion ring holds 2^s slots of 64 bytes at ``CRING_BASE``. For every
descriptor the engine writes one record at ``CRING_TAIL`` and then advances
``CRING_TAIL``. The ring is full when advancing ``CRING_TAIL`` would make it
equal to ``CRING_HEAD``. A record that finds the ring full waits until
software advances ``CRING_HEAD``. The next job may run meanwhile, and its own
record waits behind this one. Records are written in descriptor order.

The status, flags, tag, index, retries, corrected count and failing tile of
a record carry check bits from where the engine takes them to where the
record is made, and the record is then held in three voted copies until it
is written. A job that the engine ends before the sequencer takes it
(BAD_DESC, FETCH_ERROR, CONST_ERROR or DESC_ERROR) is never written OK. A record whose fields fail their check is written with status
RECORD_ERROR, its phase and its cycle count, and every other field 0, and no
error record is pushed for it. Because records are written in descriptor
order, its slot tells software which descriptor it answers.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``TAG``
     - The descriptor's tag
   * - 23:16
     - ``STATUS``
     - See the status table
   * - 24
     - ``PHASE``
     - 1 on the first pass through the ring, toggled every time ``CRING_TAIL`` wraps to 0
   * - 63:32
     - ``INDEX``
     - Descriptor ring index of the job
   * - 95:64
     - ``RETRIES``
     - Tile replays and write burst reissues in this job. Each counts against the tile's ``RETRY_LIMIT``
   * - 127:96
     - ``CORRECTED``
     - Single-bit errors corrected in this job
   * - 191:128
     - ``CYCLES``
     - Cycles from the end of the job's validation until its record is issued, a wait for ring room included
   * - 207:192
     - ``FLAGS``
     - Error kinds seen in this job, one bit each (see the flag table)
   * - 255:224
     - ``FAIL_TILE``
     - Tile index of the failure, 0 for OK
   * - other
     - reserved
     - 0

.. list-table:: Completion status
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - The destination holds the exact result
   * - 1
     - BAD_DESC
     - The descriptor is invalid; no data was read or written
   * - 2
     - BAD_INPUT
     - A source element or coset factor is not below p
   * - 3
     - BAD_TABLE
     - A twiddle entry is not below p
   * - 4
     - RETRY_LIMIT
     - A tile failed its checks, or the job had lockstep restores or table read errors, more than ``RETRY_LIMIT`` times
   * - 5
     - ABORTED
     - Stopped by ``CTRL.ABORT``
   * - 6
     - FETCH_ERROR
     - The descriptor read returned an error response
   * - 7
     - CONST_ERROR
     - The job's copy of p, mu, k or N^-1 failed its check
   * - 8
     - DESC_ERROR
     - The descriptor failed its check while the engine held it; the record's tag is 0
   * - 9
     - RECORD_ERROR
     - The record failed its check before it was written; every field but ``PHASE`` and ``CYCLES`` is 0
   * - 10
     - ESCAPED
     - A write left a port different from the request that both sequencer copies made (see "Errors and outcomes")

Only status OK says anything about the destination. After any other status the
destination and scratch contents are undefined, but the engine has written no
memory outside the job's destination, its scratch and the completion record,
except after ESCAPED, whose error record gives the one address that may have
been written outside them.

.. list-table:: Error flags (record ``FLAGS`` and error record ``KIND``)
   :header-rows: 1
   :widths: 10 22 68

   * - Bit
     - Name
     - Cause
   * - 0
     - ECC_CORR
     - A single-bit error in a buffer was corrected
   * - 1
     - ECC_UNCORR
     - A buffer word failed its SECDED check, or was stale or misplaced
   * - 2
     - RESIDUE
     - A lane result failed its residue check
   * - 3
     - RANGE
     - A lane result was not below p
   * - 4
     - NTT_CHECK
     - A tile failed the sum identities
   * - 5
     - XPOSE_CHECK
     - A transpose tile failed its checksum
   * - 6
     - LOCKSTEP
     - The shadow sequencer disagreed with the primary
   * - 7
     - RRESP
     - A read returned SLVERR or DECERR (a descriptor fetch sets DESC instead)
   * - 8
     - BRESP
     - A write returned SLVERR or DECERR
   * - 9
     - INPUT
     - A source element or coset factor was not below p
   * - 10
     - TABLE
     - A twiddle entry was not below p
   * - 11
     - CONST
     - The job's held constants failed their check
   * - 12
     - DESC
     - The descriptor was invalid, could not be fetched or failed its check

Every R beat and B response of the job's reads and writes that is not OKAY
sets RRESP or BRESP in the job's ``FLAGS``, whatever becomes of the attempt
it belongs to. This includes a reissued burst, an attempt that a replay has
abandoned, a lockstep quiesce and the time after the job has failed.
Descriptor reads and completion record writes are not the job's and never
set these flags. An error response that reaches a job after it has failed
is not counted and pushes no error record.

Error record FIFO
~~~~~~~~~~~~~~~~~

The engine pushes an error record for every flagged tile, whether it is then
replayed or fails the job, one final record for every job that ends with a
status other than OK, ABORTED or RECORD_ERROR, and one final record for every completion
record write that fails. When a flagged tile has no replay left, its own
record ends the job and carries ``FINAL``. The FIFO holds 16 records. A record that
finds the FIFO full is dropped and sets ``STATUS.ERR_OVERFLOW``.

Every record is stored with a check bit for each 32-bit word, and the FIFO
pointers and ``ERR_LEVEL`` carry a check bit each. A record that fails its
check is read with ``CORRUPT`` set, and its other fields must not be trusted.
When a pointer or ``ERR_LEVEL`` fails its check, records may have been lost or
be shown twice, so ``STATUS.ERR_OVERFLOW`` is set and every record read until
the next soft reset carries ``CORRUPT``.

.. list-table::
   :header-rows: 1
   :widths: 14 18 68

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - ``TAG``
     - The job's tag
   * - 19:16
     - ``KIND``
     - Lowest flag bit number that caused the record
   * - 23:20
     - ``PASS``
     - 0 on-chip job, 1 T0, 2 S1, 3 S2, 4 S3, 5 T3
   * - 31:24
     - ``RETRY``
     - Replays and reissues of this tile so far. A BRESP record counts the reissue that it reports, so the first is 1, and a record of a replay also counts a reissue reported in the same cycle
   * - 63:32
     - ``TILE``
     - Tile index within the pass
   * - 95:64
     - ``INDEX``
     - Descriptor ring index
   * - 96
     - ``FINAL``
     - The record ends the job
   * - 97
     - ``CORRUPT``
     - The record failed its check in the FIFO
   * - 98
     - ``ESCAPED``
     - The record is the final record of an ESCAPED job. ``TILE`` holds bits 31:0 and ``ADDR_HI`` bits 47:32 of the address of the write that left, and ``PASS`` is 0
   * - 111:99
     - reserved
     - 0
   * - 127:112
     - ``ADDR_HI``
     - Bits 47:32 of the escaped write's address, 0 in other records

A source element, coset factor or Step 2 factor that is not below p is
reported against the tile it was read for, in ``PASS``, ``TILE`` and the
completion record's ``FAIL_TILE``. A twiddle entry not below p, a held
constant that fails its check and a table read error that ends the job are
reported against the oldest open tile of the pass, or the tile after the
last commit when none is open. ``RETRY`` of such a record is that tile's
replay count.

Interrupts
~~~~~~~~~~

``IRQ_STATUS.DONE`` is set when a completion record has been written (its B
response was OKAY). ``IRQ_STATUS.ERROR`` is set when a record with a status
other than OK is written, when an error record is pushed, when a
completion record write itself fails and when ``STATUS.FATAL`` is set. A completion record write that fails is
not retried. ``CRING_TAIL`` still advances, ``IRQ_STATUS.DONE`` is not set,
and a final error record of kind BRESP is pushed.

Transforms
----------

A job of ``BATCH`` rows transforms each row of N elements independently. Row
r, element i of the source is at ``SRC + 32 (r N + i)``, and likewise for the
destination. Elements are 256-bit values, below p. With ``w`` the primitive
N-th root of unity that the twiddle table was built from:

- forward: ``y_j = sum_i x_i w^(i j) mod p``;
- inverse: ``y_j = N_INV sum_i x_i w^(i j) mod p``, where software builds the
  table from the inverse root, so that this is the inverse transform;
- forward coset: ``x_i`` is replaced by ``c_i x_i`` before the transform;
- inverse coset: after the transform, the ``N_INV`` scaling and the output
  ordering, destination element j is multiplied by ``c_j``;
- natural output writes ``y_j`` to destination element j; bit-reversed output
  writes ``y_bitrev(j)`` to destination element j, with the bit reversal taken
  over L bits.

Every output is below p. The source, twiddle and coset tables are only read.
The destination must not overlap the source, the tables or the scratch area,
and the engine does not check it.

Twiddle table
~~~~~~~~~~~~~

Let ``n = min(N, 2^14)`` for an on-chip job, and ``n = n1`` for a decomposed
job (below). The table at ``TWIDDLE`` holds ``n / 2`` entries of 32 bytes,
entry e at ``TWIDDLE + 32 e``, with ``entry e = w_n^bitrev(e)``, where ``w_n``
is the root of order n (``w_n = w^(N/n)``) and the bit reversal is taken over
``log2(n) - 1`` bits. This is the bit-reversed layout of the RENTT paper
(Section 3.2, Algorithm 1). The first ``n' / 2`` entries of the table for n are
the table for any smaller ``n'``. A decomposed job also reads the Step 2
factors at ``TWIDDLE + 256 KB`` (below).

Every twiddle entry the engine reads must be below p, or the job ends with
BAD_TABLE. The engine reads the table for every job unless ``KEEP`` is set and
the cached copy came from the same base, context and direction, covers n, and
is intact. When software changes a table in memory, it must clear ``KEEP`` in
the next descriptor that uses that base.

Coset table
~~~~~~~~~~~

The coset table holds N factors, factor i at ``COSET_BASE + 32 i``, each below
p (a factor not below p ends the job with BAD_INPUT). Every row of a batch uses
the same factors. For a forward coset job factor i multiplies source element i,
and for an inverse coset job factor j multiplies destination element j, in
the destination's order.

Decomposed jobs
~~~~~~~~~~~~~~~

A job with L above 14 has ``BATCH = 1`` and runs Bailey's decomposition through
memory with ``n1 = 2^ceil(L/2)`` and ``n2 = 2^floor(L/2)``. Its intermediate
matrices live in the scratch and destination areas in a tiled layout of
128 x 128-element tiles of 512 KB, tiles in row-major order and elements
row-major inside a tile. Element (r, c) of a matrix with C columns sits at
``BASE + 32 t(r, c, C)``, with::

   t(r, c, C) = ((r / 128) (C / 128) + c / 128) 2^14 + (r mod 128) 128 + c mod 128

The Step 2 factors form an n1 x n2 matrix in this layout at
``TWIDDLE + 256 KB``. Factor (j1, k2), for j1 below n1 and k2 below n2, is
``w^(j1 k2)``, where w is the job's root of order N (the inverse root for an
inverse job), and every factor must be below p like a twiddle entry. Between
passes the contents of the scratch area are undefined to software.

Errors and outcomes
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Event
     - Outcome
   * - Invalid descriptor
     - BAD_DESC record, no data traffic, next descriptor
   * - Descriptor fetch error response
     - FETCH_ERROR record with tag 0, ``DRING_HEAD`` advances, next descriptor
   * - Source element or coset factor not below p
     - BAD_INPUT record, no retry
   * - Twiddle entry not below p
     - BAD_TABLE record, no retry
   * - Both of the two above in one job
     - BAD_INPUT or BAD_TABLE, order free
   * - Single-bit error in a buffer word
     - Corrected and counted, job continues
   * - Single-bit error in a cached twiddle table word
     - Corrected, counted once and written back into the table, job continues. ``CORRECTED`` grows by one for each upset word, however often the word is read
   * - Two-bit error, stale or misplaced buffer word
     - Tile replayed
   * - Single-bit error in a registered R beat, data or check bits
     - Corrected when its landing row is read, counted once in ``CORRECTED``, job continues
   * - Two-bit error in one 64-bit code of a registered R beat
     - As a two-bit error of the landing word: tile replayed, a table entry reloaded, or a descriptor beat taken as a fetch error response
   * - W beat whose code fails its check at the W pins (an upset of a register after the last SECDED decoder, or a beat from another buffer, another allocation of its buffer or another beat position than the burst its AW named, or a beat whose ``WLAST`` differs from that burst's length)
     - The beat goes out as it is. Its tile is flagged ECC_UNCORR and replayed. A completion record beat that fails is handled as a completion record write that fails
   * - Two-bit error in a cached twiddle table word, or a word left by the previous table load
     - The tile is replayed at once, as for a read error on its fill, and the table is cleared and reloaded when the replay rewinds the sequencer. A word read by the lanes replays the oldest open tile of the pass, which rewinds the tile that read it. A word read for a transposed drain acts at the tile's verdict. The replay counts once in ``RETRIES``, and the job ends OK with exact data
   * - Residue, range or sum check failure in a tile
     - Tile replayed
   * - RRESP SLVERR or DECERR on data
     - Tile replayed. An error beat of an attempt that a replay has already abandoned replays nothing, is not counted and pushes no error record, because the replay reads the data again. It still sets RRESP in ``FLAGS``
   * - RRESP SLVERR or DECERR on the twiddle table
     - RRESP set in the record's ``FLAGS``, and no error record unless the error ends the job. The table is read again in full at once, and a stage that needs a failed entry holds until the reload has written it again. The entries of a failed beat are stored with a code that never decodes, so a tile that reads one reports ECC_UNCORR, and its replay counts like any other. The job allows ``RETRY_LIMIT`` table read errors, and one more ends it with RETRY_LIMIT and a final error record of kind RRESP
   * - BRESP SLVERR or DECERR
     - The burst is written again from the buffer while its tile has a retry left, so a burst that always fails is written ``RETRY_LIMIT`` + 1 times and the job ends RETRY_LIMIT. A BRESP error of a burst whose tile waits for a replay is neither reissued nor counted and pushes no error record, because the replay writes the burst again. It still sets BRESP in ``FLAGS``
   * - Lockstep mismatch
     - Bursts finished, both sequencer copies cleared and restored from the last checkpoint with every uncommitted tile replayed or kept (see below), one LOCKSTEP error record whose ``PASS`` and ``TILE`` name the tile the job resumes at and whose ``RETRY`` counts the restores of the job
   * - A read leaves a port different from the shadow's request, seen only by the backstop of the release gate
     - Its beats reach the read engine as SLVERR beats of the shadow's read, padded or cut to that read's length, so its data is never used and the tile is replayed as for an RRESP error (a descriptor fetch ends FETCH_ERROR)
   * - A write leaves a port different from the shadow's request, seen only by the backstop of the release gate
     - The job is stopped as by ``CTRL.ABORT`` and ends ESCAPED with a final LOCKSTEP error record that gives the address that went out
   * - Lockstep mismatch after ``RETRY_LIMIT`` restores of the job
     - RETRY_LIMIT record and a final error record, with no tile replayed
   * - Held constant check failure (p, mu, k, N^-1, or a coset or drain factor row staged in the read engine)
     - CONST_ERROR record, no retry
   * - Field context word or ``CTX_K`` check failure
     - CONST_ERROR record for each job that uses the context, until software writes the context again
   * - Held descriptor check failure
     - DESC_ERROR record with tag 0 and a final error record of kind DESC with tag 0, no retry, next descriptor
   * - Ring register, ring pointer or ring address check failure
     - ``STATUS.FATAL``, the engine stops until a reset (see Ring state errors)
   * - Error record or error FIFO pointer check failure
     - Record read with ``CORRUPT``, and ``STATUS.ERR_OVERFLOW`` for a pointer
   * - Completion record check failure before its write
     - RECORD_ERROR record, no error record, next descriptor
   * - A tile replayed or reissued more than ``RETRY_LIMIT`` times
     - RETRY_LIMIT record and a final error record, next descriptor
   * - ``CTRL.ABORT``
     - ABORTED record, next descriptor
   * - ``CTRL.SOFT_RESET``
     - No record for the running job, engine cleared as described above
   * - ``rst_n``
     - Everything cleared, fabric reset with it

A lockstep restore resumes the job at the oldest uncommitted tile of its
current pass, or at the start of the next pass when every tile of the
current one has committed. Committed tiles and completed passes are not run
again. A transpose tile whose staging reads were all answered before the
mismatch, with no staging-side error, keeps its staged copy and is only
moved and drained again. A row tile whose drain had begun keeps its computed
half and is only drained again, with every burst written again, as long as
the next tile of the same half had sent no fill command and no staging-side
error was seen. The last tile of a pass of whole 2^14-point rows is not
kept, and the tile before it only once its compute had ended.
Tiles replayed by a restore count neither in
``RETRIES`` and ``TILE_RETRIES`` nor against their ``RETRY_LIMIT``, and push
no error record of their own.

The write engine counts its bursts between their AW and B handshakes apart
from its slot table. At the clear of a resync or soft reset, when that count
is zero and no completion record is in flight, the slot and AXI ID state of
the write engine and of its lockstep copy is reset to every slot free. An
upset that marks a free write slot busy therefore costs
one restore, and the job after it starts clean.

Every AR and AW passes a release gate before its port. The gate takes a copy
of the request in the cycle after the engine first offers it and holds it in
three registers, which are voted bit by bit at the port. Two cycles after the
primary made the request, the shadow makes its own, and the gate raises VALID
in the next cycle only if the two are equal in every field (ID, address,
length, size and burst) and the lockstep agreed up to the cycle before the
primary made it. A request therefore waits three cycles at the gate. Once
VALID is high, the request and VALID stay unchanged until the port takes it,
and an upset of one copy is outvoted and written over in the next cycle.

A request reaches a port only as it was compared, so every lockstep mismatch
is restored from the checkpoint, also one that lies in a request that has
already left. As a backstop, the gate captures the request that the port
takes and compares it in the next cycle with the shadow's. A difference that
only this compare finds takes two upsets of the same bit in two copies, and
memory outside the job may have been written. Such a read is answered as
described in the table above, and such a write ends the job ESCAPED.

Ring state errors
~~~~~~~~~~~~~~~~~

The ring registers (``DRING_BASE``, ``DRING_LOG_SIZE``, ``DRING_TAIL``,
``CRING_BASE``, ``CRING_LOG_SIZE``, ``CRING_HEAD``) carry a check bit each. The
engine's own ring pointers (``DRING_HEAD``, ``CRING_TAIL``, the completion
phase and the fetch index) and the fetch and record addresses made from them
are held in three copies, which are voted where they are used and compared on
every cycle. A fetch or record write is offered only after every check of the
state its address was made from has passed, and an upset of one copy while the
request waits is outvoted.

None of this state can be repaired, so a failed check sets ``STATUS.FATAL`` and
``IRQ_STATUS.ERROR``, and the engine stops as for a soft reset. It fetches no
further descriptor, the running job stops and writes no completion record, a
descriptor that was fetched is dropped, and every accepted burst is finished,
including a fetch or record write that was offered before the check failed.
The engine then stays idle, with ``STATUS.BUSY`` at 0, until software writes
``CTRL.SOFT_RESET`` (or asserts ``rst_n``). The clear of the soft reset clears
``FATAL``. A ring base or size register that still fails its check sets
``FATAL`` again, so software should write the ring registers before the soft
reset.

A descriptor fetch or completion record write that is outstanding during a
resync is made again once the resync is over, because the release gate may
have answered it without reaching memory. The same holds while a job over
its ``RETRY_LIMIT`` of restores is failed and for a mismatch with no job
open, which is quiesced like a restore but restores nothing.

The AR ID of a read names its landing slot in the read engine, and both
copies of the read issue path keep their own map of free slots. A slot is set
free when its last beat or row is taken, and both maps are set free at the
end of every quiesce, once no read is owed. An upset that marks a free slot
busy in either copy, or frees a busy slot in the shadow, gives the two copies
different AR IDs and is restored like any other mismatch. An upset that frees
a busy slot in the primary has no effect and is not counted, because the
primary takes a slot only while no burst or row of it is owed, as two counts
of its own and its row count show. The slot then becomes free at its usual
time.

A cached twiddle table word with a single-bit error is written back after
its first corrected read, and ``CORRECTED`` grows by one for it, with two
exceptions:

- The twiddle reads of one cycle count at most once. When they correct
  upset words in more than one bank, the word of the lowest lane is written
  back, and each other word counts again at its next corrected read and is
  written back then, unless the second exception applies. The count is one
  short for each such word that the job does not read again.
- One word is written back at a time. From the first corrected read of an
  upset word until two cycles after its write-back, which waits for a cycle
  in which no twiddle read, transpose write or drain read holds its bank,
  every corrected read of another upset word counts, and that word is
  written back at its first corrected read after that time.

A job never ends with status OK unless its destination holds the exact
result. The cycles that one detected error may add are bounded under
Performance.

Retried writes and replays can write a destination element more than once.
Every write of an element carries either its final value or a value that a
later write of the same element replaces before the record is written.

Ordering
--------

The cycle in which a register write takes effect against an engine event is
free. Only the outcome of each order below is fixed.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Requests that meet
     - Outcome
   * - Completion record against the job's data writes
     - The record is issued only after every data write of the job has been answered OKAY
   * - Completion record against ``irq_done``
     - ``IRQ_STATUS.DONE`` is set after the record's B response
   * - Two completion records
     - Written one at a time, in descriptor order
   * - Context write while a job that uses it runs
     - The job keeps its copy. A later job sees the new values once ``CTX_VALID`` is set again
   * - Context write while a descriptor that uses it is pending
     - The job uses the context as of its validation, which happens after its fetch. If ``CTX_VALID`` is 0 then, the job ends with BAD_DESC
   * - ``DRING_TAIL`` write while busy
     - Taken at the next fetch, no effect on the running job
   * - ``CTRL.ENABLE`` cleared while busy
     - The running job and a descriptor whose read was already issued run, and no further descriptor is fetched (see Descriptor ring)
   * - ``CTRL.ABORT`` and the job's last write in the same cycle
     - Order free: the record says OK or ABORTED, and OK only with exact data
   * - ``ERR_POP`` and a push in the same cycle
     - Both take effect; a push to a full FIFO is dropped before the pop frees a place
   * - ``IRQ_STATUS`` write-1-to-clear and a new event in the same cycle
     - The bit stays set
   * - Reads and writes on the two AXI4 ports
     - No order between ports; the engine never relies on one
   * - AXI4-Lite access in the first cycle after a reset ends
     - Accepted at the second rising edge after the release and answered normally
   * - AXI4-Lite access while ``rst_n`` is low
     - Not accepted (ready low)

Performance
-----------

These are the customer's targets. The README lists what was measured and by
which make target.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Target
   * - Clock
     - 533 MHz in ASAP7 at the slow corner, AXI ports included
   * - One 2^14-point tile
     - 7,168 cycles of array time
   * - Eight 2^14-point forward NTTs, one descriptor with ``BATCH`` 8, 200-cycle memory latency, up to 10 % backpressure
     - At most 63,078 cycles
   * - Step 2 of a 2^16-point job
     - At least 85 % of the two ports' read bandwidth (128 bytes a cycle)
   * - One detected error
     - At most two tile times plus 500 cycles added to a job, 2 x 7,168 + 500 = 14,836 cycles
