#!/usr/bin/env python3
# ============================================================================
# check_layer.py : decoder layer of the model against NumPy
# ============================================================================

import math
import sys

import numpy as np

from check_vec import (BF16, BF16_FMT, FP32, FP8_FMT, TARGET_ALL, TARGET_ONE, decode, fp8_from_real, silu64,
                       ulp_error)

WEIGHT_FMT = 4

GEMM_INPUTS = {"q_proj": "a1", "k_proj": "a1", "v_proj": "a1", "o_proj": "a2", "gate_proj": "a3",
               "up_proj": "a3", "down_proj": "gated"}


# ============================================================================
# Dump
# ============================================================================

def read_dump(path):
    steps, tensors = {}, {}
    with open(path) as dump:
        for number, line in enumerate(dump, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "shape":
                continue
            if fields[0] == "step":
                steps[fields[1]] = [int(word, 16) for word in fields[2:]]
                if len(steps[fields[1]]) != 16:
                    raise ValueError(f"line {number}: step {fields[1]} has {len(steps[fields[1]])} words")
            elif fields[0] == "tensor":
                name, fmt, rows, cols = fields[1], int(fields[2]), int(fields[3]), int(fields[4])
                codes = np.array([int(code, 16) for code in fields[5:]], dtype=np.uint64)
                if codes.size != rows * cols:
                    raise ValueError(f"line {number}: tensor {name} has {codes.size} codes, not {rows * cols}")
                tensors[name] = (fmt, codes.reshape(rows, cols))
            else:
                raise ValueError(f"line {number}: cannot parse {fields[0]}")
    return steps, tensors


def f32_of_bits(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def values(tensors, name):
    fmt, codes = tensors[name]
    if fmt == WEIGHT_FMT:
        fmt = FP8_FMT
    return decode(codes, fmt)


# ============================================================================
# GEMM, bit exact
# ============================================================================

def gemm_codes(tensors, name, words):
    """Epilogue of section 8.3 from the exact sum, in FP32 with one rounding
    per step. FP8 NaN codes and negative zero are read as zero."""
    x = values(tensors, GEMM_INPUTS[name])
    w = values(tensors, name + "_w")
    x = np.where(np.isnan(x), 0.0, x)
    w = np.where(np.isnan(w), 0.0, w)
    exact = x @ w
    x_scale = np.float32(f32_of_bits(words[4] >> 32))
    scales = decode(tensors[name + "_ws"][1][0], FP32).astype(np.float32)
    f0 = exact.astype(np.float32)
    f1 = f0 * x_scale
    y = f1 * scales[np.newaxis, :]
    out_fmt = (words[4] >> 4) & 3
    if out_fmt == 0:
        return y.view(np.uint32).astype(np.uint64)
    if out_fmt == 1:
        return y.astype(BF16).view(np.uint16).astype(np.uint64)
    raise ValueError(f"{name}: OUT_FMT {out_fmt} is not used by the layer")


# ============================================================================
# Vector steps, float64 references
# ============================================================================

def rmsnorm64(x, gain, eps):
    mean_square = np.array([math.fsum(row * row) / row.size for row in x])
    return x / np.sqrt(mean_square + eps)[:, np.newaxis] * gain[np.newaxis, :]


def rotary64(x, table, positions, head_dim):
    y = np.zeros(x.shape)
    half = head_dim // 2
    for row in range(x.shape[0]):
        cosine = table[positions[row], :half]
        sine = table[positions[row], half:]
        for head in range(0, x.shape[1], head_dim):
            a = x[row, head:head + half]
            b = x[row, head + half:head + head_dim]
            y[row, head:head + half] = a * cosine - b * sine
            y[row, head + half:head + head_dim] = b * cosine + a * sine
    return y


class Scores:
    def __init__(self):
        self.rows = []
        self.failures = []
        self.checks = 0

    def exact(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures.append(message)

    def add(self, name, errors):
        errors = np.asarray(errors, dtype=np.float64).ravel()
        self.rows.append((name, errors))


def score_encoded(scores, name, codes, value, reference, scale):
    """FP8 output scored on the FP32 value q that the model encodes, whose
    encoding must be the written code (section 9.2.8)."""
    q = np.asarray(value, dtype=np.float64)
    expected = fp8_from_real(q)
    wrong = int(np.count_nonzero(expected != codes))
    scores.exact(wrong == 0, f"{name}: {wrong} FP8 codes differ from the encoding of the FP32 value")
    scores.add(name, ulp_error(q, reference * scale))


def check_vectors(steps, tensors, scores):
    x0 = values(tensors, "x0")
    table = values(tensors, "table")
    positions = tensors["positions"][1][0].astype(np.int64)

    for norm, source, gain, twin, target in (("rmsnorm1", "x0", "g1", "rmsnorm1_fp32", "a1"),
                                             ("rmsnorm2", "h", "g2", "rmsnorm2_fp32", "a3")):
        words = steps[norm]
        eps = f32_of_bits(words[5] & 0xFFFFFFFF)
        out_scale = f32_of_bits(words[5] >> 32)
        reference = rmsnorm64(values(tensors, source), values(tensors, gain)[0], eps)
        score_encoded(scores, norm, tensors[target][1], values(tensors, twin), reference, out_scale)

    head_dim = (steps["rotary_q"][4] >> 16) & 0xFFFF
    for step, source, target in (("rotary_q", "q_proj", "q_rot"), ("rotary_k", "k_proj", "k_rot")):
        reference = rotary64(values(tensors, source), table, positions, head_dim)
        scores.add(step, ulp_error(values(tensors, target), reference))

    scale = f32_of_bits(steps["requant"][4] >> 32)
    q_rot = values(tensors, "q_rot")
    product = (q_rot.astype(np.float32) * np.float32(scale)).astype(np.float64)
    wrong = int(np.count_nonzero(fp8_from_real(product) != tensors["a2"][1]))
    scores.exact(wrong == 0, f"requant: {wrong} FP8 codes differ from the encoding of x (x) SCALE")
    scores.add("requant", ulp_error(product, q_rot * scale))

    scores.add("residual1", ulp_error(values(tensors, "h"), x0 + values(tensors, "o_proj")))
    gate = values(tensors, "gate_proj")
    up = values(tensors, "up_proj")
    gate_scale = f32_of_bits(steps["mul_silu"][5] >> 32)
    score_encoded(scores, "mul_silu", tensors["gated"][1], values(tensors, "mul_silu_fp32"), silu64(gate) * up,
                  gate_scale)
    scores.add("residual2", ulp_error(values(tensors, "out"), values(tensors, "h") + values(tensors, "down_proj")))


# ============================================================================
# Whole layer in float64 without activation quantization, as a figure
# ============================================================================

def layer64(steps, tensors):
    def project(x, name):
        w = values(tensors, name + "_w")
        w = np.where(np.isnan(w), 0.0, w)
        scales = decode(tensors[name + "_ws"][1][0], FP32)
        return (x @ w) * scales[np.newaxis, :]

    table = values(tensors, "table")
    positions = tensors["positions"][1][0].astype(np.int64)
    head_dim = (steps["rotary_q"][4] >> 16) & 0xFFFF
    x0 = values(tensors, "x0")
    eps = f32_of_bits(steps["rmsnorm1"][5] & 0xFFFFFFFF)
    a1 = rmsnorm64(x0, values(tensors, "g1")[0], eps)
    q = rotary64(project(a1, "q_proj"), table, positions, head_dim)
    h = x0 + project(q, "o_proj")
    a3 = rmsnorm64(h, values(tensors, "g2")[0], eps)
    return h + project(silu64(project(a3, "gate_proj")) * project(a3, "up_proj"), "down_proj")


def main(argv):
    steps, tensors = read_dump(argv[1])
    scores = Scores()
    for name in GEMM_INPUTS:
        expected = gemm_codes(tensors, name, steps[name])
        wrong = int(np.count_nonzero(expected != tensors[name][1]))
        scores.exact(wrong == 0, f"{name}: {wrong} of {expected.size} outputs differ from the NumPy epilogue")
        print(f"{name:<10} GEMM {expected.size:>6} outputs, {wrong} differ from NumPy")
    check_vectors(steps, tensors, scores)

    failed = len(scores.failures)
    passed = scores.checks - failed
    every = []
    print(f"{'step':<10} {'elements':>9} {'<=1 ulp':>9} {'<=2 ulp':>9} {'worst ulp':>10}")
    for name, errors in scores.rows:
        every.append(errors)
        within_one = float(np.mean(errors <= 1.0))
        worst = float(np.max(errors))
        print(f"{name:<10} {errors.size:>9} {100 * within_one:>8.3f}% {100 * np.mean(errors <= 2.0):>8.3f}% "
              f"{worst:>10.4g}")
        if within_one >= TARGET_ONE and worst <= TARGET_ALL:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {name}: {100 * within_one:.3f} % within 1 BF16 ulp, worst {worst:.4g} ulp, target "
                  f"{100 * TARGET_ONE:.1f} % and {TARGET_ALL:g}")
    errors = np.concatenate(every)
    print(f"vector steps together: {errors.size} elements, {100 * np.mean(errors <= 1.0):.3f} % within 1 BF16 ulp, "
          f"worst {np.max(errors):.4g} ulp (target 99.9 % and 2)")

    # informational: the FP8 activations of the layer are not in the float64 path
    out = values(tensors, "out")
    reference = layer64(steps, tensors)
    relative = math.sqrt(float(np.mean((out - reference) ** 2)) / float(np.mean(reference ** 2)))
    print(f"layer output against float64 without FP8 activations: relative RMS error {relative:.3g} "
          "(FP8 quantization, reported and not checked)")

    for message in scores.failures:
        print("FAIL " + message)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
