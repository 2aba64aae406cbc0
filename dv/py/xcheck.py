#!/usr/bin/env python3
"""Cross-check of the reference model's INT32 accumulators against onnxruntime.

The model-only testbench (dv/tb/ri_tb_model.sv) dumps small layers: the input tensor
(HWC, channels padded to a multiple of 4), the weight matrix decoded from the BBCSR
image (M x K, k = tap*Cp + ci) and the accumulators it computed through its slot-group
loop nest. This script rebuilds each layer as an ONNX ConvInteger (convolution and
depthwise, the latter with group = channels) or MatMulInteger (matrix multiply) graph,
runs it with onnxruntime and compares every accumulator exactly.

Operands are shifted to uint8 with zero point 128, so (x + 128) - 128 = x exactly and the
graphs use the operand types every onnxruntime build supports. Padding positions are
filled with the layer's pad value before the graph (ConvInteger itself pads with zero).

usage: xcheck.py DUMP [DUMP ...]
"""
import sys

import numpy as np
import onnx
import onnxruntime as ort
from onnx import TensorProto, helper


def parse(path):
    layers = []
    with open(path) as f:
        lines = [l.split() for l in f if l.strip() and not l.startswith("#")]
    i = 0
    while i < len(lines):
        head = lines[i]
        if head[0] != "LAYER":
            raise ValueError(f"{path}: expected LAYER, got {head[0]}")
        keys = ["idx", "mode", "kh", "kw", "stride", "dil", "pad_top", "pad_left",
                "pad_value", "in_h", "in_w", "in_c", "cp", "out_h", "out_w", "out_c"]
        lay = dict(zip(keys, map(int, head[1:])))
        for tag in ("X", "W", "ACC"):
            i += 1
            if lines[i][0] != tag:
                raise ValueError(f"{path}: layer {lay['idx']}: expected {tag}")
            lay[tag] = np.array(list(map(int, lines[i][1:])), dtype=np.int64)
        layers.append(lay)
        i += 1
    return layers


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
            why = check_layer(l)
            kind = ("matmul", "conv", "depthwise")[l["mode"]]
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
