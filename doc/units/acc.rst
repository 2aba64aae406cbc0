Reduction and accumulator buffer
================================

``ri_acc_top`` merges the products of a slot group into the row sums (INT8) or quad sums
(BF16, FP8) of its output channels and read-modify-writes them into an accumulator entry; for
an INT4 layer the entry holds group partials and running sums, and a group that ends a
weight group folds the partials into the sums (INT4 layers, below). It accepts one group
per cycle; the group issuer must pause only while the error-report queue holds (Error
report queue). Sub-blocks, one file each in ``rtl/acc``:

============== ==========================================================================
module         function
============== ==========================================================================
ri_acc_ctl     stage-0 group (BF16/FP8 delay line), update RAM read, row valid bits, bank
               full flags, valid-bit look-ups of the update and drain paths
ri_acc_lane    one lane slice: the datapath of one pixel lane (the blocks below marked
               "slice"), one instance per lane
ri_acc_red     slice: INT8 segmented reduction network (masked adder tree per row)
ri_acc_bgrp    BF16/FP8 group strobe and row mask (in ``ri_acc_ctl`` and every ``ri_acc_bred``)
ri_acc_bred    slice: BF16 and FP8 quad reduction, per quad
               ``fadd(fadd(p0, p1), fadd(p2, p3))``
ri_acc_fadd_pt one ``fadd`` of the quad reduction with absent operands passed through
ri_acc_rmw     slice: read-modify-write pipeline: group stages, RAM output and decode
               stages with forwarding, adder-loop selects, shadow checks
ri_acc_rmw_add slice: stage U: row sums aligned to U, INT32 accumulate loop, FP32 old
               value select and ``ri_acc_facc``
ri_acc_rmw_wb  slice: write stage: SECDED encode, injection, RAM write port, last-write
               register
ri_acc_rmw_i4  slice: INT4 fold issue: the group's fields, partials and presence to
               ``ri_acc_fold`` (binary32 partial hold, late forward)
ri_acc_facc    slice: FP32 accumulate adders (two-stage ``fadd``, one per row or one)
ri_acc_fold    slice: INT4 group-end fold: ``smul`` per row, sum read-modify-write with
               forwarding, sum write
ri_acc_smul    ``smul(P, s)`` of one word (four registered parts)
ri_acc_mem     two banks of ``ACC_ROWS`` x 2 half-depth ``ri_ram_1r1w`` macros, read and
               write port sharing
ri_acc_drain   slice: drain path, register, SECDED decode, register
ri_acc_ecc_dec SECDED decode of the slice's words of an entry with an error summary
ri_acc_errq    uncorrectable-error report queue (internal FIFO 15, parity), three
               sources, hold of the group issue
============== ==========================================================================

Lane slices
-----------

Every word of an entry belongs to one pixel lane, and nothing in the datapath mixes
lanes: the reductions sum over slots per lane, the adders, SECDED coders and forwarding
selects work per word. The unit is therefore built as ``NUM_LANES`` identical lane slices
(``ri_acc_lane``, 16 Vision-inference, 4 Sensor-hub), each the reduction, read-modify-write
and drain datapath of one lane for all four rows of the entry, around one control block
(``ri_acc_ctl``), the RAMs (``ri_acc_mem``) and the report queue. A slice is the existing
sub-blocks elaborated for a configuration of one lane with the same entries, slots and
banks, so its stages, forwarding cases and latencies are those described below.

* ``ri_acc_ctl`` forms the group at stage 0 (an INT8 group in its port cycle, a BF16 group
  after the delay line), issues the RAM read of the update path, looks up the entry's row
  valid bits, and gives all of this to every slice. The slices run one group pipeline in
  step: slice 0's write address, row enables and full strobe address the RAMs and update
  the valid bits and full flags, and its stage flags give ``o_idle`` and ``o_upd_idle``
  (an assertion checks every slice against slice 0).
* Each slice writes its lane's words of the rows it writes; the RAM write is one write of
  the whole row (all lanes), as before.
* Read errors: each slice reports, per read path (update, INT4 fold, drain), its
  corrected words and its lowest uncorrectable row with that word's syndrome; the top
  sums the counts and picks the lowest word index ``r * NUM_LANES + p`` over the slices,
  which is the lowest uncorrectable word of the entry, as the error report defines it.
* Injection targets word 0 (row 0, lane 0): only slice 0 has ``i_inj_acc`` high.

The slices are the unit's repeated sub-unit for layout: a slice and the rest (control,
RAMs, report queue and merge) can be laid out separately from the same configuration and
constraints (see Synthesis).

The common cell ``ri_fp32_add`` (``rtl/common``) is the binary32 adder of the quad
reduction and the FP32 accumulate path.

FP8 groups
----------

An FP8 group (``grp.fp8`` with ``grp.dtype = DT_INT8``, dataflow chapter, Slot grouping
(FP8)) takes the BF16 path of the unit: its products are exact binary32 values
(``fmul8``, numerics chapter, FP8), its quad sums ``fadd(fadd(p0, p1), fadd(p2, p3))``
are formed by the quad reduction with the FP8 slot mapping, and they enter the FP32
read-modify-write pipeline (``PRE``, stage U, the accumulate adders, write stage WF,
forwarding at every distance, SECDED and poison) exactly as BF16 quad sums do, in stream
order from ``+0.0``. Only the reduction's inputs differ: four quads per group at
Vision-inference (quad ``q`` position ``c`` on INT8 slot index ``8q + 2c``, twice the
BF16 quad rate), each to a different row of the entry; at Sensor-hub one quad per group
issued as halves (positions ``2h`` and ``2h + 1`` on slots 0 and 2, ``grp.bpos = 2h``),
the pair sum of each half formed as it arrives and the quad sum at ``qlast``. The FP32
spacing of two quad sums of one accumulator is the scheduler's, as for BF16, and is
asserted here (``a_fp_spacing``). FP8 and BF16 groups are both of the binary32 kind for
``a_no_mix`` (they never meet in the pipeline, and could: their updates are the same).
``grp.act_e5m2`` and ``grp.wt_e5m2`` serve the MAC array only.

Binary32 adder (``ri_fp32_add``)
--------------------------------

``fadd(a, b)`` exactly as the numerics chapter defines it (Binary32 operations): round to
nearest even; a subnormal input is read as zero of its sign; a result whose magnitude after
rounding with an unbounded exponent is below ``2^-126`` is zero of its sign; NaN in, or
``inf + -inf``, gives ``0x7FC00000``; an exact zero sum of operands of opposite sign is
``+0``, ``-0 + -0`` is ``-0``; overflow gives infinity of the result's sign. Ports
``i_clk``, ``i_en`` (advances every register of the cell), ``i_a``, ``i_b``, ``o_sum``; no
reset; parameter ``STAGES`` (1..3) is the latency in enabled cycles. Three parts:

* align: swap the operands by exponent (an 8-bit compare), shift the smaller significand
  right with guard, round and sticky bits (27 bits);
* add: 28-bit add or subtract. With equal exponents nothing was shifted out, so the
  reversed difference ``my - mx`` is formed beside the main adder and selected when
  ``mx < my``: the magnitude never needs a negation;
* normalize and round: leading-zero count, shift (a carry shifts right by one), RNE
  increment, exponent range (overflow, flush), special values.

``STAGES`` = 1 registers after the rounding only, 2 after the add and after the rounding,
3 after each part. Both users here take ``STAGES`` = 2: the first stage is an exponent
compare, a 27-bit shifter and a 28-bit adder (estimated 1.5 to 2 ns at the slow corner),
the second a 27-bit leading-zero count, shifter and 25-bit increment.

Reduction network (INT8)
------------------------

For pixel lane ``p`` and row ``r`` the network sums the products of the valid slots whose
row tag is ``r`` and ORs their poison bits. Each slot's product is masked into the row its
tag selects, then a binary adder tree per (row, lane) adds pairs level by level. An INT8
product is an 8 x 8 bit signed value sign-extended to 32 bits, so it is exact in 16 bits;
level ``l`` of the tree is ``16 + l`` bits wide and the root (21 bits for 32 slots) is
sign-extended to 32 bits, which equals the INT32 wrapping sum. An assertion checks that
every valid product of an INT8 group is a sign-extended 16-bit value. Registers follow
the last level and every second level before it, so with an odd level count the first
register follows level 1 and the ports (products, slot valids, row tags) reach the mask
and one adder level only:

================ ================= ================== =========================
configuration    slots (levels)    registered levels  ``RED_LAT`` (cycles)
================ ================= ================== =========================
Vision-inference 32 (5)            1, 3, 5            3
Sensor-hub       4 (2)             2                  1
================ ================= ================== =========================

BF16 and FP8 quad reduction
---------------------------

The numerics chapter (BF16 products and sums; FP8) and the dataflow chapter (Slot grouping
(BF16), Slot grouping (FP8)) fix the additions; ``ri_acc_bred`` builds them. Per lane and
quad, two first-level ``fadd`` (positions 0 + 1 and 2 + 3) and one second-level ``fadd``
of their results, each a ``ri_acc_fadd_pt``: with both operands present it adds them
(``ri_fp32_add``, two stages), with one present it passes that operand unchanged (no flush,
no change of a NaN), with none the result is absent. Poison is the OR of the present
products' poison. The quad sum is placed in the row its row tag selects; the quads of a
group have different rows (asserted for every pair).

* Vision-inference (parallel): every BF16 or FP8 cycle is a group. Four adder trees per
  lane: BF16 quad ``q`` (0, 1) holds position ``c`` on INT8 slot index ``16q + 4c`` and
  takes tree ``q``; FP8 quad ``q`` (0..3) holds position ``c`` on index ``8q + 2c`` and
  takes tree ``q``. Trees 0 and 1 serve both modes through a 2:1 select in front of their
  operand registers (none for position 0 of quad 0, slot 0 in both); the operand
  registers of trees 2 and 3 load only for FP8 groups and hold only the high 16 bits of
  each product (an FP8 product has at most eight significant bits, so its low half is
  zero, asserted as ``a_fp8_low``), which also trims their first-level adders. The group's
  products, presence bits and row tags are registered first (operand registers on a clock
  gated by the group strobe), so no port drives an adder in its cycle. 4 quads x 16 lanes
  x 3 adders = 192 adders (96 of them used by BF16).
* Sensor-hub (serial): one product per cycle on slot 0 at position ``grp.bpos``. Every
  product is registered in a hold register of its position (with its poison and the
  quad's row tag); the ``qlast`` cycle ``q`` is the group's cycle. The products arrive one
  per cycle, so one first-level adder per lane serves both pairs, every select coming from
  registers: a pair whose second product arrives in cycle ``c`` enters the adder in
  ``c + 1`` from the hold registers; the last product's pair ``k`` enters in ``q + 1``,
  completed or single (passed through). The other pair ``j`` is held for the second
  level: its sum when it completed before ``q`` (it left the adder by ``q + 2``), or its
  one product, copied in ``q + 1`` (the holds are intact until the next quad's first
  product lands at the end of ``q + 1``). The second-level addition takes pair 0's and
  pair 1's results in ``q + 3``, so the quad sum leaves in ``q + 5``, with the additions
  of the tree above. The adder takes at most one pair per cycle (asserted): one product
  arrives per cycle, and the product that closes a quad either completes its pair or
  leaves it single. The next quad replaces the held pair in ``q + 3`` at the earliest
  (a copy, after the read) or in ``q + 5`` (a sum). No port drives an adder. A cycle
  without ``qlast`` is not a group for the read-modify-write pipeline. 1 quad x 4 lanes x
  2 adders = 8 adders. Asserted:
  a position is not issued twice in a quad, the row tag does not change within a quad,
  ``qlast`` comes with a product, a marker group does not arrive inside an open quad.
* Sensor-hub FP8 (serial): one half ``h`` of the quad per cycle, position ``2h`` on slot 0
  and ``2h + 1`` on slot 2 (either may be absent), ``grp.bpos = 2h``; a half without
  products takes no cycle. Both products of a half are registered in the hold registers
  of their positions in its cycle, so every half completes its pair then and enters the
  first-level adder in the next cycle (a single product is passed through); the pair of
  the ``qlast`` half is pair ``k`` above and enters in ``q + 1``, the other pair's result
  (when the quad has both halves) left the adder by ``q + 2`` and is held for the second
  level, which adds both in ``q + 3``; a quad of one half has that half's pair sum as its
  quad sum. So the schedule, the adders and the latency are those of BF16, with at most one
  pair entering the adder per cycle. Asserted: a half starts at an even position and
  fills no position twice in its quad, and the two products of a half carry one row tag.

``BRED_LAT`` (``ACC_BRED_LAT`` = 5) cycles from the group's cycle to the quad sums, for
every pattern, in both configurations: the operand register (Vision-inference, from the
port cycle) or the hold register (Sensor-hub, from the ``qlast`` cycle), then two
additions of two stages. The row tags and presence bits of the quads travel in a delay
line of the same depth. The reduction also gives, in the group's cycle, the group strobe
and the row mask (the rows of its quads with a product) to the read-modify-write
pipeline.

Read-modify-write pipeline
--------------------------

Stage numbers count cycles after the group enters stage 0. An INT8 group enters stage 0
in its port cycle (the cycle its products and group information are on the ports); a BF16
or FP8 group enters ``PRE = BRED_LAT - U`` = 2 cycles later (a delay line in front of stage 0),
so that its quad sums meet it at stage U.
``U = max(RED_LAT, 3)`` = 3 in both configurations; Sensor-hub delays the INT8 row sums by
two registers to meet ``U``.

======= =====================================================================================
stage   action
======= =====================================================================================
U-3     RAM read of the group's entry in its bank; the entry's four row valid bits sampled
U-2     RAM output of that bank selected, rows replaced by forwarded write words (below);
        registered
U-1     SECDED decode of the registered word (``ri_acc_ecc_dec``), rows replaced by the
        write-stage value; registered. Errors of a RAM row that is used are reported here.
U       INT32: old value = adder-loop forward, decoded row or zero (row not valid);
        new = old + row sum (32-bit wrap), poison = old poison OR row poison; registered.
        FP32: old value = adder-output forward, decoded row or ``+0.0``; ``fadd`` stage 1
U+1     INT32: write stage ``WI``. FP32: ``fadd`` stage 2 (``ri_acc_facc``), poison
        delayed with it
U+2     FP32: write stage ``WF``
======= =====================================================================================

The write stage encodes every written word (SECDED), applies injection, writes the group's
rows, sets their valid bits and, for a ``pg_last`` group, the bank's full flag. An INT8
group writes all four rows of its entry (rows without products add zero); a BF16 group
writes only the rows of its quads (the row mask): each row macro has its own write enable.
So a BF16 group that updates some rows of an entry never overwrites a row whose newer
value is still in the adder of an earlier group. Latency from the port cycle to the RAM
write: 4 cycles (INT8), ``WF + PRE`` = 7 (BF16; on Sensor-hub from the ``qlast`` cycle);
``o_bank_full`` rises in the next cycle.

Groups of the two operand types never share the pipeline: the command processor starts a
compute command only when the update path holds no group of the previous command, with
or without command overlap (dataflow chapter, Command overlap: the overlapped command
starts once ``o_upd_idle`` is high, while the previous command's last banks may still
drain through the drain port), so its first group finds the pipeline empty. This is
asserted (``a_no_mix``, ``a_no_mix_entry``), and it lets the two write stages share the
write port and the forwarding network. The drain port and the update path work on
different banks (the bank barrier), so a drain of the earlier command's bank beside the
next command's updates of the other bank needs no forwarding and no new rule; the FP32
spacing of the scheduler and every forwarding case above are unchanged.

The INT32 accumulate loop is one 2:1 forwarding mux and one 32-bit adder between two
registers; the FP32 loop is one 2:1 forwarding mux (Sensor-hub: and a 4:1 row select) in
front of the two-stage adder, the adder output register being the forward source. Both forwarding
selects are resolved one cycle earlier from registered fields.

FP32 accumulate adders. A BF16 or FP8 group updates at most one row per quad (asserted,
``a_fp_rows``). Vision-inference: an FP8 group updates up to four rows, so ``ri_acc_facc``
has one adder per row and lane, 4 x 16, adder ``r`` on row ``r`` (no row select; a BF16
group uses the adders of its two rows). Sensor-hub: one quad per group, one adder per
lane (1 x 4) on the group's row; the row number travels with the adder's two stages and
puts the result back in its row at WF.

SRAM output is registered before the decoder. The encoder sits in the write stage in front
of the RAM write port.

Row valid bits
~~~~~~~~~~~~~~

Each entry has one valid bit per row (``2 x E x 4`` flip-flops in ``ri_acc_ctl``: 1,024
Vision-inference, 256 Sensor-hub), cleared for the whole bank at allocation and set by a
write of the row; the update path samples the entry's bits at its RAM read (stage U-3) and
the drain path at its request, both from the registers before that cycle's write.
A row read with its bit clear is zero (``+0.0``) and its RAM word is not decoded, so the
first update of a row adds to zero, and a row never updated drains as zero.

Forwarding cases
~~~~~~~~~~~~~~~~

The RAM returns the old entry for a read in the cycle of a write to it, and a group reads
its entry three cycles before it adds. Forwarding is per row: a write of group H is seen
by a later group G for the rows both update. Let G be at stage U in cycle ``c`` and let H
update a row of the same entry ``d`` cycles earlier (the distance of their stage-0 cycles).

INT8 groups (write at WI = U+1, in cycle ``c - d + 1``):

===== ====================== ==========================================================
``d`` where G is then         how G sees H's value
===== ====================== ==========================================================
1     U (adder)               adder-loop forward from the INT32 result register
2     U-1 (decode)            decode register loaded with the write-stage value
3     U-2 (RAM output)        RAM output register loaded with the encoded write word
4     U-2                     the write of G's read cycle is held in the last-write
                              register and loaded at U-2 instead of the RAM output
>= 5  --                      the RAM read returns it
===== ====================== ==========================================================

BF16 groups (write at WF = U+2, in cycle ``c - d + 2``):

===== ====================== ==========================================================
``d`` where G is then         how G sees H's value
===== ====================== ==========================================================
1     --                      excluded by the scheduler for the same row (FP32 spacing,
                              dataflow chapter; asserted by ``a_fp_spacing``); other
                              rows of the same entry are not affected
2     U (adder input)         adder-loop forward from the adder output (H at WF)
3     U-1 (decode)            decode register loaded with the write-stage value
4     U-2 (RAM output)        RAM output register loaded with the encoded write word
5     U-2                     last-write register, as for INT8
>= 6  --                      the RAM read returns it
===== ====================== ==========================================================

In every case the newest write wins (the adder loop over the decode register over the RAM
output register; this cycle's write over the last-write register), so every update sees
every earlier one and no product or quad sum is dropped or reordered, also across a run of
cycles without groups. Forwarded words are clean (taken before injection) and report no
ECC error; a RAM row replaced by a forwarded one, and a row a BF16 group does not update,
is not reported either (it is reported when drained). In simulation a shadow copy of every
row's last written value checks the old value of every updated row (``a_fwd_shadow``), and
cover properties count each forwarding path. Marker groups read and write nothing; they
travel the stages of their type and set the bank's full flag at its write stage, so
``o_bank_full`` rises after every earlier write of the pixel group.

INT4 layers
-----------

The numerics chapter (INT4 weights) defines the words, ``smul``, the fold, presence and
poison; the dataflow chapter (Weight groups (INT4)) the mapping and the spacing. Every
group of an INT4 layer carries ``grp.int4``; a group that closes a weight group carries
``grp.gend`` with the scale record (``grp.scale[r]`` for row ``r``, ``grp.sc_poison``).
INT4 groups of both operand types (W4A8: ``grp.dtype`` INT8, W4A16: BF16) take the stages
of their type above for the partials, and a ``gend`` group continues through the fold
stages below. INT4 and other groups never share the pipeline (``a_no_mix`` compares
``int4`` as well as the operand type).

Mapping
~~~~~~~

Logical entry ``e < E/2`` (``E/2`` = 64 Vision-inference, 16 Sensor-hub) keeps its
partials in physical entry ``e`` and its running sums in physical entry ``e + E/2`` of
its bank. Each row of a bank is two ``ri_ram_1r1w`` macros of ``E/2`` entries, the lower
half (physical ``0 .. E/2-1``) and the upper half (``E/2 .. E-1``), each with its own read
and write port (``ri_acc_mem``). An INT8 or BF16 layer uses the two as one RAM of ``E``
entries: the physical entry's top bit selects the half for every read and write, and
nothing else changes. An INT4 layer reads and writes partials in the lower half and sums
in the upper half at the same index, in the same cycles where needed: the partial ports
serve the partial stages, the upper-half ports the fold stages. The row valid bits cover
both words (one bit per physical entry and row): a partial's bit is its presence, a sum's
bit says it was folded into since the allocation.

Partials
~~~~~~~~

A group adds its products into the partials exactly as an INT8 (W4A8, all four rows, row
sums of rows without products are zero) or BF16 group (W4A16, the rows of its quads)
does: same stages, same write stage (``WI`` or ``WF``), same forwarding. A ``gend`` group
then folds every present partial row of the entry (the rows its own products made
present included) and empties the entry: at its partial write stage it writes no RAM
word and clears the four partial valid bits of the entry (``o_wclr``); for the forwarding
network it is a write of all four rows with value zero and "not present", so a later
group at every distance finds the partials empty (a row read empty is zero, and the next
``fadd`` starts from ``+0.0``). A ``gend`` group with the marker bit (the null tile's
group) adds no products (its product-row mask is zero) and still folds. A group's
partial read mask is its product rows, or all four rows for a ``gend`` group (it reads
every row it folds).

Partial forwarding, ``G`` at ``U`` in cycle ``c``, ``H`` of the same entry ``d`` cycles
earlier, for the rows both use (H's product rows, or all rows when either is ``gend``):

===== ================================================================================
``d`` W4A8 (INT32 partials, H writes at WI)
===== ================================================================================
1     H without ``gend``: INT32 adder loop. H ``gend``: the rows are empty (a select
      resolved one cycle early, ``m1z``). The scheduler issues no group of the entry in
      the cycle after a ``gend`` group; the unit still handles a group without ``gend``
      there (tested) and asserts only the case it needs (below).
2     decode register loaded with the write-stage value and presence
3     RAM output register loaded with the encoded write word and presence
4     last-write register (value and presence)
>= 5  RAM and the valid bits (cleared by the emptying)
===== ================================================================================

===== ================================================================================
``d`` W4A16 (binary32 partials, H writes at WF)
===== ================================================================================
1     H ``gend``: empty (``m1z``). H without ``gend``, a row both add a quad sum to:
      excluded (FP32 spacing, ``a_fp_spacing``). H without ``gend``, a row only a
      ``gend`` G folds: present; its value is H's write, taken at G's stage WI into the
      fold's partial register (the late forward, ``m1f``; H is then at WF).
2     H without ``gend``: FP32 adder-output loop. H ``gend``: empty.
3     decode register; 4 RAM output register; 5 last-write register (as for BF16)
>= 6  RAM and the valid bits
===== ================================================================================

Fold
~~~~

The partials a fold takes: W4A8, the INT32 result register at stage 4 (WI), all four
rows; W4A16, at stage 5 (WF), the adder output for the rows of the group's quads and, for
the other rows, the old values of stage U held two stages with the late forward above.
The presence of each row (its valid bit, or the presence a forward carries, OR the
group's product rows) is formed at stage U and travels with the group. Per lane slice
``ri_acc_fold`` has four ``smul`` cells and four sum adders (one per row: W4A8 folds all
four rows in one group), ``ri_fp32_add`` with two stages; the FP32 accumulate adders are
not shared.

``smul`` (``ri_acc_smul``), four parts, each registered:

* A (INT32 only, stage 4): sign and 32-bit magnitude (a 32-bit negate; ``-2^31`` gives
  ``2^31``).
* B (stage 5): the partial as sign, significand normalized to bit 31 and exponent. INT32:
  32-bit leading-zero count (``ri_lzc``) and shift, exponent ``31 - lz``, zero flag.
  binary32: unpacked (a subnormal is zero of its sign; infinity, NaN), the 24-bit
  significand placed at bits 31..8. A binary32 partial enters here, so both types
  leave ``smul`` in the same cycle.
* C (stage 6): the scale (registered in the slice at the end of stage 5) unpacked (a
  subnormal is zero of its sign), the exact 32 x 8 significand product (40 bits, in
  ``[2^38, 2^40)``), the exponent sum, and the special result: NaN for a NaN operand or
  ``0 * inf``, infinity of the product's sign for an infinite operand otherwise, zero of
  the product's sign for a zero operand (an INT32 zero is ``+0``, so ``t`` is a zero of
  the sign of ``s``).
* D (stage 7): one-bit normalization, RNE on 24 bits (guard bit, sticky OR of the rest),
  carry into the exponent, overflow to infinity at a biased exponent of 255 or more,
  flush to zero of the sign below 1 (magnitude below ``2^-126`` after rounding with an
  unbounded exponent).

Estimated depth at the slow corner: part A a 32-bit increment (about 8 gate levels), B a
32-bit leading-zero count and a 5-level shifter (about 20), C an 8-row carry-save tree and
a 40-bit carry-propagate adder (about 20), D a 24-bit increment and the exponent compares
(about 15). Poison of ``t``: the partial's poison OR ``grp.sc_poison``, delayed with the
product.

Sum read-modify-write (``ri_acc_fold``), the stages of the BF16 update shifted by five:

======= =====================================================================================
stage   action (INT4 ``gend`` groups; stage numbers as above, ``U`` = 3)
======= =====================================================================================
4       W4A8 partials enter ``smul`` part A; the group's fold fields (bank, entry, presence,
        ``pg_last``) enter the fold pipeline (every INT4 group does, markers included)
5  SR   the control reads the sums (upper half, index ``e``) and samples their valid bits;
        W4A16 partials enter ``smul`` part B; the scale record reaches the slices
6       sum RAM output of the bank selected, rows replaced by a forwarded sum write,
        registered; ``smul`` part C
7       SECDED decode of the present rows (errors reported here), rows replaced by the
        sum write stage; registered; ``smul`` part D
8  F1   old sum = sum-adder forward, decoded row or ``+0.0`` (never folded); ``fadd(old,
        t)`` stage 1, poison = old poison OR poison of ``t``
9       ``fadd`` stage 2
10 WS   encode, inject (word 0), write the present rows of the sum; the valid bits of the
        written sum rows are set; full strobe of a ``pg_last`` INT4 group
======= =====================================================================================

A row whose partial is not present is not read for an error report and not written: its
sum keeps its value and encoding. A ``gend`` group with no present row writes nothing.

Sum forwarding, ``G`` at F1 in cycle ``c``, ``H`` a fold of the same entry ``d`` cycles
earlier (issue distance; both types), rows present in both:

===== ====================== ==========================================================
``d`` where G is then         how G sees H's sum
===== ====================== ==========================================================
1     --                      excluded: the scheduler issues no group of the entry in
                              the cycle after a ``gend`` group (``a_gend_spacing``
                              checks that two folds of one entry are never in
                              consecutive cycles)
2     F1 (adder input)        sum-adder output loop (H at WS)
3     7 (decode)              decode register loaded with the write-stage value
4     6 (RAM output)          RAM output register loaded with the encoded write word
5     6                       sum last-write register (H wrote in G's read cycle)
>= 6  --                      the RAM read returns it
===== ====================== ==========================================================

Newest write first in every case; forwarded sums are clean and report nothing. In
simulation a shadow copy of every sum row checks the old sum of every present row at F1
(``a_fwd_shadow_sum``), the partial shadow (``a_fwd_shadow``) knows the emptying, and at
a ``gend`` group's partial write stage the partials and presence it folds for rows
without its products are checked against the shadow (``a_fold_shadow``).

Latencies and bank full
~~~~~~~~~~~~~~~~~~~~~~~

From the port cycle (W4A16: add ``PRE`` = 2; Sensor-hub from the ``qlast`` cycle):

=========================================== =========== ===========
event                                       W4A8        W4A16
=========================================== =========== ===========
partial RAM write or emptying               4           7
sum RAM write                               10          12
``o_bank_full`` after a ``pg_last`` group   11          13
=========================================== =========== ===========

Every INT4 group travels to WS, so the full strobe of the ``pg_last`` group comes after
every partial and sum write of the pixel group (the last fold's sum write included).
``o_upd_idle`` covers the fold stages. The control records, at the full strobe, whether
the bank's pixel group is INT4 (``int4`` per bank: every pixel group has at least one
group, markers included, and the strobe of an INT4 group comes from the fold stages); a
drain request for entry ``e`` of an INT4 bank reads physical entry ``e + E/2`` (the sums,
``+0.0`` for a row never folded; ``e < E/2`` is asserted, ``a_drain_int4``). ``o_drain_*``
are unchanged.

ECC, errors and injection (INT4)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both words are SECDED words as above. An uncorrectable partial found at stage U-1 is
reported and used poisoned as for INT8 and BF16. An uncorrectable sum row read at a fold
(stage 7) is added poisoned, so the new sum is poisoned, its write-back is a clean
poisoned word, and it is reported as ``ERR_ACC_UE`` with ``addr = bank * acc_entries +
e + E/2``: the report names the physical entry of the sum word, so the partial and the sum
of one logical entry are told apart; the word index is ``r * NUM_LANES + p`` as for every
entry. A drain of an INT4 bank reports the same physical entry. The fold path is the
report queue's third source (Error report queue). Corrected sum words count on ``o_ce``
like the others.

Injection targets word 0 of the entry written: an INT4 partial write that writes row 0
(every W4A8 partial write writes all four rows; a W4A16 one writes row 0 when one of its
quads has row tag 0; a ``gend`` group's emptying writes no word and takes no injection) or
a sum write
of row 0 (physical entry ``e + E/2``). A sum write and a partial write in one cycle (of two
groups) take one injection: the sum write's.

Area
~~~~

Per lane slice: four ``smul`` cells (a 32 x 8 multiplier, a 32-bit negate, leading-zero
count and shifter each) and four two-stage binary32 adders, the fold's entry-wide
registers (sum RAM output 160, decode 132, last-write 160, adder poison and ``t`` poison
about 12 bits, the scale record 65), the binary32 partial hold registers (2 x 132) and
the presence bits. Control: the fold fields and scale record of stages 1 to 5 (5 x 71
bits) and the scale record in the BF16 delay line (2 x 65 bits).

Storage: each bank row is two macros of half depth (``ri_acc_mem``, ``FORCE_MACRO``
wherever the whole row would be above the wrapper's 4,096-bit threshold).
Vision-inference: 16 arrays of 640 x 64, each ten ``fakeregfile_64x64``, 160 macros.
Sensor-hub: 16 arrays of 160 x 16 = 2,560 bits, each three ``fakeregfile_64x64``, 48
macros.

ECC and injection
-----------------

Each word is ``{check[6:0], poison, data[31:0]}``, SECDED (Hsiao, 7 check bits) over
data and poison, encoded by ``ri_secded_enc``; INT32 and binary32 words alike. A row is
decoded only when its valid bit is set: a row never written returns zero and reports
nothing (its RAM contents are undefined). A corrected word is used as corrected; an
uncorrectable word is returned (drain) or added (update) with its poison bit set, and the
write-back of an update stores it as a clean poisoned word, so it is not reported twice.

* ``o_ce``: one pulse per corrected word read. Several corrections in one cycle (both
  paths, several words of an entry) wait in a 16-bit saturating counter and leave one per
  cycle.
* ``o_err``: one report per entry read that finds an uncorrectable word in a used row, for
  the lowest-numbered such word: class ``ERR_ACC_UE``, source ``SRC_ACC``, ``addr = bank *
  acc_entries + entry``, ``info = {lost [16], syndrome [15:8], word index r * NUM_LANES + p
  [7:0]}``. Registered, one cycle after the decode stage when no other report is waiting.
  See Error report queue. ``o_err_drain`` is high with a report of the drain path (each
  queue entry keeps its path), so the command processor charges it to the command whose
  bank is drained; an update-path report is the command whose groups update.
* Injection: with ``inj_arm`` and ``inj_target == INJ_ACC`` the next entry write that
  writes row 0 (every such write with ``inj_every``) stores word 0 (row 0, lane 0) with
  ``inj_mask[39:0]`` XORed into its code word (bits 0-31 data, 32 poison, 33-39 check).
  Every INT8 write writes row 0; a BF16 write does when one of its quads has row tag 0.
  ``o_inj_done`` pulses one cycle after each injected write. A single shot is not
  repeated while ``inj_arm`` stays high. Each lane slice registers the injection fields
  once (so no slice input reaches the RAM write data in its cycle), so arming takes
  effect one cycle after the fields reach the unit.

Error report queue
~~~~~~~~~~~~~~~~~~

``o_err`` carries one report per cycle, and the update path (partial words, stage U-1),
the INT4 fold (sum words, stage 7) and the drain path can each produce one per cycle.
``ri_acc_errq`` orders them: the oldest queued report first, then the update path, the
fold, the drain path. The first leaves on ``o_err`` (registered), the others enter a
queue of 32 entries (up to three a cycle). A report without contention leaves one cycle
after its decode stage; a queued report waits one cycle per older report.

No report is dropped. While uncorrectable words are read (``inj_every``, or a failing RAM
macro) the update path alone can report every cycle, as fast as ``o_err`` carries
reports, so with fold and drain reports beside it no queue depth is enough by itself:
the queue holds the issue of groups instead, as the scratchpad holds its reads. Its hold
(``errq_hold``, a register) is high while more than ``HOLD_THR`` = 5 reports are queued,
and no product may enter the unit once the hold was high in each of the
``ERRQ_HOLD_LAT`` = 6 cycles before (asserted, ``a_hold_obeyed``). Bound, in
``ri_acc_errq``:

* the count rises by at most two a cycle (three reports in, one out), so it is at most
  7 in the cycle the hold rises;
* the groups that can still report after that are those that entered up to 4 cycles
  before it (the update decode is U-1 = 2 cycles after stage 0, BF16 ``PRE`` = 2 later),
  or up to 9 cycles before it for the fold (decode at stage 7, BF16 2 later), and the at
  most 6 that enter after it, each with at most one update and one fold report:
  2 x 6 + 4 + 9 = 25 reports;
* the drain path gives at most one report a cycle, matched by the one that leaves (the
  queue is not empty while the hold is up).

So the count stays at most 7 + 25 = 32, the depth: no report finds the queue full
(asserted, ``a_no_drop``; the depth is checked against the bound at elaboration). Drains
are not held (the drain port has no handshake). The hold costs throughput only while more
than five reports wait; one uncorrectable word never raises it. The lost flag
(``info[16]``) keeps its meaning for a queue overrun (the reports of a cycle that find the
queue full are dropped and the newest kept one carries the flag), which the hold rules
out; ``info[16]`` is 0 in every report. The data of an uncorrectable word is poisoned
whatever happens to its report. A flush does not clear the queue (the words were read
before the flush). ``o_idle`` and ``o_upd_idle`` are low while the queue holds a report,
so every report of a command's groups leaves on ``o_err`` before the command processor
can see the unit idle and hand the command's record over, and the report's path
(``o_err_drain``) charges it to its command (command processor chapter, Command overlap).

``errq_hold`` is not an output of ``ri_acc_top`` in this tree and the bitmap scheduler
does not take it (README, known issues): the unit bench holds its groups as the issuer
must; at the top level ``a_hold_obeyed`` and ``a_no_drop`` check that no test needs it.

Internal FIFOs
~~~~~~~~~~~~~~

=== ======================== ===================================== ===========================
ID  FIFO                     fields                                class
=== ======================== ===================================== ===========================
15  error report queue       bank, entry, syndrome, word index,    control (one parity bit)
    (``ri_acc_errq``, 32     lost flag, path
    entries)
--  --                       the drain path and the other stages   --
                             are fixed-latency registers, not
                             FIFOs
=== ======================== ===================================== ===========================

Each queue entry is stored with an even parity bit. With ``inj_arm``, ``inj_target ==
INJ_FIFO`` and ``inj_mask[5:0] = 15`` (``FID_ACC_ERRQ``; ``inj_mask[6]`` either value, the
queue has one field) the next write into the queue (every write with ``inj_every``)
stores its parity bit flipped, and ``o_inj_done`` pulses one cycle later. An entry read with a parity error leaves in its place as class
``ERR_FIFO_CTRL``, source ``SRC_ACC``, address and detail 0 (a command error: the command
processor aborts the command); the uncorrectable report it held is lost, its data is still
poisoned.

Banks and the barrier
---------------------

Two banks of ``acc_entries(CFG)`` entries (128 Vision-inference, 32 Sensor-hub), each
made of eight ``ri_ram_1r1w`` arrays, two per accumulator row (the lower and upper half
of the entries, INT4 layers), ``NUM_LANES * 40`` bits wide (640 x 64 and 160 x 16), each
with its own write enable. A half's read port serves the update pipeline, the INT4 sum
read (upper half) or the drain port; the bank barrier guarantees the drain never
addresses a bank the update path reads in the same cycle, and INT4 partials stay in the
lower half (asserted in ``ri_acc_mem``: at most one read of a half per cycle, no partial
and sum write to one half in a cycle). A bank's row valid bits
(flops) and full flag clear on ``i_bank_release`` of that bank.

Drain port
----------

============ ==================================================================
cycle        action
============ ==================================================================
t            request (bank, entry); RAM read; row valid bits sampled
t+1          RAM output of the requested bank registered
t+2          SECDED decode of the valid rows; invalid rows forced to zero; registered
t+3          ``o_drain_valid``, data and poison (``ACC_DRAIN_LAT`` = 3)
============ ==================================================================

A drained bank is full, so no write can be in flight to it and the drain needs no
forwarding. One request per cycle may be issued. The data of a BF16 entry is binary32.
The request's entry is the physical one for INT8 and BF16 banks; for an INT4 bank entry
``e`` reads physical ``e + E/2``, the running sums (binary32, ``+0.0`` where never
folded).

Flush and idle
--------------

``i_flush`` drops every group in both reduction networks (with the Sensor-hub held
products) and the update pipeline and every drain in flight, and returns both banks to the
allocated state: all valid bits and both full flags clear. A command that aborts thus
never leaves stale partial sums; the post-processor releases nothing on a flush. ``o_idle``
is high when no group, held product, drain or queued error report is in flight in a
register of the unit. ``o_upd_idle`` is high when neither reduction network, the BF16
delay line, the read-modify-write pipeline nor the report queue holds anything: every
group so far is written and every report about it has left on ``o_err`` (the drain path
may be busy). The command processor starts an overlapped command only then.
A group in its port cycle is not counted (only the registered
levels of the INT8 tree are): the scheduler's accumulator delay line holds that group's
information until the same cycle and is busy while it does, so the command processor's
idle test (all units idle) still covers it.

Unit boundary
-------------

Every output of ``ri_acc_top`` comes from a register or from logic on registers only
(``o_idle`` and ``o_upd_idle`` are ORs of registered stage valid flags, ``o_err_drain`` a
register, ``o_ce`` a compare of the counter,
``o_inj_done`` an OR of two registered pulses): there is no combinational path from an
input to an output.

Clock gating
------------

The large register banks run on clocks gated by ``ri_clk_gate``; each keeps its load
enable as well (operand gating), so the gate only saves clock power and ``i_test_en``
(the block's clock-gate test enable, input of ``ri_acc_top``) forcing every gate open does
not change what is stored.

======================================= =============================== =====================
registers                               gate enable                     bits (Vision / Sensor)
======================================= =============================== =====================
INT8 tree levels 2, 4, 5 (level 2 only) a group in the level below      13,824 / 304
BF16/FP8 first-level adders             a group at stage 0 or 1         128 adders / 4
                                        (Sensor-hub: a pair entering
                                        or in its first stage)
BF16/FP8 second-level adders            a group at stage 2 or 3         64 adders / 4
                                        (Sensor-hub: 3 or 4)
RAM output register (update path)       an update at U-2                2,560 / 640
decode register                         an update at U-1                2,112 / 528
INT32 result register                   an INT8 update at U             2,112 / 528
last-write register                     a write                         2,560 / 640
FP32 accumulate adders                  a BF16/FP8 update at U or U+1   64 adders / 4
binary32 partial hold (INT4)            a W4A16 ``gend`` group at U     4,224 / 1,056
                                        or WI
sum RAM output, decode, last-write      a fold in the stage (a sum      7,232 / 1,808
registers (INT4)                        write)
sum adders (INT4)                       a fold at F1 or F1+1            64 adders / 16
row valid bits                          reset, flush, write, emptying,  1,024 / 256
                                        sum write or release
drain RAM output and output registers   a drain in the stage            4,672 / 1,168
======================================= =============================== =====================

Small control registers (stage valid flags, group fields, counters, the report queue)
stay on ``i_clk``.

Assertions
----------

INT4: two folds of one (bank, entry) never in consecutive cycles (``a_gend_spacing``);
INT4 entries below ``E/2``, drains of an INT4 bank below ``E/2`` (``a_drain_int4``); the
partial and sum writes of a cycle in different halves (``a_wr_halves``, and per half in
``ri_acc_mem``); one reader per RAM half and cycle; no release with a fold in flight; the
shadow checks of both words (``a_fwd_shadow``, ``a_fold_shadow``,
``a_fwd_shadow_sum``); the ``smul`` product normalized (``a_norm``); every lane slice's
sum write, emptying and INT4 full strobe in step with slice 0 (``a_lane_same``). Cover
properties count the emptied-partial forward, the late forward and each sum forwarding
path.

Group information aligned with the products (``i_grp_valid == i_valid``) and with the
row sums and quad sums at stage U (``a_sum_align``, ``a_fsum_align``); no group for a full
bank; no release of a bank that is not full or that has a group in flight (including a
BF16 group in the delay line in front of stage 0); no drain of a bank that is not full;
no drain and release of one bank in one cycle; entry index within the bank; no two quad sums of one (bank,
entry, row) in consecutive cycles (``a_fp_spacing``, BF16 and FP8); at most one row per
quad in a BF16 or FP8 group (``a_fp_rows``); never INT8 and BF16 or FP8 groups in the
pipeline together; shadow check
of every updated row's old value; INT8 products sign-extended; BF16 quad rows consistent
and different within a group, Sensor-hub quad issue order (above); every present quad
reaching the output with a sum; drain response exactly ``ACC_DRAIN_LAT`` cycles after its
request; every lane slice in step with slice 0 (write rows, address and full strobe,
drain valid, busy flags, the entry of each error summary; ``a_lane_same``,
``a_lane_ue``). Report queue: count within the depth,
a drop only with a full queue, no report dropped (``a_no_drop``), no product entering
against the hold (``a_hold_obeyed``), and a reference queue in simulation that checks
every report leaves in order with its address and detail; cover properties count the
cycles with two and with three reports, the hold, drops and parity errors.

The unit testbench's tests (INT8, BF16, INT4) run with these assertions on; it has no
FP8 test yet. FP8 groups were checked outside the repository on the RTL with the FP8
path: a bench of ``ri_acc_top`` drove 120 pixel groups of 20 to 79 random FP8 groups (one
to four quads of distinct rows, random position patterns, dense quads a third of the
time; Sensor-hub as halves with ``qlast``), products from the fp8 unit bench's C
``fmul8`` reference (weight and activation bytes random, special values included), 3 %
poison, one to four entries per pixel group and random gaps, with the FP32 spacing obeyed,
and compared every drained word and poison bit with the C ``fadd`` reference of the fp
unit bench applied in the numerics chapter's order. Sensor-hub (seed 3): 5,852 quad sums,
836 infinite or NaN products, quad sums of one accumulator 2 to 7 cycles apart (758,
130, 470, 228, 250, 210 times), no mismatch; a planted fault (position ``2h + 1`` taken
from slot 0) gave 3,458 mismatches. Vision-inference (seed 4): 17,925 quad sums in 5,961
groups, 10,593 infinite or NaN products, quad sums of one accumulator 2 to 7 cycles apart
(8,415, 974, 1,976, 897, 1,165, 527 times), no mismatch; a planted fault that swaps
positions 1 and 2 of every FP8 quad (the sum ``(p0 + p2) + (p1 + p3)``) gave 351
mismatches. The unit bench (every test of
``dv/unit/acc/tests.list``, both configurations) passes on this RTL. Its harness
checks every report against its own reference queue (the model's reports, in order, the
whole ``info`` with the lost flag clear) and holds its groups as the issuer must, after a
reaction of 1 to 6 cycles. ``acc_errq_*`` fills the queue with fold and drain reports
(W4A8, every group a gend group, every write injected with two flips, drains every
cycle), then with update and drain reports (INT8), with a reaction of 6 cycles, and
requires fold, drain and update reports queued behind older ones, more than ``HOLD_THR``
+ 2 reports waiting and groups held. No committed test applies FIFO injection to the
queue.

Synthesis
---------

Cells, macros, area and setup slack of both configurations: (README, synthesis table).

Before the FP8 groups, Sensor-hub (``make synth``, acc:1): 15,519 flip-flops, worst path
register to register in a lane slice's INT4 fold adder (from its output register
``o_sum``, the next fold's operand, into its first-stage register ``sum_q``, 47 logic
levels), 61 clock-gate cells with +1,496.9 ps at their enables, no input-to-output path.
The FP8 path adds, at Vision-inference, two adder trees per lane (six binary32 adders, the
first-level ones with constant low operand halves), two accumulate adders per lane, the
operand registers of the two trees (high halves) and the slot selects of trees 0 and 1;
at Sensor-hub only the hold registers' slot select and the half control (no adder). With
it, Sensor-hub (``bash syn/run_synth.sh acc:1``, the FP8 RTL): 1,474 cells more, the worst
path register to register in the INT4 fold adder (from the fold decode stage's clock gate
into ``sum_q``, 46 logic levels), 61 clock-gate cells with +1,405.1 ps at their enables,
no input-to-output path.

The whole unit is above the 50,000 cells that a unit layout on the build machine allows.
The layout plan is the lane slice (``ri_acc_lane``, which holds the INT4 fold's datapath,
Area), hardened once, and the rest around four instances of it, from the same
configuration and constraints. The flow files have no wrapper for a slice alone or for
the rest with the slices as black boxes, so neither has a run of this tree, and whether
a slice fits the layout bound is not measured.
