#!/usr/bin/env python3
# ============================================================================
# mutprove.py : equivalence proofs of mutant rows
# ============================================================================
"""Every row of dv/mutants/mutants.tsv whose ci column is 'proved' names a
deliberate test bug that must be equivalent to the design. For each such row
the module as checked out and a copy of it with the row's fault applied are
read by Yosys (read_slang), each into a netlist of its own. The steps named
for the row in formal/mutants/proofs.tsv are tried in order until one
decides:

  same    the two netlists, every module with its cells, nets and ports,
          are identical apart from the source file named in their
          attributes, so the fault elaborates to the design itself
  induct  equiv_make and equiv_induct over every net that both sides name,
          which proves equivalence for any equal starting state
  state   a miter from reset whose registers are asserted equal to their
          namesakes as well as its outputs, proved with abc pdr
  kind    the same miter proved by k-induction with smtbmc
  pdr     a miter from reset whose outputs alone are asserted equal, first
          checked for 30 cycles with smtbmc, which prints a difference, and
          then proved with abc pdr

A miter shares every input between the two sides. It assumes rst_ni low in
the first cycle and every register without reset equal to its namesake
there. A row passes only on a proof; a
difference, an undecided or timed-out step, a build error or a row whose
line is gone fails it.

The settings also give the view read, top-level parameters, the submodules
kept as boxes, a module of input assumptions and the time limit. A box is
removed from both sides. Its outputs become inputs that both sides share,
and its inputs are asserted equal like outputs, so a box proves nothing
about its own logic and must not hold the faulty line.

'--ids' checks the named rows whatever their ci column, for example to find
a counterexample to a row that is still open."""

import argparse
import json
import os
import pathlib
import re
import resource
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
SETTINGS = ROOT / "formal" / "mutants" / "proofs.tsv"
WORK = ROOT / "build" / "mutprove"
FILE_LIST = ROOT / "rtl" / "gn_top.f"
HEADER = ["id", "unit", "class", "file", "line", "old", "new", "test", "ci"]
YOSYS = os.environ.get("YOSYS", "yosys")
SBY = os.environ.get("SBY", "sby")
DEFAULT_SECONDS = 600

# Flops without an asynchronous reset, each with its output on Q. Only these
# are paired in the first cycle, because the reset of that cycle sets the
# others, and a fault may change their reset value.
FLOP_TYPES = {"$dff", "$dffe", "$sdff", "$sdffe", "$sdffce", "$ff"}
RESET_FLOP_TYPES = {"$adff", "$adffe", "$aldff", "$aldffe", "$dffsr", "$dffsre"}


# ============================================================================
# Rows and settings
# ============================================================================

def read_rows():
    lines = [line for line in TABLE.read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    return [dict(zip(HEADER, line.split("\t"))) for line in lines[1:]]


def read_settings():
    settings = {}
    if not SETTINGS.exists():
        return settings
    lines = [line for line in SETTINGS.read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    names = lines[0].split("\t")
    for line in lines[1:]:
        row = dict(zip(names, line.split("\t")))
        settings[row["id"]] = row
    return settings


def source_files(list_path):
    """Files of a Verilator-style list, nested lists expanded."""
    files = []
    for line in list_path.read_text().splitlines():
        line = line.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f"):
            files += source_files(ROOT / line[2:].strip())
        else:
            files.append(line)
    return files


# ============================================================================
# Netlists
# ============================================================================

def build_netlist(work, name, files, top, boxes, params=(), view="synthesis"):
    """One side as a flat JSON netlist, the boxes left as cells. The
    simulation view reads the RAM wrappers' models instead of their macros."""
    overrides = "".join(f" -G {param}" for param in params)
    define = "-DSYNTHESIS" if view == "synthesis" else "--no-synthesis-define"
    if boxes == ["*"]:
        keep = ("setattr -mod -set keep_hierarchy 1 *\n"
                f"setattr -mod -unset keep_hierarchy {top}\n")
    else:
        keep = "".join(f"setattr -mod -set keep_hierarchy 1 {box}$*\n" for box in boxes)
    script = (
        f"read_slang {define} --ignore-assertions --keep-hierarchy "
        f"{' '.join(files)} --top {top}{overrides}\n"
        f"hierarchy -top {top}\n"
        f"{keep}"
        "flatten\n"
        f"{'blackbox A:keep_hierarchy' if boxes else ''}\n"
        "proc\n"
        "opt_clean\n"
        "memory\n"
        "opt -keepdc -fast\n"
        "setundef -zero -undriven\n"
        f"write_json {work / (name + '.json')}\n")
    (work / f"{name}.ys").write_text(script)
    proc = subprocess.run([YOSYS, "-q", "-l", str(work / f"{name}.log"), "-s",
                           str(work / f"{name}.ys")], cwd=ROOT,
                          capture_output=True, text=True,
                          env=dict(os.environ, TMPDIR="/tmp"))
    if proc.returncode != 0:
        tail = (proc.stdout + proc.stderr).strip().splitlines()[-5:]
        raise ProofError(f"yosys failed on the {name} side: " + " | ".join(tail))
    data = json.loads((work / f"{name}.json").read_text())
    return data["modules"][top], data["modules"]


class ProofError(Exception):
    pass


class Miter:
    """Gold and faulty netlists joined over shared inputs."""

    def __init__(self):
        self.cells = {}
        self.netnames = {}
        self.ports = {}
        self.next_bit = 2
        self.checks = []

    def new_bits(self, width):
        bits = list(range(self.next_bit, self.next_bit + width))
        self.next_bit += width
        return bits

    def cell(self, name, kind, parameters, connections, directions):
        self.cells[name] = {
            "hide_name": 0, "type": kind, "parameters": parameters,
            "attributes": {}, "port_directions": directions,
            "connections": connections}

    def compare(self, name, gold, gate):
        """One bit that is 1 when the two vectors are equal."""
        equal = self.new_bits(1)
        width = len(gold)
        self.cell(f"eq_{name}", "$eq",
                  {"A_SIGNED": 0, "B_SIGNED": 0, "A_WIDTH": width,
                   "B_WIDTH": width, "Y_WIDTH": 1},
                  {"A": gold, "B": gate, "Y": equal},
                  {"A": "input", "B": "input", "Y": "output"})
        return equal

    def check(self, kind, name, condition, enable):
        self.cell(f"{kind}_{name}", "$" + kind, {},
                  {"A": condition, "EN": enable},
                  {"A": "input", "EN": "input"})

    def json(self):
        return {"creator": "mutprove.py", "modules": {"mutprove_miter": {
            "attributes": {"top": "00000000000000000000000000000001"},
            "ports": self.ports, "cells": self.cells,
            "netnames": self.netnames}}}


def safe(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def boxed(cell):
    return not cell["type"].startswith("$")


def box_directions(cell, modules):
    if cell.get("port_directions"):
        return cell["port_directions"]
    ports = modules[cell["type"]]["ports"]
    return {port: ports[port]["direction"] for port in ports}


def join(gold, gate, gold_modules, gate_modules, reset, assumption, strict):
    miter = Miter()
    # gold bits keep their numbers, faulty bits are moved above them
    offset = max(max_bit(gold), max_bit(gate)) + 1
    miter.next_bit = 2 * offset
    gate_map = {}

    for name, port in gold["ports"].items():
        if port["direction"] == "input":
            miter.ports[name] = {"direction": "input", "bits": port["bits"]}
            other = gate["ports"].get(name)
            if other is None or len(other["bits"]) != len(port["bits"]):
                raise ProofError(f"input {name} differs between the sides")
            for gold_bit, gate_bit in zip(port["bits"], other["bits"]):
                if isinstance(gate_bit, int):
                    gate_map[gate_bit] = gold_bit

    # boxes: shared outputs, compared inputs
    gold_boxes = {name: cell for name, cell in gold["cells"].items() if boxed(cell)}
    gate_boxes = {name: cell for name, cell in gate["cells"].items() if boxed(cell)}
    if set(gold_boxes) != set(gate_boxes):
        raise ProofError("the two sides keep different boxes")
    box_inputs = []
    for name, cell in sorted(gold_boxes.items()):
        other = gate_boxes[name]
        directions = box_directions(cell, gold_modules)
        for port, bits in cell["connections"].items():
            other_bits = other["connections"][port]
            if directions[port] == "input":
                box_inputs.append((f"{name}.{port}", bits, other_bits))
                continue
            for gold_bit, gate_bit in zip(bits, other_bits):
                if isinstance(gate_bit, int):
                    gate_map[gate_bit] = gold_bit
            miter.ports[f"box.{name}.{port}"] = {"direction": "input", "bits": bits}

    def gate_bit(bit):
        if isinstance(bit, str):
            return bit
        return gate_map.get(bit, bit + offset)

    for name, cell in gold["cells"].items():
        if not boxed(cell):
            miter.cells[f"gold.{name}"] = cell
    for name, cell in gate["cells"].items():
        if not boxed(cell):
            copy = dict(cell)
            copy["connections"] = {port: [gate_bit(bit) for bit in bits]
                                   for port, bits in cell["connections"].items()}
            miter.cells[f"gate.{name}"] = copy
    for name, net in gold["netnames"].items():
        miter.netnames[f"gold.{name}"] = dict(net)
    for name, net in gate["netnames"].items():
        copy = dict(net)
        copy["bits"] = [gate_bit(bit) for bit in net["bits"]]
        miter.netnames[f"gate.{name}"] = copy

    # outputs and box inputs asserted equal in every cycle
    for name, port in gold["ports"].items():
        if port["direction"] != "output":
            continue
        other = [gate_bit(bit) for bit in gate["ports"][name]["bits"]]
        miter.checks.append(("output", name))
        equal = miter.compare(f"out_{safe(name)}", port["bits"], other)
        miter.check("assert", f"out_{safe(name)}", equal, ["1"])
    for name, bits, other_bits in box_inputs:
        other = [gate_bit(bit) for bit in other_bits]
        miter.checks.append(("box input", name))
        equal = miter.compare(f"box_{safe(name)}", bits, other)
        miter.check("assert", f"box_{safe(name)}", equal, ["1"])

    # reset in the first cycle, every paired register equal there
    init = miter.new_bits(1)
    miter.cell("initstate", "$initstate", {}, {"Y": init}, {"Y": "output"})
    if reset not in gold["ports"]:
        raise ProofError(f"no reset input {reset}")
    released = miter.new_bits(1)
    miter.cell("reset_low", "$not",
               {"A_SIGNED": 0, "A_WIDTH": 1, "Y_WIDTH": 1},
               {"A": gold["ports"][reset]["bits"], "Y": released},
               {"A": "input", "Y": "output"})
    miter.check("assume", "reset_first", released, init)

    gold_pairs, gate_pairs, unpaired = pair_registers(gold, gate, FLOP_TYPES)
    if gold_pairs:
        equal = miter.compare("state", gold_pairs, [gate_bit(bit) for bit in gate_pairs])
        miter.check("assume", "state_first", equal, init)
        if strict:
            miter.check("assert", "state", equal, ["1"])
    # the registers with reset are asserted equal as well, though not assumed
    reset_gold, reset_gate, _ = pair_registers(gold, gate, RESET_FLOP_TYPES)
    if strict and reset_gold:
        equal = miter.compare("reset_state", reset_gold, [gate_bit(bit) for bit in reset_gate])
        miter.check("assert", "reset_state", equal, ["1"])

    if assumption is not None:
        add_assumption(miter, assumption, gold)
    return miter, len(gold_pairs), unpaired


def unbox(module, modules):
    """The module without its boxes: each box output becomes an input of
    the module and each box input an output, named after the box."""
    ports = dict(module["ports"])
    cells = {}
    for name, cell in module["cells"].items():
        if not boxed(cell):
            cells[name] = cell
            continue
        directions = box_directions(cell, modules)
        for port, bits in cell["connections"].items():
            label = f"box.{name}.{port}"
            if directions[port] == "input":
                ports[label + ".in"] = {"direction": "output", "bits": bits}
            else:
                ports[label] = {"direction": "input", "bits": bits}
    return {"attributes": {}, "ports": ports, "cells": cells,
            "netnames": module["netnames"]}


EQUIV_SCRIPT = """read_json pair.json
equiv_make gold gate equiv
hierarchy -top equiv
equiv_struct
async2sync
equiv_simple
equiv_induct -seq 1
equiv_status -assert
"""


def prove_any_state(work, gold, gate, gold_modules, gate_modules, seconds):
    """Yosys equiv_make and equiv_induct on the two sides, with every net
    that both name matched. It passes only when every matched net, the
    outputs among them, is proved equal for any equal starting state."""
    pair = {"creator": "mutprove.py", "modules": {
        "gold": unbox(gold, gold_modules), "gate": unbox(gate, gate_modules)}}
    (work / "pair.json").write_text(json.dumps(pair))
    (work / "equiv.ys").write_text(EQUIV_SCRIPT)
    try:
        proc = subprocess.run([YOSYS, "-q", "-l", "equiv.log", "-s", "equiv.ys"], cwd=work,
                              capture_output=True, text=True, timeout=seconds,
                              env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    return "PASS" if proc.returncode == 0 else "FAIL"


def without_sources(value):
    """A netlist without its src attributes, which name the faulty copy."""
    if isinstance(value, dict):
        return {key: without_sources(item) for key, item in value.items() if key != "src"}
    if isinstance(value, list):
        return [without_sources(item) for item in value]
    return value


def max_bit(module):
    bits = [1]
    for net in module["netnames"].values():
        bits += [bit for bit in net["bits"] if isinstance(bit, int)]
    for cell in module["cells"].values():
        for part in cell["connections"].values():
            bits += [bit for bit in part if isinstance(bit, int)]
    return max(bits)


def pair_registers(gold, gate, types):
    """Flop output bits of the given types on the two sides that a common
    net name joins."""
    def flop_bits(module):
        bits = set()
        for cell in module["cells"].values():
            if cell["type"] in types:
                bits.update(bit for bit in cell["connections"]["Q"] if isinstance(bit, int))
        return bits

    gold_flops = flop_bits(gold)
    gate_flops = flop_bits(gate)
    gate_names = {name: net["bits"] for name, net in gate["netnames"].items()}
    found = {}
    for name, net in sorted(gold["netnames"].items(), key=lambda item: item[1].get("hide_name", 0)):
        other = gate_names.get(name)
        if other is None or len(other) != len(net["bits"]):
            continue
        for gold_bit, gate_bit in zip(net["bits"], other):
            if gold_bit in gold_flops and gold_bit not in found and gate_bit in gate_flops:
                found[gold_bit] = gate_bit
    unpaired = len(gold_flops) - len(found) + len(gate_flops) - len(set(found.values()))
    gold_bits = sorted(found)
    return gold_bits, [found[bit] for bit in gold_bits], unpaired


def add_assumption(miter, module, gold):
    """A module whose inputs are named like the checked module's inputs and
    whose single output must hold in every cycle."""
    offset = miter.next_bit
    names = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            if name not in gold["ports"]:
                raise ProofError(f"assumption input {name} is no input of the module")
            for bit, shared in zip(port["bits"], gold["ports"][name]["bits"]):
                if isinstance(bit, int):
                    names[bit] = shared
    outputs = [port for port in module["ports"].values() if port["direction"] == "output"]
    if len(outputs) != 1 or len(outputs[0]["bits"]) != 1:
        raise ProofError("the assumption module needs one output bit")

    def bit_of(bit):
        if isinstance(bit, str):
            return bit
        return names.get(bit, bit + offset)

    for name, cell in module["cells"].items():
        if boxed(cell):
            raise ProofError("the assumption module must be flat")
        copy = dict(cell)
        copy["connections"] = {port: [bit_of(bit) for bit in bits]
                               for port, bits in cell["connections"].items()}
        miter.cells[f"legal.{name}"] = copy
    for name, net in module["netnames"].items():
        copy = dict(net)
        copy["bits"] = [bit_of(bit) for bit in net["bits"]]
        miter.netnames[f"legal.{name}"] = copy
    miter.next_bit = offset + max_bit(module) + 1
    miter.check("assume", "legal", [bit_of(outputs[0]["bits"][0])], ["1"])


# ============================================================================
# Proof and counterexample
# ============================================================================

# Both sides are split into single-bit cells and every cell that both hold
# with the same inputs is merged, flops among them, so only the logic that
# the fault reaches stays doubled in the miter.
SBY_TEXT = """[options]
mode {mode}
depth {depth}
timeout {seconds}

[engines]
{engine}

[script]
read_json miter.json
prep -top mutprove_miter
simplemap
opt_merge
opt_clean

[files]
miter.json
"""


def prove(work, stage, engine, depth, seconds, mode="prove"):
    (work / f"{stage}.sby").write_text(SBY_TEXT.format(
        mode=mode, engine=engine, depth=depth, seconds=seconds))
    shutil.rmtree(work / stage, ignore_errors=True)
    proc = subprocess.run([SBY, "-f", f"{stage}.sby"], cwd=work, capture_output=True,
                          text=True, env=dict(os.environ, TMPDIR="/tmp"))
    (work / f"{stage}.log").write_text(proc.stdout + proc.stderr)
    status_file = work / stage / "status"
    return status_file.read_text().split()[0] if status_file.exists() else "ERROR"


def parse_vcd(path):
    """Values of every signal at the start of each step (times 0, 10, ...)."""
    ids = {}
    scope = []
    steps = []
    current = {}
    with open(path) as vcd:
        for line in vcd:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scope.append(words[2].lstrip("\\"))
            elif words[0] == "$upscope":
                scope.pop()
            elif words[0] == "$var":
                ids.setdefault(words[3], []).append(".".join(scope[1:] + [words[4]]))
            elif words[0].startswith("#"):
                if int(words[0][1:]) % 10 == 0 and int(words[0][1:]) > 0:
                    steps.append(dict(current))
            elif words[0][0] in "01xz" and len(words) == 1:
                for name in ids.get(words[0][1:], []):
                    current[name] = words[0][0]
            elif words[0][0] == "b":
                for name in ids.get(words[1], []):
                    current[name] = words[0][1:]
    steps.append(dict(current))
    return steps


def counterexample(work, checks, inputs):
    traces = sorted((work / "bmc").glob("engine_*/trace*.vcd")) + sorted((work / "outputs").glob("engine_*/trace*.vcd"))
    if not traces:
        return ["no trace written"]
    steps = parse_vcd(traces[0])
    lines = [f"trace {traces[0].relative_to(ROOT)}, {len(steps)} steps"]

    def number(bits):
        return "x" if bits is None or set(bits) - {"0", "1"} else f"{int(bits, 2):#x}"

    for index, step in enumerate(steps):
        shown = ", ".join(f"{name} {number(step.get(name))}" for name in inputs)
        lines.append(f"step {index}: {shown}")
        differ = [name for kind, name in checks
                  if step.get(f"gold.{name}") != step.get(f"gate.{name}")
                  and kind == "output"]
        for name in differ:
            lines.append(f"step {index}: output {name} gold "
                         f"{number(step.get(f'gold.{name}'))} faulty "
                         f"{number(step.get(f'gate.{name}'))}")
        if differ:
            break
    return lines


def run_row(row, setting):
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    (work / "gate").mkdir(parents=True)
    files = source_files(FILE_LIST)
    if row["file"] not in files:
        raise ProofError(f"{row['file']} is not in {FILE_LIST.relative_to(ROOT)}")
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        raise ProofError("line gone")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    faulty = work / "gate" / pathlib.Path(row["file"]).name
    faulty.write_text("".join(lines))
    gate_files = [str(faulty) if name == row["file"] else name for name in files]

    top = setting.get("top") or pathlib.Path(row["file"]).stem
    boxes = [box for box in setting.get("boxes", "-").split(",") if box and box != "-"]
    params = [param for param in setting.get("params", "-").split(",")
              if param and param != "-"]
    view = setting.get("view") or "synthesis"
    gold, gold_modules = build_netlist(work, "gold", files, top, boxes, params, view)
    gate, gate_modules = build_netlist(work, "gate", gate_files, top, boxes, params, view)

    assumption = None
    legal = setting.get("assume", "-")
    if legal and legal != "-":
        module_name = pathlib.Path(legal).stem
        legal_net, _ = build_netlist(work, "legal", files + [legal], module_name, [])
        assumption = legal_net

    # First every net that both sides name, registers among them, as one
    # inductive invariant (Yosys equiv_induct), which settles a fault that
    # changes no logic at once. If that fails, abc pdr searches from reset
    # for a difference at the outputs alone or for an invariant of its own.
    reset = setting.get("reset") or "rst_ni"
    seconds = int(setting.get("seconds") or DEFAULT_SECONDS)
    start = time.time()
    steps = (setting.get("steps") or "induct,pdr").split(",")
    status = "SKIPPED"
    method = "identical netlists"
    if "same" in steps:
        status = "PASS" if without_sources(gold_modules) == without_sources(gate_modules) else "UNKNOWN"
    if status != "PASS" and "induct" in steps:
        status = prove_any_state(work, gold, gate, gold_modules, gate_modules, seconds)
        method = "equiv_induct, any equal state"
    if status != "PASS" and "state" in steps:
        # every paired register asserted equal too, which leaves abc pdr
        # little to find beyond what the assumptions keep from the state
        miter, paired, unpaired = join(gold, gate, gold_modules, gate_modules, reset,
                                       assumption, strict=True)
        (work / "miter.json").write_text(json.dumps(miter.json()))
        # the first cycle alone, so that assumptions that cannot hold fail
        # here instead of letting abc pdr pass
        status = prove(work, "start", "smtbmc yices", 1, seconds, mode="bmc")
        left = max(30, seconds - int(time.time() - start))
        if status == "PASS":
            status = prove(work, "state", "abc pdr", 20, left)
        method = "abc pdr on the outputs and registers"
    if status != "PASS" and "kind" in steps:
        # the same miter by k-induction, which settles a fault that leaves
        # every register equal without the clause search of abc pdr
        miter, paired, unpaired = join(gold, gate, gold_modules, gate_modules, reset,
                                       assumption, strict=True)
        (work / "miter.json").write_text(json.dumps(miter.json()))
        status = prove(work, "start", "smtbmc yices", 1, seconds, mode="bmc")
        left = max(30, seconds - int(time.time() - start))
        depth = int(setting.get("depth") or 2)
        if status == "PASS":
            status = prove(work, "kind", "smtbmc yices", depth, left)
        method = f"k-induction of depth {depth} on the outputs and registers"
    if status != "PASS" and "pdr" in steps:
        miter, paired, unpaired = join(gold, gate, gold_modules, gate_modules, reset,
                                       assumption, strict=False)
        (work / "miter.json").write_text(json.dumps(miter.json()))
        left = max(30, seconds - int(time.time() - start))
        depth = int(setting.get("depth") or 30)
        status = prove(work, "bmc", "smtbmc yices", depth, left, mode="bmc")
        method = f"bounded check of {depth} cycles"
        if status == "PASS":
            left = max(30, seconds - int(time.time() - start))
            status = prove(work, "outputs", "abc pdr", depth, left)
            method = "abc pdr on the outputs"
    else:
        miter, paired, unpaired = join(gold, gate, gold_modules, gate_modules, reset,
                                       assumption, strict=False)
    detail = (f"{top}, {len(boxes)} boxes, {paired} register bits paired, "
              f"{unpaired} unpaired, {len(miter.checks)} checks, {method}")
    inputs = [name for name in miter.ports if name != "clk_i"]
    return status, detail, (miter.checks, inputs), work


def cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ids", nargs="*", default=[])
    args = parser.parse_args()
    rows = read_rows()
    settings = read_settings()
    if args.ids:
        selected = [row for row in rows if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in selected}
        for name in sorted(missing):
            print(f"FAIL {name}: no such row")
    else:
        missing = set()
        selected = [row for row in rows if row["ci"] == "proved"]
    if not selected:
        print("no rows to prove")
        print(f"0 passed, {max(1, len(missing))} failed")
        return 1

    passed = 0
    for row in selected:
        start_wall = time.time()
        start_cpu = cpu_seconds()
        try:
            status, detail, checks, work = run_row(row, settings.get(row["id"], {}))
        except ProofError as error:
            status, detail, checks, work = "ERROR", str(error), ([], []), None
        figures = f"{time.time() - start_wall:.0f} s wall, {cpu_seconds() - start_cpu:.0f} s CPU"
        if status == "PASS":
            passed += 1
            print(f"{row['id']} {row['file']}:{row['line']} equivalent ({detail}; {figures})")
            continue
        reason = {"FAIL": "differs", "UNKNOWN": "undecided", "TIMEOUT": "timed out"}.get(
            status, "not proved")
        print(f"{row['id']} {row['file']}:{row['line']} {reason} ({detail}; {figures})")
        if status == "FAIL" and work is not None:
            for line in counterexample(work, *checks):
                print(f"    {line}")
        elif work is not None and (work / "outputs.log").exists():
            for line in (work / "outputs.log").read_text().splitlines()[-3:]:
                print(f"    {line}")
        print(f"FAIL {row['id']}: {reason}")
    failed = len(selected) - passed + len(missing)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
