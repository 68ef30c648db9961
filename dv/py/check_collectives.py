#!/usr/bin/env python3
# ============================================================================
# check_collectives.py : NumPy check of model collective results
# ============================================================================

import math
import sys
from fractions import Fraction

import numpy as np

from check_model import Tally, bf16_code, f32_from_bits, fp8_code, fp32_code, int8_code, mul32, round32

CHAIN_FULL = [0, 1, 2, 3, 7, 6, 5, 9, 10, 11, 15, 14, 13, 12, 8, 4]


def chain(num_pu):
    return CHAIN_FULL if num_pu == 16 else list(range(num_pu))


def members_of(mask, num_pu):
    return [pu for pu in range(num_pu) if (mask >> pu) & 1]


def bytes_of(text):
    return bytes.fromhex(text)


# ============================================================================
# REDUCE
# ============================================================================

def reduce_expected(sum_value, dtype, out_fmt, scale, out_scale):
    if out_fmt == 4:
        return int(sum_value).to_bytes(8, "little", signed=True)
    lsb = Fraction(1) if dtype == 0 else Fraction(1, 2 ** 18)
    f0 = round32(Fraction(int(sum_value)) * lsb)
    f1 = mul32(f0, scale)
    if out_fmt == 0:
        return fp32_code(f1).to_bytes(4, "little")
    if out_fmt == 1:
        return bf16_code(f1).to_bytes(2, "little")
    if out_fmt == 2:
        return bytes([fp8_code(mul32(f1, out_scale))])
    return bytes([int8_code(mul32(f1, out_scale))])


def check_reduce(tally, header, lines):
    index, mask, root, dtype, out_fmt = int(header[0]), int(header[1], 16), int(header[2]), int(header[3]), int(header[4])
    scale = f32_from_bits(int(header[5], 16))
    out_scale = f32_from_bits(int(header[6], 16))
    cols = int(header[7])
    partials = {}
    while lines[0][0] == "partials":
        line = lines.pop(0)
        partials[int(line[1])] = np.array([int(v, 16) for v in line[2:]], dtype=np.uint64)
    status = int(lines.pop(0)[1])
    result = lines.pop(0)
    assert lines.pop(0)[0] == "end"
    tally.check(status == 0, f"reduce {index} status {status}")

    # modulo 2^64 by unsigned wrap
    sums = np.zeros(cols, dtype=np.uint64)
    for pu in members_of(mask, 16):
        sums = sums + partials[pu]
    signed = sums.view(np.int64)

    bad = 0
    for col in range(cols):
        expected = reduce_expected(signed[col], dtype, out_fmt, scale, out_scale)
        if bytes_of(result[1 + col]) != expected:
            bad += 1
            if bad <= 3:
                print(f"FAIL reduce {index} col {col}: model {result[1 + col]} numpy {expected.hex()}")
    tally.check(bad == 0, f"reduce {index} mask {mask:04x} root {root} dtype {dtype} out {out_fmt}: {bad} mismatches")


# ============================================================================
# BROADCAST and SHIFT
# ============================================================================

def shift_groups(num_pu, width, mask, topo, reverse):
    height = num_pu // width
    if topo == 0:
        groups = [[pu for pu in chain(num_pu) if (mask >> pu) & 1]]
    elif topo == 1:
        groups = [[row * width + col for col in range(width)] for row in range(height)]
    else:
        groups = [[row * width + col for row in range(height)] for col in range(width)]
    return [group[::-1] for group in groups] if reverse else groups


def check_move(tally, kind, header, lines):
    index, num_pu, width, mask, rows, row_bytes = (int(header[0]), int(header[1]), int(header[2]),
                                                   int(header[3], 16), int(header[4]), int(header[5]))
    source = {}
    while lines[0][0] == "src":
        line = lines.pop(0)
        source[(int(line[1]), int(line[2]))] = bytes_of(line[3])
    status = int(lines.pop(0)[1])
    tally.check(status == 0, f"{kind} {index} status {status}")

    # expected sender of every destination row, None where nothing is written
    sender = {}
    if kind == "broadcast":
        src_pu, in_place = int(header[6]), int(header[7]) == 1
        steps = 1
        for pu in range(num_pu):
            if (mask >> pu) & 1 and not (in_place and pu == src_pu):
                sender[(pu, 1)] = src_pu
            elif in_place and pu == src_pu:
                sender[(pu, 1)] = pu
    else:
        steps, topo, reverse = int(header[6]), int(header[7]), int(header[8]) == 1
        for group in shift_groups(num_pu, width, mask, topo, reverse):
            for i, pu in enumerate(group):
                for step in range(1, steps + 1):
                    sender[(pu, step)] = group[(i - step) % len(group)]

    bad = 0
    written = {}
    while lines[0][0] in ("dst", "written"):
        line = lines.pop(0)
        if line[0] == "written":
            written[int(line[1])] = int(line[2])
            continue
        pu, step, row = int(line[1]), int(line[2]), int(line[3])
        data, background = bytes_of(line[4]), bytes_of(line[5])
        origin = sender.get((pu, step))
        expected = background if origin is None else source[(origin, row)]
        if data != expected:
            bad += 1
            if bad <= 3:
                print(f"FAIL {kind} {index} PU {pu} step {step} row {row}: origin {origin}")
    assert lines.pop(0)[0] == "end"
    tally.check(bad == 0, f"{kind} {index} placement: {bad} rows wrong")

    for pu in range(num_pu):
        writes = sum(1 for step in range(1, steps + 1) if sender.get((pu, step)) not in (None,))
        if kind == "broadcast" and int(header[7]) == 1 and pu == int(header[6]):
            writes = 0
        tally.check(written.get(pu, -1) == writes * rows * row_bytes,
                    f"{kind} {index} PU {pu} writes {written.get(pu)} bytes, expected {writes * rows * row_bytes}")


# ============================================================================
# Bounds of section 12.1
# ============================================================================

def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def expected_bound(num_pu, width, latency, words):
    opcode, mask = field(words[0], 0, 8), field(words[0], 32, 16)
    flits = f0 = f1 = wb = 0
    ports = [0, 0]
    if opcode == 4:
        rows, cols, out_fmt = field(words[3], 0, 16), field(words[3], 16, 16), field(words[3], 44, 3)
        src, src_stride = words[5], field(words[7], 0, 32)
        osize = [4, 2, 1, 1, 8][out_fmt]
        for row in range(rows):
            for chunk in range(math.ceil(cols / 32)):
                elements = min(32, cols - 32 * chunk)
                address = src + row * src_stride + 256 * chunk
                if (address >> 8) & 1:
                    f1 += math.ceil(elements / 8)
                else:
                    f0 += math.ceil(elements / 8)
                ports[(address >> 8) & 1] += 1
                wb += math.ceil(elements * osize / 64)
        hops = num_pu - 1
    else:
        rows, row_bytes = field(words[3], 0, 16), field(words[3], 16, 16)
        src, src_stride = words[4], field(words[6], 0, 32)
        flits = rows * math.ceil(row_bytes / 64)
        for row in range(rows):
            start = src + row * src_stride
            address = start
            while address < start + row_bytes:
                ports[(address >> 8) & 1] += 1
                address = (address // 256 + 1) * 256
        hops = num_pu - 1
    tr = math.ceil(max(ports) / 64) * (latency + 1)
    if opcode == 4:
        fd = max(f0, f1) if num_pu >= 3 else f0 + f1
        stream = max(fd, wb, tr)
    elif opcode == 5:
        stream = max(flits, tr)
    else:
        steps, topo, reverse = field(words[3], 32, 4), field(words[3], 36, 2), field(words[3], 38, 1)
        if topo == 0:
            order = chain(num_pu)
            positions = sorted(order.index(pu) for pu in members_of(mask, num_pu))
            gaps = [(positions[(i + 1) % len(positions)] - positions[i]) % num_pu for i in range(len(positions))]
            hs = max(gaps) if len(positions) > 1 else 0
        else:
            hs = (width if topo == 1 else num_pu // width) - 1
        hops = hs
        pass_over = 4 * hs + 16
        stream = max(flits, tr, pass_over) + (steps - 1) * max(flits, pass_over)
    return 64 + latency + 4 * hops + stream + 48 + 60 + 64


def check_bound(tally, line):
    num_pu, width, latency = int(line[1]), int(line[2]), int(line[3])
    words = [int(v, 16) for v in line[4:12]]
    illegal, bound = int(line[12]), int(line[13])
    expected = expected_bound(num_pu, width, latency, words)
    tally.check(illegal == 0 and bound == expected,
                f"bound opcode {words[0] & 0xFF} on {num_pu} PUs, Lr {latency}: model {bound} numpy {expected}")


def main(path):
    tally = Tally()
    with open(path) as handle:
        lines = [line.split() for line in handle if line.strip()]
    counts = {"reduce": 0, "broadcast": 0, "shift": 0, "bound": 0}
    while lines:
        line = lines.pop(0)
        if line[0] == "reduce":
            check_reduce(tally, line[1:], lines)
        elif line[0] in ("broadcast", "shift"):
            check_move(tally, line[0], line[1:], lines)
        elif line[0] == "bound":
            check_bound(tally, line)
        else:
            tally.check(False, "unparsed line: " + " ".join(line[:4]))
            continue
        counts[line[0]] += 1
    tally.check(counts["reduce"] >= 20 and counts["broadcast"] >= 5 and counts["shift"] >= 8 and counts["bound"] >= 200,
                f"cases read: {counts}")
    print(f"{tally.passed} passed, {tally.failed} failed")
    return 0 if tally.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
