#!/usr/bin/env python3
"""Cross-check of the reference model's FP8 layers against ml-dtypes and numpy.

The model-only testbench (dv/tb/ri_tb_model.sv, +DUMP8) dumps small layers with FP8
operands (FLAYER records): the activation and weight formats (0 E4M3, 1 E5M2), the input
bytes (HWC, channels padded to a multiple of 4), the weight bytes decoded from the BBCSR
image ('-' where the image stores no element), the binary32 accumulators the model computed
through its K-slices and FP8 slot groups, the FP32 bias and scale of each channel, and
f2f8(fmul(fadd(acc, bias), scale)) of every accumulator in the three output modes: E4M3,
E5M2 saturating and E5M2 with overflow to infinity.

This script rebuilds every accumulator from the numerics chapter (FP8) independently of
the model's grouping: the FP8 values are ml-dtypes float8_e4m3fn and float8_e5m2 widened to
float32; a product is the float32 product (exact: at most four significant bits each, and
a non-zero product lies in [2^-32, 57344^2], which the script checks against the float64
product); the accumulator of output channel m is +0.0 plus, in increasing tile column, the
quad sum (p0 + p1) + (p2 + p3) of the present weights of row m of that tile (an absent
position passes the other operand), one float32 add each. Padding positions read the
layer's pad byte in the activation format. Flush to zero is emulated as in xcheck.py
(subnormal inputs and results of every add and multiply become zero of their sign); for
the accumulators it never acts (every non-zero sum is a multiple of 2^-32).

The conversion to FP8 is ml-dtypes' astype from float32 (round to nearest even, FP8
subnormals produced), with the specification's overflow rules: E4M3 saturates to +-448
and E5M2 to +-57344 (ml-dtypes' conversion of the value clamped to [-max, max]), and the
E5M2 infinity mode is ml-dtypes' E5M2 conversion unchanged; a NaN must give the canonical
byte (0x7F E4M3, 0x7E E5M2). The output bytes are recomputed from the model's
accumulators (already compared) through numpy's fadd and fmul with the flush emulation.
A NaN matches a NaN; the model's NaNs must also be canonical (0x7FC00000).

The run fails on any mismatch, an unparsed line, a missing file or record, and when the
layers do not reach both formats of each operand, NaN and infinite accumulators, and
saturated, infinite, subnormal and zero outputs.

usage: xcheck_fp8_layers.py DUMP [DUMP ...]
"""
import sys

import ml_dtypes
import numpy as np

from ri_f32 import bits32, fadd, fmul

FMT = (ml_dtypes.float8_e4m3fn, ml_dtypes.float8_e5m2)
MAXV = (448.0, 57344.0)
NAN8 = (0x7F, 0x7E)
KEYS = ["idx", "mode", "kh", "kw", "stride", "dil", "pad_top", "pad_left", "pad_value",
        "in_h", "in_w", "in_c", "cp", "out_h", "out_w", "out_c", "act_e5m2", "wt_e5m2"]
TAGS = ("X", "W", "ACC", "PAR", "YE4", "YE5S", "YE5I")
# output modes of the Y records: (format, saturate)
MODES = (("YE4", 0, True), ("YE5S", 1, True), ("YE5I", 1, False))


def parse(path):
    layers = []
    with open(path) as f:
        lines = [(n, l.split()) for n, l in enumerate(f, 1) if l.strip() and not l.startswith("#")]
    i = 0
    while i < len(lines):
        n, head = lines[i]
        if head[0] != "FLAYER" or len(head) != len(KEYS) + 1:
            raise ValueError(f"{path}:{n}: expected an FLAYER header")
        lay = {k: (int(v, 16) if k == "pad_value" else int(v)) for k, v in zip(KEYS, head[1:])}
        for tag in TAGS:
            i += 1
            if i >= len(lines) or lines[i][1][0] != tag:
                raise ValueError(f"{path}: layer {lay['idx']}: expected {tag}")
            lay[tag] = lines[i][1][1:]
        layers.append(lay)
        i += 1
    return layers


def f8(codes, fmt):
    """float32 values of FP8 bytes of format fmt."""
    return np.asarray(codes, dtype=np.uint8).view(FMT[fmt]).astype(np.float32)


def f2f8(a, fmt, sat):
    """Bytes of the specification's f2f8 of float32 values a (NaN: the canonical byte)."""
    with np.errstate(all="ignore"):
        src = np.clip(a, -MAXV[fmt], MAXV[fmt]) if sat else a
        b = src.astype(FMT[fmt]).view(np.uint8).astype(np.int64)
    return np.where(np.isnan(a), NAN8[fmt], b)


def check_layer(l, seen):
    kh, kw, cp, m = l["kh"], l["kw"], l["cp"], l["out_c"]
    in_h, in_w = l["in_h"], l["in_w"]
    pt, pl, st, dl = l["pad_top"], l["pad_left"], l["stride"], l["dil"]
    oh, ow = l["out_h"], l["out_w"]
    fa, fw = l["act_e5m2"], l["wt_e5m2"]
    kdim = kh * kw * cp
    npix = oh * ow
    why = []
    x = f8([int(v, 16) for v in l["X"]], fa).reshape(in_h, in_w, cp)
    pres = np.array([v != "-" for v in l["W"]]).reshape(m, kdim)
    wb = [0 if v == "-" else int(v, 16) for v in l["W"]]
    w = f8(wb, fw).reshape(m, kdim)
    acc_m = np.array([int(v, 16) for v in l["ACC"]], dtype=np.uint32).reshape(m, npix)
    par = np.array([int(v, 16) for v in l["PAR"]], dtype=np.uint32).reshape(m, 2)
    seen["act"].add(fa)
    seen["wt"].add(fw)
    pad = f8([l["pad_value"]], fa)[0]
    cols = np.full((npix, kdim), pad, dtype=np.float32)
    for p in range(npix):
        oy, ox = divmod(p, ow)
        for k in range(kdim):
            tap, ci = divmod(k, cp)
            ky, kx = divmod(tap, kw)
            iy, ix = oy * st - pt + ky * dl, ox * st - pl + kx * dl
            if 0 <= iy < in_h and 0 <= ix < in_w:
                cols[p, k] = x[iy, ix, ci]
    acc = np.zeros((m, npix), dtype=np.float32)
    inexact = 0
    for r in range(m):
        a = np.zeros(npix, dtype=np.float32)
        for tc in range(kdim // 4):
            ks = [4 * tc + c for c in range(4) if pres[r, 4 * tc + c]]
            if not ks:
                continue
            prod = {}
            for k in ks:
                with np.errstate(all="ignore"):
                    pf = np.float32(w[r, k]) * cols[:, k]
                    exact = np.float64(w[r, k]) * cols[:, k].astype(np.float64)
                fin = np.isfinite(exact)
                inexact += int((fin & (pf.astype(np.float64) != exact)).sum())
                prod[k] = pf

            def pair(c0, c1):
                k0, k1 = 4 * tc + c0, 4 * tc + c1
                if k0 in prod and k1 in prod:
                    return fadd(prod[k0], prod[k1])
                return prod.get(k0, prod.get(k1))

            s01, s23 = pair(0, 1), pair(2, 3)
            qs = s01 if s23 is None else s23 if s01 is None else fadd(s01, s23)
            a = fadd(a, qs)
        acc[r] = a
    if inexact:
        why.append(f"{inexact} float32 products not exact")
    acc_mf = acc_m.view(np.float32)
    gn, en = np.isnan(acc), np.isnan(acc_mf)
    ok = np.where(gn | en, gn & en, bits32(acc) == acc_m)
    if not ok.all():
        c, p = np.argwhere(~ok)[0]
        why.append(f"{(~ok).sum()} accumulators differ, first channel {c} pixel {p}: "
                   f"numpy {bits32(acc[c, p]):08x} model {acc_m[c, p]:08x}")
    if (acc_m[en] != 0x7FC00000).any():
        why.append("model accumulator NaN not canonical")
    seen["acc_nan"] += int(en.sum())
    seen["acc_inf"] += int(np.isinf(acc_mf).sum())
    bias = par[:, 0].view(np.float32)[:, None]
    scale = par[:, 1].view(np.float32)[:, None]
    g = fmul(fadd(acc_mf, bias), scale)
    for tag, fmt, sat in MODES:
        y_m = np.array([int(v, 16) for v in l[tag]], dtype=np.int64).reshape(m, npix)
        y = f2f8(g, fmt, sat)
        bad = y != y_m
        if bad.any():
            c, p = np.argwhere(bad)[0]
            why.append(f"{tag}: {bad.sum()} outputs differ, first channel {c} pixel {p}: "
                       f"g {bits32(g[c, p]):08x} ml-dtypes {y[c, p]:02x} model {y_m[c, p]:02x}")
        mag = y_m & 0x7F
        seen["sat"] += int((mag == (0x7E if fmt == 0 else 0x7B)).sum())
        if not sat:
            seen["inf"] += int((mag == 0x7C).sum())
        seen["sub"] += int(((mag >> (3 if fmt == 0 else 2)) == 0).sum() - (mag == 0).sum())
        seen["zero"] += int((mag == 0).sum())
    return why


def main(argv):
    if len(argv) < 2:
        print(__doc__)
        print("RESULT: FAIL usage")
        return 2
    seen = dict(act=set(), wt=set(), acc_nan=0, acc_inf=0, sat=0, inf=0, sub=0, zero=0)
    n = 0
    fails = 0
    for path in argv[1:]:
        try:
            layers = parse(path)
        except (OSError, ValueError, IndexError) as e:
            print(f"RESULT: FAIL {e}")
            return 1
        if not layers:
            print(f"RESULT: FAIL {path}: no FLAYER record")
            return 1
        for l in layers:
            try:
                why = check_layer(l, seen)
            except (ValueError, IndexError) as e:
                why = [f"cannot check: {e}"]
            n += 1
            if why:
                fails += 1
                print(f"{path} layer {l['idx']}: " + "; ".join(why))
    print(f"{n} FP8 layers compared, {fails} failing; accumulators: {seen['acc_nan']} NaN, "
          f"{seen['acc_inf']} infinite; outputs: {seen['sat']} at the largest finite value, "
          f"{seen['inf']} infinite, {seen['sub']} subnormal, {seen['zero']} zero")
    missing = [k for k, v in (("E4M3 and E5M2 activations", seen["act"] == {0, 1}),
                              ("E4M3 and E5M2 weights", seen["wt"] == {0, 1}),
                              ("NaN accumulators", seen["acc_nan"] > 0),
                              ("infinite accumulators", seen["acc_inf"] > 0),
                              ("saturated outputs", seen["sat"] > 0),
                              ("infinite outputs", seen["inf"] > 0),
                              ("subnormal outputs", seen["sub"] > 0),
                              ("zero outputs", seen["zero"] > 0)) if not v]
    if missing:
        print("RESULT: FAIL the layers miss " + ", ".join(missing))
        return 1
    print("RESULT: PASS" if fails == 0 else f"RESULT: FAIL {fails} layers differ")
    return 1 if fails else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
