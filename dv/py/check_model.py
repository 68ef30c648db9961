#!/usr/bin/env python3
# ============================================================================
# check_model.py : NumPy check of model FP8 and GEMM results
# ============================================================================

import math
import sys
from fractions import Fraction

import ml_dtypes
import numpy as np

FP8 = ml_dtypes.float8_e4m3fn
BF16 = ml_dtypes.bfloat16


# ============================================================================
# FP32 arithmetic from exact rationals
# ============================================================================

def f32_from_bits(bits):
    return np.array([bits], dtype=np.uint32).view(np.float32)[0]


def bits_of(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def round32(exact, negative_zero=False):
    if exact == 0:
        return np.float32(-0.0) if negative_zero else np.float32(0.0)
    negative = exact < 0
    magnitude = abs(exact)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    exponent = max(exponent, -126)
    steps = round(magnitude / Fraction(2) ** (exponent - 23))
    value = Fraction(steps) * Fraction(2) ** (exponent - 23)
    if value >= Fraction(2) ** 128:
        result = math.inf
    else:
        result = float(value)
    return np.float32(-result if negative else result)


def finite(*values):
    return all(np.isfinite(v) for v in values)


def mul32(a, b):
    if not finite(a, b):
        return np.float32(np.float64(a) * np.float64(b))
    return round32(Fraction(float(a)) * Fraction(float(b)), bool(np.signbit(a) ^ np.signbit(b)))


def fma32(a, b, c):
    if not finite(a, b, c):
        return np.float32(np.float64(a) * np.float64(b) + np.float64(c))
    exact = Fraction(float(a)) * Fraction(float(b)) + Fraction(float(c))
    product_negative = bool(np.signbit(a) ^ np.signbit(b))
    return round32(exact, product_negative and bool(np.signbit(c)))


# ============================================================================
# Output conversions
# ============================================================================

def fp8_code(value):
    value = np.float32(value)
    if np.isnan(value):
        return 0x7F
    if abs(value) > 448:
        value = np.float32(math.copysign(448.0, value))
    return int(np.array([value], dtype=np.float32).astype(FP8).view(np.uint8)[0])


def bf16_code(value):
    if np.isnan(value):
        return 0x7FC0
    return int(np.array([value], dtype=np.float32).astype(BF16).view(np.uint16)[0])


def int8_code(value):
    if np.isnan(value):
        return 0
    rounded = np.rint(np.float64(value))
    return int(np.clip(rounded, -128, 127)) & 0xFF


def fp32_code(value):
    if np.isnan(value):
        return 0x7FC00000
    return bits_of(value)


# ============================================================================
# Checks
# ============================================================================

class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, condition, message):
        if condition:
            self.passed += 1
        else:
            self.failed += 1
            if self.failed <= 20:
                print("FAIL " + message)


def check_decode(tally, code, bits):
    expected = np.array([code], dtype=np.uint8).view(FP8).astype(np.float32)[0]
    if np.isnan(expected):
        tally.check(bits == 0x7FC00000, f"fp8 decode {code:02x} gives canonical NaN, got {bits:08x}")
    else:
        tally.check(bits == bits_of(expected), f"fp8 decode {code:02x}: {bits:08x} vs {bits_of(expected):08x}")


def operand_units(codes, dtype):
    if dtype == 0:
        return codes.astype(np.uint8).view(np.int8).astype(np.int64)
    values = codes.astype(np.uint8).view(FP8).astype(np.float64)
    values = np.where(np.isnan(values), 0.0, values)
    units = values * 512.0
    assert np.all(units == np.round(units))
    return units.astype(np.int64)


def check_gemm(tally, header, rows):
    (index, m, k, n, dtype, out_fmt, residual_en, residual_bf16) = map(int, header[:8])
    x_scale = f32_from_bits(int(header[8], 16))
    out_scale = f32_from_bits(int(header[9], 16))
    x = np.array([[int(v, 16) for v in rows.pop(0)[1:]] for _ in range(m)])
    w = np.array([[int(v, 16) for v in rows.pop(0)[1:]] for _ in range(k)])
    ws = [f32_from_bits(int(v, 16)) for v in rows.pop(0)[1:]]
    r = [[int(v, 16) for v in rows.pop(0)[1:]] for _ in range(m)]
    y = [[int(v, 16) for v in rows.pop(0)[1:]] for _ in range(m)]
    assert rows.pop(0)[0] == "end"

    acc = operand_units(x, dtype) @ operand_units(w, dtype)
    lsb = Fraction(1) if dtype == 0 else Fraction(1, 2 ** 18)
    mismatches = 0
    for row in range(m):
        for col in range(n):
            f0 = round32(Fraction(int(acc[row, col])) * lsb)
            f1 = mul32(f0, x_scale)
            if residual_en:
                if residual_bf16:
                    residual = f32_from_bits(r[row][col] << 16)
                else:
                    residual = f32_from_bits(r[row][col])
                value = fma32(f1, ws[col], residual)
            else:
                value = mul32(f1, ws[col])
            if out_fmt == 0:
                expected = fp32_code(value)
            elif out_fmt == 1:
                expected = bf16_code(value)
            elif out_fmt == 2:
                expected = fp8_code(mul32(value, out_scale))
            else:
                expected = int8_code(mul32(value, out_scale))
            if expected != y[row][col]:
                mismatches += 1
                if mismatches <= 3:
                    print(f"FAIL gemm {index} y[{row},{col}] model {y[row][col]:x} numpy {expected:x}")
    tally.check(mismatches == 0, f"gemm {index} M={m} K={k} N={n} dtype={dtype} out={out_fmt}: {mismatches} mismatches")


def main(path):
    tally = Tally()
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    decoded = 0
    encode_total = 0
    encode_bad = 0
    while lines:
        line = lines.pop(0)
        if line[0] == "fp8_decode":
            check_decode(tally, int(line[1], 16), int(line[2], 16))
            decoded += 1
        elif line[0] == "fp8_encode":
            bits = int(line[1], 16)
            code = int(line[2], 16)
            expected = fp8_code(f32_from_bits(bits))
            encode_total += 1
            if expected != code:
                encode_bad += 1
                if encode_bad <= 10:
                    print(f"FAIL fp8 encode {bits:08x}: model {code:02x} numpy {expected:02x}")
        elif line[0] == "gemm":
            header = line[1:]
            rows = []
            while lines[0][0] != "end":
                rows.append(lines.pop(0))
            rows.append(lines.pop(0))
            check_gemm(tally, header, rows)
        else:
            tally.check(False, "unparsed line: " + " ".join(line))
    tally.check(decoded == 256, f"fp8 decode covered {decoded} of 256 codes")
    tally.check(encode_total > 20000 and encode_bad == 0,
                f"fp8 encode of {encode_total} values: {encode_bad} mismatches")
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 0 if tally.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
