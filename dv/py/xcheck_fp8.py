#!/usr/bin/env python3
"""Cross-check of the reference model's FP8 functions against ml-dtypes.

The FP8 unit bench in model mode (dv/unit/fp8, +TEST=model) dumps the model's results:
f8bf of every byte in both formats (D records), fmul8 of every operand pair of every
format pair (M records) and f2f8 of the directed and random binary32 inputs in the three
modes E4M3, E5M2 saturating and E5M2 infinity (C records). This script recomputes each
from ml-dtypes (float8_e4m3fn, float8_e5m2) and numpy, following the numerics chapter
(FP8), and exits non-zero on any mismatch, an unparsed line or a missing record class.

* Decode: the ml-dtypes value of the byte, widened to float32, must equal the model's
  BF16 value (bits); a NaN byte must give the canonical 0x7FC0.
* Products: the float32 product of the two ml-dtypes values (exact: FP8 significands
  have at most four bits and the products lie far inside the normal float32 range, so
  numpy's rounding and lack of flush-to-zero cannot differ from the specification) must
  equal the model's product; NaN results must be the canonical 0x7FC00000.
* Conversion: ml-dtypes' astype rounds float32 to nearest even and produces subnormals
  as the specification does, but its overflow rules differ: float8_e4m3fn has no
  infinity and returns NaN for a value that rounds past 448 and for an infinity, and
  float8_e5m2 returns infinity on overflow. The specification saturates E4M3 to +-448
  and E5M2 to +-57344 unless the layer's e5m2_inf is set. The saturating results are
  therefore checked as ml-dtypes' conversion of the input clamped to [-max, max] (the
  same as saturating the rounded value, since the clamp bound is itself a grid value and
  every value up to it rounds as before), and the infinity mode as ml-dtypes' E5M2
  conversion unchanged. ml-dtypes keeps the sign of a NaN (0xFF, 0xFE); the
  specification's NaN is the positive canonical one (0x7F, 0x7E): a NaN input must give
  a NaN in ml-dtypes and exactly the canonical byte in the model.

usage: xcheck_fp8.py DUMP
"""
import sys

import ml_dtypes
import numpy as np

E4 = ml_dtypes.float8_e4m3fn
E5 = ml_dtypes.float8_e5m2
FMT = (E4, E5)
MAXV = (448.0, 57344.0)
NAN8 = (0x7F, 0x7E)


def f8_values(codes, fmt):
    """float32 values of FP8 bytes of one format."""
    return np.asarray(codes, dtype=np.uint8).view(FMT[fmt]).astype(np.float32)


def bits32(v):
    return np.asarray(v, dtype=np.float32).view(np.uint32)


def report(name, bad, total, show):
    print(f"{name}: {total} compared, {int(bad.sum())} mismatches")
    for i in np.flatnonzero(bad)[:10]:
        print("  MISMATCH", show(i))
    return int(bad.sum())


def main(argv):
    if len(argv) != 2:
        print(__doc__)
        print("RESULT: FAIL usage")
        return 2
    dec, mul, cvt = [], [], []
    with open(argv[1]) as f:
        for n, line in enumerate(f, 1):
            if line.startswith("#") or not line.strip():
                continue
            p = line.split()
            try:
                if p[0] == "D" and len(p) == 4:
                    dec.append((int(p[1]), int(p[2], 16), int(p[3], 16)))
                elif p[0] == "M" and len(p) == 6:
                    mul.append((int(p[1]), int(p[2]), int(p[3], 16), int(p[4], 16),
                                int(p[5], 16)))
                elif p[0] == "C" and len(p) == 5:
                    cvt.append(tuple(int(x, 16) for x in p[1:]))
                else:
                    raise ValueError
            except ValueError:
                print(f"RESULT: FAIL {argv[1]}:{n}: cannot parse '{line.strip()}'")
                return 1
    if len(dec) != 512 or len(mul) != 4 * 65536 or len(cvt) == 0:
        print(f"RESULT: FAIL incomplete dump: {len(dec)} decode, {len(mul)} product, "
              f"{len(cvt)} conversion records")
        return 1
    errs = 0

    # ---------------------------------------------------------------- decode
    d = np.array(dec, dtype=np.int64)
    ref = np.empty(len(d), dtype=np.float32)
    for fmt in (0, 1):
        sel = d[:, 0] == fmt
        ref[sel] = f8_values(d[sel, 1], fmt)
    got_f = (d[:, 2].astype(np.uint32) << 16).view(np.float32)
    isn = np.isnan(ref)
    bad = np.where(isn, d[:, 2] != 0x7FC0, bits32(ref) != bits32(got_f))
    errs += report("f8bf", bad, len(d),
                   lambda i: f"fmt {d[i, 0]} byte {d[i, 1]:02x}: model {d[i, 2]:04x} "
                             f"ml-dtypes {ref[i]!r}")

    # ---------------------------------------------------------------- products
    m = np.array(mul, dtype=np.int64)
    wv = np.empty(len(m), dtype=np.float32)
    xv = np.empty(len(m), dtype=np.float32)
    for fmt in (0, 1):
        sw = m[:, 0] == fmt
        sx = m[:, 1] == fmt
        wv[sw] = f8_values(m[sw, 2], fmt)
        xv[sx] = f8_values(m[sx, 3], fmt)
    with np.errstate(invalid="ignore", over="ignore"):
        prod = wv * xv
    got = m[:, 4].astype(np.uint32)
    isn = np.isnan(prod)
    bad = np.where(isn, got != 0x7FC00000, bits32(prod) != got)
    # exactness of the float32 product: compare with the double product
    with np.errstate(invalid="ignore", over="ignore"):
        exact = (wv.astype(np.float64) * xv.astype(np.float64))
    fin = np.isfinite(exact)
    bad |= fin & (prod.astype(np.float64) != exact)
    errs += report("fmul8", bad, len(m),
                   lambda i: f"fmt {m[i, 0]}{m[i, 1]} {m[i, 2]:02x} x {m[i, 3]:02x}: "
                             f"model {m[i, 4]:08x} numpy {bits32(prod[i])}")

    # ---------------------------------------------------------------- conversion
    c = np.array(cvt, dtype=np.int64)
    a = c[:, 0].astype(np.uint32).view(np.float32)
    isn = np.isnan(a)
    for k, (fmt, sat) in enumerate(((0, True), (1, True), (1, False))):
        got = c[:, 1 + k]
        with np.errstate(invalid="ignore", over="ignore"):
            src = np.clip(a, -MAXV[fmt], MAXV[fmt]) if sat else a
            ref8 = src.astype(FMT[fmt])
        refb = ref8.view(np.uint8).astype(np.int64)
        ref_nan = np.isnan(ref8.astype(np.float32))
        # a NaN from ml-dtypes is only acceptable for a NaN input
        bad = np.where(isn, ~ref_nan | (got != NAN8[fmt]), ref_nan | (refb != got))
        name = ("f2f8 E4M3", "f2f8 E5M2 saturating", "f2f8 E5M2 infinity")[k]
        errs += report(name, bad, len(c),
                       lambda i: f"a {c[i, 0]:08x} ({a[i]!r}): model {got[i]:02x} "
                                 f"ml-dtypes {refb[i]:02x}")
    # the directed inputs must reach the overflow, tie and subnormal cases
    big = np.isfinite(a) & (np.abs(a) > 464.0)
    tiny = np.isfinite(a) & (np.abs(a) > 0) & (np.abs(a) < 2.0 ** -6)
    if big.sum() == 0 or tiny.sum() == 0 or isn.sum() == 0 or np.isinf(a).sum() == 0:
        print("RESULT: FAIL the conversion inputs miss overflow, subnormal, NaN or "
              "infinity cases")
        return 1
    print(f"conversion inputs: {int(big.sum())} above 464, {int(tiny.sum())} below 2^-6, "
          f"{int(isn.sum())} NaN, {int(np.isinf(a).sum())} infinite")
    print("RESULT: PASS" if errs == 0 else f"RESULT: FAIL {errs} mismatches")
    return 1 if errs else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
