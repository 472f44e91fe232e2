Design review
=============

The architecture was reviewed before any design work by reviewers who had no
part in it and were given only the requirements and the plan. They worked
concrete cases through it step by step, recomputed its budgets and reported
only faults they could show with a failing case. The plan was fixed for every
finding, and a second review of the fixed plan added the last six rows. Where
a test does not exist yet the row says "planned" with the name it will have.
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
       flagged by its code), planned: test_fault_tag_routing
       (wrong twiddle)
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
       of the last S2 tile, fails, see known issues) and seed 2 (tbuf word)
   * - A lockstep mismatch in S2 replays both the draining and the staging
       tile.
     - medium
     - Only the staging tile replays. The draining tile reissues its
       unanswered bursts.
     - xpose_s2_lockstep_reread (fails, see known issues)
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
   * - An upset marks a free write slot busy in the primary. The next AW
       takes another ID than the shadow's, no B ever frees the slot and the
       restore does not touch slot state, so every later request mismatches
       (write side).
     - high
     - Write bursts are counted between AW and B apart from the slot table,
       and both copies' slot and ID state is reset to all free at the clear
       of a resync when that count is zero.
     - lockstep_slot_free_wr
