Numerics
========

Hardware and the reference model agree bit for bit on everything in this chapter.

INT8
----

* Products are signed 8 x 8 bits; sums are INT32 and wrap modulo 2^32 (as ONNX
  ``MatMulInteger`` and ``ConvInteger`` with zero points 0).
* Accumulator ``acc[m][p] = sum over k of W[m][k] * X[p][k]`` with padding positions
  reading ``pad_value``.

Binary32 operations
-------------------

Every floating-point operation of the block is one of the following, and each is
correctly rounded with round to nearest even. "Flush" means: a subnormal input is read
as zero of the same sign, and a result whose magnitude after rounding to 24 significant
bits (with an unbounded exponent) is below ``2^-126`` becomes zero of the same sign.

* ``fadd(a, b)``: binary32 addition. NaN in, or ``inf + -inf``: canonical quiet NaN
  ``0x7FC00000``. An exact zero sum of operands of opposite sign is ``+0``; ``-0 + -0``
  is ``-0``. Overflow gives infinity of the sign of the result.
* ``fmul(a, b)``: binary32 multiplication, same rules; ``0 * inf`` is NaN.
* ``bmul(w, x)``: product of two BF16 values as binary32. Inputs are widened exactly
  (subnormal BF16 inputs flushed); the 16-bit significand product is exact, so the only
  rounding is to the binary32 exponent range: magnitude at least ``2^128`` gives
  infinity, below ``2^-126`` gives zero of the product's sign.
* ``i2f(a)``: INT32 to binary32, RNE.
* ``f2bf(a)``: binary32 to BF16, RNE on the low 16 bits; NaN gives ``0x7FC0``; a value
  that rounds past the largest finite BF16 gives infinity.
* ``f2i(a)``: binary32 to INT32, round half to even; NaN gives 0; values beyond the
  INT32 range saturate.
* ``bf2f(x)``: BF16 to binary32, exact (subnormals flushed).

BF16 products and sums
----------------------

* The product of a weight ``w`` and an activation ``x`` is ``bmul(w, x)``.
* A quad is one non-empty tile row: up to four non-zeros at column positions 0..3. Its
  sum is ``fadd(fadd(p0, p1), fadd(p2, p3))``; an absent position passes the other
  operand of its ``fadd`` through unchanged (a quad of one non-zero is its product).
* The accumulator adds the quad sums of an entry in stream order, one ``fadd`` each,
  starting from ``+0.0`` (an entry never updated drains as ``+0.0``).

INT4 weights
------------

The rule below is the one of "Rialto-NPU architecture" (the block-level decisions), section
12.1. A weight nibble ``w4`` (-8..7) enters the array as the INT8 value ``w4`` with INT8
activations (W4A8) or as the BF16 value of ``w4`` (exact) with BF16 activations (W4A16);
products, row sums and quad sums are then those of the INT8 or BF16 rules above.

For each accumulator (entry, row ``r``, lane ``p``) of an INT4 layer there are two words:
the group partial ``P`` (INT32 for W4A8, binary32 for W4A16) and the running sum ``A``
(binary32), both starting empty (``A`` reads as ``+0.0``). Within weight group ``g`` the
partial takes the group's products in stream order exactly as an INT8 (wrapping INT32) or
BF16 (``fadd`` of quad sums, from ``+0.0``) accumulator does. At the end of the group:

1. ``t = smul(P, s)`` with ``s`` the BF16 scale of the row's channel for group ``g``;
2. ``A = fadd(A, t)``;
3. ``P`` becomes empty.

``smul(P, s)``: the exact product of the value of ``P`` (an INT32 integer, or a binary32
value) and the value of ``s`` (widened exactly, a subnormal ``s`` flushed to zero of its
sign), rounded once to binary32 with RNE and the flush rule of Binary32 operations. NaN in
(``s`` NaN, or ``P`` NaN) or ``0 * inf`` gives the canonical NaN ``0x7FC00000``; ``inf``
times a non-zero value gives infinity of the product's sign; a magnitude at least
``2^128`` after rounding gives infinity. An INT32 ``P = 0`` is ``+0``, so ``t`` is a zero
of the sign of ``s``.

A partial is present when a group of weight group ``g`` wrote it: in W4A8 every group of
a block row writes all four rows of its entry (as INT8 groups do), so the four rows of
block row ``b`` are present exactly when ``b`` has a stored weight in group ``g``; in
W4A16 row ``r`` is present when output channel ``4b + r`` has a stored weight in group
``g``. A stored weight is a set bitmap position, whatever its value (a stored zero, as in
dense tiles, counts). A partial that is not present contributes nothing: ``A`` keeps its value and
encoding (no ``fadd`` with a zero). Groups fold in increasing ``g`` (K order). The
accumulator value of the output path is ``A`` (``+0.0`` when no group folded); it takes the
binary32 steps of the output path below ("BF16 operands"), whatever ``dtype``.

Poison: a partial is poisoned when a product added into it is; ``t`` is poisoned when the
partial or the scale record is; ``A`` is poisoned once a poisoned ``t`` is added and stays
so until the bank is released. A scale record of a partial that is not present poisons
nothing.

Output path
-----------

Per output channel ``m`` with its parameter record (data formats chapter), for each
accumulator (or pooled) value ``acc``, by operand type ``dtype`` and output format
``out_fmt``; an INT4 layer takes the steps of BF16 operands (binary32 accumulators). Steps run in this order; a step that is not enabled passes its input.

INT8 operands, INT8 output (the INT8 requantization):

1. ``a = acc + bias`` (INT32, wraps).
2. ``t = a * mult`` as an exact signed 64-bit product.
3. ``q = t`` when ``shift = 0``, else ``q = (t + 2^(shift-1)) >> shift`` with an
   arithmetic shift (rounding half toward positive infinity), computed without overflow.

BF16 operands, INT8 output:

1. ``a = fadd(acc, bias)`` (FP32 bias), ``t = fmul(a, scale)`` (``mult`` holds the FP32
   scale).
2. ``q = f2i(t)``.

Then, for both INT8 outputs:

4. Residual (when ``residual_en``): with ``res`` the INT8 residual element,
   ``u = (res - res_zp) * res_mult`` (exact, 25 bits) and ``v = u`` when
   ``res_shift = 0``, else ``v = (u + 2^(res_shift-1)) >> res_shift`` (arithmetic);
   otherwise ``v = 0``.
5. ``y = clamp(q + v + out_zp, -128, 127)`` (the sum formed without overflow: ``q``
   may be saturated first to any range at least 25 bits wide, since ``|v| < 2^23``).
6. Activation: none; ReLU ``y = max(y, out_zp)``; clipped ReLU
   ``y = min(max(y, clip_lo), clip_hi)``; PWL (below).

BF16 output (either operand type):

1. ``f = i2f(acc + bias)`` (INT8 operands: INT32 wrapping add, then conversion) or
   ``f = fadd(acc, bias)`` (BF16 operands).
2. ``g = fmul(f, scale)``.
3. Residual (when ``residual_en``): ``g = fadd(g, bf2f(res))`` with ``res`` the BF16
   residual element.
4. ``y = f2bf(g)``.
5. Activation on the BF16 value: none; ReLU gives ``+0`` (``0x0000``) for a value with
   the sign bit set that is not NaN, else the value; clipped ReLU
   ``min(max(y, clip_lo), clip_hi)`` with the BF16 bounds, compared by value (NaN
   passes unchanged, ``-0`` and ``+0`` are equal and keep the input's encoding; a
   subnormal bound reads as zero of its sign); PWL (below).

PWL table
---------

64 entries (data formats chapter), loaded once per command. For an input ``y`` (the
value after step 5 of the INT8 output path, or the BF16 value of step 4), the segment
is ``i`` = the number of entries ``j`` in 1..63 whose breakpoint satisfies
``bp_j <= y`` (software stores breakpoints in increasing order, so ``i`` is the last
entry whose breakpoint is not above ``y``; the count defines ``i`` for any table).
Comparison is signed INT16 against ``y`` sign-extended (INT8 output), or by value for
BF16 (``-0 = +0``; a subnormal breakpoint reads as zero; a NaN input gives NaN output
without a table look-up). A table entry read poisoned poisons every output of the
command that takes the PWL activation. Then:

* INT8 output: ``z = clamp(((slope_i * y + 128) >> 8) + offset_i, -128, 127)`` with
  ``slope`` signed Q8.8, an exact product and an arithmetic shift.
* BF16 output: ``z = f2bf(fadd(bmul(slope_i, y), bf2f(offset_i)))``.

Pooling
-------

A pool command reads its input tensor (``dtype`` elements, HWC) and produces, for every
output pixel and channel, a value ``acc`` that enters the output path above like an
accumulator value (so ``bias``, ``mult``/``scale``, zero point and activation apply;
pool commands have no residual).

* Max (mode 0): the largest element of the window positions that lie inside the input;
  padding positions are ignored. INT8 elements compare as signed values and ``acc`` is
  the element itself, which then bypasses steps 1-3 of the INT8 output path
  (``q = acc``; step 5 adds ``out_zp``, so software sets ``out_zp = 0`` for a plain
  max). BF16: any NaN element gives NaN; otherwise the largest value (``+0`` above
  ``-0``); the BF16 output path then runs with ``f = bf2f(max)`` at step 1 (no bias
  add) and ``g = fmul(f, scale)``. A window with no position inside the input has
  ``acc = 0`` (INT8) or ``+0.0`` (BF16).
* Average (mode 1) and global average (mode 2): the window's ``kh*kw`` positions (mode
  2: all ``in_h*in_w`` pixels of the plane) all count; padding positions read
  ``pad_value``. INT8: ``acc`` is the INT32 sum of the elements, then the INT8 output
  path (software sets ``mult``/``shift`` to the reciprocal of the window size, and
  ``bias`` for rounding offsets if it wants them). BF16: ``acc`` is the ``fadd`` sum of
  ``bf2f`` of the elements in raster order of the window (rows, then columns within a
  row), starting from ``+0.0``; then the BF16 output path with ``scale`` the
  reciprocal of the window size.
* A pool command's completion record counts no MACs (``nz_macs = 0``).

SECDED codes
------------

* Scratchpad sub-word: 64 data bits plus one poison bit, protected by an 8-bit Hsiao
  code (odd-weight columns). Stored as ``{check[7:0], poison, data[63:0]}`` = 73 bits.
* Accumulator word: 32 data bits plus one poison bit, 7-bit Hsiao code, 40 bits.
* A single flipped bit is corrected and counted; two flipped bits are detected as
  uncorrectable: the word is returned with poison set and logged.
* The code's columns are built by the common cell ``ri_secded_enc``: the ``r``-bit
  columns of weight 3, then 5, ..., in increasing numeric order, one per data bit, data
  bit 0 first; the check bits use the unit columns.
