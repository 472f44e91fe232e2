Fault grading of the butterfly checks
=====================================

Every butterfly lane (``cpn_pe_lane``) checks its own arithmetic, so that a
permanent fault in a lane shows up as a flag rather than as a wrong
coefficient. The checks work on residues modulo 2^32 - 1, taken from the
operands at the lane ports and from the results on the output registers.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Check
     - Flag
     - Relation tested
   * - Multiply
     - ``lane_err_residue``
     - v w = (q + corr) p + m, modulo 2^32 - 1
   * - Add and subtract
     - ``lane_err_residue``
     - x = u + m - cx p and y = u - m + cy p, modulo 2^32 - 1
   * - Range
     - ``lane_err_range``
     - x < p and y < p

The requirement is that at least 99 % of the single stuck-at faults that
change x or y in a 64-bit-modulus lane are flagged. We grade this by fault
simulation of the gate-level netlist with kyupy.

Netlist
-------

``dv/fault/synth_lane64.ys`` reads the lane and its submodules with
``WORD_W = 64``, runs Yosys ``synth -flatten``, splits the few sync-reset
flops into a plain flop and gates, and maps the logic to two-input gates and
multiplexers with abc. kyupy reads the result through a small cell table for
Yosys's generic cells. Logic that reaches no output is dropped.

.. list-table::
   :header-rows: 1

   * - Item
     - Count
   * - Gates (AND, NAND, OR, NOR, XOR, XNOR, NOT, MUX)
     - 96,975
   * - Flops
     - 12,582
   * - Nets (fault sites)
     - 97,305
   * - Stuck-at faults (two per net)
     - 194,610

Method
------

The lane is a feed-forward pipeline with no reset and no feedback, and its
field constants are static while results are pending. The grading script
(``dv/fault/grade.py``) first checks this on the netlist: every gate must see
the same register depth from ``lane_u``, ``lane_v`` and ``lane_w`` on all of
its inputs (nets fed only by the constants are exempt), and every output must
sit at depth ``CPN_PE_LAT`` (30). A balanced pipeline computes each operation
exactly as the same netlist with its flops replaced by wires, and a stuck flop
or gate acts the same way on every operation that passes. We therefore grade
the unrolled netlist, one pattern per operation, with kyupy's bit-parallel
logic simulator.

The unrolling is cross-checked on the real flops. The fault-free netlist and
16 faults (half of them drawn from those that change an output) are run cycle
by cycle as 64 parallel streams of 32 operations plus 30 drain cycles, and
the wrong and flagged patterns must match the unrolled run exactly. They did.

Patterns:

- 2,048 operations, seed 1, with p = 2^64 - 2^32 + 1 on half of them and a
  random 64-bit prime (0xc8dbac252265b1fd) on the other half. The prime is
  fixed per stream of the cross-check.
- mu = floor(4^k / p) with k the bit length of p, as software loads them.
- Half of the operations are butterflies with u, v and w uniform below p.
  The other half are multiplies, driven as ``cpn_pe`` drives them (u = 0).
- The fault-free netlist must give x = (u + v w) mod p and y = (u - v w) mod p
  on every pattern with both flags low, against a Python model. It did.

The fault list has a stuck-at-0 and a stuck-at-1 fault on the stem of every
net: gate outputs, flop outputs and the input port bits. Faults are not
collapsed. The pattern order stands for time, and each fault falls in one of
four classes.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Class
     - Meaning
   * - Silent
     - x and y are right in every pattern. A fault in the check logic or in
       the range comparators can only raise a flag, so it counts here.
   * - Flagged
     - A flag is raised in the first pattern with a wrong output or earlier
   * - Late
     - The first flag comes after the first wrong output
   * - Never
     - Some output is wrong and no flag is ever raised

Late and never faults are misses. Coverage is flagged / (flagged + late +
never). We also count the faults where some wrong pattern goes unflagged
("slips"), and give the same figures per prime, which is closer to a real
job, since a job runs on one field.

Results
-------

The run graded a uniform random sample of 20,000 of the 194,610 faults
(seed 1). The 95 % Wilson interval of the overall figure is 96.17 % to
96.80 %. It took 12.8 minutes on 8 cores of a machine shared with other
jobs (20.5 CPU minutes), of which about 2.5 minutes are netlist reading and
compilation of the simulator.

.. list-table::
   :header-rows: 1

   * - Patterns
     - Silent
     - Change an output
     - Flagged
     - Late
     - Never
     - Slips
     - Coverage
     - Without port faults
   * - Both primes
     - 6,828
     - 13,172
     - 12,711
     - 389
     - 72
     - 484
     - 96.50 %
     - 96.82 %
   * - p = 2^64 - 2^32 + 1 only
     - 7,771
     - 12,229
     - 11,772
     - 48
     - 409
     - 480
     - 96.26 %
     - 96.59 %
   * - Random prime only
     - 7,529
     - 12,471
     - 12,391
     - 7
     - 73
     - 81
     - 99.36 %
     - 99.71 %

The requirement of 99 % is not met over both primes. In every flagged fault
the residue flag was raised in at least one wrong pattern.

Misses
------

The 461 misses are written to ``build/fault/misses.txt``, one per line with
the net, the stuck value, the driving cell, the submodule of the flops it
feeds and, for each pattern set, the number of wrong patterns, the first wrong
and the first flagged pattern. They fall in three causes.

.. list-table::
   :header-rows: 1
   :widths: 36 10 54

   * - Cause
     - Misses
     - Where
   * - Quotient errors with p = 2^64 - 2^32 + 1
     - 381
     - Quotient path of ``u_barrett``: the t mu product (``u_mul_tm``), its
       adder (``u_add_tm``), the shift (``u_shift_q``) and the ``lane_q``
       flops
   * - Merged operand and modulus flops
     - 36
     - ``lane_ru_pair_s1``, ``lane_rv_pair_s1``, ``lane_rw_pair_s1``,
       ``lane_p``
   * - Input ports
     - 44
     - ``lane_u``, ``lane_v``, ``lane_w``, ``ctx_p``

Quotient errors with p = 2^64 - 2^32 + 1. All 381 are flagged with the random
prime. For this p, p - 1 = 2^32 (2^32 - 1). A quotient error d that is a
multiple of 2^32 changes q p by d plus a multiple of 2^64 (2^32 - 1). The
remainder keeps only its low 64 bits, and the part dropped is 0 modulo
2^32 - 1, so the multiply check balances while the remainder has moved by d.
The remainder then often still lies below p, so the range check passes too.
Any prime with p = 1 modulo 2^32 - 1 is exposed the same way. The scalar
fields of BN254 and BLS12-381 are not (their residues are 557243167 and
774034603), but the 64-bit field mode of later work would meet this prime.

Merged operand and modulus flops. At ``WORD_W = 64`` the residue of a 64-bit
value in carry-save form is the value itself (sum = bits 31:0, carry = bits
63:32). The residue registers ``lane_r{u,v,w}_pair_s1`` then hold the same
bits as ``lane_{u,v,w}_s1``, and ``lane_rp_sum`` and ``lane_rp_carry`` the same
bits as ``lane_p``, so synthesis merges each pair into one flop. A stuck merged
flop corrupts the data and its residue alike, and the lane computes a
consistent wrong answer. This defeats the intent of taking the residues before
the first register. At ``WORD_W = 256`` the residue is reduced by a
carry-save tree and no such merge can occur. The full list has 512 faults on
these 256 flops.

Input ports. A stuck port bit is a wrong operand. The lane sees the same value
in its data and its residue, so no lane check can flag it. These faults belong
to the operand selection in ``cpn_pe`` and the buffers ahead of it.

Not done
--------

- The full fault list was not graded, only the sample above. On the CPU time
  measured here the full list needs about 170 CPU minutes, so about 25 minutes
  on 8 idle cores. This was not run.
- Only stuck-at faults on net stems. Fanout-branch, transition, bridging,
  multiple and transient faults were not simulated.
- The 256-bit lane was not graded. The causes above carry over by argument
  only: the merge does not occur there, and the quotient blind spot needs
  p = 1 modulo 2^32 - 1.
- Operands are uniform below p. Corner values (0, 1, p - 1) were not
  weighted.
- The operand selection, control pipeline and tag path of ``cpn_pe`` are
  outside the graded netlist.
- The netlist comes from Yosys with generic cells, not from the ASAP7
  synthesis. Whether that flow also merges the residue flops was not checked.

Running
-------

``make fault-grade`` runs outside CI. It synthesizes the netlist into
``build/fault/lane64.v``, runs the grading on ``FAULT_SAMPLE`` faults
(20,000 by default, 0 for all) and writes ``build/fault/summary.txt`` and
``build/fault/misses.txt``. It fails if the fault-free netlist disagrees with
the model or flags, if the pipeline is not balanced, if the cycle-by-cycle
cross-check disagrees, or if the overall coverage is below 99 %. It needs
Yosys and the Python packages kyupy (0.0.5, whose internal simulation kernel
it calls) and numba.
