#!/usr/bin/env python3
# ============================================================================
# check_vec.py : float64 accuracy check of the VECTOR operators
# ============================================================================

import importlib.util
import math
import pathlib
import struct
import subprocess
import sys
import tempfile
from fractions import Fraction

import ml_dtypes
import numpy as np

FP8 = ml_dtypes.float8_e4m3fn
BF16 = ml_dtypes.bfloat16
FLT_MAX = float(np.finfo(np.float32).max)

OPS = {
    0x01: "SOFTMAX", 0x02: "SOFTMAX_BLOCK", 0x03: "RMSNORM", 0x04: "LAYERNORM",
    0x05: "SILU", 0x06: "GELU", 0x07: "ROTARY", 0x08: "DEQUANT", 0x09: "REQUANT",
    0x0A: "ADD", 0x0B: "MUL", 0x0C: "TOPK",
}
OP_CODE = {name: code for code, name in OPS.items()}
ROW_OPS = {"SOFTMAX", "SOFTMAX_BLOCK", "RMSNORM", "LAYERNORM", "TOPK"}
FP32, BF16_FMT, FP8_FMT, INT8 = 0, 1, 2, 3
SIZE = {FP32: 4, BF16_FMT: 2, FP8_FMT: 1, INT8: 1}

TARGET_ONE = 0.999
TARGET_ALL = 2.0

ROOT = pathlib.Path(__file__).resolve().parents[2]
_spec = importlib.util.spec_from_file_location("gn_vec_tables", ROOT / "scripts" / "gn_vec_tables.py")
tables_module = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(tables_module)
POLY = {name: np.array(rows, dtype=np.int64) for name, rows, _ in tables_module.tables()}
FIXED = {name: value for name, value, _ in tables_module.integers()}
CONSTANT = {name: np.array([bits], dtype=np.uint32).view(np.float32)[0] for name, bits, _ in tables_module.constants()}


# ============================================================================
# Special functions of section 9.2.4, bit exact
# ============================================================================

def fixed_poly(name, j, t):
    """c0 + t (c1 + t c2) with floored shifts, in units of 2^-W."""
    rows = POLY[f"k{name}Poly"][j]
    t_bits = FIXED[f"k{name}TBits"]
    inner = rows[..., 1] + np.floor_divide(rows[..., 2] * t, 2 ** t_bits)
    return rows[..., 0] + np.floor_divide(inner * t, 2 ** t_bits)


def fixed_to_f32(name, y):
    """y x 2^-W to 24 significant bits, y exact in float64."""
    return np.ldexp(y.astype(np.float64), -FIXED[f"k{name}FracBits"]).astype(np.float32)


def scaled_once(v, n):
    """v x 2^n rounded once to FP32, an exact float64 product first."""
    with np.errstate(over="ignore"):
        return np.ldexp(v.astype(np.float64), n).astype(np.float32)


def poly_ranges(figures):
    """POLY over every segment and t within the range that section 9.2.4 states."""
    for name, low, high in (("Exp", 1.0, 2.0), ("Recip", 0.5, 1.0), ("Rsqrt", 0.5, 1.0)):
        t = np.arange(2 ** FIXED[f"k{name}TBits"], dtype=np.int64)
        scale = 2.0 ** -FIXED[f"k{name}FracBits"]
        values = [fixed_poly(name, np.full(t.size, j), t) * scale for j in range(len(POLY[f"k{name}Poly"]))]
        lowest = min(float(v.min()) for v in values)
        highest = max(float(v.max()) for v in values)
        inside = low <= lowest and (highest < high if name == "Exp" else highest <= high)
        figures.exact(inside, f"{name.upper()}: POLY x 2^-W spans {lowest!r} to {highest!r}, "
                      f"outside {low} to {high}")


def fraction_of(m):
    """23-bit fraction of a significand m in [0.5, 1)."""
    return np.rint((2 * m - 1) * 2.0 ** 23).astype(np.int64)


def exp_parts(x):
    """fix(POLY) and n of EXP steps 2 to 4 for |x| below 512, others as 0."""
    x = np.asarray(x, dtype=np.float32)
    finite = np.where(np.abs(x) < 512, x, 0).astype(np.float64)
    m, e = np.frexp(np.abs(finite))
    significand = (m * 2.0 ** 24).astype(np.int64)
    shift = 32 - e
    total = np.right_shift(significand * FIXED["kExpLog2e"], np.minimum(shift, 62))
    total = np.where(shift > 62, 0, total)
    total = np.where(finite < 0, -total, total)
    n = np.floor_divide(total, 2 ** 23)
    rest = total - n * 2 ** 23
    t_bits = FIXED["kExpTBits"]
    return fixed_to_f32("Exp", fixed_poly("Exp", rest >> t_bits, rest & (2 ** t_bits - 1))), n


def sfu_exp(x):
    x = np.asarray(x, dtype=np.float32)
    v, n = exp_parts(x)
    y = scaled_once(v, n)
    y = np.where(x > 128, np.float32(np.inf), np.where(x < -128, np.float32(0), y))
    return np.where(np.isnan(x), np.float32(np.nan), y).astype(np.float32)


def sfu_recip(x):
    x = np.asarray(x, dtype=np.float32)
    finite = np.isfinite(x) & (x != 0)
    m, e = np.frexp(np.where(finite, np.abs(x), 1).astype(np.float64))
    f = fraction_of(m)
    t_bits = FIXED["kRecipTBits"]
    v = fixed_to_f32("Recip", fixed_poly("Recip", f >> t_bits, f & (2 ** t_bits - 1)))
    y = np.copysign(scaled_once(v, 1 - e), x)
    y = np.where(x == 0, np.copysign(np.float32(np.inf), x), y)
    y = np.where(np.isinf(x), np.copysign(np.float32(0), x), y)
    return np.where(np.isnan(x), np.float32(np.nan), y).astype(np.float32)


def sfu_rsqrt(x):
    x = np.asarray(x, dtype=np.float32)
    finite = np.isfinite(x) & (x > 0)
    m, e = np.frexp(np.where(finite, x, 1).astype(np.float64))
    binade = e - 1
    odd = np.mod(binade, 2)
    f = fraction_of(m)
    t_bits = FIXED["kRsqrtTBits"]
    v = fixed_to_f32("Rsqrt", fixed_poly("Rsqrt", odd * 2 ** (23 - t_bits) + (f >> t_bits), f & (2 ** t_bits - 1)))
    y = scaled_once(v, -np.floor_divide(binade, 2))
    y = np.where(x == 0, np.copysign(np.float32(np.inf), x), y)
    y = np.where(x == np.inf, np.float32(0), y)
    return np.where(np.isnan(x) | (x < 0), np.float32(np.nan), y).astype(np.float32)


# ============================================================================
# Wide values of sections 9.2.2 and 9.2.4, bit exact
# ============================================================================

# A wide value is held as a float64, which keeps 24 significant bits at every
# exponent that the operators reach (down to about 2^-670 with OUT_SCALE), and
# a product of two wide or FP32 values is exact in it.

def round_wide(value):
    """Exact float64 values to 24 significant bits, ties to even. Each value is
    scaled into the normal FP32 range by a power of two, so the FP32 rounding
    there is the rounding of its significand and no subnormal grid applies."""
    value = np.asarray(value, dtype=np.float64)
    finite = np.isfinite(value) & (value != 0)
    _, e = np.frexp(np.where(finite, value, 1.0))
    rounded = np.ldexp(np.ldexp(np.where(finite, value, 1.0), -e).astype(np.float32).astype(np.float64), e)
    return np.where(finite, rounded, value)


def two_sum(a, b):
    with np.errstate(invalid="ignore", over="ignore"):
        s = a + b
        b_virtual = s - a
        error = (a - (s - b_virtual)) + (b - b_virtual)
    return s, np.where(np.isfinite(s), error, 0.0)


def fp32_of_pair(high, low):
    """FP32 of the exact value high + low, |low| at most half an ulp of high,
    rounded once. Only a high on an FP32 tie can round the wrong way, and it
    is moved one float64 step toward low first."""
    with np.errstate(over="ignore", invalid="ignore"):
        nearest = high.astype(np.float32)
        other = np.nextafter(nearest, np.where(high > nearest, np.inf, -np.inf).astype(np.float32))
        tie = (high != nearest) & (2 * high == nearest.astype(np.float64) + other.astype(np.float64))
        moved = np.nextafter(high, np.where(low > 0, np.inf, -np.inf))
        return np.where(tie & (low != 0), moved, high).astype(np.float32)


def fma32(a, b, c):
    """fma(a, b, c) of FP32 operands, the product exact in float64."""
    with np.errstate(over="ignore", invalid="ignore"):
        product = np.asarray(a, dtype=np.float64) * np.asarray(b, dtype=np.float64)
    return fp32_of_pair(*two_sum(product, np.asarray(c, dtype=np.float64)))


def exp_wide(x):
    x = np.asarray(x, dtype=np.float32)
    v, n = exp_parts(x)
    y = np.ldexp(v.astype(np.float64), n)
    y = np.where(x > 128, np.inf, np.where(x <= -288, 0.0, y))
    return np.where(np.isnan(x), np.nan, y)


def sigmoid_wide(z):
    z = np.asarray(z, dtype=np.float32)
    e = exp_wide(-np.abs(z))
    v = sfu_recip(fp32_of_pair(*two_sum(np.ones(e.shape), e))).astype(np.float64)
    with np.errstate(invalid="ignore"):
        return np.where(z >= 0, v, round_wide(e * v))


def activation_wide(x, act):
    """fS (act 1) or fG (act 2) of FP32 inputs."""
    x = np.asarray(x, dtype=np.float32)
    z = x
    if act == 2:
        with np.errstate(over="ignore", invalid="ignore"):
            a = fma32(CONSTANT["kGeluC2"], x * x, CONSTANT["kGeluC1"])
            z = (x * a).astype(np.float32)
    with np.errstate(invalid="ignore"):
        f = round_wide(x.astype(np.float64) * sigmoid_wide(z))
    return np.where(x == -np.inf, -0.0, f)


def sum_wide(a, b):
    """Exact a + b of FP32 values to 24 significant bits. The float64 sum and
    its residual are scaled to the FP32 range, where the rounding of the pair
    is that of fp32_of_pair."""
    high, low = two_sum(np.asarray(a, dtype=np.float64), np.asarray(b, dtype=np.float64))
    finite = np.isfinite(high) & (high != 0)
    _, e = np.frexp(np.where(finite, high, 1.0))
    rounded = fp32_of_pair(np.ldexp(np.where(finite, high, 1.0), -e), np.ldexp(np.where(finite, low, 0.0), -e))
    return np.where(finite, np.ldexp(rounded.astype(np.float64), e), high)


def element_wide(name, act, x, x2=None, k=None):
    """Wide result y_w of SILU, GELU, DEQUANT (k the scales), ADD or MUL by
    section 9.2.5."""
    x = np.asarray(x, dtype=np.float32)
    with np.errstate(over="ignore", invalid="ignore"):
        if name == "ADD":
            return sum_wide(x, np.asarray(x2, dtype=np.float32))
        if name in ("SILU", "GELU"):
            return activation_wide(x, 1 if name == "SILU" else 2)
        if name == "DEQUANT":
            return round_wide(x.astype(np.float64) * np.asarray(k, dtype=np.float32).astype(np.float64))
        x2 = np.asarray(x2, dtype=np.float32)
        if act == 0:
            return round_wide(x.astype(np.float64) * x2.astype(np.float64))
        y = round_wide(activation_wide(x, act) * x2.astype(np.float64))
    infinite = np.isinf(x2) & np.isfinite(x) & (x != 0)
    signed = np.where(np.signbit(x) != np.signbit(x2), -np.inf, np.inf)
    return np.where(infinite, signed, y)


def element_exact(name, act, x, x2=None, k=None):
    """Exact values v of the wide results of element_wide, as Fractions where
    they are finite and nonzero and as the result itself elsewhere."""
    x = np.asarray(x, dtype=np.float32).astype(np.float64)
    wide = element_wide(name, act, x, x2, k)
    with np.errstate(over="ignore", invalid="ignore"):
        if name == "ADD":
            high, low = two_sum(x, np.asarray(x2, dtype=np.float32).astype(np.float64))
        elif name in ("SILU", "GELU"):
            z = x.astype(np.float32)
            if name == "GELU":
                z = (z * fma32(CONSTANT["kGeluC2"], z * z, CONSTANT["kGeluC1"])).astype(np.float32)
            high, low = x * sigmoid_wide(z), np.zeros(x.shape)
        elif name == "DEQUANT":
            high, low = x * np.asarray(k, dtype=np.float32).astype(np.float64), np.zeros(x.shape)
        else:
            factor = x if act == 0 else activation_wide(x, act)
            high, low = factor * np.asarray(x2, dtype=np.float32).astype(np.float64), np.zeros(x.shape)
    exact = []
    for y, h, l in zip(wide, high, low):
        finite = math.isfinite(y) and y != 0 and math.isfinite(h)
        exact.append(Fraction(float(h)) + Fraction(float(l)) if finite else float(y))
    return exact


def round_exact(value, bits, side=0):
    """Nonzero rational to bits significant bits on the exponent range of
    FP32, subnormals kept, to nearest with a tie to even, or with side away
    from zero (1) or toward it (-1). Infinite at and beyond 2^128."""
    magnitude = abs(value)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    quantum = max(exponent, -126) - (bits - 1)
    scaled = magnitude / Fraction(2) ** quantum
    whole = math.floor(scaled)
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and (side > 0 or (side == 0 and whole % 2 == 1))):
        whole += 1
    result = whole * Fraction(2) ** quantum
    signed = math.inf if result >= Fraction(2) ** 128 else float(result)
    return -signed if value < 0 else signed


BF16_MAX = 2.0 ** 128 - 2.0 ** 120


def output_value(wide, fmt, out_scale=None, exact=None):
    """Value of a wide result at the output (section 9.2.2): v rounded once to
    FP32 or BF16, or for FP8 and INT8 the exact y_w x OUT_SCALE rounded once
    with a tie to the side of v x OUT_SCALE and saturated at the FP32 maximum.
    Without exact, v is taken as y_w."""
    wide = np.asarray(wide, dtype=np.float64)
    exact = list(wide) if exact is None else exact
    bits = 8 if fmt == BF16_FMT else 24
    result = np.zeros(wide.shape)
    for i, (y, v) in enumerate(zip(wide, exact)):
        if not isinstance(v, Fraction):
            v = Fraction(float(y)) if math.isfinite(y) and y != 0 else None
        if fmt in (FP8_FMT, INT8):
            scale = float(np.float32(out_scale))
            if v is None:
                with np.errstate(over="ignore", invalid="ignore"):
                    result[i] = np.float32(y) * np.float32(scale) if not math.isfinite(y) else y * scale
                continue
            side = (abs(v) > abs(Fraction(float(y)))) - (abs(v) < abs(Fraction(float(y))))
            q = round_exact(Fraction(float(y)) * Fraction(scale), 24, side)
            result[i] = math.copysign(FLT_MAX, q) if math.isinf(q) else q
        else:
            result[i] = y if v is None else round_exact(v, bits)
            if math.isinf(result[i]) and math.isfinite(y):
                result[i] = math.copysign(BF16_MAX if fmt == BF16_FMT else FLT_MAX, y)
    with np.errstate(over="ignore", invalid="ignore"):
        return result.astype(np.float32)


def exact_parts(value):
    """Finite nonzero float64 magnitude as an integer times a power of two."""
    fraction, exponent = math.frexp(value)
    return int(fraction * 2.0 ** 53), exponent - 53


def round_integer(value, exponent):
    """value x 2^exponent of a nonzero integer value, rounded to 24
    significant bits with ties to even and no exponent bound."""
    sign = -1.0 if value < 0 else 1.0
    value = abs(value)
    shift = value.bit_length() - 24
    if shift > 0:
        kept, dropped, half = value >> shift, value & ((1 << shift) - 1), 1 << (shift - 1)
        if dropped > half or (dropped == half and kept & 1):
            kept += 1
        value, exponent = kept, exponent + shift
    return sign * math.ldexp(float(value), exponent)


def dot_difference(a, b, c, d, exact=None):
    """dp(a, b, c, d) of section 9.2.5, the terms a x b and -(c x d) summed
    as Python integers and rounded once. With exact, a list, the exact sum is
    appended to it as a Fraction, or the result where it is not finite and
    nonzero."""
    y = dot_difference_of(a, b, c, d, exact)
    if exact is not None and (not math.isfinite(y) or y == 0):
        exact.append(y)
    return y


def dot_difference_of(a, b, c, d, exact):
    if any(math.isnan(v) for v in (a, b, c, d)):
        return math.nan
    left_sign = math.copysign(1.0, a) * math.copysign(1.0, b)
    right_sign = -math.copysign(1.0, c) * math.copysign(1.0, d)
    left_inf, right_inf = math.isinf(a) or math.isinf(b), math.isinf(c) or math.isinf(d)
    left_zero, right_zero = a == 0 or b == 0, c == 0 or d == 0
    if (left_inf and left_zero) or (right_inf and right_zero):
        return math.nan
    if left_inf and right_inf:
        return left_sign * math.inf if left_sign == right_sign else math.nan
    if left_inf or right_inf:
        return (left_sign if left_inf else right_sign) * math.inf
    if left_zero and right_zero:
        return -0.0 if left_sign < 0 and right_sign < 0 else 0.0
    terms = []
    for sign, p, q, zero in ((left_sign, a, b, left_zero), (right_sign, c, d, right_zero)):
        if not zero:
            (p_int, p_exp), (q_int, q_exp) = exact_parts(abs(p)), exact_parts(abs(q))
            terms.append((int(sign) * p_int * q_int, p_exp + q_exp))
    low = min(exponent for _, exponent in terms)
    total = sum(value << (exponent - low) for value, exponent in terms)
    if total != 0 and exact is not None:
        exact.append(Fraction(total) * Fraction(2) ** low)
    return 0.0 if total == 0 else round_integer(total, low)


def rotary_wide(case, row, x, exact=None):
    """Wide results y_w of one ROTARY row, and with exact, a list, their exact
    values in element order."""
    d = case.fields["head_dim"]
    half = d // 2
    table = case.data["table"][case.data["positions"][row]]
    y = np.zeros(case.cols)
    lower, upper = [], []
    for head in range(0, case.cols, d):
        lower.clear()
        upper.clear()
        for j in range(half):
            a, b = float(x[head + j]), float(x[head + half + j])
            cosine, sine = float(table[j]), float(table[half + j])
            y[head + j] = dot_difference(a, cosine, b, sine, lower)
            y[head + half + j] = dot_difference(b, cosine, -a, sine, upper)
        if exact is not None:
            exact.extend(lower + upper)
    return y


# ============================================================================
# Number formats
# ============================================================================

def f32_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def bits_float32(bits):
    return float(np.array([bits], dtype=np.uint32).view(np.float32)[0])


def decode(codes, fmt):
    codes = np.asarray(codes, dtype=np.uint64)
    if fmt == FP32:
        return codes.astype(np.uint32).view(np.float32).astype(np.float64)
    if fmt == BF16_FMT:
        return codes.astype(np.uint16).view(BF16).astype(np.float64)
    if fmt == FP8_FMT:
        return codes.astype(np.uint8).view(FP8).astype(np.float64)
    return codes.astype(np.uint8).view(np.int8).astype(np.float64)


def encode(values, fmt):
    """Input codes of values already representable in fmt."""
    values = np.asarray(values)
    if fmt == FP32:
        return values.astype(np.float32).view(np.uint32).astype(np.uint64)
    if fmt == BF16_FMT:
        return values.astype(np.float32).astype(BF16).view(np.uint16).astype(np.uint64)
    if fmt == FP8_FMT:
        return values.astype(np.float32).astype(FP8).view(np.uint8).astype(np.uint64)
    return np.asarray(values, dtype=np.int64).astype(np.int8).view(np.uint8).astype(np.uint64)


def representable(values, fmt):
    values = np.asarray(values, dtype=np.float64)
    if fmt == FP32:
        return values.astype(np.float32).astype(np.float64)
    if fmt == BF16_FMT:
        return values.astype(np.float32).astype(BF16).astype(np.float64)
    if fmt == FP8_FMT:
        clipped = np.clip(values, -448.0, 448.0)
        return clipped.astype(np.float32).astype(FP8).astype(np.float64)
    return np.clip(np.rint(values), -128, 127)


def fp8_from_real(values):
    """E4M3 code of each float64 value, one rounding to nearest even,
    saturated to 448, NaN 0x7F, zero keeping its sign."""
    values = np.asarray(values, dtype=np.float64)
    codes = np.zeros(values.shape, dtype=np.uint64)
    for index, value in np.ndenumerate(values):
        if math.isnan(value):
            codes[index] = 0x7F
            continue
        sign = 0x80 if math.copysign(1.0, value) < 0 else 0
        magnitude = abs(value)
        if magnitude >= 448.0:
            codes[index] = sign | 0x7E
            continue
        if magnitude < 2.0 ** -6:
            steps = int(np.rint(magnitude * 2.0 ** 9))
            codes[index] = sign | steps
            continue
        exponent = math.frexp(magnitude)[1] - 1
        steps = int(np.rint(magnitude * 2.0 ** (3 - exponent)))
        if steps == 16:
            steps = 8
            exponent += 1
        code = ((exponent + 7) << 3) | (steps - 8)
        codes[index] = sign | min(code, 0x7E)
    return codes


def int8_from_real(values):
    values = np.asarray(values, dtype=np.float64)
    rounded = np.clip(np.rint(np.nan_to_num(values, nan=0.0, posinf=127.0, neginf=-128.0)), -128, 127)
    return rounded.astype(np.int64).astype(np.int8).view(np.uint8).astype(np.uint64)


def bf16_ulp(reference):
    magnitude = np.abs(reference)
    exponent = np.frexp(np.where(magnitude > 0, magnitude, 1.0))[1] - 1
    exponent = np.maximum(exponent, -126)
    return np.where(magnitude > 0, np.ldexp(1.0, exponent - 7), 2.0 ** -133)


def ulp_error(model, reference):
    """BF16 ulps between model values and float64 results, with NaN and
    infinity matched exactly."""
    model = np.asarray(model, dtype=np.float64)
    reference = np.asarray(reference, dtype=np.float64)
    error = np.zeros(model.shape)
    both_nan = np.isnan(model) & np.isnan(reference)
    special = np.isnan(model) | np.isnan(reference) | np.isinf(model) | np.isinf(reference)
    same_special = both_nan | (np.isinf(model) & (model == reference))
    finite = ~special
    with np.errstate(invalid="ignore", over="ignore"):
        error[finite] = np.abs(model[finite] - reference[finite]) / bf16_ulp(reference[finite])
    error[special & ~same_special] = np.inf
    return error


# ============================================================================
# Float64 operators
# ============================================================================

def expit(z):
    z = np.asarray(z, dtype=np.float64)
    with np.errstate(over="ignore"):
        e = np.exp(-np.abs(z))
    return np.where(z >= 0, 1.0 / (1.0 + e), e / (1.0 + e))


def silu64(x):
    with np.errstate(invalid="ignore"):
        y = x * expit(x)
    return np.where(x == -np.inf, 0.0, y)


def gelu64(x):
    with np.errstate(over="ignore", invalid="ignore"):
        t = 2 * math.sqrt(2.0 / math.pi) * (x + 0.044715 * x ** 3)
        y = x * expit(t)
    return np.where(x == -np.inf, 0.0, y)


def mul64(x, x2, act):
    """The activation times x2. An infinite x2 and a finite nonzero x give
    the infinity of the real product, where the float64 activation may have
    underflowed to 0."""
    activated = {0: x, 1: silu64(x), 2: gelu64(x)}[act]
    with np.errstate(invalid="ignore"):
        y = activated * x2
    if act == 0:
        return y
    infinite = np.isinf(x2) & np.isfinite(x) & (x != 0)
    return np.where(infinite, np.where(np.signbit(x) != np.signbit(x2), -np.inf, np.inf), y)


def softmax64(s):
    if s.size == 0 or np.all(s == -np.inf):
        return np.zeros(s.shape)
    if np.any(np.isnan(s)):
        return np.full(s.shape, np.nan)
    m = np.max(s)
    if m == np.inf:
        e = (s == np.inf).astype(np.float64)
    else:
        e = np.exp(s - m)
    return e / math.fsum(e)


# ============================================================================
# Cases
# ============================================================================

class Case:
    def __init__(self, op, label, rows, cols, **fields):
        self.op = op
        self.label = label
        self.rows = rows
        self.cols = cols
        self.fields = fields
        self.blocks = []
        self.ranges = []
        self.next_address = 0x10000
        self.data = {}
        self.patch = None
        self.expect_legal = True
        self.outside = None
        self.arguments = None

    def place(self, payload):
        address = self.next_address
        self.blocks.append((address, bytes(payload)))
        self.next_address = (address + len(payload) + 4095) // 4096 * 4096 + 0x1000
        return address

    def reserve(self, length):
        address = self.next_address
        self.ranges.append((address, length))
        self.next_address = (address + length + 4095) // 4096 * 4096 + 0x1000
        return address


def row_bytes(codes, fmt, stride):
    size = SIZE[fmt]
    rows = []
    for row in codes:
        payload = b"".join(int(code).to_bytes(size, "little") for code in row)
        rows.append(payload + bytes(stride - len(payload)))
    return b"".join(rows)


def stride_of(cols, size):
    return (cols * size + 63) // 64 * 64 + 64


def f32_payload(values):
    return np.asarray(values, dtype=np.float32).tobytes()


def u32_payload(values):
    return np.asarray(values, dtype=np.uint32).tobytes()


def build_words(case):
    f = case.fields
    words = [0] * 16
    words[0] = OP_CODE_HEADER | (1 << 32)
    words[3] = (case.op | f.get("in_fmt", 0) << 8 | f.get("in2_fmt", 0) << 10 | f.get("out_fmt", 0) << 12
                | f.get("act", 0) << 14 | f.get("len_en", 0) << 16 | f.get("chan_en", 0) << 17
                | f.get("topk_all", 0) << 18 | f.get("topk_k", 0) << 20 | case.rows << 32)
    words[4] = case.cols | f.get("head_dim", 0) << 16 | f32_bits(f.get("scale", 0.0)) << 32
    words[5] = f32_bits(f.get("eps", 0.0)) | f32_bits(f.get("out_scale", 0.0)) << 32
    for word, name in zip(range(6, 13), ("x", "x2", "y", "p", "b", "len", "aux")):
        words[word] = f.get(name + "_addr", 0)
    words[13] = f.get("x_stride", 0) | f.get("x2_stride", 0) << 32
    words[14] = f.get("y_stride", 0)
    if case.patch:
        case.patch(words)
    return words


OP_CODE_HEADER = 0x03


def make_case(op_name, label, x_values, in_fmt=FP32, out_fmt=FP32, lengths=None, scale=None, eps=None,
              out_scale=None, gain=None, bias=None, x2_values=None, in2_fmt=FP32, act=0, chan=None,
              state=None, head_dim=0, positions=None, table=None, topk_k=0, topk_all=0, x_codes=None):
    arguments = dict(locals())
    x_values = np.atleast_2d(np.asarray(x_values, dtype=np.float64))
    rows, cols = x_values.shape
    case = Case(OP_CODE[op_name], label, rows, cols)
    case.arguments = arguments
    f = case.fields
    f["in_fmt"] = in_fmt
    f["out_fmt"] = out_fmt
    if x_codes is None:
        x_codes = encode(x_values, in_fmt) if in_fmt != FP8_FMT else fp8_from_real(x_values)
    x_codes = np.atleast_2d(np.asarray(x_codes, dtype=np.uint64))
    case.data["x_codes"] = x_codes
    f["x_stride"] = stride_of(cols, SIZE[in_fmt])
    f["x_addr"] = case.place(row_bytes(x_codes, in_fmt, f["x_stride"]))
    if x2_values is not None:
        x2_values = np.atleast_2d(np.asarray(x2_values, dtype=np.float64))
        x2_codes = encode(x2_values, in2_fmt)
        case.data["x2_codes"] = x2_codes
        f["in2_fmt"] = in2_fmt
        f["x2_stride"] = stride_of(cols, SIZE[in2_fmt])
        f["x2_addr"] = case.place(row_bytes(x2_codes, in2_fmt, f["x2_stride"]))
        f["act"] = act
    if lengths is not None:
        f["len_en"] = 1
        f["len_addr"] = case.place(u32_payload(lengths))
        case.data["lengths"] = np.asarray(lengths, dtype=np.int64)
    for name, value in (("scale", scale), ("eps", eps), ("out_scale", out_scale)):
        if value is not None:
            f[name] = float(np.float32(value))
    if gain is not None:
        f["p_addr"] = case.place(f32_payload(gain))
        case.data["gain"] = np.asarray(gain, dtype=np.float32).astype(np.float64)
    if chan is not None:
        f["chan_en"] = 1
        f["p_addr"] = case.place(f32_payload(chan))
        case.data["chan"] = np.asarray(chan, dtype=np.float32).astype(np.float64)
    if bias is not None:
        f["b_addr"] = case.place(f32_payload(bias))
        case.data["bias"] = np.asarray(bias, dtype=np.float32).astype(np.float64)
    if state is not None:
        state = np.asarray(state, dtype=np.float32).reshape(rows, 4)
        f["aux_addr"] = case.place(state.tobytes())
        case.data["state"] = state.astype(np.float64)
        case.data["state_range"] = len(case.ranges)
        case.ranges.append((f["aux_addr"], 16 * rows))
    if head_dim:
        f["head_dim"] = head_dim
        f["aux_addr"] = case.place(u32_payload(positions))
        f["p_addr"] = case.place(f32_payload(table))
        case.data["positions"] = np.asarray(positions, dtype=np.int64)
        case.data["table"] = np.asarray(table, dtype=np.float32).astype(np.float64).reshape(-1, head_dim)
    if topk_k:
        f["topk_k"] = topk_k
        f["topk_all"] = topk_all
        f["y_stride"] = stride_of(2 * topk_k, 4)
    else:
        f["y_stride"] = stride_of(cols, SIZE[out_fmt])
    case.data["y_range"] = len(case.ranges)
    f["y_addr"] = case.reserve(f["y_stride"] * rows)
    return case


# ============================================================================
# Reference and comparison per case
# ============================================================================

def valid_lengths(case):
    if "lengths" in case.data:
        return np.minimum(case.data["lengths"], case.cols)
    return np.full(case.rows, case.cols)


def output_values(case, codes):
    fmt = case.fields["out_fmt"]
    return decode(codes, fmt)


def compare_row(case, row_codes, reference, n, fp32_value=None, figures=None, label=""):
    """Errors of one Y row, masked elements required to be zero codes. An FP8
    or INT8 element is scored on the FP32 value q that its code encodes, which
    must encode to the written code."""
    fmt = case.fields["out_fmt"]
    cols = case.cols
    errors = np.zeros(cols)
    if fmt in (FP32, BF16_FMT):
        model = decode(row_codes[:n], fmt)
        errors[:n] = ulp_error(model, reference[:n])
    else:
        direct = OPS[case.op] == "REQUANT"
        out_scale = 1.0 if direct else np.float64(np.float32(case.fields["out_scale"]))
        q = np.asarray(fp32_value[:n], dtype=np.float64)
        with np.errstate(invalid="ignore", over="ignore"):
            scaled_reference = reference[:n] * out_scale
        expected = fp8_from_real(q) if fmt == FP8_FMT else int8_from_real(q)
        wrong = int(np.count_nonzero(row_codes[:n] != expected))
        figures.exact(wrong == 0, f"{label}: {wrong} codes differ from the encoding of q")
        errors[:n] = ulp_error(q, scaled_reference)
    errors[n:] = np.where(row_codes[n:] == 0, 0.0, np.inf)
    return errors


def reference_row(case, row, x, n):
    name = OPS[case.op]
    f = case.fields
    valid = x[:n]
    if name == "SOFTMAX":
        return softmax64(valid * f["scale"])
    if name == "RMSNORM":
        if n == 0:
            return np.zeros(0)
        with np.errstate(over="ignore", invalid="ignore"):
            mean_square = math.fsum(valid * valid) / n
            return valid / math.sqrt(mean_square + f["eps"]) * case.data["gain"][:n]
    if name == "LAYERNORM":
        if n == 0:
            return np.zeros(0)
        mean = math.fsum(valid) / n
        deviation = valid - mean
        variance = math.fsum(deviation * deviation) / n
        return deviation / math.sqrt(variance + f["eps"]) * case.data["gain"][:n] + case.data["bias"][:n]
    if name == "SILU":
        return silu64(valid)
    if name == "GELU":
        return gelu64(valid)
    if name == "ROTARY":
        return rotary64(case, row, x)
    if name in ("DEQUANT", "REQUANT"):
        k = case.data["chan"][:n] if "chan" in case.data else f["scale"]
        with np.errstate(invalid="ignore"):
            return valid * k
    x2 = decode(case.data["x2_codes"][row], f["in2_fmt"])[:n]
    if name == "ADD":
        with np.errstate(invalid="ignore"):
            return valid + x2
    return mul64(valid, x2, f["act"])


class Figures:
    def __init__(self):
        self.errors = {}
        self.fp32_errors = {}
        self.failures = []
        self.exact_checks = 0
        self.bit_exact = {}

    def add(self, op_name, errors, label, fp32_output):
        self.errors.setdefault(op_name, []).append(errors)
        if fp32_output:
            self.fp32_errors.setdefault(op_name, []).append(errors)
        worst = float(np.max(errors)) if errors.size else 0.0
        if worst > TARGET_ALL and len(self.failures) < 40:
            self.failures.append(f"{op_name} {label}: worst element {worst:.3g} ulp")

    def exact(self, condition, message):
        self.exact_checks += 1
        if not condition:
            self.failures.append(message)


def row_codes(y_bytes, row, stride, cols, size):
    raw = y_bytes[row * stride: row * stride + cols * size]
    return np.array([int.from_bytes(raw[i * size:(i + 1) * size], "little") for i in range(cols)],
                    dtype=np.uint64)


def fp32_values(case, x, row, twin):
    """FP32 values q of FP8 and INT8 codes: the product itself for REQUANT,
    otherwise the run of the same case in which the model writes q."""
    if OPS[case.op] == "REQUANT":
        k = case.data["chan"] if "chan" in case.data else np.full(case.cols, case.fields["scale"])
        with np.errstate(invalid="ignore", over="ignore"):
            return (x.astype(np.float32) * k.astype(np.float32)).astype(np.float64)
    if twin is None:
        return None
    twin_case, twin_ranges = twin
    stride = twin_case.fields["y_stride"]
    codes = row_codes(twin_ranges[twin_case.data["y_range"]], row, stride, case.cols, 4)
    return decode(codes, FP32)


def check_element_row(case, row, x, n, codes, value, figures, label):
    """SILU, GELU, ROTARY, DEQUANT, ADD and MUL against this check's own
    reading of sections 9.2.2, 9.2.4 and 9.2.5, to the bit. FP8 and INT8
    outputs are checked on the values q that the model writes for the same
    case."""
    name = OPS[case.op]
    f = case.fields
    x2 = decode(case.data["x2_codes"][row], f["in2_fmt"])[:n] if name in ("ADD", "MUL") else None
    k = None
    if name == "DEQUANT":
        k = case.data["chan"][:n] if "chan" in case.data else np.full(n, f["scale"])
    fmt = f["out_fmt"]
    if name == "ROTARY":
        exact = []
        wide = rotary_wide(case, row, x, exact)
    else:
        wide = element_wide(name, f.get("act", 0), x[:n], x2, k)
        exact = element_exact(name, f.get("act", 0), x[:n], x2, k)
    want = output_value(wide[:n], fmt, f.get("out_scale"), exact[:n])
    if fmt == FP32:
        want_codes = np.where(np.isnan(want), 0x7FC00000, want.view(np.uint32)).astype(np.uint64)
        wrong = np.flatnonzero(codes[:n] != want_codes)
    elif fmt == BF16_FMT:
        # want holds BF16 values, so the upper half of the FP32 code is exact
        half = want.view(np.uint32) >> 16
        want_codes = np.where(np.isnan(want), 0x7FC0, half).astype(np.uint64)
        wrong = np.flatnonzero(codes[:n] != want_codes)
    elif value is None:
        figures.exact(False, f"{label}: no run of the values q to check to the bit")
        return
    else:
        got = np.asarray(value[:n], dtype=np.float64)
        expected = want.astype(np.float64)
        same = (got == expected) & (np.signbit(got) == np.signbit(expected))
        wrong = np.flatnonzero(~(same | (np.isnan(got) & np.isnan(expected))))
        want_codes = expected
        codes = got
    key = name if name != "MUL" else f"MUL ACT {f.get('act', 0)}"
    figures.bit_exact[key] = figures.bit_exact.get(key, 0) + n
    first = ""
    if wrong.size:
        i = int(wrong[0])
        first = (f", first x = {float(x[i])!r}" + (f", x2 = {float(x2[i])!r}" if x2 is not None else "")
                 + (f": model {int(codes[i]):#x}, expected {int(want_codes[i]):#x}" if fmt in (FP32, BF16_FMT)
                    else f": model {codes[i]!r}, expected {want_codes[i]!r}"))
    figures.exact(wrong.size == 0, f"{label}: {wrong.size} of {n} results differ from sections 9.2.2 and 9.2.5{first}")


def check_case(case, legal, bound, ranges, figures, twin=None):
    name = OPS.get(case.op, f"OP {case.op:#x}")
    if not case.expect_legal:
        figures.exact(legal == 0, f"{name} {case.label}: model accepts an illegal command")
        return
    figures.exact(legal == 1, f"{name} {case.label}: model calls the command illegal")
    if legal != 1:
        return
    expected_bound = cycle_bound(case)
    figures.exact(bound == expected_bound, f"{name} {case.label}: bound {bound}, section 12.2 gives {expected_bound}")
    x_all = decode(case.data["x_codes"], case.fields["in_fmt"])
    lengths = valid_lengths(case)
    y_bytes = ranges[case.data["y_range"]]
    stride = case.fields["y_stride"]
    if name == "TOPK":
        check_topk(case, x_all, lengths, y_bytes, stride, figures)
        return
    out_size = SIZE[case.fields["out_fmt"]]
    errors = []
    for row in range(case.rows):
        n = int(lengths[row])
        codes = row_codes(y_bytes, row, stride, case.cols, out_size)
        x = x_all[row]
        label = f"{name} {case.label} row {row}"
        value = None if case.fields["out_fmt"] in (FP32, BF16_FMT) else fp32_values(case, x, row, twin)
        if name == "SOFTMAX_BLOCK":
            errors.append(check_block_row(case, row, x, n, codes, ranges, figures, value))
            continue
        if name == "SOFTMAX" and n == 1 and np.isfinite(x[0]) and case.fields["out_fmt"] == FP32:
            figures.exact(decode(codes[:1], FP32)[0] == 1.0, f"{label}: one valid element gives "
                          f"{decode(codes[:1], FP32)[0]!r}, not exactly 1")
        if name in ("SILU", "GELU", "ROTARY", "ADD", "MUL", "DEQUANT"):
            check_element_row(case, row, x, n, codes, value, figures, label)
        for stated_row, index, code in case.data.get("stated", []):
            if stated_row == row:
                figures.exact(int(codes[index]) == code, f"{label}: element {index} is {int(codes[index]):#010x}, "
                              f"section 9.2.6 gives {code:#010x}")
        for stated_row, index, bits in case.data.get("stated_q", []):
            if stated_row == row:
                got = f32_bits(value[index]) if value is not None else None
                figures.exact(got == bits, f"{label}: q of element {index} is "
                              f"{'missing' if got is None else hex(got)}, section 9.2.6 gives {bits:#010x}")
        reference = case.outside(row, x, n) if case.outside else reference_row(case, row, x, n)
        errors.append(compare_row(case, codes, reference, n, value, figures, label))
    bucket = "outside the range" if case.outside else name
    figures.add(bucket, np.concatenate(errors), case.label, case.fields["out_fmt"] == FP32)


def rotary64(case, row, x):
    d = case.fields["head_dim"]
    half = d // 2
    table = case.data["table"][case.data["positions"][row]]
    cosine, sine = table[:half], table[half:]
    y = np.zeros(case.cols)
    for head in range(0, case.cols, d):
        a = x[head:head + half]
        b = x[head + half:head + d]
        with np.errstate(invalid="ignore", over="ignore"):
            y[head:head + half] = a * cosine - b * sine
            y[head + half:head + d] = b * cosine + a * sine
    return y


def logit_pair(exact):
    """FP32 logit and its rounding error, from the exact float64 product."""
    exact = np.asarray(exact, dtype=np.float64)
    with np.errstate(over="ignore", invalid="ignore"):
        value = exact.astype(np.float32).astype(np.float64)
        residual = np.where(np.isfinite(value), (exact - value).astype(np.float32).astype(np.float64), 0.0)
    return value, residual


def check_block_row(case, row, x, n, codes, ranges, figures, value=None):
    f = case.fields
    state_in = case.data["state"][row]
    state_raw = ranges[case.data["state_range"]][16 * row:16 * row + 16]
    state_bits = np.frombuffer(state_raw, dtype=np.uint32)
    m_out, l_out, alpha_out, r_out = state_bits.view(np.float32).astype(np.float64)
    m_prev, l_prev, r_prev = state_in[0], state_in[1], state_in[3]
    s = x[:n] * f["scale"]
    label = f"SOFTMAX_BLOCK {case.label} row {row}"

    # real running maximum, the previous pair taken as its exact sum
    prev_real = m_prev if np.isinf(m_prev) else m_prev + r_prev
    candidates = np.concatenate([[prev_real], s])
    if np.any(np.isnan(candidates)):
        real_max = np.nan
    else:
        real_max = float(np.max(candidates))
    expected_m, expected_r = logit_pair(real_max)
    if np.isnan(real_max):
        figures.exact(bool(np.all(state_bits == 0x7FC00000)),
                      f"{label}: NaN state {[hex(int(v)) for v in state_bits]}, not 0x7FC00000")
    else:
        figures.exact(m_out == expected_m and r_out == expected_r,
                      f"{label}: state maximum ({m_out!r}, {r_out!r}), the real maximum gives "
                      f"({float(expected_m)!r}, {float(expected_r)!r})")
    if np.isnan(real_max):
        reference = np.full(n, np.nan)
        alpha, l_new = np.nan, np.nan
    elif real_max == -np.inf:
        reference = np.zeros(n)
        alpha, l_new = 1.0, l_prev
    else:
        with np.errstate(invalid="ignore"):
            if real_max == np.inf:
                reference = (s == np.inf).astype(np.float64)
                alpha = 1.0 if m_prev == np.inf else 0.0
            else:
                reference = np.exp(s - real_max)
                alpha = math.exp(prev_real - real_max) if prev_real > -np.inf else 0.0
        l_new = l_prev * alpha + math.fsum(reference)
    errors = compare_row(case, codes, reference, n, value, figures, label)
    state_errors = ulp_error(np.array([l_out, alpha_out]), np.array([l_new, alpha]))
    return np.concatenate([errors, state_errors])


def check_topk(case, x_all, lengths, y_bytes, stride, figures):
    f = case.fields
    k = f["topk_k"]
    errors = []
    for row in range(case.rows):
        n = int(lengths[row])
        raw = np.frombuffer(y_bytes[row * stride:row * stride + 8 * k], dtype=np.uint32).reshape(k, 2)
        index = raw[:, 0].astype(np.int64)
        weight = raw[:, 1].view(np.float32).astype(np.float64)
        label = f"TOPK {case.label} row {row}"
        exact = x_all[row][:n] * f["scale"]
        value, residual = logit_pair(exact)
        key = np.where(np.isnan(value), -np.inf, value)
        nan_rank = np.isnan(value).astype(np.int64)
        # section 9.2.3 puts +0 above -0 in either word of a pair
        order = list(np.lexsort((np.arange(n), np.signbit(residual), -residual,
                                 np.signbit(value), -key, nan_rank)))
        ranked = [i for i in order if value[i] != -np.inf][:k]
        expected_index = [0xFFFFFFFF] * k
        expected_weight = np.zeros(k)
        if ranked:
            expected_index[:len(ranked)] = [int(i) for i in ranked]
            if np.any(np.isnan(exact)):
                expected_weight[:len(ranked)] = np.nan
            else:
                p = softmax64(exact)
                chosen = p[ranked]
                expected_weight[:len(ranked)] = chosen if f["topk_all"] else chosen / math.fsum(chosen)
        figures.exact(list(index) == expected_index, f"{label}: indices {list(index)} expected {expected_index}")
        if ranked and not f["topk_all"] and not np.any(np.isnan(exact)) and (len(ranked) == 1 or k == 1):
            figures.exact(weight[0] == 1.0, f"{label}: one selected expert has weight {weight[0]!r}, not exactly 1")
        errors.append(ulp_error(weight, expected_weight))
    figures.add("TOPK", np.concatenate(errors), case.label, True)


# ============================================================================
# Random and edge cases, fixed seeds
# ============================================================================

def random_values(rng, shape, fmt, spread):
    values = rng.standard_normal(shape) * spread
    return representable(values, fmt)


def random_cases():
    cases = []
    rng = np.random.default_rng(20261220)
    formats = (FP32, BF16_FMT, FP8_FMT, INT8)
    out_formats = (FP32, BF16_FMT)

    def lengths_for(rows, cols):
        if rng.random() < 0.5:
            return None
        return rng.integers(0, cols + 8, rows)

    for index in range(24):
        cols = int(rng.choice([1, 7, 16, 100, 129, 1000, 2048, 4099, 8192]))
        rows = int(rng.integers(1, 5))
        fmt = int(rng.choice(formats[:3]))
        spread = float(rng.choice([0.5, 3.0, 20.0]))
        scale = float(rng.choice([1.0, 0.125, 1 / math.sqrt(96), 0.7]))
        cases.append(make_case("SOFTMAX", f"random {index}", random_values(rng, (rows, cols), fmt, spread),
                               in_fmt=fmt, out_fmt=int(rng.choice(out_formats)), scale=scale,
                               lengths=lengths_for(rows, cols)))
        m_prev = np.where(rng.random(rows) < 0.3, -np.inf, rng.standard_normal(rows) * spread)
        l_prev = np.where(m_prev == -np.inf, 0.0, rng.random(rows) * 50)
        state = np.stack([m_prev, l_prev, np.zeros(rows), np.zeros(rows)], axis=1)
        # the state beat shares the slot with the row
        block_cols = min(cols, 32704 // SIZE[fmt])
        cases.append(make_case("SOFTMAX_BLOCK", f"random {index}",
                               random_values(rng, (rows, block_cols), fmt, spread), in_fmt=fmt, scale=scale,
                               state=state, lengths=lengths_for(rows, block_cols)))
        norm_fmt = int(rng.choice(formats))
        offset = float(rng.choice([0.0, 0.0, 100.0, -3.0]))
        x = representable(rng.standard_normal((rows, cols)) * spread + offset, norm_fmt)
        gain = (1.0 + 0.1 * rng.standard_normal(cols)).astype(np.float32)
        bias = (0.1 * rng.standard_normal(cols)).astype(np.float32)
        eps = float(rng.choice([1e-5, 1e-6]))
        cases.append(make_case("RMSNORM", f"random {index}", x, in_fmt=norm_fmt,
                               out_fmt=int(rng.choice(out_formats)), eps=eps, gain=gain,
                               lengths=lengths_for(rows, cols)))
        # P and B of 8,192 columns fill the activation buffer, so no lengths
        cases.append(make_case("LAYERNORM", f"random {index}", x, in_fmt=norm_fmt,
                               out_fmt=int(rng.choice(out_formats)), eps=eps, gain=gain, bias=bias,
                               lengths=lengths_for(rows, cols) if cols < 8192 else None))

    for index in range(16):
        cols = int(rng.choice([5, 64, 1000, 2048, 3000, 5000]))
        rows = int(rng.integers(1, 4))
        fmt = int(rng.choice([FP32, BF16_FMT]))
        wide = rng.uniform(-110, 110, (rows, cols))
        narrow = rng.standard_normal((rows, cols)) * 3
        x = representable(np.where(rng.random((rows, cols)) < 0.3, wide, narrow), fmt)
        x2 = representable(rng.standard_normal((rows, cols)) * 2, fmt)
        out = int(rng.choice(out_formats))
        cases.append(make_case("SILU", f"random {index}", x, in_fmt=fmt, out_fmt=out,
                               lengths=lengths_for(rows, cols)))
        cases.append(make_case("GELU", f"random {index}", x, in_fmt=fmt, out_fmt=out))
        cases.append(make_case("ADD", f"random {index}", x, in_fmt=fmt, x2_values=x2, in2_fmt=fmt,
                               out_fmt=out, lengths=lengths_for(rows, cols)))
        cases.append(make_case("MUL", f"random {index}", x, in_fmt=fmt, x2_values=x2, in2_fmt=FP32,
                               act=index % 3, out_fmt=out))
        quant_fmt = int(rng.choice([FP8_FMT, INT8]))
        codes = rng.integers(0, 256, (rows, cols))
        q = decode(codes, quant_fmt)
        q = np.where(np.isnan(q), 1.0, q)
        chan = np.exp(rng.standard_normal(cols)).astype(np.float32) * rng.choice([-1, 1], cols)
        cases.append(make_case("DEQUANT", f"random {index}", q, in_fmt=quant_fmt, out_fmt=out,
                               chan=chan if index % 2 else None,
                               scale=None if index % 2 else float(np.exp(rng.standard_normal()))))
        requant_x = representable(rng.standard_normal((rows, cols)) * 100, FP32)
        cases.append(make_case("REQUANT", f"random {index}", requant_x, out_fmt=int(rng.choice([FP8_FMT, INT8])),
                               scale=float(rng.choice([1.0, 0.37, 2.5])), lengths=lengths_for(rows, cols)))

        head_dim = int(rng.choice([64, 128, 256]))
        heads = int(rng.integers(1, 20))
        positions = rng.integers(0, 64, rows)
        theta = 10000.0 ** (-np.arange(head_dim // 2) * 2.0 / head_dim)
        angles = np.arange(64)[:, None] * theta[None, :]
        table = np.concatenate([np.cos(angles), np.sin(angles)], axis=1).astype(np.float32)
        x = representable(rng.standard_normal((rows, heads * head_dim)) * 2, fmt)
        cases.append(make_case("ROTARY", f"random {index}", x, in_fmt=fmt, out_fmt=out, head_dim=head_dim,
                               positions=positions, table=table))

        for batch in range(8):
            experts = int(rng.choice([8, 16, 60, 64]))
            k = int(rng.integers(1, 9))
            logits = rng.standard_normal((32, experts)) * float(rng.choice([0.5, 2.0, 8.0]))
            if batch % 3 == 0:
                logits = np.round(logits * 2) / 2
            cases.append(make_case("TOPK", f"random {index}.{batch}", representable(logits, FP32),
                                   scale=float(rng.choice([1.0, 0.7])), topk_k=min(k, experts),
                                   lengths=lengths_for(32, experts)))
            cases.append(make_case("TOPK", f"random {index}.{batch}, weights over all experts",
                                   representable(logits, FP32), scale=0.7, topk_k=min(k, experts),
                                   topk_all=1))
    return cases


def edge_cases():
    cases = []
    rng = np.random.default_rng(7)

    # LayerNorm row whose mean is rounded by 0.4 FP32 ulp
    for position in (0, 777, 5119):
        x = np.ones(5120)
        x[position] = 1 + 2.0 ** -7
        x[(position + 2500) % 5120] = 1 - 2.0 ** -8
        cases.append(make_case("LAYERNORM", f"mean pair at {position}", x, eps=2.0 ** -60,
                               gain=np.ones(5120), bias=np.zeros(5120)))
    cases.append(make_case("LAYERNORM", "large offset", 1e6 + rng.standard_normal((2, 3000)), eps=1e-6,
                           gain=np.ones(3000), bias=np.zeros(3000)))

    # rotary products that nearly cancel
    half = 64
    a = rng.standard_normal((4, half)).astype(np.float32).astype(np.float64)
    cosine = rng.uniform(0.1, 1, half).astype(np.float32).astype(np.float64)
    sine = rng.uniform(0.1, 1, half).astype(np.float32).astype(np.float64)
    b = (a * cosine / sine).astype(np.float32).astype(np.float64)
    table = np.concatenate([cosine, sine])[None, :]
    cases.append(make_case("ROTARY", "near cancellation", np.concatenate([a, b], axis=1), head_dim=128,
                           positions=[0, 0, 0, 0], table=table))
    exact = np.concatenate([sine[None, :].repeat(2, 0), cosine[None, :].repeat(2, 0)], axis=1)
    cases.append(make_case("ROTARY", "exact cancellation", exact, head_dim=128, positions=[0, 0],
                           table=table))

    # logits near the FP32 limit
    top = np.float32(FLT_MAX)
    near = np.array([np.nextafter(top, np.float32(0), dtype=np.float32) if i % 3 else top
                     for i in range(300)], dtype=np.float32).astype(np.float64)
    near[::7] = -FLT_MAX
    near[::11] = FLT_MAX / 2
    for scale in (1.0, 0.5, 0.0625):
        cases.append(make_case("SOFTMAX", f"near FP32 limit, scale {scale}", near, scale=scale))
        cases.append(make_case("TOPK", f"near FP32 limit, scale {scale}", near[:64], scale=scale, topk_k=8))
    state = np.array([[FLT_MAX, 3.0, 0, 0], [-np.inf, 0, 0, 0], [1e38, 1.0, 0, 0]])
    cases.append(make_case("SOFTMAX_BLOCK", "near FP32 limit", np.stack([near[:200]] * 3), scale=1.0,
                           state=state))
    large = 1e6 + rng.standard_normal((2, 500)) * 4
    cases.append(make_case("SOFTMAX", "large logits, scale 0.7", representable(large, FP32), scale=0.7))
    spread = np.array([3e38, -3e38, 0.0, 1e30, -1e30, 2.9e38], dtype=np.float64)
    cases.append(make_case("SOFTMAX", "huge spread", representable(spread, FP32), scale=1.0))
    with_inf = np.array([1.0, np.inf, 3.0, np.inf, -np.inf])
    cases.append(make_case("SOFTMAX", "infinite logits", with_inf, scale=1.0))
    cases.append(make_case("SOFTMAX", "minus infinity logits", np.array([-np.inf, -np.inf, 2.0, -np.inf]),
                           scale=1.0))
    cases.append(make_case("SOFTMAX", "all minus infinity", np.full((1, 40), -np.inf), scale=1.0))
    cases.append(make_case("SOFTMAX", "NaN logit", np.array([[1.0, np.nan, 2.0], [1.0, 2.0, 3.0]]),
                           scale=1.0))

    # rows with one valid element and with none
    x = rng.standard_normal((4, 300)) * 3
    masked = [1, 0, 1, 0]
    for name in ("SOFTMAX", "RMSNORM", "LAYERNORM", "SILU", "GELU", "ADD", "MUL", "DEQUANT", "REQUANT"):
        extra = {}
        if name in ("SOFTMAX",):
            extra["scale"] = 0.125
        if name in ("RMSNORM", "LAYERNORM"):
            extra.update(eps=1e-5, gain=np.ones(300) * 1.5)
        if name == "LAYERNORM":
            extra["bias"] = np.full(300, 0.25)
        if name in ("ADD", "MUL"):
            extra["x2_values"] = rng.standard_normal((4, 300))
        if name in ("DEQUANT", "REQUANT"):
            extra["scale"] = 0.5
        if name == "REQUANT":
            extra["out_fmt"] = FP8_FMT
        cases.append(make_case(name, "one or no valid element", representable(x, FP32), lengths=masked,
                               **extra))
    state = np.array([[-np.inf, 0, 0, 0], [2.0, 5.0, 0, 0], [-np.inf, 0, 0, 0], [0.5, 1.0, 0, 0]])
    cases.append(make_case("SOFTMAX_BLOCK", "one or no valid element", representable(x, FP32), scale=0.125,
                           state=state, lengths=masked))
    nan_state = np.array([[0x7FC00000, f32_bits(1.0), 0, 0], [0xFFC00001, f32_bits(2.0), 0, 0]],
                         dtype=np.uint32).view(np.float32)
    case = make_case("SOFTMAX_BLOCK", "no valid element, NaN states", representable(x[:2, :16], FP32),
                     scale=1.0, state=nan_state, lengths=[0, 0])
    cases.append(case)
    cases.append(make_case("SOFTMAX_BLOCK", "attention block of 8 rows of 256",
                           representable(rng.standard_normal((8, 256)) * 4, FP32), scale=1 / math.sqrt(128),
                           state=np.stack([np.full(8, -np.inf), np.zeros(8), np.zeros(8), np.zeros(8)], axis=1)))
    cases.append(make_case("TOPK", "one or no valid expert", representable(x[:, :64], FP32), scale=1.0,
                           topk_k=4, lengths=[1, 0, 3, 0]))
    ties = np.array([[2.0, 5.0, 5.0, 1.0, 5.0, -np.inf, 0.0, 5.0],
                     [1.0, np.nan, 3.0, 3.0, 0.0, 0.0, 0.0, 0.0],
                     [-np.inf] * 8])
    cases.append(make_case("TOPK", "ties, NaN and minus infinity", ties, scale=1.0, topk_k=5))

    # subnormals
    tiny = rng.standard_normal((2, 500)) * 1e-39
    tiny = representable(tiny, FP32)
    for name in ("SILU", "GELU", "RMSNORM", "LAYERNORM", "SOFTMAX"):
        extra = {}
        if name in ("RMSNORM", "LAYERNORM"):
            extra.update(eps=1e-30, gain=np.ones(500))
        if name == "LAYERNORM":
            extra["bias"] = np.zeros(500)
        if name == "SOFTMAX":
            extra["scale"] = 1.0
        cases.append(make_case(name, "subnormal inputs", tiny, **extra))
    cases.append(make_case("ADD", "subnormal inputs", tiny, x2_values=-tiny[:, ::-1]))
    cases.append(make_case("MUL", "subnormal inputs", tiny, x2_values=np.full((2, 500), 0.75)))
    deep = np.linspace(-104, -85, 400)
    cases.append(make_case("SOFTMAX", "subnormal exponentials", np.concatenate([[0.0], deep]), scale=1.0))
    cases.append(make_case("SILU", "subnormal exponentials", representable(deep, FP32)))

    # activation ends
    ends = np.array([np.inf, -np.inf, np.nan, 0.0, -0.0, 1e30, -1e30, 88.7, -88.7, 89.0, -89.0, 103.0,
                     -103.0, 104.0, -104.0, 3e38, -3e38, 1e-45, -1e-45])
    for name in ("SILU", "GELU"):
        cases.append(make_case(name, "range ends", ends))
    cases.append(make_case("GELU", "negative tail", representable(np.linspace(-20, -3, 500), FP32)))

    # FP8 at and past 448
    codes = np.arange(256)
    cases.append(make_case("DEQUANT", "every FP8 code", np.zeros(256), in_fmt=FP8_FMT, scale=1.0,
                           x_codes=codes))
    cases.append(make_case("DEQUANT", "every INT8 code", np.zeros(256), in_fmt=INT8, scale=0.01,
                           x_codes=codes))
    past = np.array([440.0, 447.99, 448.0, 449.0, 463.9, 464.0, 464.1, 480.0, 1e30, np.inf, -np.inf,
                     np.nan, -448.0, -464.0, -500.0, 1e-10, -0.0, 0.0, 2.0 ** -9, 2.0 ** -10,
                     3 * 2.0 ** -10, 0.0029296875])
    cases.append(make_case("REQUANT", "FP8 at and past 448", past, scale=1.0, out_fmt=FP8_FMT))
    cases.append(make_case("REQUANT", "FP8 past 448 by scale", past, scale=2.0, out_fmt=FP8_FMT))
    int_edges = np.array([126.5, 127.5, 127.49, -128.5, -127.5, 1e10, -1e10, np.inf, -np.inf, np.nan, 2.5,
                          -2.5, 0.5, -0.5, 1.5])
    cases.append(make_case("REQUANT", "INT8 saturation", int_edges, scale=1.0, out_fmt=INT8))
    cases.append(make_case("SILU", "FP8 output past 448", representable(np.linspace(0, 2000, 300), FP32),
                           out_fmt=FP8_FMT, out_scale=1.0))
    cases.append(make_case("ADD", "INT8 output", representable(rng.standard_normal((1, 300)) * 100, FP32),
                           x2_values=rng.standard_normal((1, 300)) * 60, out_fmt=INT8, out_scale=0.5))

    # sums beyond the FP32 range that a small OUT_SCALE brings back
    big = representable(np.ldexp(rng.uniform(1, 2, (1, 200)), rng.integers(126, 128, (1, 200))), FP32)
    big[0, :4] = [FLT_MAX, FLT_MAX, -FLT_MAX, 2.0 ** 127]
    partner = representable(big * rng.uniform(0.5, 1, big.shape), FP32)
    partner[0, :4] = [FLT_MAX, 2.0 ** 104, -FLT_MAX, 2.0 ** 127]
    for fmt, out_scale in ((FP8_FMT, 2.0 ** -121), (INT8, 2.0 ** -122), (FP8_FMT, 0.5)):
        cases.append(make_case("ADD", f"sums beyond the FP32 range, OUT_SCALE {out_scale!r}", big, x2_values=partner,
                               out_fmt=fmt, out_scale=out_scale))
    cases += large_logit_cases() + encoding_cases() + masked_expert_cases() + range_end_cases() + activation_cases()
    cases += wide_result_cases() + rotary_wide_cases()
    return cases


def large_logit_cases():
    """Logits whose scaled products round by more than the EXP range."""
    cases = []
    rng = np.random.default_rng(1030)
    root = 1 / math.sqrt(128)
    cases.append(make_case("SOFTMAX", "one logit of 1e30, scale 0.1", representable([[1e30]], FP32), scale=0.1))
    pair = representable([[8.59e10, 8.59e10 - 2048]], FP32)
    for scale in (0.1, root):
        cases.append(make_case("SOFTMAX", f"pair near 8.59e10, scale {scale:.4g}", pair, scale=scale))
        cases.append(make_case("TOPK", f"pair near 8.59e10, scale {scale:.4g}", pair, scale=scale, topk_k=2))
    singles = representable(rng.uniform(2.0 ** 20, 2.0 ** 21, (64, 1)), FP32)
    cases.append(make_case("SOFTMAX", "single logits 2^20 to 2^21, scale 1/sqrt(128)", singles, scale=root))
    cases.append(make_case("TOPK", "single logits 2^20 to 2^21, scale 1/sqrt(128)", singles, scale=root,
                           topk_k=1))

    # rows a few FP32 steps apart at magnitudes 2^20 to 2^120
    rows = []
    for exponent in range(20, 121, 5):
        steps = rng.integers(0, 24, 64)
        rows.append(np.ldexp(1.0 + steps * 2.0 ** -23, exponent) * rng.choice([1, -1]))
    big = representable(np.array(rows), FP32)
    for scale in (0.1, root, 0.7):
        cases.append(make_case("SOFTMAX", f"large-magnitude rows, scale {scale:.4g}", big, scale=scale))
        cases.append(make_case("TOPK", f"large-magnitude rows, scale {scale:.4g}", big, scale=scale, topk_k=8))
        state = np.zeros((big.shape[0], 4))
        state[:, 0] = -np.inf
        cases.append(make_case("SOFTMAX_BLOCK", f"large-magnitude rows, scale {scale:.4g}", big, scale=scale,
                               state=state))
    block = representable([[1e30, 0.999e30]], FP32)
    cases.append(make_case("SOFTMAX_BLOCK", "pair near 1e30, scale 0.1", block, scale=0.1,
                           state=[[-np.inf, 0, 0, 0]]))

    # a later block whose maximum differs from the carried one by its residual only
    carried = np.float32(1e29)
    residual = np.float32(np.float64(np.float32(1e30)) * np.float64(np.float32(0.1)) - np.float64(carried))
    later = representable([[1e30, 0.9999999e30, 1e30]], FP32)
    cases.append(make_case("SOFTMAX_BLOCK", "carried pair near 1e29, scale 0.1", np.repeat(later, 2, axis=0),
                           scale=0.1, state=[[carried, 1.0, 0, residual], [carried, 2.5, 0, 0.0]]))
    return cases


def encoding_cases():
    """FP8 and INT8 outputs whose FP32 value sits on a rounding tie."""
    cases = []
    rng = np.random.default_rng(8)
    one_up = 1 + 2.0 ** -23
    cases.append(make_case("REQUANT", "INT8 tie after FP32 rounding", representable([[one_up, -one_up]], FP32),
                           scale=2.5 - 2.0 ** -22, out_fmt=INT8))
    cases.append(make_case("REQUANT", "FP8 tie after FP32 rounding", representable([[one_up, -one_up]], FP32),
                           scale=1.0625 - 2.0 ** -23, out_fmt=FP8_FMT))
    logits = representable(rng.standard_normal((245, 4096)) * 3, FP32)
    cases.append(make_case("SOFTMAX", "FP8 output, 10^6 elements", logits, scale=0.125, out_fmt=FP8_FMT,
                           out_scale=448.0))
    cases.append(make_case("SOFTMAX", "INT8 output", logits[:8], scale=0.125, out_fmt=INT8, out_scale=127.0))
    return cases


def masked_expert_cases():
    cases = []
    rng = np.random.default_rng(64)
    rows = np.array([[1.0, -np.inf, -np.inf, 0.5], [-np.inf, -np.inf, -np.inf, 2.0],
                     [-np.inf, np.nan, -np.inf, 1.0], [-np.inf] * 4])
    cases.append(make_case("TOPK", "masked experts", rows, scale=1.0, topk_k=3))
    cases.append(make_case("TOPK", "masked experts, weights over all experts", rows, scale=1.0, topk_k=3,
                           topk_all=1))
    logits = rng.standard_normal((32, 64)) * 2
    logits[rng.random((32, 64)) < 0.9] = -np.inf
    cases.append(make_case("TOPK", "mostly masked experts", representable(logits, FP32), scale=0.7, topk_k=8))
    return cases


def range_end_cases():
    """Norm rows at the ends of the range of the accuracy target."""
    cases = []
    rng = np.random.default_rng(120)
    for exponent, eps in ((-60, 2.0 ** -149), (-61, 2.0 ** -121), (55, 1e-5), (-76, 2.0 ** -120)):
        x = representable(np.ldexp(rng.uniform(0.5, 1.0, (2, 64)) * rng.choice([-1, 1], (2, 64)), exponent), FP32)
        cases.append(make_case("RMSNORM", f"range end 2^{exponent}, EPS {eps:.3g}", x, eps=eps, gain=np.ones(64)))
    # at 2^100 any two different FP32 values differ by 2^77, whose square is beyond the range
    wide = representable(2.0 ** 50 * (1 + rng.integers(-40, 40, (2, 256)) * 2.0 ** -23), FP32)
    wide[1] = 2.0 ** 100
    cases.append(make_case("LAYERNORM", "range end, mean 2^50 and 2^100", wide, eps=1e-5, gain=np.ones(256),
                           bias=np.full(256, 0.25)))
    return cases


def activation_pairs(rng, act):
    """X and X2 of MUL with ACT 1 or 2, in rows of the groups below."""
    silu = act == 1
    groups = []

    # the pairs of the edge-case table
    groups.append((np.array([-131.75 if silu else -13.0]), np.array([FLT_MAX])))

    # activations below the FP32 range, subnormal or with no FP32 value, times large X2
    low, high = (-104.0, -87.0) if silu else (-10.8, -9.9)
    x = rng.uniform(low, high, 400)
    groups.append((x, np.ldexp(rng.uniform(1, 2, 400), rng.integers(40, 127, 400))))
    low, high = (-190.0, -104.0) if silu else (-13.5, -10.8)
    x = rng.uniform(low, high, 400)
    groups.append((x, np.ldexp(rng.uniform(1, 2, 400), rng.integers(100, 128, 400))))

    # products in the FP32 subnormal range
    x = np.concatenate([rng.uniform(-60 if silu else -9, -1, 200), rng.uniform(-1, 1, 100), rng.uniform(1, 50, 100)])
    x = representable(x, FP32)
    activation = silu64(x) if silu else gelu64(x)
    x2 = np.ldexp(rng.uniform(1, 2, x.size), rng.integers(-150, -126, x.size)) / np.abs(activation)
    groups.append((x, representable(x2 * rng.choice([-1, 1], x.size), FP32)))

    # the clamp of EXP at -128 and the former clamp of EXPW at -256, x and z alike
    old_clamp = np.linspace(-129, -127, 200) if silu else np.linspace(-11.7, -11.4, 200)
    new_clamp = np.linspace(-257, -255, 200) if silu else np.linspace(-14.9, -14.7, 200)
    for x in (old_clamp, new_clamp):
        x = representable(x, FP32)
        groups.append((x, np.where(rng.random(x.size) < 0.5, FLT_MAX, 2.0 ** 100)))
    exact = np.array([-256.0, np.nextafter(np.float32(-256), np.float32(0)), np.nextafter(np.float32(-256),
                      np.float32(-300)), -128.0, np.nextafter(np.float32(-128), np.float32(0))])
    groups.append((exact, np.full(exact.size, FLT_MAX)))

    # results near the FP32 maximum
    x = np.ldexp(rng.uniform(1, 2, 100), rng.integers(0, 64, 100))
    activation = silu64(representable(x, FP32)) if silu else gelu64(representable(x, FP32))
    x2 = representable(rng.uniform(0.5, 0.99, 100) * FLT_MAX / activation, FP32)
    groups.append((x, x2))

    # infinite X2, with activations that reach the EXPW clamp or underflow in float64
    x = np.array([-1000.0, -300.0, -256.0, -131.75, -13.0, -1.0, -1e-45, 1e-45, 1.0, 100.0, 1e30, 0.0, -0.0,
                  np.inf, -np.inf, np.nan, -FLT_MAX, FLT_MAX])
    groups.append((np.tile(x, 2), np.repeat([np.inf, -np.inf], x.size)))

    x = np.concatenate([group[0] for group in groups])
    x2 = np.concatenate([group[1] for group in groups])
    return representable(x, FP32), representable(x2, FP32)


def activation_cases():
    """SILU, GELU and MUL with ACT 1 and 2 where the activation lies below the
    FP32 range, at the clamps of EXP and EXPW and with large or infinite X2."""
    cases = []
    rng = np.random.default_rng(1317)
    for act, name in ((1, "SILU"), (2, "GELU")):
        x, x2 = activation_pairs(rng, act)
        # SiLU and GELU of the FP32 maximum lie beyond the BF16 range
        alone = x[~(np.abs(silu64(x) if act == 1 else gelu64(x)) > 2.0 ** 127)]
        for out in (FP32, BF16_FMT):
            label = f"activations below the FP32 range, {'FP32' if out == FP32 else 'BF16'} output"
            cases.append(make_case("MUL", f"ACT {act}, {label}", x, x2_values=x2, act=act, out_fmt=out))
            cases.append(make_case(name, label, alone, out_fmt=out))

    # activations between the former EXPW clamp at -256 and the clamp at -288,
    # scored through the FP32 maximum of X2 and OUT_SCALE
    for act, span in ((1, (-290.0, -254.0)), (2, (-15.6, -14.7))):
        x = representable(np.concatenate([np.linspace(*span, 400), [-256.5, -288.0, -287.9]]), FP32)
        if act == 2:
            x = representable(np.concatenate([np.linspace(*span, 400), [-14.85, -15.0]]), FP32)
        for out, label in ((FP8_FMT, "FP8"), (INT8, "INT8")):
            cases.append(make_case("MUL", f"ACT {act}, activations near the EXPW clamp, {label} output at the "
                                   "FP32 maximum of OUT_SCALE", x, x2_values=np.full(x.size, FLT_MAX), act=act,
                                   out_fmt=out, out_scale=FLT_MAX))

    # a subnormal result on a tie of the FP32 grid, y_w = -860.5 x 2^-149 with v
    # larger in magnitude
    case = make_case("SILU", "subnormal result on a tie", np.array([0xC2CA469B], dtype=np.uint32)
                     .view(np.float32).astype(np.float64))
    case.data["stated"] = [(0, 0, 0x8000035D)]
    cases.append(case)
    return cases


def log_uniform(rng, low, high, count):
    """FP32 values 2^u with u uniform from low to high, of random sign."""
    return representable(np.exp2(rng.uniform(low, high, count)) * rng.choice([-1, 1], count), FP32)


def wide_result_cases():
    """Results whose products lie below the FP32 range: the RMSNORM row of the
    edge-case table, subnormal products x_i (x)w g with few significant bits
    times large P[i], and FP8 and INT8 outputs at OUT_SCALE from 2^100 to
    2^127 of results in the FP32 subnormal range."""
    cases = []
    rng = np.random.default_rng(2149)

    # the row of section 9.2.6, every element stated from the check's own RSQRT
    x = np.array([1.5] + [i * 2.0 ** -149 for i in range(1, 16)])
    gain = np.array([1.0] + [2.0 ** 127] * 15)
    eps = np.float32(2.0 ** -20)
    g = sfu_rsqrt(fma32(np.float32(2.25), sfu_recip(np.float32(16)), eps))
    y = output_value(round_wide(round_wide(x * np.float64(g)) * gain), FP32)
    for out, name in ((FP32, "FP32"), (BF16_FMT, "BF16")):
        case = make_case("RMSNORM", f"products below the FP32 range, {name} output", x, out_fmt=out, eps=eps,
                         gain=gain)
        if out == FP32:
            case.data["stated"] = [(0, i, f32_bits(y[i])) for i in range(16)]
        cases.append(case)

    # Rows of 63 subnormal x after one normal x_0 that sets g, with P[i] from
    # 2^100 to 2^127. Half the x are multiples of 2^-149 up to 2^12 x 2^-149.
    rows = 6
    few = rng.integers(1, 2 ** 12, (rows, 63)) * 2.0 ** -149 * rng.choice([-1, 1], (rows, 63))
    full = log_uniform(rng, -149, -127, rows * 63).reshape(rows, 63)
    tiny = np.where(rng.random((rows, 63)) < 0.5, few, full)
    first = np.array([[0.75], [3.0], [20.0], [0.05], [-1.5], [200.0]])
    x = representable(np.concatenate([first, tiny], axis=1), FP32)
    gain = np.concatenate([[1.0], rng.uniform(1, 1.99, 63) * np.exp2(rng.integers(100, 128, 63))])
    gain = representable(gain * np.concatenate([[1], rng.choice([-1, 1], 63)]), FP32)
    for eps, text in ((2.0 ** -20, "2^-20"), (1e-5, "1e-5"), (0.37, "0.37")):
        for out, name in ((FP32, "FP32"), (BF16_FMT, "BF16")):
            cases.append(make_case("RMSNORM", f"subnormal products, large P, EPS {text}, {name} output", x,
                                   out_fmt=out, eps=eps, gain=gain))

    # FP8 and INT8 outputs of results in the FP32 subnormal range
    scales = [2.0 ** 100, 2.0 ** 113, 1.5 * 2.0 ** 120, 2.0 ** 127, 1.75 * 2.0 ** 127]
    count = 256
    inputs = {}
    # P[0] takes the normal x_0 that sets g below the FP32 range as well
    x = representable(np.concatenate([[1.0], log_uniform(rng, -149, -130, count - 1)]), FP32)
    gain = np.concatenate([[2.0 ** -135], rng.uniform(0.25, 2, count - 1) * rng.choice([-1, 1], count - 1)])
    inputs[("RMSNORM", "")] = dict(x_values=x, eps=1e-5, gain=representable(gain, FP32))
    # products aimed off the subnormal grid, which an FP32 target would lie on
    x = log_uniform(rng, -80, -60, count)
    target = np.exp2(rng.uniform(-150, -126, count))
    inputs[("MUL", "ACT 0, ")] = dict(x_values=x, x2_values=representable(target / np.abs(x), FP32), act=0)
    for act, low in ((1, -60), (2, -9)):
        x = representable(np.concatenate([rng.uniform(low, -1, count // 2), rng.uniform(-1, 1, count // 4),
                                          rng.uniform(1, 50, count // 4)]), FP32)
        activation = silu64(x) if act == 1 else gelu64(x)
        target = np.exp2(rng.uniform(-150, -126, count)) * rng.choice([-1, 1], count)
        x2 = representable(target / np.abs(activation), FP32)
        inputs[("MUL", f"ACT {act}, ")] = dict(x_values=x, x2_values=x2, act=act)
    x = log_uniform(rng, -70, -60, count)
    inputs[("DEQUANT", "")] = dict(x_values=x, scale=float(np.float32(1.37 * 2.0 ** -72)))
    inputs[("DEQUANT", "CHAN_EN, ")] = dict(x_values=x, chan=log_uniform(rng, -82, -68, count))
    inputs[("SILU", "")] = dict(x_values=representable(rng.uniform(-110, -96, count), FP32))
    inputs[("GELU", "")] = dict(x_values=representable(rng.uniform(-10.9, -9.9, count), FP32))
    logits = np.concatenate([[0.0, -0.5, -1.25], rng.uniform(-103, -87, count - 3)])
    inputs[("SOFTMAX", "")] = dict(x_values=representable(logits, FP32), scale=1.0)
    inputs[("SOFTMAX", "SCALE 0.5, ")] = dict(x_values=representable(2 * logits, FP32), scale=0.5)
    index = 0
    for (op, label), arguments in inputs.items():
        for out, name in ((FP8_FMT, "FP8"), (INT8, "INT8")):
            scale = scales[index % len(scales)]
            index += 1
            cases.append(make_case(op, f"{label}results in the FP32 subnormal range, {name} output at "
                                   f"OUT_SCALE {scale:.4g}", out_fmt=out, out_scale=scale, **arguments))
    return cases


def beyond_fp32(reference, scale=1.0, limit=2.0 ** 128 - 2.0 ** 103):
    """The reference with the largest finite value of the output where a
    finite result times scale reaches the overflow threshold, the BF16
    maximum for the BF16 threshold and the FP32 maximum otherwise, divided
    by the scale."""
    largest = BF16_MAX if limit == 2.0 ** 128 - 2.0 ** 119 else FLT_MAX
    with np.errstate(over="ignore", invalid="ignore"):
        beyond = np.abs(reference * scale) >= limit
        saturated = np.copysign(largest, reference) / scale
        return np.where(beyond & np.isfinite(reference), saturated, reference)


def rotary_table(rng, rows, half):
    """Rotary table rows of random angles, FP32 cosines then sines."""
    angles = rng.uniform(0, 2 * np.pi, (rows, half))
    return representable(np.concatenate([np.cos(angles), np.sin(angles)], axis=1), FP32)


def rotary_wide_cases():
    """ROTARY results beyond and below the FP32 range: the row of the
    edge-case table, products in the FP32 subnormal range under large
    OUT_SCALE, and q just below the FP32 overflow threshold."""
    cases = []
    rng = np.random.default_rng(4517)
    threshold = 2.0 ** 128 - 2.0 ** 103

    # the row of section 9.2.6, heads 0 and 1 beyond FP32 and heads 2 and 3 ordinary
    big = representable(2.5e38 + np.arange(16) * 3e36, FP32)
    ordinary = representable(rng.standard_normal((2, 32)) * np.exp2(rng.uniform(-20, 20, (2, 32))), FP32)
    x = np.concatenate([big, big, big, big, ordinary[0], ordinary[1]])[None, :]
    table = np.full((1, 32), np.float32(np.array([0x3F3504F3], dtype=np.uint32).view(np.float32)[0]))
    for out, power, code in ((FP8_FMT, -126, 0x48), (INT8, -123, 33)):
        case = make_case("ROTARY", f"results beyond the FP32 range, {'FP8' if out == FP8_FMT else 'INT8'} output "
                         f"at OUT_SCALE 2^{power}", x, out_fmt=out, out_scale=2.0 ** power, head_dim=32,
                         positions=[0], table=table)
        case.data["stated"] = [(0, 16, code), (0, 48, code)]
        cases.append(case)
    for out, code in ((FP32, 0x7F7FFFFF), (BF16_FMT, 0x7F7F)):
        case = make_case("ROTARY", f"results beyond the FP32 range, {'FP32' if out == FP32 else 'BF16'} output",
                         x, out_fmt=out, head_dim=32, positions=[0], table=table)
        case.data["stated"] = [(0, 16, code)]
        limit = threshold if out == FP32 else 2.0 ** 128 - 2.0 ** 119
        case.outside = lambda row, x, n, case=case, limit=limit: beyond_fp32(rotary64(case, row, x), limit=limit)
        cases.append(case)

    # products in the FP32 subnormal range, half of the inputs multiples of 2^-149 below 2^-137
    scales = [2.0 ** 100, 2.0 ** 113, 1.5 * 2.0 ** 120, 2.0 ** 127, FLT_MAX]
    rows, half = 4, 64
    for scale in scales:
        for out, name in ((FP8_FMT, "FP8"), (INT8, "INT8")):
            table = rotary_table(rng, rows + 1, half)
            table[rows, :half] = bits_float32(0x3EFF0000)

            def subnormal(shape):
                few = rng.integers(1, 2 ** 12, shape) * 2.0 ** -149
                full = np.exp2(rng.uniform(-149, -126, shape))
                return np.where(rng.random(shape) < 0.5, few, full) * rng.choice([-1, 1], shape)
            a = representable(subnormal((rows, half)), FP32)
            b = representable(subnormal((rows, half)), FP32)
            # rows 2 and 3 cancel to a few steps of 2^-149 in b
            cancel = representable(a[2:] * table[2:rows, :half] / table[2:rows, half:], FP32)
            b[2:] = representable(cancel + rng.integers(-3, 4, cancel.shape) * 2.0 ** -149, FP32)
            # the worked operands of section 9.2.6 in a row of their own
            worked = np.zeros((1, 2 * half))
            worked[0, 0] = bits_float32(0x00000001)
            x = np.concatenate([np.concatenate([a, b], axis=1), worked])
            case = make_case("ROTARY", f"products in the FP32 subnormal range, {name} output at OUT_SCALE "
                             f"{scale:.4g}", x, out_fmt=out, out_scale=scale, head_dim=2 * half,
                             positions=list(range(rows + 1)), table=table)
            if scale == FLT_MAX:
                case.data["stated_q"] = [(rows, 0, 0x347EFFFF)]
            cases.append(case)

    # q just below the FP32 overflow threshold, y_w beyond it for OUT_SCALE below 1
    for scale in (1.0, bits_float32(0x3F7FFFFF), 0.875, 0.75):
        for out, name in ((FP8_FMT, "FP8"), (INT8, "INT8")):
            angles = rng.uniform(np.pi / 4 - 0.05, np.pi / 4 + 0.05, (2, 32))
            table = representable(np.concatenate([np.cos(angles), np.sin(angles)], axis=1), FP32)
            wide = rng.uniform(0.9, 0.9999, (2, 32)) * threshold / np.float32(scale) * rng.choice([-1, 1], (2, 32))
            cosine, sine = table[:, :32], table[:, 32:]
            a = representable(np.clip(wide * sine, -FLT_MAX, FLT_MAX), FP32)
            b = representable(np.clip(wide * cosine, -FLT_MAX, FLT_MAX), FP32)
            case = make_case("ROTARY", f"q just below the FP32 overflow threshold, {name} output at OUT_SCALE "
                             f"{scale!r}", np.concatenate([a, b], axis=1), out_fmt=out, out_scale=scale, head_dim=64,
                             positions=[0, 1], table=table)
            cases.append(case)

    # a product with a subnormal factor of 1 to 8 steps, nearly cancelled by a
    # product of normal factors whose exponent is up to 24 lower
    half = 16
    table = np.concatenate([rng.integers(1, 9, (2, half)) * 2.0 ** -149 * rng.choice([-1, 1], (2, half)),
                            rng.uniform(0.5, 1, (2, half)) * rng.choice([-1, 1], (2, half))], axis=1)
    table = representable(table, FP32)
    table[0, 0], table[0, half] = bits_float32(0x00000001), bits_float32(0x397FFFFF)
    a = representable(np.ldexp(rng.uniform(1, 2, (2, 2, half)), rng.integers(120, 127, (2, 2, half)))
                      * rng.choice([-1, 1], (2, 2, half)), FP32)
    b = representable(a * table[:, None, :half] / table[:, None, half:], FP32)
    b = representable(b * (1 + rng.integers(-2, 3, b.shape) * 2.0 ** -23), FP32)
    x = np.concatenate([a, b], axis=2).reshape(2, 4 * half)
    x[0, 0], x[0, half] = bits_float32(0x7F000000), bits_float32(0x3A800001)
    for out, name, scale in ((FP32, "FP32", None), (FP8_FMT, "FP8", 2.0 ** 50), (INT8, "INT8", 2.0 ** 51)):
        case = make_case("ROTARY", f"products of a subnormal factor that nearly cancel, {name} output", x,
                         out_fmt=out, out_scale=scale, head_dim=2 * half, positions=[0, 1], table=table)
        if out == FP32:
            case.data["stated"] = [(0, 0, 0xA87FFFFE)]
        else:
            case.outside = lambda row, x, n, case=case, scale=scale: beyond_fp32(rotary64(case, row, x), scale)
        cases.append(case)

    # FP32 output of results beyond the FP32 range and in its subnormal range
    table = rotary_table(rng, 2, 32)
    a = np.concatenate([log_uniform(rng, 126, 128, 32), log_uniform(rng, -150, -120, 32)]).reshape(2, 32)
    b = np.concatenate([log_uniform(rng, 126, 128, 32), log_uniform(rng, -150, -120, 32)]).reshape(2, 32)
    for out, name in ((FP32, "FP32"), (BF16_FMT, "BF16")):
        case = make_case("ROTARY", f"results beyond and below the FP32 range, {name} output",
                         np.concatenate([a, b], axis=1), out_fmt=out, head_dim=64, positions=[0, 1], table=table)
        limit = threshold if out == FP32 else 2.0 ** 128 - 2.0 ** 119
        case.outside = lambda row, x, n, case=case, limit=limit: beyond_fp32(rotary64(case, row, x), limit=limit)
        cases.append(case)
    return cases


def overflow_cases():
    """MUL products beyond the FP32 range, outside the range of the accuracy
    target, scored against the infinity that the definitions give."""
    cases = []
    rng = np.random.default_rng(1318)
    x = representable(np.concatenate([rng.uniform(2, 50, 50), np.ldexp(rng.uniform(1, 2, 50), rng.integers(20, 100, 50))]),
                      FP32)
    x2 = representable(np.concatenate([np.full(50, FLT_MAX), np.ldexp(rng.uniform(1, 2, 50), 127 - 19)]) *
                       rng.choice([-1, 1], 100), FP32)
    for act in (1, 2):
        for out in (FP32, BF16_FMT):
            case = make_case("MUL", f"ACT {act}, products beyond the FP32 range", x, x2_values=x2, act=act,
                             out_fmt=out)
            largest = FLT_MAX if out == FP32 else BF16_MAX
            case.outside = lambda row, x, n, act=act, largest=largest: np.sign(mul64(x[:n], x2[:n], act)) * largest
            cases.append(case)
    return cases


def threshold_cases():
    """Wide results and q next to the FP32 and BF16 overflow thresholds: the
    row of the edge-case table and random draws just below each threshold.
    A result at or past its threshold is scored against the largest finite
    value of the output."""
    cases = []
    rng = np.random.default_rng(2741)
    fp32_limit = 2.0 ** 128 - 2.0 ** 103
    bf16_limit = 2.0 ** 128 - 2.0 ** 119

    def add(case, limit, scale=1.0):
        case.outside = lambda row, x, n, case=case: beyond_fp32(reference_row(case, row, x, n), scale, limit)
        cases.append(case)

    def word(bits):
        return bits_float32(bits)

    # the row of section 9.2.6
    add(make_case("ADD", "BF16 tie at the threshold", [word(0x7F7F8000)], x2_values=[word(0xF13CD620)],
                  out_fmt=BF16_FMT), bf16_limit)
    cases[-1].data["stated"] = [(0, 0, 0x7F7F)]
    table = np.array([[1.0, word(0x53800000)]])
    add(make_case("ROTARY", "BF16 tie at the threshold", [[word(0x7F7F8000), word(0x53800000)]], out_fmt=BF16_FMT,
                  head_dim=2, positions=[0], table=table), bf16_limit)
    cases[-1].data["stated"] = [(0, 0, 0x7F7F)]
    for out, code in ((FP8_FMT, 0x7E), (INT8, 0x7F)):
        scale = word(0x61E12000)
        add(make_case("ROTARY", "q on the FP32 threshold", [[word(0x5D118E00), word(0x49118E00)]], out_fmt=out,
                      out_scale=scale, head_dim=2, positions=[0], table=np.array([[1.0, 1.0]])), fp32_limit, scale)
        cases[-1].data["stated"] = [(0, 0, code)]
        scale = word(0x449027C4)
        add(make_case("ADD", "q past the FP32 threshold", [word(0x7A634F73)], x2_values=[word(0xEDA25BEE)],
                      out_fmt=out, out_scale=scale), fp32_limit, scale)
        cases[-1].data["stated"] = [(0, 0, code)]
    add(make_case("MUL", "ACT 1 with v on the FP32 threshold", [31.0], x2_values=[word(0x7D042108)], act=1),
        fp32_limit)
    cases[-1].data["stated"] = [(0, 0, 0x7F7FFFFF)]

    # random draws just below each threshold
    count = 64
    for out, limit in ((FP32, fp32_limit), (BF16_FMT, bf16_limit)):
        target = limit * (1.0 - np.ldexp(rng.uniform(0, 1, count), -rng.integers(8, 30, count)))
        sign = rng.choice([-1.0, 1.0], count)
        x = representable(sign * target * rng.uniform(0.5, 0.9, count), FP32)
        x2 = representable(sign * target - x, FP32)
        add(make_case("ADD", "sums below the threshold", x, x2_values=x2, out_fmt=out), limit)
        factor = representable(np.ldexp(rng.uniform(1, 2, count), rng.integers(-20, 20, count)), FP32)
        x = representable(sign * target / factor, FP32)
        add(make_case("MUL", "products below the threshold", x, x2_values=factor, out_fmt=out), limit)
        scale = float(representable(np.array([1.75]), FP32)[0])
        add(make_case("DEQUANT", "products below the threshold", representable(sign * target / scale, FP32),
                      scale=scale, out_fmt=out), limit)
        sine = representable(np.ldexp(rng.uniform(1, 2, count // 2), -rng.integers(1, 20, count // 2)), FP32)
        a = representable(target[: count // 2] / (1 + sine * 0.5), FP32)
        b = representable(-target[: count // 2] * 0.5, FP32)
        rows = np.concatenate([a, b])[None, :]
        table = np.concatenate([np.ones(count // 2), sine])[None, :]
        add(make_case("ROTARY", "results below the threshold", rows, out_fmt=out, head_dim=count, positions=[0],
                      table=table), limit)
    for out in (FP8_FMT, INT8):
        scale = float(representable(np.array([2.0 ** -120 * 1.375]), FP32)[0])
        target = fp32_limit * (1.0 - np.ldexp(rng.uniform(0, 1, count), -rng.integers(8, 30, count))) / scale
        sign = rng.choice([-1.0, 1.0], count)
        x = representable(sign * target * rng.uniform(0.5, 0.9, count), FP32)
        x2 = representable(sign * target - x, FP32)
        add(make_case("ADD", "q near the FP32 threshold", x, x2_values=x2, out_fmt=out, out_scale=scale),
            fp32_limit, scale)
    return cases


def range_cases():
    """Rows outside the range of the accuracy target, scored against the
    values that the definitions give there."""
    cases = []
    tiny = np.full((1, 16), 2.0 ** -76)
    case = make_case("RMSNORM", "squares below the FP32 range", tiny, eps=2.0 ** -149, gain=np.ones(16))
    case.outside = lambda row, x, n: x[:n] / math.sqrt(2.0 ** -149)
    cases.append(case)
    case = make_case("RMSNORM", "sum of squares above the FP32 range", np.full((1, 16), 2.0 ** 65), eps=1e-5,
                     gain=np.ones(16))
    case.outside = lambda row, x, n: np.zeros(n)
    cases.append(case)
    case = make_case("SOFTMAX", "scaled logits above the FP32 range", representable([[3e38, 2e38, 0.0]], FP32),
                     scale=2.0)
    case.outside = lambda row, x, n: np.array([0.5, 0.5, 0.0])
    cases.append(case)
    return cases + overflow_cases() + threshold_cases()


def check_block_window(figures):
    """One attention block of 8 heads by 256 FP32 scores as one unit."""
    case = make_case("SOFTMAX_BLOCK", "attention block", np.zeros((8, 256)), scale=0.125,
                     state=np.zeros((8, 4)))
    rows = unit_rows(case)
    cycles = unit_compute("SOFTMAX_BLOCK", 0, 8, 256)
    figures.exact(rows >= 8, f"SOFTMAX_BLOCK: a unit of 256 FP32 scores holds {rows} rows, not 8")
    figures.exact(cycles <= BLOCK_WINDOW, f"SOFTMAX_BLOCK: 8 rows of 256 take {cycles} cycles, "
                  f"above the {BLOCK_WINDOW}-cycle block window")
    return cycles


def illegal_cases():
    cases = []
    x = np.ones((2, 64))

    def illegal(case, label, patch=None):
        case.label = label
        case.expect_legal = False
        case.patch = patch
        cases.append(case)

    def set_field(word, low, width, value):
        def patch(words):
            words[word] = (words[word] & ~(((1 << width) - 1) << low)) | (value << low)
        return patch

    illegal(make_case("ADD", "", x, x2_values=x), "unknown operator", set_field(3, 0, 8, 0x0D))
    illegal(make_case("SILU", "", x), "no rows", set_field(3, 32, 16, 0))
    illegal(make_case("SILU", "", x), "TOPK_ALL without TOPK", set_field(3, 18, 1, 1))
    illegal(make_case("TOPK", "", x, scale=1.0, topk_k=2), "reserved bit", set_field(3, 19, 1, 1))
    illegal(make_case("SILU", "", x), "unused SCALE", set_field(4, 32, 32, f32_bits(1.0)))
    illegal(make_case("SILU", "", x), "OUT_SCALE with FP32 output", set_field(5, 32, 32, f32_bits(1.0)))
    illegal(make_case("SILU", "", x), "PU_MASK zero", set_field(0, 32, 16, 0))
    illegal(make_case("SILU", "", x), "POLICY set", set_field(0, 50, 3, 1))
    illegal(make_case("SILU", "", x), "X_ADDR unaligned", lambda words: words.__setitem__(6, words[6] + 32))
    illegal(make_case("SILU", "", x), "X_ADDR above 2^32", lambda words: words.__setitem__(6, 1 << 32))
    illegal(make_case("LAYERNORM", "", x, eps=1e-5, gain=np.ones(64), bias=np.zeros(64)), "EPS zero",
            set_field(5, 0, 32, 0))
    illegal(make_case("TOPK", "", x, scale=1.0, topk_k=8), "TOPK_K of 9", set_field(3, 20, 4, 9))
    illegal(make_case("TOPK", "", x, scale=1.0, topk_k=8), "SCALE infinite",
            set_field(4, 32, 32, 0x7F800000))
    illegal(make_case("ROTARY", "", np.ones((1, 128)), head_dim=64, positions=[0],
                      table=np.ones((1, 64))), "odd head dimension", set_field(4, 16, 16, 63))
    illegal(make_case("REQUANT", "", x, scale=1.0, out_fmt=FP8_FMT), "REQUANT to FP32",
            set_field(3, 12, 2, FP32))
    for value, text in ((0, "zero"), (0x7F800000, "infinite"), (0x7FC00000, "NaN")):
        illegal(make_case("SILU", "", x, out_fmt=FP8_FMT, out_scale=1.0), f"OUT_SCALE {text} with FP8 output",
                set_field(5, 32, 32, value))
    illegal(make_case("REQUANT", "", x, scale=1.0, out_fmt=INT8), "OUT_SCALE with REQUANT",
            set_field(5, 32, 32, f32_bits(1.0)))
    illegal(make_case("SOFTMAX", "", np.ones((1, 8200)), scale=1.0), "row above one slot")
    illegal(make_case("SOFTMAX_BLOCK", "", np.ones((1, 8192)), scale=1.0, state=np.zeros((1, 4))),
            "row and state above one slot")
    cases.append(make_case("SOFTMAX_BLOCK", "row and state of one whole slot", np.ones((1, 8176)),
                           scale=1.0, state=np.zeros((1, 4))))
    legal_edge = make_case("SOFTMAX", "row of one whole slot", np.ones((1, 8192)), scale=1.0)
    cases.append(legal_edge)
    return cases


# ============================================================================
# Cycle bound, written separately from the model
# ============================================================================

# S, passes, gap between passes, tail, per-row step
COST = {"SOFTMAX": (5, 3, 96, 128, 0), "SOFTMAX_BLOCK": (3, 2, 80, 96, 0), "RMSNORM": (3, 2, 96, 96, 0),
        "LAYERNORM": (14, 3, 160, 128, 0), "SILU": (3, 1, 0, 128, 0), "GELU": (6, 1, 0, 128, 0),
        "ROTARY": (4, 1, 0, 64, 0), "DEQUANT": (1, 1, 0, 64, 0), "REQUANT": (1, 1, 0, 64, 0),
        "ADD": (1, 1, 0, 64, 0), "TOPK": (16, 1, 0, 192, 64), "TOPK_ALL": (18, 2, 96, 192, 64)}
MUL_COST = {0: (1, 1, 0, 64, 0), 1: (4, 1, 0, 128, 0), 2: (7, 1, 0, 128, 0)}
SLOT = 32768
BLOCK_WINDOW = 512


def up64(value):
    return -(-value // 64) * 64


def unit_rows(case):
    """Rows of one unit of a row operator: the largest power of two up to 16
    whose rows, and states for SOFTMAX_BLOCK, fit one slot."""
    row = up64(case.cols * SIZE[case.fields["in_fmt"]])
    rows = 16
    while rows > 1:
        states = 64 * -(-rows // 4) if OPS[case.op] == "SOFTMAX_BLOCK" else 0
        if rows * row + states <= SLOT:
            break
        rows //= 2
    return rows


def unit_compute(name, act, rows, elements):
    issue, passes, gap, tail, row_step = MUL_COST[act] if name == "MUL" else COST[name]
    groups = -(-elements // 16)
    stall = max(0, gap - (rows - 1) * groups)
    return rows * max(issue * groups, row_step) + (passes - 1) * stall + tail


def cycle_bound(case, read_latency=150, write_latency=60):
    f = case.fields
    name = OPS[case.op]
    cols, rows = case.cols, case.rows

    preload = 0
    if name in ("RMSNORM", "LAYERNORM") or (name in ("DEQUANT", "REQUANT") and f.get("chan_en")):
        preload += up64(4 * cols)
    if name == "LAYERNORM":
        preload += up64(4 * cols)
    if f.get("len_en"):
        preload += up64(4 * rows)
    if name == "ROTARY":
        preload += up64(4 * rows)

    def touched(first, last, size):
        return 64 * (-(-(last * size) // 64) - (first * size) // 64)

    loads = []
    computes = []
    if name in ROW_OPS:
        per_unit = unit_rows(case)
        for first in range(0, rows, per_unit):
            count = min(per_unit, rows - first)
            size = count * touched(0, cols, SIZE[f["in_fmt"]])
            if name == "SOFTMAX_BLOCK":
                size += touched(16 * first, 16 * (first + count), 1)
            loads.append(-(-size // 128))
            cost_name = "TOPK_ALL" if f.get("topk_all") else name
            computes.append(unit_compute(cost_name, f.get("act", 0), count, cols))
    else:
        unit = 2048 // f["head_dim"] * f["head_dim"] if name == "ROTARY" else 2048
        for _ in range(rows):
            for first in range(0, cols, unit):
                last = min(cols, first + unit)
                size = touched(first, last, SIZE[f["in_fmt"]])
                if name in ("ADD", "MUL"):
                    size = 2 * max(size, touched(first, last, SIZE[f["in2_fmt"]]))
                if name == "ROTARY":
                    table = 4 * f["head_dim"]
                    size += table if table % 64 == 0 else 64 * (-(-table // 64) + 1)
                loads.append(-(-size // 128))
                computes.append(unit_compute(name, f.get("act", 0), 1, last - first))
    total = 64 + read_latency + -(-preload // 128) + loads[0]
    for index in range(len(loads) - 1):
        total += max(computes[index], read_latency + loads[index + 1])
    return total + computes[-1] + 16 + write_latency + 64


# ============================================================================
# Model run
# ============================================================================

def write_cases(path, cases):
    with open(path, "wb") as handle:
        handle.write(struct.pack("<I", len(cases)))
        for case in cases:
            handle.write(struct.pack("<16Q", *build_words(case)))
            handle.write(struct.pack("<I", len(case.blocks)))
            for address, payload in case.blocks:
                handle.write(struct.pack("<QI", address, len(payload)))
                handle.write(payload)
            handle.write(struct.pack("<I", len(case.ranges)))
            for address, length in case.ranges:
                handle.write(struct.pack("<QI", address, length))


def read_results(path, cases):
    results = []
    with open(path, "rb") as handle:
        for case in cases:
            legal, bound = struct.unpack("<IQ", handle.read(12))
            ranges = [handle.read(length) for _, length in case.ranges]
            results.append((legal, bound, ranges))
    return results


def plain_mean_figure():
    """Worst error of the row of 5,118 ones with a plain FP32 mean."""
    x = np.ones(5120, dtype=np.float32)
    x[0] = 1 + 2.0 ** -7
    x[2500] = 1 - 2.0 ** -8
    mean = np.float32(np.float32(np.sum(x, dtype=np.float64)) * np.float32(1 / 5120))
    deviation = (x - mean).astype(np.float32)
    variance = np.float32(np.sum(deviation.astype(np.float64) ** 2) / 5120)
    y = deviation / np.sqrt(variance)
    exact = x.astype(np.float64) - math.fsum(x.astype(np.float64)) / 5120
    reference = exact / math.sqrt(math.fsum(exact * exact) / 5120)
    return float(np.max(ulp_error(y.astype(np.float64), reference)))


def fp32_ulp(reference):
    magnitude = np.abs(reference)
    exponent = np.frexp(np.where(magnitude > 0, magnitude, 1.0))[1] - 1
    return np.ldexp(1.0, np.maximum(exponent, -126) - 23)


def check_functions(model, folder, figures):
    """Special values exactly, and the worst FP32 ulp over sweeps."""
    rng = np.random.default_rng(94)
    specials = [
        ("EXP", np.nan, np.nan), ("EXP", np.inf, np.inf), ("EXP", -np.inf, 0.0), ("EXP", 0.0, 1.0),
        ("EXP", -0.0, 1.0), ("EXP", 129.0, np.inf), ("EXP", 88.8, np.inf), ("EXP", -129.0, 0.0),
        ("EXP", -104.0, 0.0),
        ("RECIP", np.nan, np.nan), ("RECIP", 0.0, np.inf), ("RECIP", -0.0, -np.inf), ("RECIP", np.inf, 0.0),
        ("RECIP", -np.inf, -0.0), ("RECIP", 1.0, 1.0), ("RECIP", -1.0, -1.0), ("RECIP", 2.0 ** -149, np.inf),
        ("RSQRT", np.nan, np.nan), ("RSQRT", -1.0, np.nan), ("RSQRT", -np.inf, np.nan),
        ("RSQRT", 0.0, np.inf), ("RSQRT", -0.0, -np.inf), ("RSQRT", np.inf, 0.0), ("RSQRT", 1.0, 1.0),
        ("RSQRT", 4.0, 0.5),
    ]
    sweeps = {
        "EXP": np.concatenate([rng.uniform(-104, 89, 200000), rng.uniform(-1, 1, 50000),
                               np.ldexp(rng.uniform(1, 2, 10000), rng.integers(-149, -1, 10000))]),
        "RECIP": np.ldexp(rng.uniform(1, 2, 200000), rng.integers(-160, 128, 200000)) * rng.choice([-1, 1], 200000),
        "RSQRT": np.ldexp(rng.uniform(1, 2, 200000), rng.integers(-160, 128, 200000)),
    }
    inputs = [value for _, value, _ in specials]
    for values in sweeps.values():
        inputs.extend(values.astype(np.float32).astype(np.float64))
    bits = np.array(inputs, dtype=np.float64).astype(np.float32).view(np.uint32)
    input_path = pathlib.Path(folder) / "functions.bin"
    output_path = pathlib.Path(folder) / "functions_out.bin"
    with open(input_path, "wb") as handle:
        handle.write(struct.pack("<I", bits.size))
        handle.write(bits.tobytes())
    run = subprocess.run([str(model), "--functions", str(input_path), str(output_path)])
    figures.exact(run.returncode == 0, f"function sweep exited with {run.returncode}")
    if run.returncode != 0:
        return {}
    raw = np.fromfile(output_path, dtype=np.uint32).reshape(-1, 3)
    results = raw.view(np.float32).astype(np.float64)
    column = {"EXP": 0, "RECIP": 1, "RSQRT": 2}

    poly_ranges(figures)

    # every input through all three definitions, to the bit
    x32 = bits.view(np.float32)
    for name, function in (("EXP", sfu_exp), ("RECIP", sfu_recip), ("RSQRT", sfu_rsqrt)):
        wrong = np.flatnonzero(function(x32).view(np.uint32) != raw[:, column[name]])
        figures.exact(wrong.size == 0, f"{name}: {wrong.size} of {bits.size} results differ from section 9.2.4"
                      + (f", first at {bits[wrong[0]]:08X}" if wrong.size else ""))
        figures.bit_exact[name] = bits.size

    for index, (name, value, expected) in enumerate(specials):
        got = results[index, column[name]]
        same = (np.isnan(got) and np.isnan(expected)) or (got == expected and
                                                          np.signbit(got) == np.signbit(expected))
        figures.exact(same, f"{name}({value!r}) gives {got!r}, section 9.2.4 gives {expected!r}")

    worst = {}
    start = len(specials)
    for name, values in sweeps.items():
        x = values.astype(np.float32).astype(np.float64)
        got = results[start:start + x.size, column[name]]
        start += x.size
        with np.errstate(over="ignore", divide="ignore"):
            reference = {"EXP": np.exp, "RECIP": lambda v: 1.0 / v, "RSQRT": lambda v: 1.0 / np.sqrt(v)}[name](x)
        representable_range = np.abs(reference) <= FLT_MAX
        overflow_ok = np.all(np.isinf(got[~representable_range]))
        figures.exact(overflow_ok, f"{name}: a result beyond the FP32 range is not infinite")
        error = np.abs(got - reference)[representable_range] / fp32_ulp(reference[representable_range])
        worst[name] = float(np.max(error))
    return worst


def fp32_of_exact(exact):
    """Nearest FP32 to an exact rational, ties to even, as a float."""
    if exact == 0:
        return 0.0
    magnitude = abs(exact)
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    exponent = max(exponent, -126)
    steps = magnitude / Fraction(2) ** (exponent - 23)
    whole = steps.numerator // steps.denominator
    rest = steps - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2 == 1):
        whole += 1
    value = float(Fraction(whole) * Fraction(2) ** (exponent - 23))
    return -value if exact < 0 else value


def check_fixed(model, folder, figures):
    """Whole 64-bit lanes around plus and minus 2^51 and the lane ends."""
    rng = np.random.default_rng(51)
    values = []
    # offsets around each centre in units of half its FP32 ulp, ties and their neighbours
    for centre in (1 << 51, -(1 << 51), 1 << 52, -(1 << 52), 1 << 54, 1 << 62, -(1 << 62), (1 << 63) - 1,
                   -(1 << 63), 1 << 24, 1):
        half = 1 << max(abs(centre).bit_length() - 25, 0)
        for offset in (-2 * half, -half - 1, -half, -half + 1, -1, 0, 1, half - 1, half, half + 1,
                       3 * half, 3 * half + 1, 2 * half):
            value = centre + offset
            if -(1 << 63) <= value < (1 << 63):
                values.append(value)
    values += [int(v) for v in rng.integers(-(1 << 53), 1 << 53, 3000)]
    values += [int(v) for v in rng.integers(-(1 << 62), 1 << 62, 3000)]
    pairs = [(value, exponent) for value in values for exponent in (0, -18)]
    input_path = pathlib.Path(folder) / "fixed.bin"
    output_path = pathlib.Path(folder) / "fixed_out.bin"
    with open(input_path, "wb") as handle:
        handle.write(struct.pack("<I", len(pairs)))
        for value, exponent in pairs:
            handle.write(struct.pack("<qi", value, exponent))
    run = subprocess.run([str(model), "--fixed", str(input_path), str(output_path)])
    figures.exact(run.returncode == 0, f"converter run exited with {run.returncode}")
    if run.returncode != 0:
        return 0
    got = np.fromfile(output_path, dtype=np.uint32).view(np.float32).astype(np.float64)
    wrong = 0
    for (value, exponent), result in zip(pairs, got):
        expected = fp32_of_exact(Fraction(value) * Fraction(2) ** exponent)
        if result != expected:
            wrong += 1
            if wrong <= 5:
                figures.failures.append(f"converter {value} x 2^{exponent}: model {result!r}, exact {expected!r}")
    figures.exact(wrong == 0, f"converter: {wrong} of {len(pairs)} lane values rounded wrongly")
    return len(pairs)


def run_cases(model, folder, cases, name, values=False):
    case_path = pathlib.Path(folder) / f"{name}.bin"
    result_path = pathlib.Path(folder) / f"{name}_out.bin"
    write_cases(case_path, cases)
    run = subprocess.run([str(model)] + (["--values"] if values else []) + [str(case_path), str(result_path)])
    if run.returncode != 0:
        return None
    return read_results(result_path, cases)


def value_case(case):
    """The case with its Y laid out for four bytes per element, for the run in
    which the model writes the FP32 value q of every FP8 or INT8 code."""
    twin = make_case(**dict(case.arguments, out_fmt=FP32, out_scale=None))
    twin.fields["out_fmt"] = case.fields["out_fmt"]
    twin.fields["out_scale"] = case.fields["out_scale"]
    return twin


def check_chain(model, folder, figures):
    """Block steps over whole rows against the softmax of the row."""
    rng = np.random.default_rng(4096)
    errors = []
    # the last trials sit at 10^9 and 10^30, where FP32 steps of the logits exceed the EXP range
    trials = ((1000, 256, 3.0, 0.0, 0.125), (4096, 256, 8.0, 0.0, 0.125), (777, 100, 30.0, 0.0, 0.125),
              (300, 64, 1.0, 0.0, 0.125), (1000, 256, 300.0, 1e9, 0.1), (600, 128, 1e24, 1e30, 0.1))
    for trial, (cols, block, spread, offset, scale) in enumerate(trials):
        rows = 4
        logits = representable(rng.standard_normal((rows, cols)) * spread + offset, FP32)
        logits[1, :block] = -np.inf
        logits[2, block:2 * block] += 40.0 * max(1.0, spread)
        logits[3, :] = representable(offset + np.linspace(-90, 10, cols) * max(1.0, spread), FP32)
        logits = representable(logits, FP32)
        scale = float(np.float32(scale))
        state = np.stack([np.full(rows, -np.inf), np.zeros(rows), np.zeros(rows), np.zeros(rows)], axis=1)
        outputs = []
        alphas = []
        for first in range(0, cols, block):
            case = make_case("SOFTMAX_BLOCK", f"chain {trial}", logits[:, first:first + block], scale=scale,
                             state=state)
            results = run_cases(model, folder, [case], "chain")
            figures.exact(results is not None and results[0][0] == 1, f"SOFTMAX_BLOCK chain {trial}: model run")
            if results is None or results[0][0] != 1:
                return
            _, _, ranges = results[0]
            width = case.cols
            y = np.frombuffer(ranges[case.data["y_range"]], dtype=np.float32).reshape(rows, -1)[:, :width]
            state = np.frombuffer(ranges[case.data["state_range"]], dtype=np.float32).reshape(rows, 4)
            outputs.append(y.astype(np.float64))
            alphas.append(state[:, 2].astype(np.float64))
        final_l = state[:, 1].astype(np.float64)
        for row in range(rows):
            pieces = []
            for index, y in enumerate(outputs):
                later = math.prod(alpha[row] for alpha in alphas[index + 1:])
                pieces.append(y[row] * later / final_l[row])
            model_row = np.concatenate(pieces)
            reference = softmax64(logits[row] * scale)
            errors.append(ulp_error(model_row, reference))
    figures.add("SOFTMAX_BLOCK chain", np.concatenate(errors), "chain", True)


def main(argv):
    model = pathlib.Path(argv[1])
    cases = random_cases() + edge_cases() + range_cases() + illegal_cases()
    twins = {}
    for index, case in enumerate(cases):
        if case.expect_legal and OPS[case.op] not in ("REQUANT", "TOPK") and case.fields["out_fmt"] in (FP8_FMT, INT8):
            twins[index] = value_case(case)
    with tempfile.TemporaryDirectory() as folder:
        results = run_cases(model, folder, cases, "cases")
        values = run_cases(model, folder, list(twins.values()), "values", values=True)
        if results is None or values is None:
            print("FAIL model run exited with an error")
            print("0 passed, 1 failed")
            return 1
        twin_results = dict(zip(twins, values))
        figures = Figures()
        function_worst = check_functions(model, folder, figures)
        converted = check_fixed(model, folder, figures)
        check_chain(model, folder, figures)

    for index, (case, (legal, bound, ranges)) in enumerate(zip(cases, results)):
        twin = (twins[index], twin_results[index][2]) if index in twins else None
        check_case(case, legal, bound, ranges, figures, twin)
    block_cycles = check_block_window(figures)

    passed = 0
    failed = 0
    print(f"{'operator':<20} {'elements':>9} {'<=1 ulp':>9} {'<=2 ulp':>9} {'worst ulp':>10} "
          f"{'worst FP32 out':>15}")
    for name in [OPS[code] for code in sorted(OPS)] + ["SOFTMAX_BLOCK chain", "outside the range"]:
        if name not in figures.errors:
            print(f"FAIL {name}: no elements checked")
            failed += 1
            continue
        errors = np.concatenate(figures.errors[name])
        within_one = float(np.mean(errors <= 1.0))
        within_two = float(np.mean(errors <= 2.0))
        worst = float(np.max(errors))
        fp32 = figures.fp32_errors.get(name)
        fp32_worst = f"{float(np.max(np.concatenate(fp32))):.4g}" if fp32 else "none"
        print(f"{name:<20} {errors.size:>9} {100 * within_one:>8.3f}% {100 * within_two:>8.3f}% {worst:>10.4g} "
              f"{fp32_worst:>15}")
        if within_one >= TARGET_ONE and worst <= TARGET_ALL:
            passed += 1
        else:
            print(f"FAIL {name}: {100 * within_one:.3f} % within 1 ulp, worst {worst:.4g} ulp")
            failed += 1
    print(f"SOFTMAX_BLOCK unit of 8 rows of 256 FP32 scores: {block_cycles} cycles "
          f"(attention block window {BLOCK_WINDOW})")
    print(f"Fixed-to-FP32 converter: {converted} lane values against exact rounding")
    for name, worst in function_worst.items():
        print(f"{name} against float64: worst {worst:.3f} FP32 ulp, "
              f"{figures.bit_exact.get(name, 0)} inputs checked to the bit")
    for name in ("SILU", "GELU", "ROTARY", "DEQUANT", "ADD", "MUL ACT 0", "MUL ACT 1", "MUL ACT 2"):
        print(f"{name}: {figures.bit_exact.get(name, 0)} results checked to the bit against sections 9.2.2, "
              "9.2.4 and 9.2.5")
        figures.exact(figures.bit_exact.get(name, 0) > 0, f"{name}: no result was checked to the bit")
    print(f"LayerNorm row of 5,118 ones with a plain FP32 mean: worst {plain_mean_figure():.1f} ulp "
          "(not part of the model)")
    for message in figures.failures:
        print("FAIL " + message)
    failed += len([m for m in figures.failures if "worst element" not in m])
    passed += figures.exact_checks - len([m for m in figures.failures if "worst element" not in m])
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
