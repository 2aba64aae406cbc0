#!/usr/bin/env python3
"""Constant tables of the attention softmax stage (exp2 and reciprocal units).

This file is the generator of the tables that the attention chapter of the specification
lists (Numerics, exp2 unit and reciprocal unit); the reference model imports them from
here and the RTL's constant package is generated from the same functions. Every entry is
an exact rational value rounded once to nearest, ties to even, with Python integers, so
the tables do not depend on any floating-point library.

  EXP2_T[i] = RNE(2^(i/64) * 2^30),            i = 0..63   (31-bit values)
  RCP_T[i]  = RNE(2^24 / (1 + (2i + 1)/512)),  i = 0..255  (24-bit values)
  LOG2E_K   = RNE(log2(e) * 2^47)                          (48-bit significand)
  EXP2_C1   = RNE(ln(2) * 2^32),  EXP2_C2 = RNE(ln(2)^2 / 2 * 2^32)

Run it to print the tables in the chapter's layout.
"""

from decimal import Decimal, getcontext

getcontext().prec = 80


def _rne(num, den):
    """Round num/den (positive integers) to the nearest integer, ties to even."""
    q, r = divmod(num, den)
    if 2 * r > den or (2 * r == den and q & 1):
        q += 1
    return q


def _rne_dec(x):
    """Round a positive Decimal (80 digits, far from a tie) to the nearest integer."""
    q = int(x)
    f = x - q
    if f > Decimal("0.5") or (f == Decimal("0.5") and q & 1):
        q += 1
    return q


LN2 = Decimal(2).ln()
LOG2E = 1 / LN2

EXP2_T = [_rne_dec((LN2 * i / 64).exp() * (1 << 30)) for i in range(64)]
RCP_T = [_rne((1 << 24) * 512, 512 + 2 * i + 1) for i in range(256)]
LOG2E_K = _rne_dec(LOG2E * (1 << 47))
EXP2_C1 = _rne_dec(LN2 * (1 << 32))
EXP2_C2 = _rne_dec(LN2 * LN2 / 2 * (1 << 32))


def main():
    print("LOG2E_K = 0x%012X" % LOG2E_K)
    print("EXP2_C1 = 0x%08X  EXP2_C2 = 0x%08X" % (EXP2_C1, EXP2_C2))
    print("EXP2_T (i = 8r .. 8r+7):")
    for r in range(8):
        print("  " + " ".join("%08X" % v for v in EXP2_T[8 * r:8 * r + 8]))
    print("RCP_T (i = 16r .. 16r+15):")
    for r in range(16):
        print("  " + " ".join("%06X" % v for v in RCP_T[16 * r:16 * r + 16]))


if __name__ == "__main__":
    main()
