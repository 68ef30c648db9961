# ============================================================================
# check_attn.py : ATTENTION model against NumPy and float64
# ============================================================================

import importlib.util
import pathlib
import struct
import subprocess
import sys
import tempfile

import ml_dtypes
import numpy as np

FP8 = ml_dtypes.float8_e4m3fn
BF16 = ml_dtypes.bfloat16
F32 = np.float32
F64 = np.float64
FP32_FMT, BF16_FMT, FP8_FMT, INT8_FMT = 0, 1, 2, 3
OSIZE = {FP32_FMT: 4, BF16_FMT: 2, FP8_FMT: 1, INT8_FMT: 1}
DIM = 128
TARGET_LIMIT = 9400
READ_LATENCY = 150
WRITE_LATENCY = 60
FILL = 0xA5

# accuracy against the real softmax, as a share of the range of V, plus
# 2^-18 for every token of a block (section 9.1.3)
RANGE_ERROR = 1.0 / 15.0
TOKEN_ERROR = 2.0 ** -18

ROOT = pathlib.Path(__file__).resolve().parents[2]
_spec = importlib.util.spec_from_file_location("check_vec", ROOT / "dv" / "py" / "check_vec.py")
check_vec = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(check_vec)


# ============================================================================
# FP32 steps of the definition
# ============================================================================

def fma32(a, b, c):
    """a x b + c rounded once to FP32, by round-to-odd in float64."""
    a, b, c = (np.asarray(v, dtype=F32).astype(F64) for v in (a, b, c))
    product = a * b
    total = product + c
    virtual = total - product
    error = (product - (total - virtual)) + (c - virtual)
    even = (np.asarray(total).view(np.int64) & 1) == 0
    toward = np.where(error > 0, np.inf, -np.inf)
    total = np.where((error != 0) & even, np.nextafter(total, toward), total)
    return total.astype(F32)


def mul32(a, b):
    return (np.asarray(a, dtype=F32) * np.asarray(b, dtype=F32)).astype(F32)


def fixed32(value, exponent):
    """FP32 of an exact integer times 2^exponent, one rounding."""
    rounded = np.asarray(value, dtype=np.int64).astype(F64).astype(F32).astype(F64)
    return (rounded * 2.0 ** exponent).astype(F32)


# EXP and RECIP of section 9.2.4, from the vector check
exp32 = check_vec.sfu_exp
recip32 = check_vec.sfu_recip


def units(codes):
    """E4M3 operand values in units of 2^-9, NaN and -0 as zero."""
    values = np.asarray(codes, dtype=np.uint8).view(FP8).astype(F64)
    values = np.nan_to_num(values, nan=0.0)
    return np.rint(values * 512.0).astype(np.int64)


def encode_out(y, fmt, out_scale):
    y = np.asarray(y, dtype=F32)
    if fmt == FP32_FMT:
        return y.view(np.uint32).astype(np.uint64)
    if fmt == BF16_FMT:
        return y.astype(BF16).view(np.uint16).astype(np.uint64)
    q = mul32(y, out_scale).astype(F64)
    if fmt == INT8_FMT:
        q = np.clip(np.rint(np.nan_to_num(q, nan=0.0, posinf=127.0, neginf=-128.0)), -128, 127)
        return q.astype(np.int64).astype(np.int8).view(np.uint8).astype(np.uint64)
    big = np.abs(q) >= 464.0
    safe = np.where(big | np.isnan(q), 0.0, q)
    codes = safe.astype(F32).astype(FP8).view(np.uint8).astype(np.uint64)
    codes = np.where(big, np.where(q < 0, 0xFE, 0x7E), codes)
    return np.where(np.isnan(q), 0x7F, codes).astype(np.uint64)


# ============================================================================
# Result, independent of the model
# ============================================================================

def attention(q, k, v, lengths, ctx, block, scale, v_scale):
    """Per head: FP32 results, or None for a head with no valid token."""
    scale = F32(scale)
    heads = q.shape[0]
    scores = units(q) @ units(k).T
    vu = units(v)
    valid = np.minimum(np.asarray(lengths, dtype=np.int64), ctx)
    empty = np.ones(heads, dtype=bool)
    m = np.zeros(heads, dtype=np.int64)
    l = np.zeros(heads, dtype=F32)
    out = np.zeros((heads, DIM), dtype=F32)
    for first in range(0, ctx, block):
        tokens = np.arange(first, min(first + block, ctx))
        mask = tokens[None, :] < valid[:, None]
        active = mask.any(axis=1)
        if not active.any():
            break
        a = scores[:, first:first + tokens.size]
        block_max = np.where(mask, a, np.iinfo(np.int64).min).max(axis=1)
        block_max = np.where(active, block_max, 0)
        e = exp32(mul32(fixed32(np.where(mask, a - block_max[:, None], 0), -18), scale))
        p = np.where(mask, units(mul32(e, F32(256.0)).astype(FP8).view(np.uint8)), 0)
        block_sum = fixed32(p.sum(axis=1), -9)
        pv = fixed32(p @ vu[first:first + tokens.size], -18)
        grows = empty | (block_max >= m)
        factor = exp32(mul32(fixed32(np.where(grows, m - block_max, block_max - m), -18), scale))
        new_l = np.where(empty, block_sum,
                         np.where(grows, fma32(l, factor, block_sum), fma32(block_sum, factor, l)))
        new_out = np.where(empty[:, None], pv,
                           np.where(grows[:, None], fma32(out, factor[:, None], pv),
                                    fma32(pv, factor[:, None], out)))
        l = np.where(active, new_l, l)
        out = np.where(active[:, None], new_out, out)
        m = np.where(active & grows, block_max, m)
        empty = empty & ~active
    results = []
    for h in range(heads):
        if empty[h]:
            results.append(None)
        else:
            results.append(mul32(out[h], mul32(recip32(l[h]), F32(v_scale))))
    return results


def real_attention(q, k, v, lengths, ctx, scale, v_scale):
    """float64 softmax-weighted sum of the same FP8 operands."""
    qf = units(q).astype(F64) / 512.0
    kf = units(k).astype(F64) / 512.0
    vf = units(v).astype(F64) / 512.0
    results = []
    for h in range(q.shape[0]):
        valid = min(int(lengths[h]), ctx)
        if valid == 0:
            results.append(None)
            continue
        logits = (kf[:valid] @ qf[h]) * float(scale)
        weights = np.exp(logits - logits.max())
        weights /= weights.sum()
        results.append((weights @ vf[:valid]) * float(v_scale))
    return results


# ============================================================================
# Layout, legality and bound from the specification
# ============================================================================

def up(value, step):
    return -(-value // step) * step


def is_mqa(case):
    return case["heads"] > 8


def kv_bytes(case):
    ctx = case["ctx"]
    if is_mqa(case):
        return 4096 * -(-ctx // 32) + 128 * up(ctx, 8)
    return 256 * up(ctx, 2)


def legal(case):
    heads, ctx, osize = case["heads"], case["ctx"], OSIZE[case["out_fmt"]]
    if case["mask"] == 0 or case["dataflow"] or case["policy"] or case["reserved"]:
        return False
    if not 1 <= heads <= 80 or case["head_dim"] != 128 or not 1 <= ctx <= 32768 or case["out_fmt"] > 3:
        return False
    if not (np.isfinite(case["scale"]) and case["scale"] > 0):
        return False
    if not np.isfinite(case["v_scale"]) or case["v_scale"] == 0:
        return False
    coded = case["out_fmt"] in (FP8_FMT, INT8_FMT)
    if coded and (not np.isfinite(case["out_scale"]) or case["out_scale"] == 0):
        return False
    if not coded and case["out_scale_bits"] != 0:
        return False
    if not case["len_en"] and case["len_addr"]:
        return False
    if any(case[name] % 64 for name in ("q_addr", "y_addr", "len_addr", "q_stride", "y_stride")):
        return False
    if case["k_addr"] % 256 or case["v_addr"] % 256:
        return False
    if heads > 1 and (case["q_stride"] < 128 or case["y_stride"] < 128 * osize):
        return False
    if not is_mqa(case) and case["v_panel"]:
        return False
    if is_mqa(case) and (case["k_addr"] % 4096 or case["v_panel"] % 256 or case["v_panel"] < 32 * up(ctx, 8)):
        return False
    ends = [case["q_addr"] + (heads - 1) * case["q_stride"] + 128,
            case["y_addr"] + (heads - 1) * case["y_stride"] + 128 * osize,
            case["len_addr"] + 4 * heads if case["len_en"] else 0,
            case["k_addr"] + (4096 * -(-ctx // 32) if is_mqa(case) else 128 * up(ctx, 2)),
            case["v_addr"] + (3 * case["v_panel"] + 32 * up(ctx, 8) if is_mqa(case) else 128 * up(ctx, 2))]
    return max(ends) <= 2 ** 32


def bound(case, dim=32):
    heads, ctx = case["heads"], case["ctx"]
    mqa = is_mqa(case)
    size = 64 if mqa else 256
    blocks = -(-ctx // size)
    groups = -(-heads // 32) if mqa else 1
    rows = dim if mqa else dim // 4
    drain = rows + 2 * dim + 1
    ready = 288 if mqa else 192
    tokens = [min(size, ctx - b * size) for b in range(blocks)]
    order = []
    for b in range(blocks + 1):
        if b < blocks:
            for g in range(groups):
                order.append(("QK", b, g, 128 * -(-tokens[b] // 32) if mqa else up(tokens[b], 2)))
        if b >= 1:
            for g in range(groups):
                if mqa:
                    time = 4 * max(up(tokens[b - 1], 8), drain)
                else:
                    time = up(tokens[b - 1], 2)
                    if order[-1][0] == "PV":
                        time = max(time, drain)
                order.append(("PV", b - 1, g, time))
    array = sum(tile[3] for tile in order)
    for b in range(blocks):
        qk = order.index(next(t for t in order if t[:3] == ("QK", b, 0)))
        pv = order.index(next(t for t in order if t[:3] == ("PV", b, 0)))
        gap = sum(tile[3] for tile in order[qk + 1:pv])
        array += max(0, ready - gap)
    beats = [case["q_addr"] + h * case["q_stride"] + 64 * beat for h in range(heads) for beat in range(2)]
    if case["len_en"]:
        beats += [case["len_addr"] + 64 * beat for beat in range(-(-4 * heads // 64))]
    ports = [address >> 8 & 1 for address in beats]
    load = max(ports.count(0), ports.count(1))
    steps = max(array, -(-kv_bytes(case) // 128))
    tail = (2 * dim + 32) + 2 * -(-128 * heads // 16) + 96 + 2 * OSIZE[case["out_fmt"]] * heads
    return 64 + load + 2 * READ_LATENCY + steps + tail + WRITE_LATENCY + 64


def k_address(case, t, i):
    if is_mqa(case):
        return case["k_addr"] + 4096 * (t // 32) + 32 * i + t % 32
    return case["k_addr"] + 128 * t + i


def v_address(case, t, j):
    if is_mqa(case):
        return case["v_addr"] + case["v_panel"] * (j // 32) + 32 * t + j % 32
    return case["v_addr"] + 128 * t + j


# ============================================================================
# Cases
# ============================================================================

def f32_bits(value):
    return int(np.array([value], dtype=F32).view(np.uint32)[0])


def make_case(rng, label, heads, ctx, out_fmt=FP32_FMT, lengths=None, scale=None, v_scale=1.0,
              out_scale=None, codes=None, q_stride=None, y_stride=None):
    osize = OSIZE[out_fmt]
    case = {
        "label": label, "heads": heads, "ctx": ctx, "out_fmt": out_fmt, "head_dim": 128,
        "mask": 1, "dataflow": 0, "policy": 0, "reserved": 0,
        "scale": F32(scale if scale is not None else 1.0 / np.sqrt(128.0) * 0.25),
        "v_scale": F32(v_scale),
        "out_scale": F32(out_scale if out_scale is not None else (8.0 if out_fmt in (FP8_FMT, INT8_FMT) else 0.0)),
        "q_stride": q_stride or 192, "q_addr": 0x10000,
        "k_addr": 0x100000, "v_addr": 0x800000,
        "y_addr": 0x40000, "y_stride": y_stride or up(128 * osize + 64, 64),
        "len_en": lengths is not None, "len_addr": 0x30000 if lengths is not None else 0,
        "v_panel": up(32 * up(ctx, 8), 256) + (256 if heads > 8 else 0) if heads > 8 else 0,
    }
    case["out_scale_bits"] = f32_bits(case["out_scale"])
    draw = codes or (lambda shape: (rng.integers(0, 256, shape) & 0xB7).astype(np.uint8))
    case["q"] = draw((heads, DIM))
    case["k"] = draw((ctx, DIM))
    case["v"] = draw((ctx, DIM))
    case["lengths"] = np.array(lengths if lengths is not None else [ctx] * heads, dtype=np.uint64)
    return case


def words_of(case):
    w = [0] * 16
    w[0] = 0x02 | (case["mask"] << 32) | (case["dataflow"] << 48) | (case["policy"] << 50)
    w[3] = (case["heads"] | (int(case["len_en"]) << 8) | (case["out_fmt"] << 12) | (case["head_dim"] << 16)
            | (case["ctx"] << 32) | (case["reserved"] << 9))
    w[4] = f32_bits(case["scale"]) | (f32_bits(case["v_scale"]) << 32)
    w[5] = case["out_scale_bits"] | (case["q_stride"] << 32)
    w[6], w[7], w[8], w[9], w[10] = (case[name] for name in ("q_addr", "k_addr", "v_addr", "y_addr", "len_addr"))
    w[11] = case["y_stride"] | (case["v_panel"] << 32)
    return [value & (2 ** 64 - 1) for value in w]


def memory_blocks(case):
    heads, ctx = case["heads"], case["ctx"]
    blocks = []
    q = np.zeros((heads - 1) * case["q_stride"] + 128, dtype=np.uint8)
    for h in range(heads):
        q[h * case["q_stride"]:h * case["q_stride"] + 128] = case["q"][h]
    blocks.append((case["q_addr"], q.tobytes()))
    if is_mqa(case):
        panels = np.zeros(4096 * -(-ctx // 32), dtype=np.uint8)
        t, i = np.meshgrid(np.arange(ctx), np.arange(DIM), indexing="ij")
        panels[4096 * (t // 32) + 32 * i + t % 32] = case["k"]
        blocks.append((case["k_addr"], panels.tobytes()))
        for slice_index in range(4):
            piece = case["v"][:, 32 * slice_index:32 * slice_index + 32].reshape(-1)
            blocks.append((case["v_addr"] + slice_index * case["v_panel"], piece.tobytes()))
    else:
        blocks.append((case["k_addr"], case["k"].tobytes()))
        blocks.append((case["v_addr"], case["v"].tobytes()))
    if case["len_en"]:
        blocks.append((case["len_addr"], case["lengths"].astype(np.uint32).tobytes()))
    span = (heads - 1) * case["y_stride"] + 128 * OSIZE[case["out_fmt"]] + 128
    blocks.append((case["y_addr"] - 64, bytes([FILL]) * (span + 64)))
    return blocks


def y_span(case):
    return case["y_addr"] - 64, (case["heads"] - 1) * case["y_stride"] + 128 * OSIZE[case["out_fmt"]] + 128 + 64


def write_cases(path, cases):
    with open(path, "wb") as handle:
        handle.write(struct.pack("<I", len(cases)))
        for case in cases:
            handle.write(struct.pack("<16Q", *words_of(case)))
            blocks = memory_blocks(case) if legal(case) else []
            handle.write(struct.pack("<I", len(blocks)))
            for address, data in blocks:
                handle.write(struct.pack("<QI", address, len(data)))
                handle.write(data)
            if legal(case):
                address, length = y_span(case)
                handle.write(struct.pack("<I", 1))
                handle.write(struct.pack("<QI", address, length))
            else:
                handle.write(struct.pack("<I", 0))


def read_results(path, cases):
    data = pathlib.Path(path).read_bytes()
    offset = 0
    results = []
    for case in cases:
        is_legal, cycles = struct.unpack_from("<IQ", data, offset)
        offset += 12
        length = y_span(case)[1] if legal(case) else 0
        results.append((is_legal, cycles, np.frombuffer(data[offset:offset + length], dtype=np.uint8)))
        offset += length
    if offset != len(data):
        raise ValueError(f"result file has {len(data) - offset} unparsed bytes")
    return results


def random_cases(rng):
    cases = []
    for ctx in (1, 2, 255, 256, 257, 300, 511, 512, 513, 1000):
        cases.append(make_case(rng, f"GQA 8 heads, context {ctx}", 8, ctx))
    for heads, ctx, fmt in ((1, 700, BF16_FMT), (3, 260, FP8_FMT), (8, 4096, FP32_FMT), (5, 129, INT8_FMT)):
        cases.append(make_case(rng, f"GQA {heads} heads, context {ctx}, format {fmt}", heads, ctx, out_fmt=fmt))
    for heads, ctx in ((9, 1), (9, 63), (32, 64), (32, 65), (33, 130), (64, 200), (64, 1), (17, 1000)):
        cases.append(make_case(rng, f"MQA {heads} heads, context {ctx}", heads, ctx))
    cases.append(make_case(rng, "GQA masked rows", 8, 600, lengths=[0, 1, 2, 255, 256, 257, 600, 5000]))
    cases.append(make_case(rng, "MQA masked rows", 40, 150,
                           lengths=[0, 1, 63, 64, 65, 150, 2 ** 32 - 1] + [int(x) for x in rng.integers(0, 160, 33)]))
    cases.append(make_case(rng, "GQA scale near the FP32 limit", 8, 300, scale=3.0e38))
    cases.append(make_case(rng, "GQA scale 1e30", 4, 520, scale=1.0e30))
    cases.append(make_case(rng, "GQA tiny scale", 2, 300, scale=1.0e-30))
    cases.append(make_case(rng, "GQA large V_SCALE overflows FP32", 2, 40, v_scale=3.0e38))
    cases.append(make_case(rng, "GQA FP8 output saturates", 2, 40, out_fmt=FP8_FMT, out_scale=1.0e6))
    cases.append(make_case(rng, "GQA INT8 output saturates", 2, 40, out_fmt=INT8_FMT, out_scale=1.0e6))
    saturated = lambda shape: rng.choice(np.array([0x7E, 0xFE, 0x7F, 0xFF, 0x80, 0x00], dtype=np.uint8), shape)
    cases.append(make_case(rng, "GQA FP8 at saturation and NaN codes", 8, 513, codes=saturated))
    cases.append(make_case(rng, "MQA FP8 at saturation and NaN codes", 32, 130, codes=saturated))
    equal = lambda shape: np.full(shape, 0x38, dtype=np.uint8)
    cases.append(make_case(rng, "GQA equal scores", 8, 1000, codes=equal))
    wide = lambda shape: rng.integers(0, 256, shape).astype(np.uint8)
    cases.append(make_case(rng, "GQA full code range", 8, 777, scale=0.01, codes=wide))
    for heads, ctx, spread in ((8, 900, 24.0), (40, 300, 30.0), (2, 260, 14.0)):
        case = make_case(rng, f"{heads} heads, logits spread over {spread:g}", heads, ctx)
        scores = (units(case["q"]) @ units(case["k"]).T).astype(F64) / 2.0 ** 18
        case["scale"] = F32(spread / max(1e-30, float(np.ptp(scores, axis=1).max())))
        cases.append(case)
    for heads, stride in ((64, 512), (80, 128), (12, 256)):
        cases.append(make_case(rng, f"MQA {heads} heads, Q stride {stride}", heads, 300, q_stride=stride))
    for label, scale in (("P rounds to zero", 12.582009), ("P one subnormal step", 12.466699)):
        case = make_case(rng, f"GQA low blocks, {label}", 1, 32768, scale=scale,
                         codes=lambda shape: np.zeros(shape, dtype=np.uint8))
        case["q"][0, 0] = case["k"][0, 0] = 0x38
        case["v"][1:, :] = 0x38
        cases.append(case)
    cases.append(make_case(rng, "GQA maximum context", 8, 32768))
    cases.append(make_case(rng, "MQA maximum context", 64, 32768))
    return cases


def illegal_cases(rng):
    base = dict(heads=8, ctx=64)
    mutations = [
        ("CTX 0", {"ctx": 0}), ("CTX 32769", {"ctx": 32769}), ("65 heads", {"heads": 65}),
        ("HEAD_DIM 64", {"head_dim": 64}), ("negative SCALE", {"scale": F32(-1.0)}),
        ("NaN SCALE", {"scale": F32(np.nan)}), ("zero V_SCALE", {"v_scale": F32(0.0)}),
        ("OUT_SCALE with FP32", {"out_scale_bits": 0x3F800000}), ("reserved bit", {"reserved": 1}),
        ("K_ADDR alignment", {"k_addr": 0x100040}), ("Q_ADDR alignment", {"q_addr": 0x10020}),
        ("Y_STRIDE below a row", {"y_stride": 448}), ("V_PANEL on GQA", {"v_panel": 4096}),
        ("81 heads", {"heads": 81}),
        ("LEN_ADDR without LEN_EN", {"len_addr": 0x40}), ("PU_MASK 0", {"mask": 0}),
        ("DATAFLOW", {"dataflow": 1}), ("POLICY", {"policy": 2}),
        ("V beyond 2^32", {"v_addr": 2 ** 32 - 8192}), ("address bit 32", {"y_addr": 2 ** 32}),
    ]
    cases = []
    for label, change in mutations:
        case = make_case(rng, "illegal " + label, base["heads"], max(base["ctx"], 1))
        case.update(change)
        cases.append(case)
    mqa = make_case(rng, "illegal MQA V_PANEL below the context", 16, 100)
    mqa["v_panel"] = 32 * 96
    cases.append(mqa)
    mqa = make_case(rng, "illegal MQA K_ADDR off a panel boundary", 16, 100)
    mqa["k_addr"] = 0x100100
    cases.append(mqa)
    return cases


# ============================================================================
# Checks
# ============================================================================

class Figures:
    def __init__(self):
        self.failures = []
        self.checks = 0

    def exact(self, condition, message):
        self.checks += 1
        if not condition:
            self.failures.append(message)


def expected_bytes(case):
    heads, osize = case["heads"], OSIZE[case["out_fmt"]]
    _, length = y_span(case)
    image = np.full(length, FILL, dtype=np.uint8)
    results = attention(case["q"], case["k"], case["v"], case["lengths"], case["ctx"],
                        64 if is_mqa(case) else 256, case["scale"], case["v_scale"])
    for h, y in enumerate(results):
        codes = np.zeros(128, dtype=np.uint64) if y is None else encode_out(y, case["out_fmt"], case["out_scale"])
        row = np.array([(int(code) >> (8 * byte)) & 0xFF for code in codes for byte in range(osize)],
                       dtype=np.uint8)
        start = 64 + h * case["y_stride"]
        image[start:start + 128 * osize] = row
    return image, results


def bf16_ulps(got, reference):
    magnitude = np.maximum(np.abs(reference), 2.0 ** -126)
    ulp = np.power(2.0, np.floor(np.log2(magnitude)) - 7)
    return np.abs(got - reference) / ulp


def check_accuracy(case, results, figures, ulps):
    """Worst error against the real softmax, as a share of the range of V."""
    if case["out_fmt"] != FP32_FMT or case["label"].endswith("codes") or "scale" in case["label"].lower():
        return None
    real = real_attention(case["q"], case["k"], case["v"], case["lengths"], case["ctx"], case["scale"],
                          case["v_scale"])
    vf = units(case["v"]).astype(F64) / 512.0 * float(case["v_scale"])
    worst = 0.0
    for h, (got, reference) in enumerate(zip(results, real)):
        if got is None or reference is None:
            figures.exact(got is None and reference is None, f"{case['label']}: head {h} masked in one only")
            continue
        valid = min(int(case["lengths"][h]), case["ctx"])
        spread = vf[:valid].max(axis=0) - vf[:valid].min(axis=0)
        error = np.abs(got.astype(F64) - reference)
        ulps.append(bf16_ulps(got.astype(F64), reference))
        share = np.where(spread > 0, error / np.where(spread > 0, spread, 1.0), error)
        worst = max(worst, float(share.max()))
        limit = RANGE_ERROR + (64 if is_mqa(case) else 256) * TOKEN_ERROR
        figures.exact(float(share.max()) <= limit,
                      f"{case['label']}: head {h} error {float(share.max()):.4f} of the range of V, limit {limit:.4f}")
    return worst


def main(argv):
    if len(argv) != 2:
        print("usage: check_attn.py gn_attn_run")
        return 2
    model = argv[1]

    # Overflow to infinity is part of the definition (a large SCALE or V_SCALE).
    np.seterr(over="ignore", invalid="ignore")
    rng = np.random.default_rng(2026)
    cases = random_cases(rng) + illegal_cases(rng)
    figures = Figures()
    with tempfile.TemporaryDirectory() as folder:
        case_path = pathlib.Path(folder) / "cases.bin"
        result_path = pathlib.Path(folder) / "results.bin"
        write_cases(case_path, cases)
        run = subprocess.run([model, str(case_path), str(result_path)])
        if run.returncode != 0:
            print(f"FAIL gn_attn_run exited with {run.returncode}")
            return 1
        results = read_results(result_path, cases)

    worst_accuracy = 0.0
    ulps = []
    for case, (is_legal, cycles, got) in zip(cases, results):
        expect_legal = legal(case)
        figures.exact(bool(is_legal) == expect_legal,
                      f"{case['label']}: model legality {is_legal}, section 6.5 gives {int(expect_legal)}")
        if not expect_legal or not is_legal:
            continue
        figures.exact(cycles == bound(case), f"{case['label']}: model bound {cycles}, section 12.4 gives {bound(case)}")
        image, values = expected_bytes(case)
        mismatch = np.flatnonzero(image != got)
        figures.exact(mismatch.size == 0,
                      f"{case['label']}: {mismatch.size} bytes differ, first at offset {mismatch[:1]}")
        accuracy = check_accuracy(case, values, figures, ulps)
        if accuracy is not None:
            worst_accuracy = max(worst_accuracy, accuracy)

    target = make_case(rng, "target", 8, 4096)
    figures.exact(bound(target) == 9072, f"target bound {bound(target)}, section 12.4 gives 9,072")
    figures.exact(bound(target) <= TARGET_LIMIT, f"target bound {bound(target)} above {TARGET_LIMIT}")

    for message in figures.failures:
        print("FAIL " + message)
    print(f"attention: {len(cases)} cases, {figures.checks} checks, {len(figures.failures)} failed")
    print(f"attention: worst error against float64 softmax {worst_accuracy:.4f} of the range of V "
          f"(limit {RANGE_ERROR:.4f} plus {TOKEN_ERROR:.2g} per token of a block)")
    ulps = np.concatenate(ulps)
    print(f"attention: vector accuracy target not met, as listed in the known issues: "
          f"{np.mean(ulps <= 1.0) * 100:.1f} % of {ulps.size} elements within 1 BF16 ulp of float64 "
          f"(target 99.9 %), {np.mean(ulps <= 2.0) * 100:.1f} % within 2 (target 100 %), worst {ulps.max():.1f}")
    print(f"attention: GQA target bound {bound(target)} cycles against {TARGET_LIMIT}")
    return 1 if figures.failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
