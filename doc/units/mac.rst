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
``ri_mac_top``   valid pipeline, clock gate, per-slot weight registers with the
                 BF16 and FP8 weight decodes, cell array, one ``ri_mac_bf16``
                 per four cells and lane, one ``ri_mac_fp8`` per two cells and
                 lane
``ri_mac_cell``  one cell: activation register, multiply, product registers;
                 parameter ``SIG``: 9 x 9 signed multiplier that also takes
                 BF16 significands (the first cell of each BF16 MAC), else
                 8 x 8 signed
``ri_mac_bf16``  exponent, special cases and binary32 assembly of one BF16
                 product (``bmul``) around the significand product of cell
                 ``4j``
``ri_mac_fp8``   activation decode, exponent, special cases and result of one
                 FP8 product (``fmul8``) around the significand product of
                 cell ``2j``
================ ==============================================================

Ports
-----

``i_clk``, ``i_rst_n``; ``i_test_en`` (scan test: the datapath clock gate is forced
open); operands ``i_valid``, ``i_dtype``, ``i_fp8``, ``i_act_e5m2``, ``i_wt_e5m2``,
``i_slot_valid [S]``, ``i_wt [S][16]``,
``i_wpoison [S]``, ``i_act [S][L][8]``, ``i_act_poison [S][L]``; products ``o_valid``,
``o_prod [S][L][32]``, ``o_prod_poison [S][L]``. No output depends combinationally on an
input: every output is a register ANDed with a registered valid bit.

Numerics
--------

``i_dtype`` selects the mode for the whole group (``DT_INT8`` or ``DT_BF16``); ``i_fp8``
with ``DT_INT8`` selects FP8 (asserted: never with ``DT_BF16``), ``i_act_e5m2`` and
``i_wt_e5m2`` the operand formats (0 E4M3, 1 E5M2). The three come from the bitmap
scheduler's delay line with the group, like ``i_dtype``.

INT8: signed 8 x 8 bits, exact 16-bit product, sign-extended into the 32-bit product
field (the reduction network adds products modulo 2^32). Only bits ``[7:0]`` of the
16-bit weight input are used. A product is poisoned when its weight or its activation
is: ``o_prod_poison[s][p] = i_wpoison[s] | i_act_poison[s][p]`` for a valid slot.

BF16 (cell mapping of the dataflow chapter, Slot grouping (BF16)): the four cells of
slot indices ``4j .. 4j+3`` of a lane form BF16 MAC ``j`` (8 per lane on
Vision-inference, 1 on Sensor-hub). Its weight is ``i_wt[4j][15:0]``, its validity
``i_slot_valid[4j]``, its activation ``{i_act[4j+1][p], i_act[4j][p]}``; the product is
``bmul(w, x)`` of the numerics chapter (Binary32 operations), in ``o_prod[4j][p]``: the
significand product on the multiplier of cell ``4j``, the rest in ``ri_mac_bf16``
(Significand product below). ``o_prod_poison[4j][p] = i_wpoison[4j] |
i_act_poison[4j][p] | i_act_poison[4j+1][p]`` (the dataflow chapter puts the poison of
a BF16 activation on index ``4j``; including ``4j+1`` only makes the array independent
of what the window drives there). ``o_prod`` and ``o_prod_poison`` of indices
``4j+1 .. 4j+3`` are zero in a BF16 group, and so is index ``4j`` of an empty BF16 slot.
An assertion checks that a BF16 group sets no slot valid bit outside the indices ``4j``.

FP8 (cell mapping of the dataflow chapter, Slot grouping (FP8)): the two cells of slot
indices ``2j`` and ``2j+1`` of a lane form FP8 MAC ``j`` (16 per lane on
Vision-inference, 2 on Sensor-hub), two per four cells. Its weight is the byte
``i_wt[2j][7:0]``, its validity ``i_slot_valid[2j]``, its activation the byte
``i_act[2j][p]``; the product is ``fmul8(w, x)`` of the numerics chapter (FP8) in
``o_prod[2j][p]``, exact (subnormal inputs honoured; E4M3 NaN ``0x7F``/``0xFF``; E5M2
infinities and NaNs; NaN in or zero times infinity gives ``0x7FC00000``; a zero product
has the sign ``s_w xor s_x``). ``o_prod_poison[2j][p] = i_wpoison[2j] |
i_act_poison[2j][p]``. ``o_prod`` and ``o_prod_poison`` of index ``2j+1`` are zero, and so
is index ``2j`` of an empty FP8 slot; an assertion checks that an FP8 group sets no odd
slot valid bit.

Pipeline
--------

============= =========================================================================
stage         registers (loaded only for a valid slot, ``i_valid & i_slot_valid[s]``)
============= =========================================================================
input ``t``   ``i_valid``, ``i_dtype``, ``i_slot_valid``, ``i_wt``, ``i_wpoison`` from the
              scheduler's delay line, ``i_act``, ``i_act_poison`` from the window
              select stage
1 (``t+1``)   weight and weight poison per slot (shared by the slot's lanes; slot
              ``4j`` also holds the high weight byte of a BF16 group; FP8: slot ``2j``
              the weight's significand, slot ``2j+1`` its sign and exponent code),
              activation and activation poison per cell (BF16: cells ``4j`` and
              ``4j+1`` of a valid BF16 slot; FP8: cell ``2j``)
2 (``t+2``)   16-bit product and its poison per cell. INT8: the multiply is the only
              logic. BF16: the significand product on cell ``4j``'s multiplier, then
              ``ri_mac_bf16`` (exponent sum with the normalization bit as carry,
              one-bit normalization, range and special cases) between stage 1 and
              stage 2; the binary32 product is stored as its low half in cell ``4j`` and
              its high half in cell ``4j+1``. FP8: the activation decode of
              ``ri_mac_fp8``, the significand product on cell ``2j``'s multiplier,
              then exponent sum, one-bit normalization and special cases; the product's
              BF16 encoding is stored in cell ``2j``
3 (``t+3``)   output register per cell; INT8 ``o_prod`` is the sign-extended register
              ANDed with the stage-3 slot valid bit; BF16 ``o_prod[4j]`` is the pair of
              output registers of cells ``4j+1`` and ``4j``; FP8 ``o_prod[2j]`` is the
              output register of cell ``2j`` followed by 16 zero bits; ``o_valid`` is
              the stage-3 valid bit
============= =========================================================================

The valid bits (``i_valid``, the BF16 and FP8 mode bits and the slot valid bits, three
stages each) are reset and run on the free clock; the operand and product registers are
datapath registers without reset on the gated clock, each with its slot's valid bit as
enable. An 8 x 8 or 9 x 9 multiply fits well within one stage at 400 MHz, and so does
the BF16 product (the significand multiply, then a 10-bit exponent sum with the
normalization bit as its carry, one 2:1 select and the special-case select); the third
stage makes the reduction network start from a register.
The mode is the same for the whole array in every stage, so groups of the three modes
may follow each other in consecutive cycles; the FP8 activation format is registered
with stage 1 (the only stage that reads it).

Significand product
-------------------

The BF16 MACs have no multiplier of their own: the significand product is made on the
INT8 multiplier of the first cell of the MAC. Cells of slot indices ``4j`` (parameter
``SIG``) have a 9 x 9 signed multiplier; the other cells keep the 8 x 8 signed one. In
INT8 mode a ``SIG`` cell multiplies its sign-extended bytes, ``{w[7], w} x {a[7], a}``
(the 16-bit product is that of the 8 x 8 multiply). While stage 1 holds a BF16 group it
multiplies ``{0, 1, w[6:0]} x {0, 1, x[6:0]}``: the weight's and activation's low bytes
hold the fractions in bits ``[6:0]`` and the exponent's low bit in bit 7, which the
operand selection replaces by the hidden bit, so the product is the exact unsigned 8 x
8-bit significand product, in ``[2^14, 2^16)`` (two gates per operand select the mode).

``ri_mac_bf16`` takes that product with the weight's decode, made once per slot and
shared by its lanes (sign, ``ew + 1``, zero or subnormal, infinity, NaN), and the
activation's two stage-1 bytes (cells ``4j`` and ``4j+1``). With ``norm`` the product's
bit 15, the result exponent is ``ew + ex - 127 + norm = u - 128`` for
``u = (ew + 1) + ex + norm``: the range checks compare ``u`` with 128 (below 2^-126:
zero) and 383 (2^128 or more: infinity) and the exponent field is ``u[7:0]`` with bit 7
inverted; the fraction is the product shifted by ``norm``. The special cases are those
of ``bmul``. Bits ``[7:0]`` of a BF16 product are always zero (16 of the 24 significand
bits are filled), so cell ``4j`` stores ``{p[15:8], 8'b0}`` and cell ``4j+1`` stores
``p[31:16]``; the common cell ``ri_bf16_mul`` is not used by the array (the
post-processor still uses it).

Logic form (area): the result of ``ri_mac_bf16`` is selected by AND-OR terms (NaN;
infinity, from an infinite operand or ``u >= 383``; zero, from a zero operand or
``u <= 128``; else the normal product) instead of a priority chain, and the range checks
are written bit by bit (``128 = 0_1000_0000``, ``383 = 1_0111_1111``) instead of
comparison operators; the weight's ``ew + 1`` (once per slot) is a ripple of half
adders. The synthesis flow maps comparison and adder operators to a parallel-prefix
(Kogge-Stone) carry network; measured effects are in Area below. The lane's exponent sum
``u`` stays an adder operator: written as a ripple-carry chain it gave more cells, not
fewer (11,095 against 10,988; the cause in the mapping was not analysed).

In a BF16 group the weight register of slot ``4j+1`` loads zero (and no poison): its
cells hold the high activation bytes, and a zero weight keeps their INT8 multipliers
from toggling. That costs one gate per weight bit and slot instead of operand isolation
in every lane. The exponent logic of ``ri_mac_bf16`` is not isolated: it sees the INT8
activations of cells ``4j`` and ``4j+1`` in INT8 mode, so its exponent adder and decode
toggle then; isolating them would cost 16 AND gates per BF16 MAC and lane, against the
area goal below.

FP8 product
-----------

The FP8 MACs have no multiplier of their own either: the product of the two 4-bit
significands is made on the INT8 multiplier of cell ``2j`` (the ``SIG`` multiplier for
``j`` even, the 8 x 8 one for ``j`` odd).

* Weight, once per slot at the stage-1 weight registers: the common cell ``ri_fp8_dec``
  (``f8bf``) gives the BF16 encoding of the weight, a zero or a normal value (an FP8
  subnormal is normalized). Slot ``2j``'s register loads the significand
  ``{0000, 1, f[2:0]}`` (zero for a zero, infinity or NaN), slot ``2j+1``'s the sign and a
  7-bit exponent code: the biased BF16 exponent minus 16 (``ew + 111``, 95..126) for a
  finite non-zero weight, 0 for a zero, 1 for a NaN, 127 for an infinity. The code is
  decoded once per slot (sign, exponent, zero, infinity, NaN) for the slot's lanes.
* Activation, per lane in ``ri_mac_fp8`` from the stage-1 byte of cell ``2j``: sign,
  zero, infinity, NaN, the normalized significand ``{1, f[2:0]}`` (a subnormal's leading
  one becomes the hidden bit: a shift by 0 to 2 places, E4M3, or 0 to 1, E5M2) and the
  exponent code ``ex + 16`` (0..31). In FP8 mode the multiplier's activation operand is
  that significand instead of the byte (a 2:1 select of four bits).
* Result: the product ``P`` of the significands is in ``[64, 225]``, so ``norm = P[7]`` is
  the one normalization bit, the biased exponent is ``(ew + 111) + (ex + 16) + norm``
  (95..158, no range check: every FP8 product is a normal binary32 value) and the
  fraction is ``P[6:0]`` or ``{P[5:0], 0}``. Every FP8 product has at most eight
  significant bits, so it is exact in BF16: cell ``2j``'s 16-bit stage-2 register stores
  its BF16 encoding (the special cases select NaN ``0x7FC0``, infinity of the product's
  sign or zero of the product's sign), and ``o_prod[2j]`` is that encoding followed by 16
  zero bits.

The weight register of slot ``2j+1`` holds the exponent code in FP8 mode, so the INT8
multipliers of cells ``2j+1`` (whose activation registers do not load) see it: they
toggle when the code changes, as in INT8 mode with an idle lane. The exponent logic of
``ri_mac_fp8`` sees the INT8 and BF16 activations of cell ``2j`` in the other modes and is
not isolated (as for ``ri_mac_bf16``).

Operand gating
--------------

An empty slot (``i_slot_valid[s]`` low, or ``i_valid`` low) loads none of its registers
in any stage, so its multipliers see no toggling inputs, and its products are forced to
zero and unpoisoned at the output. A marker group (no valid slot) passes as ``o_valid``
with all products zero. Between the modes: while stage 1 holds a BF16 group the
multiplier of cell ``4j`` makes the significand product, that of cell ``4j+1`` multiplies
by the zero weight of its slot, and cells ``4j+2`` and ``4j+3`` load nothing; in an FP8
group cells ``2j+1`` load nothing.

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
* a BF16 group has no slot valid bit outside the indices ``4j``; an FP8 group none outside
  the indices ``2j``, and it comes with ``DT_INT8``;
* in a BF16 group the significand product of cell ``4j`` is at least 2^14 and the weight
  register of slot ``4j+1`` is zero and unpoisoned;
* a NaN product of ``ri_mac_bf16`` is the canonical quiet NaN;
* a finite non-zero FP8 product has a significand product of at least 64 and a biased
  exponent in 95..158;
* no stage register enable while the clock gate enable is low;
* an empty slot gives zero, unpoisoned products in every lane.

Area
----

Cells, area and setup slack of both configurations: (README, synthesis table).

The goal for the array is 5 % above the INT8-only cell count (one BF16 MAC per four cells
without a multiplier of its own): at most 10,832 cells at Sensor-hub and 334,819 at
Vision-inference (INT8 alone 10,316 and 318,875; at Sensor-hub a copy of the tree with
the BF16 mode bit tied to INT8 and every cell 8 x 8, through the flow's synthesis step
only, gave 10,261).

Before the FP8 mode (``make synth``'s script, ``bash syn/run_synth.sh mac:1``), the
Sensor-hub array had 750 flip-flops, its worst path ran from the clock-gate cell into a
stage-2 product register (27 logic levels) and its clock-gate cell had +1,513.7 ps at its
enable. It was 6.1 % above 10,316 (6.6 % above 10,261), so the goal was not met at
Sensor-hub; at Vision-inference (``mac:0``) it was 2.9 % above 318,875. The BF16 variants
tried, through the same flow step at Sensor-hub (cells): the priority-chain select with
comparison operators and ``ew + 1`` as an adder operator, 11,131; that RTL with the BF16
product forced to zero, which removes ``ri_mac_bf16`` and the logic feeding it, 10,241, so
nearly all of the extra 625 to 680 cells (about 160 per BF16 MAC and lane) are the
exponent sum, decode, range checks, normalization and special-case selects and their
stage-2 selects, and the wider multiplier of cell ``4j`` costs almost nothing; AND-OR
select with bit-by-bit range checks, 10,988; the same with the lane's exponent sum as an
explicit ripple-carry chain, 11,095 (kept as an adder operator); adding the ripple
``ew + 1``, 190 fewer than the priority-chain select (the RTL before the FP8 mode). Two
further changes, cell ``4j`` keeping its own low product byte in a BF16 group (the output
dropping it) and cell ``4j+1`` keeping its own stage-2 poison, gave 10,944 and 10,965 in
two combinations and were not kept. Run-to-run differences of this size (tens of cells)
follow from the flow's delay-driven technology mapping, not from the logic alone. Not tried:
moving the BF16 assembly between stages 2 and 3 so that its selects merge with the stage-3
register inputs, and splitting the significand product over the four cells' 8 x 8
multipliers.

FP8 mode. The FP8 MACs add, per FP8 MAC and lane, the activation decode, the exponent sum
and result select of ``ri_mac_fp8``, a 4-bit operand select at the multiplier of cell
``2j`` and a 16-bit stage-2 select in cells ``4j + 2`` (cells ``4j`` choose between the
BF16 low half and the FP8 product), and per slot the weight decode and its register
selects. In the ``make synth`` runs of the FP8 RTL (``bash syn/run_synth.sh mac:1`` and
``mac:0``) they add 1,671 cells (15.3 %, about 210 per FP8 MAC and lane) at Sensor-hub
and 49,500 (15.1 %) at Vision-inference to the array before the FP8 mode, which puts it
22.3 % and 18.4 % above INT8 alone; the worst path runs from a stage-1 mode bit into a
stage-2 product register (Sensor-hub: the BF16 mode bit into cell ``4j+1``, 29 logic
levels; Vision-inference: the FP8 mode bit into a cell ``4j``, 37 levels); the clock-gate
cell has +1,509.0 ps (Sensor-hub) and +1,355.8 ps (Vision-inference) at its enable; no
input-to-output path. Not tried: computing the product of FP8 slot ``2j`` (``j`` even) in
the idle ``ri_mac_bf16`` of its cells with a per-lane ``f8bf`` of the activation, which
would leave dedicated FP8 logic to half of the FP8 MACs.

Verification
------------

The unit is verified at the top level by the system testbench: its INT8, BF16 and FP8
modes run in the top-level tests of ``make test`` in both configurations.
``ri_bf16_mul``, the reference implementation of ``bmul`` in the repository, is checked
against an independent C model by the unit test ``fp_bmul``. The repository has no unit
bench of the array. Checks run outside the repository (on the RTL before the FP8 mode unless
stated):

* combinational equivalence, by a Yosys SAT miter over all 2^32 operand pairs, of
  ``ri_mac_bf16`` fed with a copy of the weight decode of ``ri_mac_top`` and the
  significand product of a ``SIG`` cell's operand selection and 16-bit multiply, against
  ``ri_bf16_mul`` with ``STAGES`` = 0: proved equal; a planted fault in the underflow
  check (``u[6:1]`` for ``u[6:0]``) gave a counterexample.

* ``ri_mac_top`` against a behavioural model (INT8: the signed 8 x 8 product; BF16: the
  C reference ``bmul`` of the ``fp`` unit bench; poison as stated above), every product
  and poison bit compared every cycle: at Sensor-hub, 100,000 cycles of random groups
  (75 % valid, INT8 or BF16 chosen per group, 70 % of the slots valid, 5 % poison, BF16
  operands biased to zero, subnormal, infinite, NaN and range-end exponents, idle
  stretches that stop the gated clock, ``i_test_en`` high in the second half): no
  mismatch (101,008 BF16 products); at Vision-inference, 20,000 cycles of the same
  random groups (10.2 million product comparisons, 645,824 of them BF16): no mismatch;
  every BF16 weight and activation pair once (2^32 products, 33.6 million cycles of
  eight weights by sixteen activations) on an intermediate form (the lane's exponent sum
  as a ripple-carry chain, cell ``4j``'s low product byte and cell ``4j+1``'s stage-2
  poison without a select): no mismatch; on the RTL before the FP8 mode, every pair of
  one weight in eight (2^29 products): no mismatch. On the priority-chain RTL the same
  random bench passed, and dropping the high activation byte's poison gave 960 mismatches.

* FP8, on the RTL with the FP8 mode: ``ri_mac_top`` against ``ri_fp8_mul`` (the
  specification's reference form of ``fmul8``, checked by the ``fp8`` unit bench against
  its C reference), ``ri_bf16_mul`` and the signed 8 x 8 product, every product and
  poison bit compared every cycle: first every weight byte times every activation byte in
  each of the four format pairs (262,144 FP8 products), then 200,000 cycles of random
  groups (8 % idle cycles and idle stretches, INT8, BF16 or FP8 chosen per group, 70 to
  80 % of the slots valid, 5 % poison per operand, random formats per group, special and
  range-end weights biased in, ``i_test_en`` high in the second half). Sensor-hub (seed
  5): 655,744 FP8, 196,700 BF16 and 684,124 INT8 products, no mismatch; Vision-inference
  (seed 7): 12.8 million FP8, 6.2 million BF16 and 22.1 million INT8 products, no
  mismatch. The same bench on a copy with a planted fault (the exponent code of the
  smallest E5M2 subnormal 1 instead of 0) gave 2,262 mismatches.
