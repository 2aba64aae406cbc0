#!/usr/bin/env python3
"""Reference implementation of the attention command's arithmetic (attention chapter).

Bit for bit the algorithm of the specification's attention chapter (Numerics): scores
S = K Q^T with the BF16 quad sums and binary32 accumulation of the numerics chapter, the
streaming softmax per query block and key block of BK = 64 keys (x = c' * S, masks, block
maximum, exp2 unit, BF16 p, the l sums, alpha, the O rescale and the P V accumulation),
the reciprocal unit and the final O * (1/l), then the binary32 output path (BF16 output,
or INT8 through f2i) without residual. The exp2 and reciprocal units are integer
implementations of the chapter's steps; their tables come from attn_tables.py. Binary32
operations use numpy float32 with the numerics chapter's flush and canonical NaN rules;
BF16 values are handled with ml_dtypes.bfloat16. Poison and the PWL activation are not
modelled here.

  python3 dv/py/attn_ref.py --check

runs the exp2 unit over every binary32 input in [-126, 128) and the reciprocal unit over
every significand against float64, and small attention cases against float64 numpy
softmax attention of the same BF16 operands, each against the chapter's stated bound;
it exits 1 when a bound is exceeded or a case cannot run.
"""

import sys

import ml_dtypes
import numpy as np

from attn_tables import EXP2_C1, EXP2_C2, EXP2_T, LOG2E_K, RCP_T

BK = 64
F32 = np.float32
QNAN = np.uint32(0x7FC00000)
MIN_NORMAL = 2.0 ** -126
_EXP2_T = np.array(EXP2_T, dtype=np.int64)
_RCP_T = np.array(RCP_T, dtype=np.int64)


def bits(a):
    return np.asarray(a, dtype=F32).view(np.uint32)


def from_bits(b):
    return np.asarray(b, dtype=np.uint32).view(F32)


def canon(a):
    a = np.asarray(a, dtype=F32)
    return np.where(np.isnan(a), from_bits(QNAN), a).astype(F32)


def flush(a):
    a = np.asarray(a, dtype=F32)
    return np.where(np.abs(a) < F32(MIN_NORMAL), np.copysign(F32(0), a), a).astype(F32)


def fadd(a, b):
    with np.errstate(all="ignore"):
        r = flush(a) + flush(b)
    return canon(flush(r))


def round_f32(x64):
    """Round exact float64 values to binary32 with an unbounded exponent, then flush."""
    x64 = np.asarray(x64, dtype=np.float64)
    with np.errstate(all="ignore"):
        r = x64.astype(F32)
        small = (np.abs(x64) < MIN_NORMAL) & (x64 != 0)
        y = (x64 * 2.0 ** 64).astype(F32)
        up = np.abs(y) >= F32(2.0 ** -62)
    sub = np.where(up, np.copysign(F32(MIN_NORMAL), x64), np.copysign(F32(0), x64))
    return canon(np.where(small, sub, r).astype(F32))


def fmul(a, b):
    with np.errstate(all="ignore"):
        p = flush(a).astype(np.float64) * flush(b).astype(np.float64)
    return round_f32(p)


def bmul(w, x):
    return fmul(w, x)


def f2bf(a):
    """binary32 to BF16 bits, RNE; NaN gives 0x7FC0."""
    b = bits(a).astype(np.uint64)
    r = (b + 0x7FFF + ((b >> 16) & 1)) >> 16
    r = np.where(np.isnan(np.asarray(a, dtype=F32)), 0x7FC0, r)
    return r.astype(np.uint16)


def bf2f(h):
    return flush((np.asarray(h, dtype=np.uint32) << 16).view(F32))


def to_bf16_bits(x):
    return np.asarray(x, dtype=np.float64).astype(ml_dtypes.bfloat16).view(np.uint16)


def _rne_shift(p, s):
    q = p >> s
    rem = p & ((1 << s) - 1)
    half = 1 << (s - 1)
    return q + ((rem > half) | ((rem == half) & ((q & 1) == 1))).astype(np.int64)


def exp2_unit(y):
    """exp2 unit of the chapter: table of 64 entries and a degree-2 polynomial."""
    y = flush(y)
    shp = y.shape
    y = y.ravel()
    out = np.zeros(y.shape, dtype=np.uint32)
    nan = np.isnan(y)
    big = (~nan) & (y >= F32(128))
    tiny = (~nan) & (y < F32(-126))
    norm = ~(nan | big | tiny)
    yy = y[norm].astype(np.float64)
    yi = np.rint(yy * 2.0 ** 24).astype(np.int64)
    n = yi >> 24
    f = yi & 0xFFFFFF
    i = f >> 18
    r = f & 0x3FFFF
    t1 = EXP2_C1 + ((EXP2_C2 * r) >> 24)
    t2 = (t1 * r) >> 26
    q = (1 << 30) + t2
    p = _EXP2_T[i] * q
    hi = p >= (1 << 61)
    m = np.where(hi, _rne_shift(p, 38), _rne_shift(p, 37))
    n = n + hi.astype(np.int64)
    ov = m >= (1 << 24)
    m = np.where(ov, m >> 1, m)
    n = n + ov.astype(np.int64)
    res = (((n + 127) << 23) | (m - (1 << 23))).astype(np.int64)
    res = np.where(n > 127, 0x7F800000, res)
    res = np.where(n < -126, 0, res)
    out[norm] = res.astype(np.uint32)
    out[big] = 0x7F800000
    out[tiny] = 0
    out[nan] = QNAN
    return from_bits(out.reshape(shp))


def rcp_unit(l):
    """Reciprocal unit: 256-entry seed table and one second-order correction."""
    l = flush(l)
    shp = l.shape
    b = bits(l).ravel().astype(np.int64)
    sign = b & 0x80000000
    ex = (b >> 23) & 0xFF
    fr = b & 0x7FFFFF
    mant = (1 << 23) + fr
    s = _RCP_T[fr >> 15]
    e0 = (1 << 47) - mant * s
    e16 = e0 >> 16
    g = (1 << 31) + e16
    h = (e16 * g) >> 31
    x = (s << 8) + ((s * h) >> 23)
    hi = x >= (1 << 32)
    sig = np.where(hi, _rne_shift(x, 9), _rne_shift(x, 8))
    be = 253 - ex + hi.astype(np.int64)
    ov = sig >= (1 << 24)
    sig = np.where(ov, sig >> 1, sig)
    be = be + ov.astype(np.int64)
    # exact powers of two
    pow2 = fr == 0
    sig = np.where(pow2, 1 << 23, sig)
    be = np.where(pow2, 254 - ex, be)
    res = np.where(be >= 1, (be << 23) | (sig - (1 << 23)), 0) | sign
    res = np.where(ex == 0, 0, res)  # zero (or flushed): +0 by definition
    res = np.where(ex == 255, sign, res)  # infinity: zero of its sign
    res = np.where((ex == 255) & (fr != 0), int(QNAN), res)
    return from_bits(res.astype(np.uint32).reshape(shp))


def cprime(c):
    """c' = RNE32(c * L) with L = LOG2E_K / 2^47 (c a positive normal binary32)."""
    cb = int(bits(F32(c)))
    ec = (cb >> 23) & 0xFF
    assert (cb >> 31) == 0 and 0 < ec < 255, "scale must be a positive normal binary32"
    p = ((1 << 23) | (cb & 0x7FFFFF)) * LOG2E_K
    sh = 48 if p >= (1 << 71) else 47
    e = ec + (1 if sh == 48 else 0)
    q, rem = p >> sh, p & ((1 << sh) - 1)
    half = 1 << (sh - 1)
    if rem > half or (rem == half and q & 1):
        q += 1
    if q == (1 << 24):
        q >>= 1
        e += 1
    if e >= 255:
        return F32(np.inf)
    return from_bits(np.uint32((e << 23) | (q - (1 << 23))))


def _order_key(a):
    ib = np.asarray(a, dtype=F32).view(np.int32).astype(np.int64)
    return np.where(ib < 0, -(ib & 0x7FFFFFFF) - 1, ib)


def tmax(a, b):
    """Maximum by value with -0 below +0; NaN if either is NaN."""
    r = np.where(_order_key(b) > _order_key(a), b, a).astype(F32)
    return canon(np.where(np.isnan(a) | np.isnan(b), np.nan, r).astype(F32))


def quad_sum(w, x):
    """(p0 + p1) + (p2 + p3) over the last axis of length 4 (dense quads)."""
    p = bmul(w, x)
    return fadd(fadd(p[..., 0], p[..., 1]), fadd(p[..., 2], p[..., 3]))


def attention(q, k, v, c, causal, lk, lanes=16, out_fmt=1):
    """q: (H, Lq, d), k and v: (Hkv, rows >= lk, d), BF16 values in float32 arrays.

    Returns (acc, out): acc the binary32 values O * (1/l) of shape (H, Lq, d) and out
    the output elements (BF16 bits or INT8) with bias 0 and scale 1.
    """
    h_n, lq, d = q.shape
    hkv = k.shape[0]
    grp = h_n // hkv
    cp = cprime(c)
    neg_inf = F32(-np.inf)
    acc = np.zeros((h_n, lq, d), dtype=F32)
    for h in range(h_n):
        kh = k[h // grp]
        vh = v[h // grp]
        for i0 in range(0, lq, lanes):
            lane_i = np.arange(i0, i0 + lanes)
            valid = lane_i < lq
            i_last = min(lq, i0 + lanes) - 1
            qb = np.zeros((lanes, d), dtype=F32)
            qb[valid] = q[h, i0:i_last + 1]
            m = np.full(lanes, neg_inf, dtype=F32)
            l = np.zeros(lanes, dtype=F32)
            o = np.zeros((d, lanes), dtype=F32)
            jmax = lk - 1 if not causal else min(lk - 1, i_last + lk - lq)
            nblk = jmax // BK + 1 if jmax >= 0 else 0
            for kb in range(nblk):
                j0 = kb * BK
                nk = min(BK, lk - j0)
                nrow = 4 * ((nk + 3) // 4)
                kj = np.arange(j0, j0 + nrow)
                kblk = np.zeros((nrow, d), dtype=F32)
                vblk = np.zeros((nrow, d), dtype=F32)
                kblk[:nk] = kh[j0:j0 + nk]
                vblk[:nk] = vh[j0:j0 + nk]
                # S = K Q^T: tile columns of d in order, +0 start
                s = np.zeros((nrow, lanes), dtype=F32)
                for t in range(d // 4):
                    w = kblk[:, None, 4 * t:4 * t + 4]
                    x = qb[None, :, 4 * t:4 * t + 4]
                    s = fadd(s, quad_sum(w, x))
                mask = (kj[:, None] >= lk) | (~valid[None, :])
                if causal:
                    mask |= kj[:, None] > (lane_i[None, :] + lk - lq)
                # block maximum of the unmasked scores
                smax = np.full(lanes, neg_inf, dtype=F32)
                for r in range(nrow):
                    smax = np.where(mask[r], smax, tmax(smax, s[r])).astype(F32)
                m_blk = fmul(cp, smax)
                m_new = tmax(m, m_blk)
                x = fmul(cp, s)
                y = fadd(x, -m_new[None, :])
                p = np.where(mask, np.uint16(0), f2bf(exp2_unit(y))).astype(np.uint16)
                both = np.isneginf(m) & np.isneginf(m_new)
                alpha = np.where(both, F32(1), exp2_unit(fadd(m, -m_new))).astype(F32)
                pf = bf2f(p)
                sig = [np.zeros(lanes, dtype=F32) for _ in range(4)]
                for r in range(nrow):
                    sig[r % 4] = fadd(sig[r % 4], pf[r])
                s_blk = fadd(fadd(sig[0], sig[1]), fadd(sig[2], sig[3]))
                l = fadd(fmul(alpha, l), s_blk)
                if kb > 0:
                    o = fmul(alpha[None, :], o)
                vt = vblk.T  # (d, nrow)
                for u in range(nrow // 4):
                    w = vt[:, None, 4 * u:4 * u + 4]
                    xx = pf[4 * u:4 * u + 4, :].T[None, :, :]
                    o = fadd(o, quad_sum(w, xx))
                m = m_new
            rr = rcp_unit(l)
            a = fmul(o, rr[None, :])
            acc[h, i0:i_last + 1] = a.T[valid]
    if out_fmt == 1:
        out = f2bf(fmul(fadd(acc, F32(0)), F32(1)))
    else:
        t = fmul(fadd(acc, F32(0)), F32(1)).astype(np.float64)
        t = np.where(np.isnan(t), 0, t)
        out = np.clip(np.rint(t), -128, 127).astype(np.int8)
    return acc, out


# ---------------------------------------------------------------- self-check

U = 2.0 ** -24
EXP2_BOUND = 3.0e-7
RCP_BOUND = 7.5e-8
LOG2E = 1.4426950408889634


def check_exp2():
    """Every binary32 input in [-126, 128): relative error against float64 exp2."""
    worst = 0.0
    worst_y = 0.0
    # binades 2^e <= |y| < 2^(e+1), e = -25 .. 6, both signs; all of them exhaustively
    frac = np.arange(1 << 23, dtype=np.uint32)
    for sgn in (0, 1):
        for e in range(-25, 7):
            b = (np.uint32(sgn << 31) | np.uint32((e + 127) << 23)) | frac
            y = from_bits(b)
            keep = (y >= F32(-126)) & (y < F32(128))
            y = y[keep]
            r = exp2_unit(y).astype(np.float64)
            ref = np.exp2(y.astype(np.float64))
            ok = ref >= MIN_NORMAL
            err = np.abs(r[ok] / ref[ok] - 1.0)
            if err.size and err.max() > worst:
                worst = float(err.max())
                worst_y = float(y[ok][np.argmax(err)])
            # outputs that must flush: exact result below 2^-126
            if np.any(r[~ok] != 0) and np.any(ref[~ok] < MIN_NORMAL * (1 - 2 * U)):
                bad = (r[~ok] != 0) & (ref[~ok] < MIN_NORMAL * (1 - 4 * U))
                if np.any(bad):
                    print("exp2: non-zero output below 2^-126")
                    return False, worst, worst_y
    # |y| < 2^-25 (and subnormals, flushed): the unit gives exactly 1.0
    small = np.array([2.0 ** -25 * 0.999, -2.0 ** -26, 1e-30, -1e-40, 0.0, -0.0], dtype=F32)
    r = exp2_unit(small).astype(np.float64)
    err = np.abs(r / np.exp2(small.astype(np.float64)) - 1.0)
    worst = max(worst, float(err.max()))
    spec = exp2_unit(np.array([-np.inf, np.nan, np.inf, 128.0, -126.5, -200.0], dtype=F32))
    sb = bits(spec)
    if list(sb) != [0, 0x7FC00000, 0x7F800000, 0x7F800000, 0, 0]:
        print("exp2: special cases wrong: %s" % [hex(int(v)) for v in sb])
        return False, worst, worst_y
    if float(exp2_unit(np.array([0.0], dtype=F32))[0]) != 1.0:
        print("exp2: exp2(0) is not 1")
        return False, worst, worst_y
    return worst <= EXP2_BOUND, worst, worst_y


def check_rcp():
    """Every significand (exponent 0 and a few others) against float64 1/l."""
    frac = np.arange(1 << 23, dtype=np.uint32)
    worst = 0.0
    for e in (127, 127 + 9, 127 - 3, 127 + 100):
        l = from_bits(np.uint32(e << 23) | frac)
        r = rcp_unit(l).astype(np.float64)
        err = np.abs(r * l.astype(np.float64) - 1.0)
        worst = max(worst, float(err.max()))
    spec = bits(rcp_unit(np.array([0.0, -0.0, np.inf, np.nan, 2.0 ** 127, 1.0], dtype=F32)))
    if list(spec) != [0, 0, 0, 0x7FC00000, 0, 0x3F800000]:
        print("rcp: special cases wrong: %s" % [hex(int(v)) for v in spec])
        return False, worst
    return worst <= RCP_BOUND, worst


def bf16_values(rng, shape, scale):
    x = rng.standard_normal(shape) * scale
    return bf2f(to_bf16_bits(x))


def exact_attention(q, k, v, c, causal, lk):
    h_n, lq, d = q.shape
    grp = h_n // k.shape[0]
    out = np.zeros((h_n, lq, d))
    masked_row = np.zeros((h_n, lq), dtype=bool)
    for h in range(h_n):
        kk = k[h // grp, :lk].astype(np.float64)
        vv = v[h // grp, :lk].astype(np.float64)
        s = q[h].astype(np.float64) @ kk.T * float(c)
        j = np.arange(lk)[None, :]
        i = np.arange(lq)[:, None]
        mask = (j > i + lk - lq) if causal else np.zeros((lq, lk), dtype=bool)
        s = np.where(mask, -np.inf, s)
        allm = mask.all(axis=1)
        mx = np.where(allm, 0.0, s.max(axis=1))
        w = np.exp(s - mx[:, None])
        den = w.sum(axis=1)
        den = np.where(allm, 1.0, den)
        out[h] = (w / den[:, None]) @ vv
        masked_row[h] = allm
    return out, masked_row


def bound(q, k, v, c, causal, lk):
    """Per-element bound of the chapter: 2^-9 |O| + (1 + 2^-9) Vmax E_i."""
    h_n, lq, d = q.shape
    grp = h_n // k.shape[0]
    nb_max = (lk + BK - 1) // BK
    n_o = lk / 4 + nb_max + 3
    n_l = 2 * nb_max + BK / 16 + 2

    def gam(n):
        return n * U / (1 - n * U)

    vmax = np.zeros((h_n, lq, d))
    ei = np.zeros((h_n, lq))
    for h in range(h_n):
        kk = k[h // grp, :lk].astype(np.float64)
        vv = v[h // grp, :lk].astype(np.float64)
        a = np.abs(q[h].astype(np.float64)) @ np.abs(kk).T
        j = np.arange(lk)[None, :]
        i = np.arange(lq)[:, None]
        mask = (j > i + lk - lq) if causal else np.zeros((lq, lk), dtype=bool)
        a_star = np.where(mask, 0.0, a).max(axis=1)
        dd = float(c) * LOG2E * (d / 4 + 9) * U * a_star * 1.01
        rho = (2.0 ** -9 + (nb_max + 1) * EXP2_BOUND + 0.7 * dd) * 1.01
        ei[h] = (2 * rho / (1 - rho) + 1.01 * (gam(n_o) + gam(n_l) + RCP_BOUND + U)
                 + 2.0 ** -100)
        av = np.abs(vv)[None, :, :] * (~mask)[:, :, None]
        vmax[h] = av.max(axis=1)
    return vmax, ei


def run_case(name, rng, h_n, hkv, lq, lk, rows, d, causal, qs, ks, vs, c):
    q = bf16_values(rng, (h_n, lq, d), qs)
    k = bf16_values(rng, (hkv, rows, d), ks)
    v = bf16_values(rng, (hkv, rows, d), vs)
    # rows of K and V at and beyond lk must not be read: fill them with NaN
    k[:, lk:] = np.nan
    v[:, lk:] = np.nan
    cf = F32(c)
    acc, out = attention(q, k, v, cf, causal, lk, lanes=16)
    acc4, out4 = attention(q, k, v, cf, causal, lk, lanes=4)
    same_cfg = np.array_equal(bits(acc), bits(acc4))
    ref, allm = exact_attention(q, k, v, cf, causal, lk)
    y = bf2f(out).astype(np.float64)
    vmax, ei = bound(q, k, v, cf, causal, lk)
    lim = 2.0 ** -9 * np.abs(ref) + (1 + 2.0 ** -9) * vmax * ei[:, :, None]
    err = np.abs(y - ref)
    live = ~allm[:, :, None] & np.ones_like(ref, dtype=bool)
    ratio = np.where(live, err / np.maximum(lim, 1e-300), 0.0)
    okm = np.all(bits(acc)[allm] == 0) if allm.any() else True
    finite = np.all(np.isfinite(y))
    with np.errstate(divide="ignore", invalid="ignore"):
        ulp = np.where(live & (vmax > 0),
                       err / (2.0 ** (np.floor(np.log2(vmax + 1e-300)) - 7)), 0.0)
        rel_v = np.where(live, err / np.maximum(vmax, 1e-300), 0.0)
    # a query with one unmasked key returns that key's V row exactly (p = 1, l = 1)
    one = True
    if causal and lq == lk:
        one = np.array_equal(out[:, 0, :], to_bf16_bits(v[np.arange(h_n) // (h_n // hkv), 0, :]))
    ok = bool(ratio.max() <= 1.0 and same_cfg and okm and finite and one)
    print("%-28s %s  max err/bound %.3f  max err %.2f BF16 ulp of Vmax (%.2e of Vmax)"
          "  masked rows %d  lanes 16 = 4: %s"
          % (name, "PASS" if ok else "FAIL", ratio.max(), ulp.max(), rel_v.max(),
             int(allm.sum()), same_cfg))
    return ok, float(ratio.max()), float(ulp.max()), float(rel_v.max())


def check():
    ok_all = True
    ok, w, wy = check_exp2()
    print("exp2 unit, every input in [-126, 128): %s  worst relative error %.3e at y = %r"
          " (bound %.1e)" % ("PASS" if ok else "FAIL", w, wy, EXP2_BOUND))
    ok_all &= ok
    ok, w = check_rcp()
    print("reciprocal unit, every significand: %s  worst relative error %.3e (bound %.1e)"
          % ("PASS" if ok else "FAIL", w, RCP_BOUND))
    ok_all &= ok
    rng = np.random.default_rng(20261220)
    cases = [
        # name, H, Hkv, Lq, Lk, K rows, d, causal, q scale, k scale, v scale, c
        ("d32 Lq!=Lk", 1, 1, 40, 100, 100, 32, False, 1.0, 1.0, 1.0, 32 ** -0.5),
        ("d64 GQA H4/Hkv2 causal", 4, 2, 37, 70, 70, 64, True, 1.0, 1.0, 1.0, 0.125),
        ("d128 H2/Hkv1", 2, 1, 20, 130, 130, 128, False, 1.0, 1.0, 2.0, 128 ** -0.5),
        ("d64 lk < K rows", 1, 1, 33, 75, 96, 64, False, 1.0, 1.0, 1.0, 0.125),
        ("d32 large scores", 1, 1, 24, 90, 90, 32, False, 8.0, 8.0, 1.0, 32 ** -0.5),
        ("d64 causal Lq=Lk", 2, 2, 50, 50, 50, 64, True, 1.0, 1.0, 1.0, 0.125),
        ("d32 causal Lq>Lk", 1, 1, 40, 30, 32, 32, True, 1.0, 1.0, 1.0, 32 ** -0.5),
        ("d128 causal Lq<Lk", 1, 1, 17, 200, 200, 128, True, 2.0, 2.0, 1.0, 128 ** -0.5),
    ]
    worst = [0.0, 0.0, 0.0]
    for cs in cases:
        try:
            ok, r, u1, rv = run_case(cs[0], rng, *cs[1:])
        except Exception as exc:  # a case that cannot run fails
            print("%s FAIL: %r" % (cs[0], exc))
            ok, r, u1, rv = False, 0.0, 0.0, 0.0
        ok_all &= ok
        worst = [max(worst[0], r), max(worst[1], u1), max(worst[2], rv)]
    print("worst over the cases: err/bound %.3f, %.2f BF16 ulp of Vmax (%.2e of Vmax)"
          % tuple(worst))
    print("attn_ref check: %s" % ("PASS" if ok_all else "FAIL"))
    return 0 if ok_all else 1


if __name__ == "__main__":
    if "--check" in sys.argv[1:]:
        sys.exit(check())
    print(__doc__)
