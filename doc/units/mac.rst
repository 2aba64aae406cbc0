MAC array
=========

The MAC array (``rtl/mac``, top ``ri_mac_top``) multiplies the weight of every slot by
the activation of every pixel lane: ``NUM_SLOTS x NUM_LANES`` cells (32 x 16 on
Vision-inference, 4 x 4 on Sensor-hub). It has no handshake and never stalls: operands
presented in cycle ``t`` leave as products in cycle ``t + MAC_LAT`` (``MAC_LAT`` = 3),
aligned with the row tags the bitmap scheduler delays for the accumulator.

================ ==============================================================
module           function
================ ==============================================================
``ri_mac_top``   valid pipeline, clock gate, per-slot weight registers, cell
                 array, one BF16 multiplier per four cells and lane
``ri_mac_cell``  one cell: activation register, 8 x 8 multiply, product registers
``ri_bf16_mul``  common cell (``rtl/common``): ``bmul``, used with ``STAGES`` = 0
================ ==============================================================

Ports
-----

``i_clk``, ``i_rst_n``; ``i_test_en`` (scan test: the datapath clock gate is forced
open); operands ``i_valid``, ``i_dtype``, ``i_slot_valid [S]``, ``i_wt [S][16]``,
``i_wpoison [S]``, ``i_act [S][L][8]``, ``i_act_poison [S][L]``; products ``o_valid``,
``o_prod [S][L][32]``, ``o_prod_poison [S][L]``. No output depends combinationally on an
input: every output is a register ANDed with a registered valid bit.

Numerics
--------

``i_dtype`` selects the mode for the whole group (``DT_INT8`` or ``DT_BF16``).

INT8: signed 8 x 8 bits, exact 16-bit product, sign-extended into the 32-bit product
field (the reduction network adds products modulo 2^32). Only bits ``[7:0]`` of the
16-bit weight input are used. A product is poisoned when its weight or its activation
is: ``o_prod_poison[s][p] = i_wpoison[s] | i_act_poison[s][p]`` for a valid slot.

BF16 (cell mapping of the dataflow chapter, Slot grouping (BF16)): the four cells of
slot indices ``4j .. 4j+3`` of a lane form BF16 MAC ``j`` (8 per lane on
Vision-inference, 1 on Sensor-hub). Its weight is ``i_wt[4j][15:0]``, its validity
``i_slot_valid[4j]``, its activation ``{i_act[4j+1][p], i_act[4j][p]}``; the product is
``bmul(w, x)`` of the numerics chapter (Binary32 operations), computed by
``ri_bf16_mul``, in ``o_prod[4j][p]``. ``o_prod_poison[4j][p] = i_wpoison[4j] |
i_act_poison[4j][p] | i_act_poison[4j+1][p]`` (the dataflow chapter puts the poison of
a BF16 activation on index ``4j``; including ``4j+1`` only makes the array independent
of what the window drives there). ``o_prod`` and ``o_prod_poison`` of indices
``4j+1 .. 4j+3`` are zero in a BF16 group, and so is index ``4j`` of an empty BF16 slot.
An assertion checks that a BF16 group sets no slot valid bit outside the indices ``4j``.

Pipeline
--------

============= =========================================================================
stage         registers (loaded only for a valid slot, ``i_valid & i_slot_valid[s]``)
============= =========================================================================
input ``t``   ``i_valid``, ``i_dtype``, ``i_slot_valid``, ``i_wt``, ``i_wpoison`` from the
              scheduler's delay line, ``i_act``, ``i_act_poison`` from the window
              select stage
1 (``t+1``)   weight and weight poison per slot (shared by the slot's lanes; slot
              ``4j`` also holds the high weight byte of a BF16 group), activation and
              activation poison per cell (BF16: cells ``4j`` and ``4j+1`` of a valid
              BF16 slot)
2 (``t+2``)   16-bit product and its poison per cell. INT8: the 8 x 8 multiply is the
              only logic. BF16: ``ri_bf16_mul`` (8 x 8 significand multiply, exponent
              sum, one-bit normalization, range and special cases) between stage 1 and
              stage 2; the binary32 product is stored as its low half in cell ``4j`` and
              its high half in cell ``4j+1``
3 (``t+3``)   output register per cell; INT8 ``o_prod`` is the sign-extended register
              ANDed with the stage-3 slot valid bit; BF16 ``o_prod[4j]`` is the pair of
              output registers of cells ``4j+1`` and ``4j``; ``o_valid`` is the stage-3
              valid bit
============= =========================================================================

The valid bits (``i_valid``, the BF16 mode bit and the slot valid bits, three stages
each) are reset and run on the free clock; the operand and product registers are
datapath registers without reset on the gated clock, each with its slot's valid bit as
enable. An 8 x 8 multiply fits well within one stage at 400 MHz, and so does the BF16
product (the significand multiply runs beside the 9-bit exponent sum; normalization is
one 2:1 select); the third stage makes the reduction network start from a register.
The mode is the same for the whole array in every stage, so a BF16 group and an INT8
group may follow each other in consecutive cycles. The BF16 MAC shares the registers of
its cells but not their INT8 multipliers: each BF16 MAC has its own 8 x 8 unsigned
significand multiplier and exponent logic (128 on Vision-inference, 4 on Sensor-hub),
which keeps the INT8 cell unchanged and uses the one verified ``bmul`` implementation.

Operand gating
--------------

An empty slot (``i_slot_valid[s]`` low, or ``i_valid`` low) loads none of its registers
in any stage, so its multipliers see no toggling inputs, and its products are forced to
zero and unpoisoned at the output. A marker group (no valid slot) passes as ``o_valid``
with all products zero. Operand isolation between the modes: while stage 1 holds a
BF16 group, the INT8 multipliers of cells ``4j`` and ``4j+1`` see zero operands; while it
holds an INT8 group (or nothing), the BF16 multipliers see zero operands. Cells ``4j+2``
and ``4j+3`` load nothing in a BF16 group.

Clock gating
------------

The datapath registers (weight, activation, product and output registers) are clocked
by ``ri_clk_gate`` with the enable ``i_valid | valid_r[0] | valid_r[1]``: a register of
stage ``k`` can only load in a cycle where stage ``k-1`` holds a group, so with no
operand in flight the whole datapath clock stops. ``i_test_en`` forces the gate open for
scan. The register enables (operand gating) are kept under the gated clock, so a group
with few valid slots still loads only those. The reset valid pipeline stays on
``i_clk``. An assertion checks that no register enable is high while the gate enable is
low.

Assertions
----------

* ``i_valid`` in cycle ``t`` gives ``o_valid`` in ``t + 3``, and no ``o_valid`` without it;
* slot valid bits are set only with ``i_valid``;
* a BF16 group has no slot valid bit outside the indices ``4j``;
* no stage register enable while the clock gate enable is low;
* an empty slot gives zero, unpoisoned products in every lane.

Synthesis estimate
------------------

With the BF16 mode and the clock gate, on a run of the project's unit
synthesis flow (stock OpenROAD flow synthesis on ASAP7, OpenSTA at the WC corner, 2.5 ns,
30 % port delays, no placement; the synthesis wrapper given the new ``i_test_en`` port
in a private copy, and the timing script's single-path-group check relaxed because the
clock gate adds a "gated clock" path group):

* Sensor-hub: 12,614 cells (10,316 before, INT8 only), worst register-to-register
  slack +1,104.6 ps, worst slack overall +307.7 ps on ``i_valid`` (input port, 750 ps
  budget) into the clock-gate latch, which must settle by the falling clock edge;
* Vision-inference: 382,538 cells (318,875 before), register-to-register +1,104.6 ps,
  worst slack overall +254.7 ps on the same input-port path into the latch.

Inside the block ``i_valid`` comes from a scheduler register, so the latch input has most
of a cycle. The clock-gating check itself has +1,189.5 ps. The latch and AND are generic
cells: the wrapper is not yet mapped to the ASAP7 clock-gating cell. The
register-to-register path was not inspected.

Verification
------------

The unit is verified at the top level by the system testbench. During design private
checks (not part of the repository) were run:

* ``ri_bf16_mul`` against an independent C model of ``bmul`` (operands widened to
  double precision, exact product, then the range rules): 24.4 million operand pairs
  (random, exponent edge classes 0, 1, 2, 63..65, 126..128, 190..192, 253..255 with
  zero, full and random fractions, every weight against 64 such activations), all three
  ``STAGES`` values with a random enable; no mismatch.
* ``ri_mac_top`` on both configurations: 20,000 cycles of random INT8 and BF16 groups
  (70 % of slots valid, 5 % poison, BF16 operands with zero, subnormal, infinite, NaN
  and near-overflow exponents, idle stretches that stop the gated clock), every product
  and poison bit compared with a behavioural model using the same C ``bmul``, with
  ``i_test_en`` low and high; no mismatch. A mutant gate enable without ``valid_r[1]``
  was caught by the gate assertion.

With the BF16 mode and the clock gate in place (INT8 layers only, since the rest of the
block does not run BF16 yet, and with ``i_test_en`` left unconnected by the current top
level), the top-level tests matmul_v, dw3x3_v, sparse_rand50_v, perf_conv1x1_v,
matmul_s, conv3x3_s1_s, dw3x3_s, dense_int8_s and sparse_mix_s passed; perf_conv1x1_v
measured the same figures as before (97.9 % MAC utilization dense, 59.0 % of the dense
cycles at 50 % zeros).
