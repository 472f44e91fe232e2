Fault grading of the butterfly checks
=====================================

Every butterfly lane (``cpn_pe_lane``) checks its own arithmetic, so that a
permanent fault in a lane shows up as a flag rather than as a wrong
coefficient. The checks compare residues of the operands with residues of the
results.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Check
     - Flag
     - Relation tested
   * - Multiply
     - ``lane_err_residue``
     - v w = (q + corr) p + m, modulo 2^64 - 1
   * - Remainder
     - ``lane_err_residue``
     - the Barrett candidate that gives m has no bit set above the word
   * - Add and subtract
     - ``lane_err_residue``
     - x = u + m - cx p and y = u - m + cy p, modulo 2^32 - 1
   * - Range
     - ``lane_err_range``
     - x < p and y < p

The residues of the operands and of p do not come from the lane's own data
ports. ``cpn_pe`` takes them from every operand source (``cmp_*``, ``fill_*``,
``drain_*``) and from ``ctx_p``, ahead of the operand select, and hands them to
the lane in carry-save form. The lane registers them apart from the operands.
A stuck bit at a lane data port, or in a lane operand register, then gives the
data a value that its residue does not match.

.. list-table:: Residue ports of ``cpn_pe_lane``
   :header-rows: 1
   :widths: 18 10 72

   * - Port
     - Bits
     - Content
   * - ``ctx_rp``
     - 128
     - p modulo 2^64 - 1, carry word in bits 127:64
   * - ``lane_ru``
     - 64
     - u modulo 2^32 - 1, carry word in bits 63:32, zero when u is zero
   * - ``lane_rv``
     - 128
     - v modulo 2^64 - 1, carry word in bits 127:64
   * - ``lane_rw``
     - 128
     - w modulo 2^64 - 1, carry word in bits 127:64

Any split of a residue into sum and carry words is valid. A port left at zero
makes nearly every operation with a non-zero operand flag, so a lane that is
wired without its residues fails loudly instead of passing unchecked results.

The requirement is that at least 99 % of the single stuck-at faults that
change x or y in a 64-bit-modulus lane are flagged. We grade this by fault
simulation of the gate-level netlist with kyupy.

Why the multiply check is modulo 2^64 - 1
-----------------------------------------

With the multiply check modulo 2^32 - 1 alone, a quotient error d that is a
multiple of 2^32 went unseen with p = 2^64 - 2^32 + 1. For this p,
p - 1 = 2^32 (2^32 - 1). The error changes q p by d plus a multiple of
2^64 (2^32 - 1). The remainder keeps only its low 64 bits, and the part
dropped is 0 modulo 2^32 - 1, so the check balanced while the remainder had
moved by d. Any prime with p = 1 modulo 2^32 - 1 is exposed the same way. The
scalar fields of BN254 and BLS12-381 are not, but the 64-bit field mode of
later work would meet this prime.

Working modulo 2^64 - 1 = (2^32 - 1)(2^32 + 1) keeps the old check and adds
one modulo 2^32 + 1, for which p = 3. The remainder check tests the dropped
bits directly: the selected candidate must be below 2^W. The pe unit test
flips a quotient bit at 32 or above with this prime and requires every wrong
result of the lane to be flagged.

Each 64-bit residue is resolved by a two-stage adder (32-bit halves, then the
end-around carry). A residue product takes sixteen 16 x 16 tiles, and each
tile has its own copy of its operand chunks.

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
     - 128,023
   * - Flops
     - 15,833
   * - Nets (fault sites)
     - 144,634
   * - Stuck-at faults (two per net)
     - 289,268

Yosys merges registers with equal inputs even when they carry a keep
attribute, so the per-tile operand copies of the residue multipliers become
one flop per bit in this netlist. The residue and operand registers have
different inputs and stay apart.

Method
------

The lane is a feed-forward pipeline with no reset and no feedback, and its
field constants are static while results are pending. The grading script
(``dv/fault/grade.py``) first checks this on the netlist: every gate must see
the same register depth from the operand ports and the operand residue ports
on all of its inputs (nets fed only by the constants are exempt), and every
output must sit at depth ``CPN_PE_LAT`` (30). A balanced pipeline computes
each operation exactly as the same netlist with its flops replaced by wires,
and a stuck flop or gate acts the same way on every operation that passes. We
therefore grade the unrolled netlist, one pattern per operation, with kyupy's
bit-parallel logic simulator.

The unrolling is cross-checked on the real flops. The fault-free netlist and
16 faults (half of them drawn from those that change an output) are run cycle
by cycle as 64 parallel streams of 32 operations plus 30 drain cycles, and
the wrong and flagged patterns must match the unrolled run exactly.

Patterns:

- 2,048 operations, seed 1, with p = 2^64 - 2^32 + 1 on half of them and a
  random 64-bit prime (0xc8dbac252265b1fd) on the other half. The prime is
  fixed per stream of the cross-check.
- mu = floor(4^k / p) with k the bit length of p, as software loads them.
- Half of the operations are butterflies with u, v and w uniform below p.
  The other half are multiplies, driven as ``cpn_pe`` drives them (u = 0 and
  a zero residue of u).
- Every residue port gets the right residue, split into a random sum word
  and the matching carry word. The split of ``ctx_rp`` is fixed per prime.
- The fault-free netlist must give x = (u + v w) mod p and y = (u - v w) mod p
  on every pattern with both flags low, against a Python model.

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
     - x and y are right in every pattern. A fault in the check logic, the
       residue ports or the range comparators can only raise a flag, so it
       counts here.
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

The run graded a uniform random sample of 20,000 of the 289,268 faults
(seed 1). It took 11.7 minutes with two worker processes on a machine shared
with other jobs, of which about 2 minutes are netlist reading and compilation
of the simulator. The fault-free netlist matched the model on all 2,048
patterns without a flag, and the cycle-by-cycle cross-check agreed.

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
   * - Both primes
     - 11,218
     - 8,782
     - 8,782
     - 0
     - 0
     - 0
     - 100.00 %
   * - p = 2^64 - 2^32 + 1 only
     - 11,861
     - 8,139
     - 8,139
     - 0
     - 0
     - 0
     - 100.00 %
   * - Random prime only
     - 11,675
     - 8,325
     - 8,325
     - 0
     - 0
     - 0
     - 100.00 %

The 95 % Wilson interval of the overall figure is 99.96 % to 100.00 %, so the
requirement of 99 % is met on this sample. In every flagged fault the
residue flag was raised in a wrong pattern.

Misses
------

The sample holds no miss, so ``build/fault/misses.txt`` has only its head
line. When there are misses, each line gives the net, the stuck value, the
driving cell, the submodule of the flops it feeds and, for each pattern set,
the number of wrong patterns, the first wrong and the first flagged pattern.

A 5,000-fault sample graded before the residues moved out of the lane had
18 misses in two classes, both closed since:

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - Class
     - Misses
     - Cause
   * - Merged residue flops
     - 8
     - ``lane_r{u,v,w}_pair_s1`` held the same bits as ``lane_{u,v,w}_s1``
       at 64 bits, and synthesis merged each pair
   * - Input ports
     - 10
     - A stuck bit of ``lane_u``, ``lane_v`` or ``lane_w`` reached the data
       and its residue alike

The quotient errors with p = 2^64 - 2^32 + 1, which made 381 of the 461
misses of the earlier 20,000-fault sample, had already gone from that run.

Faults that can still escape, by argument only:

- a stuck bit ahead of the lane that reaches an operand and its residue
  alike: the select lines of ``cpn_pe`` and the buffers before it
- a fault that moves v w - (q + corr) p - m by a non-zero multiple of
  2^64 - 1 and leaves the selected remainder below 2^W
- a fault that moves x or y by a non-zero multiple of 2^32 - 1 and leaves it
  below p

Not done
--------

- The full fault list was not graded, only the sample above. At the rate
  measured here it takes about 2.2 hours with two worker processes, which did
  not fit the time we had on a shared machine.
- Only stuck-at faults on net stems. Fanout-branch, transition, bridging,
  multiple and transient faults were not simulated.
- The 256-bit lane was not graded.
- Operands are uniform below p. Corner values (0, 1, p - 1) were not
  weighted.
- The residue trees and the operand select of ``cpn_pe``, its control
  pipeline and its tag path are outside the graded netlist. A fault in the
  select lines acts on an operand and its residue alike and is left to the
  tile checks.
- The netlist comes from Yosys with generic cells, not from the ASAP7
  synthesis.

Running
-------

``make fault-grade`` runs outside CI. It synthesizes the netlist into
``build/fault/lane64.v``, runs the grading on ``FAULT_SAMPLE`` faults
(20,000 by default, 0 for all) with ``JOBS`` worker processes, and writes
``build/fault/summary.txt`` and ``build/fault/misses.txt``. It fails if the
fault-free netlist disagrees with the model or flags, if the pipeline is not
balanced, if the cycle-by-cycle cross-check disagrees, or if the overall
coverage is below 99 %. It needs Yosys and the Python packages kyupy (0.0.5,
whose internal simulation kernel it calls) and numba.
