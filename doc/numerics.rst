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

FP8
---

FP8 operands and outputs are a feature of the next release, built into the units later;
the data formats chapter (FP8 layers) gives the layer fields. The rules below follow
"Rialto-NPU architecture" (the block-level decisions), section 12.2, and the OCP 8-bit
floating point specification for the two formats. The common cells ``ri_fp8_dec``,
``ri_fp8_mul`` and ``ri_fp_cvt_f2f8`` implement the decode, the product and the
conversion below; the reference model's ``ri_fp8`` class implements the same three.

Values. A byte ``v`` holds sign ``s = v[7]``, exponent field ``e`` and fraction ``m``:

* E4M3 (``e = v[6:3]``, ``m = v[2:0]``, bias 7): ``e = 0`` is ``(-1)^s * m * 2^-9``
  (``0x00`` is ``+0``, ``0x80`` is ``-0``, ``m > 0`` a subnormal); ``e = 1..15`` is
  ``(-1)^s * (8 + m) * 2^(e - 10)``, except ``e = 15, m = 7`` (``0x7F``, ``0xFF``), the
  only NaNs. There is no infinity. Largest finite value ``0x7E`` = 448, smallest normal
  ``0x08`` = 2^-6, smallest subnormal ``0x01`` = 2^-9.
* E5M2 (``e = v[6:2]``, ``m = v[1:0]``, bias 15): ``e = 0`` is ``(-1)^s * m * 2^-16``;
  ``e = 1..30`` is ``(-1)^s * (4 + m) * 2^(e - 17)``; ``e = 31`` is infinity of sign ``s``
  for ``m = 0`` (``0x7C``, ``0xFC``) and NaN otherwise (``0x7D..0x7F``, ``0xFD..0xFF``).
  Largest finite value ``0x7B`` = 57344, smallest normal ``0x04`` = 2^-14, smallest
  subnormal ``0x01`` = 2^-16.

Subnormal FP8 values are honoured, never flushed, on input and on output.

Decode. ``f8bf(v)`` is the BF16 encoding of the value of ``v`` in its format, exactly:
every finite FP8 value has at most four significant bits and, when not zero, a magnitude
in ``[2^-16, 57344]``, so it is a normal BF16 value (FP8 subnormals become normal BF16
values). A zero keeps its sign (``0x0000``, ``0x8000``); an infinity gives ``0x7F80`` or
``0xFF80``; every NaN gives the canonical BF16 NaN ``0x7FC0`` (sign and payload are not
kept). ``f8f(v) = bf2f(f8bf(v))`` is the binary32 value, also exact.

Products. The product of an FP8 weight ``w`` and an FP8 activation ``x`` (each in its own
format, any pair) is ``fmul8(w, x) = bmul(f8bf(w), f8bf(x))``. It is exact: the
significands have at most four bits, and a non-zero product has a magnitude in
``[2^-32, 57344^2]``, inside the normal binary32 range, so neither of ``bmul``'s range
limits acts. NaN in, or zero times infinity (E5M2), gives ``0x7FC00000``; infinity times
a non-zero value gives infinity of the product's sign; a zero product has the sign
``s_w xor s_x``.

Quad sums and accumulation. A layer with FP8 operands follows the BF16 rules above
exactly (BF16 products and sums): a quad is one non-empty tile row, its sum is
``fadd(fadd(p0, p1), fadd(p2, p3))`` with an absent position passing the other operand,
and the accumulator adds quad sums in stream order from ``+0.0``, one ``fadd`` each. The
additions are the same ``fadd`` as the BF16 path's, flush rule included: it is kept, and
it never acts on an FP8 layer. Every FP8 product is an integer multiple of ``2^-32``
(``2^-18`` for E4M3 x E4M3, ``2^-25`` for mixed pairs). The ``fadd`` of two such
multiples is one again: the exact sum is; when its magnitude is at least ``2^-9`` the
result is a multiple of its own unit in the last place, at least ``2^-32``; below
``2^-9`` the exact sum ``k * 2^-32`` has ``k < 2^23`` and is representable, so it is not
rounded. Hence every non-zero product, quad sum and accumulator value of an FP8 layer
has a magnitude of at least ``2^-32``, far above ``2^-126``: no input is subnormal and no
result underflows, and each ``fadd`` equals the IEEE 754 binary32 addition with gradual
underflow. The output path's FP32 bias and scale are any binary32 values and keep the
flush rules of ``fadd`` and ``fmul``.

Conversion to FP8. ``f2f8(a)`` converts a binary32 ``a`` to the output format
(``out_e5m2``) with the layer's overflow rule (``e5m2_inf``):

1. NaN gives the format's canonical NaN: ``0x7F`` (E4M3), ``0x7E`` (E5M2).
2. Otherwise the value of ``a`` is rounded to the format's grid with round to nearest
   even and an unbounded exponent above: the grid spacing is ``2^-9`` (E4M3) or
   ``2^-16`` (E5M2) below the smallest normal, and ``2^(E-3)`` (E4M3) or ``2^(E-2)``
   (E5M2) in the binade ``[2^E, 2^(E+1))`` above it. A value halfway between two grid
   points takes the one with an even fraction (encoding bit 0 clear): ``2^-10`` (E4M3)
   rounds to ``+0``, ``7.5 * 2^-9`` (between ``0x07`` and ``0x08``) to ``0x08``, ``464``
   (between 448 and the next grid point 480) to 448, ``61440`` (between 57344 and
   ``65536``) to ``65536``. Subnormal FP8 results are produced, not flushed.
3. A result of zero keeps the sign of ``a`` (``0x00`` or ``0x80``). A subnormal binary32
   ``a`` gives a zero of its sign (the same whether it is read as zero or not: it is far
   below half the smallest FP8 subnormal).
4. Overflow: a rounded magnitude above the largest finite value, or an infinite ``a``:
   E4M3 gives ``+-448`` (``0x7E``, ``0xFE``); E5M2 gives ``+-57344`` (``0x7B``, ``0xFB``)
   with ``e5m2_inf = 0`` and infinity (``0x7C``, ``0xFC``) with ``e5m2_inf = 1``. So the
   saturating result is the RNE result of ``a`` clamped to ``[-max, max]``; the
   infinity rule is IEEE 754's (magnitudes from ``61440`` up become infinity).

FP8 output (any operand type). Per output channel, with the BF16-output record:

1. ``f = i2f(acc + bias)`` (INT8 operands: INT32 wrapping add) or ``f = fadd(acc, bias)``
   (binary32 accumulators: BF16 or FP8 operands, INT4 weights).
2. ``g = fmul(f, scale)``.
3. Residual (when ``residual_en``): ``g = fadd(g, f8f(res))`` with ``res`` the residual
   element, an FP8 value of the output format.
4. ``y = f2f8(g)``.
5. Activation on the FP8 value: none; ReLU gives ``0x00`` for a value with the sign bit
   set that is not NaN, else ``y``; clipped ReLU compares values (``f8bf(y)`` against the
   BF16 bounds, ``-0 = +0``, a subnormal bound reads as zero of its sign):
   ``t = clip_lo`` when ``y < clip_lo``, else ``y``; then ``clip_hi`` when ``t > clip_hi``,
   else ``t``; a selected bound is written as ``f2f8(bf2f(bound))`` and ``y`` keeps its
   encoding; NaN passes unchanged. PWL: the segment ``i`` is found from ``f8bf(y)`` as
   for a BF16 output, then ``z = f2f8(fadd(bmul(slope_i, f8bf(y)), bf2f(offset_i)))``; a
   NaN ``y`` gives the format's NaN without a table look-up.

INT8 and BF16 outputs of a layer with FP8 operands take the steps given for BF16
operands above.

Worked cases, decode (``f8bf``):

======= ===================== ============= ===================== =============
byte    E4M3 value            BF16          E5M2 value            BF16
======= ===================== ============= ===================== =============
0x00    +0                    0x0000        +0                    0x0000
0x80    -0                    0x8000        -0                    0x8000
0x01    2^-9 (subnormal)      0x3B00        2^-16 (subnormal)     0x3780
0x07    7 * 2^-9 (subnormal)  0x3C60        1.75 * 2^-14          0x38E0
0x08    2^-6 (normal)         0x3C80        2^-13                 0x3900
0x38    1.0                   0x3F80        0.5                   0x3F00
0x3C    1.5                   0x3FC0        1.0                   0x3F80
0x7B    352                   0x43B0        57344 (largest)       0x4760
0x7C    384                   0x43C0        +infinity             0x7F80
0x7E    448 (largest)         0x43E0        NaN                   0x7FC0
0x7F    NaN                   0x7FC0        NaN                   0x7FC0
0xFC    -384                  0xC3C0        -infinity             0xFF80
0xFF    NaN                   0x7FC0        NaN                   0x7FC0
======= ===================== ============= ===================== =============

Worked cases, products (``fmul8``):

=============== =============== =================== ============
weight          activation      product             binary32
=============== =============== =================== ============
E4M3 0x01       E4M3 0x01       2^-18               0x36800000
E5M2 0x01       E5M2 0x01       2^-32 (smallest)    0x2F800000
E4M3 0x01       E5M2 0x01       2^-25               0x33000000
E4M3 0x07       E5M2 0x03       21 * 2^-25          0x35280000
E4M3 0x7E       E4M3 0x7E       200704              0x48440000
E5M2 0x7B       E5M2 0x7B       57344^2 (largest)   0x4F440000
E4M3 0x80       E4M3 0x38       -0                  0x80000000
E5M2 0x7C       E5M2 0xBC       -infinity           0xFF800000
E5M2 0x7C       E4M3 0x00       NaN (inf * 0)       0x7FC00000
E4M3 0x7F       E5M2 0x3C       NaN                 0x7FC00000
=============== =============== =================== ============

Worked cases, conversion (``f2f8``; sat: ``e5m2_inf = 0``, inf: ``e5m2_inf = 1``):

============ ======================== ====== ========== ==========
binary32     value                    E4M3   E5M2 sat   E5M2 inf
============ ======================== ====== ========== ==========
0x00000000   +0                       0x00   0x00       0x00
0x80000000   -0                       0x80   0x80       0x80
0x00C00000   1.5 * 2^-126 (normal)    0x00   0x00       0x00
0x80000001   -2^-149 (subnormal)      0x80   0x80       0x80
0xB5800000   -2^-20                   0x80   0x80       0x80
0x37000000   2^-17 (E5M2 tie to 0)    0x00   0x00       0x00
0x37000001   just above 2^-17         0x00   0x01       0x01
0x37C00000   1.5 * 2^-16 (tie)        0x00   0x02       0x02
0x3A800000   2^-10 (E4M3 tie to 0)    0x00   0x14       0x14
0x3A800001   just above 2^-10         0x01   0x14       0x14
0x3B400000   3 * 2^-10 (E4M3 tie)     0x02   0x1A       0x1A
0x3C700000   7.5 * 2^-9 (E4M3 tie)    0x08   0x24       0x24
0x3F880000   1.0625                   0x38   0x3C       0x3C
0xBF880000   -1.0625                  0xB8   0xBC       0xBC
0x3F900000   1.125 (E5M2 tie)         0x39   0x3C       0x3C
0x3FB00000   1.375 (E5M2 tie)         0x3B   0x3E       0x3E
0x43E00000   448                      0x7E   0x5F       0x5F
0x43E80000   464 (E4M3 tie)           0x7E   0x5F       0x5F
0x43F00000   480                      0x7E   0x60       0x60
0x47600000   57344                    0x7E   0x7B       0x7B
0x476FFFFF   just below 61440         0x7E   0x7B       0x7B
0x47700000   61440 (E5M2 tie)         0x7E   0x7B       0x7C
0xCE6E6B28   -10^9                    0xFE   0xFB       0xFC
0x7F800000   +infinity                0x7E   0x7B       0x7C
0xFF800000   -infinity                0xFE   0xFB       0xFC
0x7FC00000   NaN                      0x7F   0x7E       0x7E
0xFFC00001   NaN (sign, payload)      0x7F   0x7E       0x7E
============ ======================== ====== ========== ==========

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
