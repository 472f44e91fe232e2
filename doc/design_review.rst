Design review
=============

The architecture was reviewed before any design work by reviewers who had no
part in it and were given only the requirements and the plan. They worked
concrete cases through it step by step, recomputed its budgets and reported
only faults they could show with a failing case. The plan was fixed for every
finding, and a second review of the fixed plan added the six rows from the
reissued write kept from a diverged primary to the transpose replay that
rereads a corrupted staged word. A third review, of the release gate, the
position guards and the transpose write bursts, added the rows of the
release gate, slot state, factor positions, port data registers and return
order. The other rows after them are cases of the same plan change that had
no review finding of their own. Where a test does not exist yet the row
says "planned" with the name it will have.
"make model" rows name the model and the rule whose removal reproduces the
case (see the tile commit and replay protocol, "Cases for simulation").

.. list-table::
   :header-rows: 1
   :widths: 34 8 34 24

   * - failing case
     - severity
     - fix or reason for none
     - test or run
   * - The tile identities hold for any twiddles and miss permutations, so a
       wrong tbuf entry or a routing fault ends a job OK with wrong data.
     - high
     - Every SECDED code also covers a tag of position and writing step that
       the reader checks. The identities are no longer claimed to cover
       twiddles.
     - unit cbuf (stale and misaddressed words), ecc_double,
       ecc_stale_tile (a stale cbuf word of the previous tile of its half,
       flagged by its code), ecc_twiddle_routing (a cached twiddle word
       moved to another entry's place with the code of its own entry),
       ecc_stale_twiddle (a table word of the previous load put back,
       flagged by its load generation), planned: test_fault_tag_routing (a
       wrong twiddle at the lane inputs, after the tbuf decoder)
   * - An upset burst address sends an S2 write into S1 output not yet read,
       two cycles before the lockstep sees it.
     - high
     - Every AR and AW waits at its port until the shadow has produced the
       same request.
     - lockstep_addr_gate, proof tasks ls_gate and ls_t16
   * - A lockstep resync lets a reissued write overtake its original on
       another ID and forgets an accepted AW with beats owed.
     - high
     - Stop issuing, finish every accepted burst, then restore from the
       checkpoint. Slot and ID state stay outside the resync.
     - make model: tile_commit, lockstep_mid_drain, lockstep_soft_reset_owed,
       lockstep_fetch_gate and lockstep_addr_pass_end (fails, see known
       issues)
   * - Table validity is never cleared, so a table hit by SLVERR, a transpose,
       a context rewrite or a reused base is used again.
     - high
     - Validity is cleared by transposes, context writes, table load errors
       and uncorrectable tbuf errors. A replay flagged from the table reloads
       it.
     - table_reuse, fault_slverr_mid, decomp_back_to_back,
       table_ctx_write
   * - With chunks fixed on bits 8 to 5, rows of 2^10 span every chunk and
       rows of 2^11 to 2^13 drain in 256 B bursts.
     - medium
     - Rows of 2^10 or fewer use chunks of 1,024 consecutive positions, longer
       rows use 1,024-position chunks inside each row.
     - unit agen, sizes_small, batches, buffer_reuse
   * - T3 multiplies the inverse coset factors before the transpose and pairs
       them with the wrong elements.
     - high
     - T3 multiplies on the tbuf drain with factors in destination order. S3
       multiplies only when it writes the destination.
     - decomp_inverse_coset, xpose_t3_inverse_coset_order
   * - The XOR bank-to-lane network pairs butterfly operands correctly in one
       stage of five.
     - high
     - A stage-controlled rotation of the lane index follows the XOR network,
       with its inverse on write-back.
     - unit cbuf (lane pairing of every stage), make formal: bank_access
   * - Double-cycles of the edge stages cross chunks, so chunk-by-chunk
       compute reads unfilled positions or misses the batch budget.
     - high
     - Bit sets per stage group keep stages 0 to 5 and 8 to 13 chunk-local.
     - make model: buffer_half, unit agen (chunk-restricted stages),
       buffer_reuse, perf_batch8
   * - The twiddle table load was missing from the batch budget and starves
       the first fill or stages 0 to 4.
     - high
     - Entries 0 to 255 load first, then the fill, then the rest during tile
       0's middle stages.
     - perf_batch8
   * - Draining during the late stages costs compute cycles, and a lockstep
       flag on a draining tile costs about 14,500 cycles.
     - medium
     - Tiles drain after compute except the last. A draining tile keeps its
       buffer and fill sums and is drained again, with every burst, while
       the next tile of its half has sent no fill. Later it is replayed from
       its fill (see known issues).
     - perf_batch8 (fails, see known issues), lockstep_cost_batch,
       lockstep_cost_pass (a mismatch in tile 4 or 5 of a batch, in S1 and
       in S3) and lockstep_keep_drain
   * - A transpose tile replay rereads 1 MB and overruns the rollback limit.
     - medium
     - The staged cbuf half is kept until commit, and a clean staging repeats
       only the transpose and drain.
     - xpose_replay_overrun, fault_cost_transpose seed 1 (staged cbuf word
       of the last S2 tile) and seed 2 (tbuf word)
   * - A lockstep mismatch in S2 replays both the draining and the staging
       tile.
     - medium
     - Only the staging tile replays. The draining tile reissues its
       unanswered bursts.
     - xpose_s2_lockstep_reread
   * - Lockstep recovery keeps W data that the diverged primary sent out of
       order and that was answered OKAY.
     - high
     - Every burst with W beats from the diverging cycle on is resent from
       the buffer whatever its response, its chunk is not freed, and the drain
       sums are recomputed.
     - make model: tile_commit (REISSUE_DIVERGED), lockstep_w_order
   * - A bit flip in the held N^-1, p or mu register corrupts a whole job that
       completes OK.
     - high
     - N^-1, p, mu and k are stored with check bits (residue mod 2^32 - 1),
       checked when loaded and continuously while a job runs. An error fails
       the job or replays it.
     - unit reg (context word flip), fault_lockstep, fault_held_const (a
       lane's held p, mu and k, the read engine's staged N^-1 and factors)
   * - A reset with AXI traffic outstanding lets old responses into the next
       job.
     - high
     - An engine reset first completes every accepted burst, with the AXI
       tracking logic outside that reset. The reset pin is asserted only
       with the fabric's reset.
     - make model: tile_commit (RESET_DRAINS), reset_soft, reset_hard
   * - A cached twiddle table is reused after software rewrote it at the same
       base.
     - high
     - The table is reloaded for every descriptor unless the descriptor's
       table-unchanged bit is set.
     - table_reuse
   * - A read error on a table burst flags one tile while other tiles use the
       bad entries.
     - high
     - Beats with an error response are written with an uncorrectable code,
       so every reader is flagged, and stages that need them hold until the
       reload.
     - make model: tile_commit (TABLE_POISON), unit cbuf (poisoned beats),
       fault_slverr_mid
   * - A transpose replay rereads a corrupted staged word until the retry
       limit fails the job.
     - medium
     - A flag from a cbuf read or from staging restages the tile. Only faults
       in tbuf or later repeat just the transpose and drain.
     - make model: tile_commit (RESTAGE_ON_CBUF), decomp_cbuf_double,
       xpose_cbuf_double_restage (T0 and T3)
   * - The job state that the shadow does not copy has no check: the
       descriptor held from its fetch to its handoff, the ring registers,
       the ring pointers and the fetch and record addresses made from them,
       the error record FIFO and the completion record on its way to
       memory. One upset sends a fetch or a record write to a wrong
       address, runs a job with a wrong destination, shows a wrong or stale
       error record as good, or writes OK for a failed job.
     - high
     - The held descriptor carries word parity, and a failure ends its job
       DESC_ERROR, aborted at once where the sequencer has taken it. The
       ring pointers and addresses are held in three voted copies and the
       ring registers carry parity, and a failure stops the engine with
       ``STATUS.FATAL`` until a reset. Error records carry word parity and
       the FIFO pointers parity, and a failure marks the record
       ``CORRUPT``. The fields of a completion record carry check bits up to
       the record image, which is held in three voted copies, and a failure
       writes the record RECORD_ERROR.
     - reg_desc_upset (seed 1 waiting, seed 2 in the handoff),
       reg_ring_upset (seeds 1 to 5: a fetch head copy, a record tail
       copy, ``DRING_TAIL``, a record address copy, ``CRING_BASE``),
       reg_record_upset (seed 1 an error record, seed 2 the FIFO read
       pointer, seed 3 a completion record status, seed 4 a copy of its
       image, seed 5 the running job's tag), unit reg
   * - Withdrawing a request breaks AXI, and an address bit that flips late
       in the handshake cycle reaches the pins before a compare can stop it.
     - high
     - The gate compares the request before VALID rises and then holds VALID
       and the request in three registers voted at the port, never
       withdrawn. The request taken is captured and compared with the
       shadow's in the next cycle as a backstop.
     - lockstep_gate_copy, lockstep_gate_backstop, proof task ls_gate
   * - Slot and ID state drifts between the copies, and no restore repairs
       it.
     - high
     - Both copies' slot and ID state are reset to all-free at the end of
       every quiesce. A held write whose ID is that of a burst outstanding
       at the port is answered with the shadow's ID, so no other burst's
       slot is freed (see known issues for an upset ID that no burst
       holds).
     - lockstep_held_id, lockstep_slot_free (read side),
       lockstep_slot_free_wr (write side)
   * - An AR or AW register upset after its compare leaves the port, and the
       restart from the descriptor can write over the job's source or
       another job's memory.
     - high
     - The port is driven by the gate's copy of the compared request, so
       every mismatch is restored from the checkpoint and the restart is
       gone. A write that leaves different all the same (two upsets) fails
       the job ESCAPED with its address.
     - lockstep_escaped_write, lockstep_cost_pass seed 1,
       lockstep_gate_backstop seed 2
   * - The twiddle table kept through a restore is chosen by each sequencer
       copy from its own validity bit, so an upset of that bit in one copy
       ends the job RETRY_LIMIT.
     - medium
     - The copies' validity bits are compared, and a resync clear after they
       differed drops the table in both copies, so the restored job loads
       it again.
     - lockstep_table_valid
   * - An upset read pointer of a factor staging multiplies coefficient i by
       factor i + 1 for the rest of the row. Every multiply and both tile
       identities hold, so the job ends OK and wrong.
     - high
     - Not built yet, so the case stands in the known issues. The plan tags
       every factor with its element index from the AR that was issued and
       checks it at the multiply against the index that the coefficient's
       control expects.
     - planned: factor_pointer with +PASS= S2, T0 (forward coset fill) and
       T3 (inverse coset drain)
   * - A flip in the R data register ahead of the landing encoder is encoded
       as good data, and a flip in a W data register after the last decoder
       is written with B OKAY.
     - high
     - R data is encoded before its first register. W data keeps its code up
       to the last register before the pins, where it is checked. A beat that
       fails still goes out, and its tile is flagged and replayed.
     - port_rdata_upset, port_wdata_upset
   * - A memory that returns a factor burst whole ahead of an older
       coefficient burst fills the factor staging and stalls R, so the
       coefficient burst never arrives. A quiesce in T3 that stops the drain
       multiply with factor bursts owed stalls the same way.
     - high
     - Landing space for every read is reserved when its AR is issued. During
       a quiesce, R beats that have no consumer are accepted and dropped.
     - order_reverse_t3, lockstep_t3_factor_owed (seed 1 ends exact but
       over the one-error limit, see known issues), fault_soak (the reverse
       order and a divergence with drain factors owed)
   * - An upset of the segment context that a port issuer hands to the
       landing rows puts a burst in the wrong place, and an upset of a row's
       beat count goes unseen and can hold its slot for good.
     - high
     - Landing rows are tagged from the AR that was issued and checked at
       the fill against the element index that the consumer expects. No
       upset count can hold a slot for good.
     - land_context_upset, land_count_upset
   * - A flip in an R data register ahead of the landing encoder is encoded
       as if it were right and passes every later check.
     - high
     - R data is coded at the pins, and the landing store adds its tag to
       those check bits instead of coding the data again.
     - port_rdata_upset (input and beat registers, one bit in seed 1, two
       bits in seed 2)
   * - An upset free slot bit of the read engine reuses an outstanding AR ID
       in both copies, or holds a slot that no response frees, so that every
       later request mismatches or the engine never goes idle.
     - high
     - The shadow keeps its own free slot map, set free by the primary's
       release events. The primary takes a slot only while nothing is owed on
       it by two counts and no row of it waits, goes idle by a vote of the
       free bit and the two counts, and both maps are set free at the end of
       every quiesce.
     - lockstep_slot_free (read side: primary and shadow, busy to free and
       free to busy)
   * - A W data register flips after the last SECDED decoder, and the beat
       goes to memory with B OKAY.
     - high
     - W beats keep their code up to the registers that drive the pins and
       are checked there. A beat that fails still goes out, and its tile is
       flagged and replayed.
     - port_wdata_upset
   * - The drain sums are taken at the gather, and the burst buffer tags name
       the half and beat but not the buffer, so a beat read from the wrong
       buffer, or a burst sent before it is gathered, leaves with B OKAY.
     - high
     - Buffer words are tagged with their buffer, its allocation and the
       tile slot. Every W beat is checked at the pins against the burst that
       its AW ID names in the slot table, with the beat counted at the pins.
       A buffer sent early is passed over by the drain multiply, and late
       writes to it are dropped, so the buffers keep moving.
     - wbeat_check (+CASE=0 wrong buffer select, +CASE=1 burst sent early),
       unit wr_buf (stale generation and other tile slot)
   * - An upset of the write engine's W credit count or of its mark of a
       credited AW releases the beats of a burst before its AW is at the
       port, or holds the beats of a burst whose AW has been taken, which
       hangs the job. An upset of the release gate's owed count or its AW
       mark leaves the count off until reset, so a later quiesce never drops
       a held write.
     - high
     - Each of these registers is held in three copies that synthesis keeps
       apart, voted where it is read and written over from the vote at every
       edge.
     - w_credit_upset (+CASE=0 and 1 mark, 2 count, 3 gate)
   * - An upset marks a free write slot busy in the primary. The next AW
       takes another ID than the shadow's, no B ever frees the slot and the
       restore does not touch slot state, so every later request mismatches
       (write side).
     - high
     - Write bursts are counted between AW and B apart from the slot table,
       and both copies' slot and ID state is reset to all free at the clear
       of a resync when that count is zero.
     - lockstep_slot_free_wr
