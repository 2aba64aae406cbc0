#!/usr/bin/env python3
"""Cross-check of the reference model's INT32 and BF16 arithmetic.

The model-only testbench (dv/tb/ri_tb_model.sv) dumps small layers: the input tensor
(HWC, channels padded to a multiple of 4), the weight matrix decoded from the BBCSR
image (M x K, k = tap*Cp + ci) and the accumulators it computed through its slot-group
loop nest. This script rebuilds each layer as an ONNX ConvInteger (convolution and
depthwise, the latter with group = channels) or MatMulInteger (matrix multiply) graph,
runs it with onnxruntime and compares every accumulator exactly.

Operands are shifted to uint8 with zero point 128, so (x + 128) - 128 = x exactly and the
graphs use the operand types every onnxruntime build supports. Padding positions are
filled with the layer's pad value before the graph (ConvInteger itself pads with zero).

BF16 layers (BLAYER records) are checked with numpy float32 arithmetic and ml-dtypes'
bfloat16 conversions, rebuilt from the numerics chapter independently of the model's
grouping: every accumulator of output channel m is +0.0 plus, in increasing tile column,
the quad sum (p0 + p1) + (p2 + p3) of the present weights of row m of that tile (an absent
position passes the other operand), p = w * x (exact for BF16 operands in binary32). The
dump also holds f2bf of every accumulator and the BF16 output f2bf(fmul(fadd(acc, bias),
scale)); both are recomputed with ml-dtypes (astype bfloat16 rounds to nearest even).

Flush to zero is emulated: subnormal inputs and subnormal results of every float32 add
and multiply become zero of their sign. For additions and for BF16 products this is
exact (such sums and products are exactly representable, so numpy does not round them
before the flush). For the output scale multiply a result within half an ulp below
2^-126 would round differently (the specification rounds with an unbounded exponent
first); the generators' values keep products far from that range, and any such case
would show as a failure, not be hidden. A NaN matches a NaN; the model's NaNs must
also be canonical (0x7FC00000, BF16 0x7FC0).

INT4 layers (QLAYER records: W4A8 with INT8 activations, W4A16 with BF16 activations)
are checked with numpy from the numerics chapter (INT4 weights), again independently of
the model's K-slices and slot groups: K splits into groups of G consecutive elements;
per output channel m and group g the partial is, for W4A8, the INT32 (wrapping) sum of
w * x over the group, and for W4A16 +0.0 plus, in increasing tile column, the float32
quad sums of the group's tiles as above; the partial is present when block row m // 4
(W4A8) or row m (W4A16) stores an element in the group. A present partial folds:
t = partial * s rounded once (the exact product is formed in float64, which holds an
INT32 times an 8-bit significand, or a 24-bit times an 8-bit one, exactly; it is rounded
to 24 significant bits with an unbounded exponent, then flushed below 2^-126 and taken to
infinity from 2^128), then A = fadd(A, t) from +0.0 in increasing g. The dump also holds
the FP32 bias and scale and the BF16 output of the sums, checked as for BF16 layers.

usage: xcheck.py DUMP [DUMP ...]
"""
import sys

import ml_dtypes
import numpy as np
import onnx
import onnxruntime as ort
from onnx import TensorProto, helper

from ri_f32 import bits32, fadd, fmul, ftz

BF16 = ml_dtypes.bfloat16


KEYS = ["idx", "mode", "kh", "kw", "stride", "dil", "pad_top", "pad_left",
        "pad_value", "in_h", "in_w", "in_c", "cp", "out_h", "out_w", "out_c"]


def parse(path):
    layers = []
    with open(path) as f:
        lines = [l.split() for l in f if l.strip() and not l.startswith("#")]
    i = 0
    while i < len(lines):
        head = lines[i]
        if head[0] == "LAYER":
            lay = dict(zip(KEYS, map(int, head[1:])))
            lay["bf16"] = False
            for tag in ("X", "W", "ACC"):
                i += 1
                if lines[i][0] != tag:
                    raise ValueError(f"{path}: layer {lay['idx']}: expected {tag}")
                lay[tag] = np.array(list(map(int, lines[i][1:])), dtype=np.int64)
        elif head[0] == "QLAYER":
            vals = head[1:]
            lay = {k: (int(v, 16) if k == "pad_value" else int(v)) for k, v in zip(KEYS, vals)}
            lay["dtype"], lay["G"] = int(vals[len(KEYS)]), int(vals[len(KEYS) + 1])
            lay["bf16"] = False
            lay["int4"] = True
            for tag in ("X", "W", "S", "ACC", "PAR", "Y"):
                i += 1
                if lines[i][0] != tag:
                    raise ValueError(f"{path}: layer {lay['idx']}: expected {tag}")
                lay[tag] = lines[i][1:]
        elif head[0] == "BLAYER":
            vals = head[1:]
            lay = {k: (int(v, 16) if k == "pad_value" else int(v)) for k, v in zip(KEYS, vals)}
            lay["bf16"] = True
            for tag in ("X", "W", "ACC", "PAR", "F2BF", "Y"):
                i += 1
                if lines[i][0] != tag:
                    raise ValueError(f"{path}: layer {lay['idx']}: expected {tag}")
                lay[tag] = lines[i][1:]
        else:
            raise ValueError(f"{path}: expected LAYER, BLAYER or QLAYER, got {head[0]}")
        layers.append(lay)
        i += 1
    return layers


def bf2f(u16):
    return ftz(np.asarray(u16, dtype=np.uint16).view(BF16).astype(np.float32))


def f2bf(a):
    return np.asarray(a, dtype=np.float32).astype(BF16).view(np.uint16)


def same32(got, exp):
    """got: numpy float32 values, exp: model bit patterns (uint32)."""
    gn = np.isnan(got)
    en = np.isnan(exp.view(np.float32))
    return np.where(gn | en, gn & en, bits32(got) == exp)


def cmp_acc(acc, acc_m, what, one):
    """Compares numpy's binary32 accumulators with the model's bits (same32) and checks that
    every model NaN is canonical; returns the list of differences found."""
    why = []
    ok = same32(acc, acc_m)
    if not ok.all():
        c, p = np.argwhere(~ok)[0]
        why.append(f"{(~ok).sum()} {what} differ, first channel {c} pixel {p}: "
                   f"numpy {bits32(acc[c, p]):08x} model {acc_m[c, p]:08x}")
    nan_m = np.isnan(acc_m.view(np.float32))
    if (acc_m[nan_m] != 0x7FC00000).any():
        why.append(f"model {one} NaN not canonical")
    return why


def check_bf16_layer(l):
    kh, kw, cp, m = l["kh"], l["kw"], l["cp"], l["out_c"]
    in_h, in_w, in_c = l["in_h"], l["in_w"], l["in_c"]
    pt, pl, st, dl = l["pad_top"], l["pad_left"], l["stride"], l["dil"]
    oh, ow = l["out_h"], l["out_w"]
    kdim = kh * kw * cp
    npix = oh * ow
    x = bf2f(np.array([int(v, 16) for v in l["X"]])).reshape(in_h, in_w, cp)
    pres = np.array([v != "-" for v in l["W"]]).reshape(m, kdim)
    w = bf2f(np.array([0 if v == "-" else int(v, 16) for v in l["W"]])).reshape(m, kdim)
    acc_m = np.array([int(v, 16) for v in l["ACC"]], dtype=np.uint32).reshape(m, npix)
    par = np.array([int(v, 16) for v in l["PAR"]], dtype=np.uint32).reshape(m, 2)
    f2bf_m = np.array([int(v, 16) for v in l["F2BF"]], dtype=np.uint16).reshape(m, npix)
    y_m = np.array([int(v, 16) for v in l["Y"]], dtype=np.uint16).reshape(m, npix)
    # im2col with the BF16 pad value
    pad = bf2f(np.array([l["pad_value"]]))[0]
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
    for r in range(m):
        a = np.zeros(npix, dtype=np.float32)
        for tc in range(kdim // 4):
            ks = [4 * tc + c for c in range(4) if pres[r, 4 * tc + c]]
            if not ks:
                continue
            prod = {k: fmul(np.full(npix, w[r, k], dtype=np.float32), cols[:, k]) for k in ks}
            def pair(c0, c1):
                k0, k1 = 4 * tc + c0, 4 * tc + c1
                if k0 in prod and k1 in prod:
                    return fadd(prod[k0], prod[k1])
                return prod.get(k0, prod.get(k1))
            s01, s23 = pair(0, 1), pair(2, 3)
            qs = s01 if s23 is None else s23 if s01 is None else fadd(s01, s23)
            a = fadd(a, qs)
        acc[r] = a
    why = cmp_acc(acc, acc_m, "accumulators", "accumulator")
    # f2bf of the model's accumulators
    fb = f2bf(acc_m.view(np.float32))
    okb = np.where(np.isnan(acc_m.view(np.float32)), f2bf_m == 0x7FC0, fb == f2bf_m)
    if not okb.all():
        c, p = np.argwhere(~okb)[0]
        why.append(f"{(~okb).sum()} f2bf differ, first {acc_m[c, p]:08x}: ml-dtypes "
                   f"{fb[c, p]:04x} model {f2bf_m[c, p]:04x}")
    # BF16 output before residual and activation
    bias = par[:, 0].view(np.float32)[:, None]
    scale = par[:, 1].view(np.float32)[:, None]
    g = fmul(fadd(acc_m.view(np.float32), bias), scale)
    yb = f2bf(g)
    oky = np.where(np.isnan(g), y_m == 0x7FC0, yb == y_m)
    if not oky.all():
        c, p = np.argwhere(~oky)[0]
        why.append(f"{(~oky).sum()} outputs differ, first channel {c} pixel {p}: "
                   f"ml-dtypes {yb[c, p]:04x} model {y_m[c, p]:04x}")
    return "; ".join(why) if why else None


def smul(p, s):
    """t = p * s rounded once to binary32 (float64 inputs: exact products), RNE to 24
    significant bits with an unbounded exponent, flush below 2^-126, inf from 2^128."""
    with np.errstate(all="ignore"):
        v = np.asarray(p, dtype=np.float64) * np.asarray(s, dtype=np.float64)
        r = v.astype(np.float32)
        # below 2^-126: round in a scaled range (24 bits, no subnormal grid); a result that
        # rounds up to 2^-126 stays, anything else flushes to zero of its sign
        small = np.abs(v) < 2.0 ** -126
        rs = np.abs((v * 2.0 ** 100).astype(np.float32))
        low = np.where(rs >= np.float32(2.0 ** -26), np.float32(2.0 ** -126), np.float32(0.0))
        r = np.where(small, np.copysign(low, v).astype(np.float32), r)
    return r.astype(np.float32)


def im2col(l, x, pad, dtype):
    kh, kw, cp = l["kh"], l["kw"], l["cp"]
    in_h, in_w = l["in_h"], l["in_w"]
    pt, pl, st, dl = l["pad_top"], l["pad_left"], l["stride"], l["dil"]
    ow = l["out_w"]
    kdim = kh * kw * cp
    npix = l["out_h"] * ow
    cols = np.full((npix, kdim), pad, dtype=dtype)
    for p in range(npix):
        oy, ox = divmod(p, ow)
        for k in range(kdim):
            tap, ci = divmod(k, cp)
            ky, kx = divmod(tap, kw)
            iy, ix = oy * st - pt + ky * dl, ox * st - pl + kx * dl
            if 0 <= iy < in_h and 0 <= ix < in_w:
                cols[p, k] = x[iy, ix, ci]
    return cols


def check_int4_layer(l):
    kh, kw, cp, m = l["kh"], l["kw"], l["cp"], l["out_c"]
    in_h, in_w = l["in_h"], l["in_w"]
    G, bf = l["G"], l["dtype"] == 1
    kdim = kh * kw * cp
    npix = l["out_h"] * l["out_w"]
    ng = (kdim + G - 1) // G
    pres = np.array([v != "-" for v in l["W"]]).reshape(m, kdim)
    w = np.array([0 if v == "-" else int(v) for v in l["W"]], dtype=np.int64).reshape(m, kdim)
    if w.min(initial=0) < -8 or w.max(initial=0) > 7:
        return "weights outside -8..7"
    with np.errstate(all="ignore"):
        sc = bf2f(np.array([int(v, 16) for v in l["S"]])).astype(np.float64).reshape(m, ng)
    acc_m = np.array([int(v, 16) for v in l["ACC"]], dtype=np.uint32).reshape(m, npix)
    par = np.array([int(v, 16) for v in l["PAR"]], dtype=np.uint32).reshape(m, 2)
    y_m = np.array([int(v, 16) for v in l["Y"]], dtype=np.uint16).reshape(m, npix)
    if bf:
        x = bf2f(np.array([int(v, 16) for v in l["X"]])).reshape(in_h, in_w, cp)
        cols = im2col(l, x, bf2f(np.array([l["pad_value"]]))[0], np.float32)
        wf = w.astype(np.float32)  # -8..7 as BF16 values: exact
    else:
        x = np.array([int(v) for v in l["X"]], dtype=np.int64).reshape(in_h, in_w, cp)
        pv = l["pad_value"] & 0xFF
        cols = im2col(l, x, pv - 256 if pv >= 128 else pv, np.int64)
    acc = np.zeros((m, npix), dtype=np.float32)
    for r in range(m):
        a = np.zeros(npix, dtype=np.float32)
        b = r // 4
        for g in range(ng):
            k0, k1 = g * G, min(kdim, g * G + G)
            if bf:
                if not pres[r, k0:k1].any():
                    continue
                part = np.zeros(npix, dtype=np.float32)
                for tc in range(k0 // 4, k1 // 4):
                    ks = [4 * tc + c for c in range(4) if pres[r, 4 * tc + c]]
                    if not ks:
                        continue
                    prod = {k: fmul(np.full(npix, wf[r, k], dtype=np.float32), cols[:, k])
                            for k in ks}
                    def pair(c0, c1):
                        q0, q1 = 4 * tc + c0, 4 * tc + c1
                        if q0 in prod and q1 in prod:
                            return fadd(prod[q0], prod[q1])
                        return prod.get(q0, prod.get(q1))
                    s01, s23 = pair(0, 1), pair(2, 3)
                    qs = s01 if s23 is None else s23 if s01 is None else fadd(s01, s23)
                    part = fadd(part, qs)
                t = smul(ftz(part).astype(np.float64), sc[r, g])
            else:
                if not pres[4 * b:4 * b + 4, k0:k1].any():
                    continue
                part = (cols[:, k0:k1] * w[r, k0:k1]).sum(axis=1)
                part = ((part + 2 ** 31) % 2 ** 32) - 2 ** 31  # INT32 wrap
                t = smul(part.astype(np.float64), sc[r, g])
            a = fadd(a, t)
        acc[r] = a
    why = cmp_acc(acc, acc_m, "sums", "sum")
    bias = par[:, 0].view(np.float32)[:, None]
    scale = par[:, 1].view(np.float32)[:, None]
    g = fmul(fadd(acc_m.view(np.float32), bias), scale)
    yb = f2bf(g)
    oky = np.where(np.isnan(g), y_m == 0x7FC0, yb == y_m)
    if not oky.all():
        c, p = np.argwhere(~oky)[0]
        why.append(f"{(~oky).sum()} outputs differ, first channel {c} pixel {p}: "
                   f"ml-dtypes {yb[c, p]:04x} model {y_m[c, p]:04x}")
    return "; ".join(why) if why else None


def run(graph_nodes, inputs, outputs, feeds):
    graph = helper.make_graph(graph_nodes, "xcheck", inputs, outputs)
    model = helper.make_model(graph, opset_imports=[helper.make_opsetid("", 13)])
    model.ir_version = 8
    onnx.checker.check_model(model)
    sess = ort.InferenceSession(model.SerializeToString(),
                                providers=["CPUExecutionProvider"])
    return sess.run(None, feeds)[0]


def u8(a):
    return (a + 128).astype(np.uint8)


def zp():
    return np.array(128, dtype=np.uint8)


def check_layer(l):
    kh, kw, cp, m = l["kh"], l["kw"], l["cp"], l["out_c"]
    in_h, in_w, in_c = l["in_h"], l["in_w"], l["in_c"]
    pt, pl = l["pad_top"], l["pad_left"]
    oh, ow = l["out_h"], l["out_w"]
    kdim = kh * kw * cp
    x = l["X"].reshape(in_h, in_w, cp)
    w = l["W"].reshape(m, kdim)
    acc = l["ACC"].reshape(m, oh * ow)
    if l["mode"] == 0:
        a = x.reshape(in_h * in_w, cp)
        b = w.T.copy()
        node = helper.make_node("MatMulInteger", ["A", "B", "az", "bz"], ["Y"])
        ins = [helper.make_tensor_value_info("A", TensorProto.UINT8, list(a.shape)),
               helper.make_tensor_value_info("B", TensorProto.UINT8, list(b.shape)),
               helper.make_tensor_value_info("az", TensorProto.UINT8, []),
               helper.make_tensor_value_info("bz", TensorProto.UINT8, [])]
        outs = [helper.make_tensor_value_info("Y", TensorProto.INT32, [a.shape[0], m])]
        y = run([node], ins, outs, {"A": u8(a), "B": u8(b), "az": zp(), "bz": zp()})
        got = y.T.astype(np.int64)
    else:
        xp = np.full((cp, in_h + 2 * pt, in_w + 2 * pl), l["pad_value"], dtype=np.int64)
        xp[:, pt:pt + in_h, pl:pl + in_w] = x.transpose(2, 0, 1)
        w4 = w.reshape(m, kh, kw, cp).transpose(0, 3, 1, 2)  # M, Cp, kh, kw
        group = 1
        if l["mode"] == 2:
            # depthwise: block-diagonal K; ONNX runs it as a grouped convolution
            diag = np.zeros_like(w4)
            for c in range(m):
                diag[c, c] = w4[c, c]
            if not np.array_equal(diag, w4):
                return "depthwise weights are not block diagonal"
            w4 = np.stack([w4[c, c] for c in range(m)])[:, None, :, :]
            xp = xp[:in_c]
            group = in_c
        node = helper.make_node("ConvInteger", ["X", "W", "xz", "wz"], ["Y"],
                                strides=[l["stride"]] * 2, dilations=[l["dil"]] * 2,
                                group=group, pads=[0, 0, 0, 0])
        xin = xp[None]
        ins = [helper.make_tensor_value_info("X", TensorProto.UINT8, list(xin.shape)),
               helper.make_tensor_value_info("W", TensorProto.UINT8, list(w4.shape)),
               helper.make_tensor_value_info("xz", TensorProto.UINT8, []),
               helper.make_tensor_value_info("wz", TensorProto.UINT8, [])]
        outs = [helper.make_tensor_value_info("Y", TensorProto.INT32, [1, m, oh, ow])]
        y = run([node], ins, outs, {"X": u8(xin), "W": u8(w4), "xz": zp(), "wz": zp()})
        if y.shape[2] != oh or y.shape[3] != ow:
            return f"output shape {y.shape[2]}x{y.shape[3]}, model {oh}x{ow}"
        got = y[0].reshape(m, oh * ow).astype(np.int64)
    bad = np.argwhere(got != acc)
    if len(bad):
        c, p = bad[0]
        return (f"{len(bad)} accumulators differ, first channel {c} pixel {p}: "
                f"onnxruntime {got[c, p]} model {acc[c, p]}")
    return None


def main():
    if len(sys.argv) < 2:
        print("usage: xcheck.py DUMP [DUMP ...]")
        print("RESULT: FAIL no dump file given")
        return 1
    npass = nfail = 0
    for path in sys.argv[1:]:
        try:
            layers = parse(path)
        except (OSError, ValueError, IndexError) as e:
            print(f"{path}: cannot read the dump: {e}")
            nfail += 1
            continue
        if not layers:
            print(f"{path}: no layers")
            nfail += 1
        for l in layers:
            if l.get("int4"):
                why = check_int4_layer(l)
            else:
                why = check_bf16_layer(l) if l["bf16"] else check_layer(l)
            kind = ("matmul", "conv", "depthwise")[l["mode"]]
            if l.get("int4"):
                kind = ("w4a16 " if l["dtype"] else "w4a8 ") + f"G{l['G']} " + kind
            else:
                kind = ("bf16 " if l["bf16"] else "int8 ") + kind
            desc = (f"{path} layer {l['idx']} {kind} {l['in_h']}x{l['in_w']}x{l['in_c']} "
                    f"-> {l['out_h']}x{l['out_w']}x{l['out_c']} k{l['kh']}x{l['kw']} "
                    f"s{l['stride']} d{l['dil']} p{l['pad_top']}")
            if why is None:
                npass += 1
                print(f"ok    {desc}")
            else:
                nfail += 1
                print(f"FAIL  {desc}: {why}")
    print("RESULT: PASS" if nfail == 0 and npass > 0 else f"RESULT: FAIL {nfail} layers differ")
    print(f"{npass} passed, {nfail} failed")
    return 0 if nfail == 0 and npass > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
