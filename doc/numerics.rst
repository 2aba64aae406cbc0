Numerics
========

Hardware and the reference model agree bit for bit on everything in this chapter.

INT8
----

* Products are signed 8 x 8 bits; sums are INT32 and wrap modulo 2^32 (as ONNX
  ``MatMulInteger`` and ``ConvInteger`` with zero points 0).
* Accumulator ``acc[m][p] = sum over k of W[m][k] * X[p][k]`` with padding positions
  reading ``pad_value``.

Requantization (INT8 output), per output channel ``m`` with its parameter record:

1. ``a = acc + bias`` (INT32, wraps).
2. ``t = a * mult`` as an exact signed 64-bit product.
3. ``r = t`` when ``shift = 0``, else ``r = (t + 2^(shift-1)) >> shift`` with an
   arithmetic shift (rounding half toward positive infinity), computed without overflow.
4. ``y = clamp(r + out_zp, -128, 127)``.
5. Residual (when enabled): ``y = clamp(y + res, -128, 127)`` with ``res`` the INT8
   residual element.
6. Activation: none; ReLU ``y = max(y, out_zp)``; clipped ReLU
   ``y = min(max(y, clip_lo), clip_hi)``; PWL (see below).

BF16
----

* Products of two BF16 values are exact (8-bit significands).
* Subnormal inputs and subnormal results flush to zero (sign kept); every NaN result is
  the canonical quiet NaN ``0x7FC00000``; infinities follow IEEE 754 (``inf - inf`` and
  ``0 * inf`` give NaN).
* A quad is one non-empty tile row: up to four non-zeros at column positions 0..3. Its
  sum is ``(p0 + p1) + (p2 + p3)``; an absent position passes the other operand through
  unchanged, and a quad of one non-zero is that product rounded to binary32. Each ``+``
  is a binary32 addition with round to nearest even.
* The accumulator adds the quad sums of an entry in stream order, one binary32 RNE add
  each, starting from +0.0.
* BF16 output: ``a = acc + bias`` (binary32 RNE), then binary32 to BF16 with round to
  nearest even (NaN stays canonical quiet NaN ``0x7FC0``).

PWL table
---------

64 entries follow the parameter records at ``param_base + 16*out_c``, each 4 bytes:
``{slope (signed Q1.7) [7:0], offset (INT8) [15:8], reserved [31:16]}``. For INT8 output
the entry index is ``(y + 128) >> 2`` and the result is
``clamp(((slope * y) >> 7) + offset, -128, 127)`` with an arithmetic shift.

Pooling
-------

Max pooling takes the largest element of the window; padding positions are ignored.
Average pooling sums the window's elements in INT32 (padding reads ``pad_value``) and
divides by ``kh*kw`` with round half away from zero through a reciprocal table of the
49 possible window sizes; the table and its rounding rule are part of the
post-processor chapter.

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
