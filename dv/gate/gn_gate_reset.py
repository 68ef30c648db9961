#!/usr/bin/env python3
# ============================================================================
# gn_gate_reset.py : reset from X of a netlist in Icarus
# ============================================================================
"""Check that a synthesized or routed netlist leaves reset with every control
output known.

The ports of the unit are taken from its RTL through slang, so that a struct
port is split into its fields with their bit offsets. Every output leaf (a
port, or a field of a struct port) is classed by the last word of its name,
after the direction suffix is dropped, as control or data (see
CONTROL_WORDS and DATA_WORDS). A name in neither list fails the check.

The generated testbench starts every flop at X, holds rst_ni low with the
clock running and every other input at zero, releases it, and then runs idle
cycles. Each control bit must be 0 or 1 in every cycle from the release on.
The valid and ready outputs of a block port (a port of one of the types in
BLOCK_PORT_TYPES) must also be low in every cycle of the reset.
"""

import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

# ----------------------------------------------------------------------------
# Classification rule
# ----------------------------------------------------------------------------

# Handshakes, strobes and status flags
CONTROL_WORDS = frozenset("""
    abort active available bad busy cancel cancelled change clear credit
    critical done double drained empty end ended err error errors failed
    fin first flush free full halt hold idle irq known last next ok open
    overflow pending poison poisons pop pready pslverr push quiet reached
    read ready release request reset resp retire room rst seen single
    space start started status stop take throttle unsupported valid warn
    write
""".split())

# Payload, addresses, counts, configuration values and descriptor flags
DATA_WORDS = frozenset("""
    a acc act addr all amount aux b banks base beat bf16 bits block blocks
    burst bytes c cache check chunks cls code col coll cols commit
    corrected count data dataflow dest dexp dim dir drain dst dtype duty e
    en enable epoch eps exponent fmt fp8 fraction gain gap gather group
    groups halves head high hits id idx index infinite inflight k kind
    ktiled ktiles lane lanes layout len lock log2 low m mask member
    members mode n nan nbytes negative ns num ofmt op opcode oscale out
    outstanding p panels partial policy port ports pos prdata product prot
    ptr pu pus qos rank ranked rdata recip res resid residual result ring
    role root rot row rows rsvd s scale sem seq set shape sign size slot
    span split stat state step steps strb stream stride sum tag tail tile
    tiles timer topo unused value vector w watchdog wdata weight width
    window word words wscale x x2 xscale y zero
""".split())

# Output types of the block's own ports. While rst_ni is low their valid and
# ready outputs must be low (interface specification, section 4.2).
BLOCK_PORT_TYPES = frozenset(
    "gn_apb_rsp_t gn_host_rsp_t gn_msi_req_t gn_hbm_rd_req_t gn_hbm_wr_req_t".split())
QUIET_WORDS = frozenset("valid ready pready".split())

CLOCK = "clk_i"
RESET = "rst_ni"
HALF_PERIOD_NS = 1.3


def leaf_word(name):
    """Last word of a port or field name without its direction suffix."""
    base = re.sub(r"_n?[io]$", "", name)
    return base.split("_")[-1]


def classify(name):
    word = leaf_word(name)
    if word in CONTROL_WORDS:
        return "control"
    if word in DATA_WORDS:
        return "data"
    return None


# ----------------------------------------------------------------------------
# Port layout from the slang AST
# ----------------------------------------------------------------------------


class Layout:
    """Ports of one module, each output split into leaves."""

    def __init__(self, ast, top):
        self.index = {}
        self._index(ast)
        self.top = None
        for unit in ast["design"]["members"]:
            if unit.get("kind") == "Instance" and unit.get("name") == top:
                self.top = unit["body"]
        if self.top is None:
            raise ValueError(f"{top} is not a top instance of the slang run")
        self.ports = []
        for member in self.top["members"]:
            if member["kind"] == "Port":
                self._port(member)

    def _index(self, node):
        stack = [node]
        while stack:
            item = stack.pop()
            if isinstance(item, dict):
                if "addr" in item:
                    self.index.setdefault(item["addr"], item)
                stack.extend(item.values())
            elif isinstance(item, list):
                stack.extend(item)

    def resolve(self, kind, names=None):
        """Follow references and aliases to a type node, collecting alias names."""
        names = [] if names is None else names
        while True:
            if isinstance(kind, str):
                addr, name = kind.split(" ", 1)
                node = self.index.get(int(addr))
                if node is None:
                    node = self._type_parameter(name)
                kind = node
                continue
            if kind["kind"] == "TypeAlias":
                names.append(kind["name"])
                kind = kind["target"]
                continue
            if kind["kind"] == "TypeParameter":
                kind = kind["type"]
                continue
            return kind, names

    def _type_parameter(self, name):
        scope, _, param = name.rpartition(".")
        if scope != self.top["name"]:
            raise ValueError(f"type {name} is not declared in {self.top['name']}")
        for member in self.top["members"]:
            if member.get("name") == param and member["kind"] in ("TypeParameter", "TypeAlias"):
                return member
        raise ValueError(f"type {name} not found")

    def width(self, kind):
        kind, _ = self.resolve(kind)
        if kind["kind"] == "ScalarType":
            return 1
        if kind["kind"] == "PredefinedIntegerType":
            return {"byte": 8, "shortint": 16, "int": 32, "integer": 32, "longint": 64}[kind["name"]]
        if kind["kind"] == "EnumType":
            return self.width(kind["baseType"])
        if kind["kind"] == "PackedArrayType":
            return self.count(kind["range"]) * self.width(kind["elementType"])
        if kind["kind"] == "PackedStructType":
            return sum(self.width(field["type"]) for field in kind["members"])
        raise ValueError(f"cannot lay out a port of type {kind['kind']}")

    @staticmethod
    def bounds(text):
        left, right = (int(value) for value in text.strip("[]").split(":"))
        return left, right

    def count(self, text):
        left, right = self.bounds(text)
        return abs(left - right) + 1

    def _port(self, member):
        direction = {"In": "input", "Out": "output"}.get(member["direction"])
        if direction is None:
            raise ValueError(f"port {member['name']} has direction {member['direction']}")
        port = {"name": member["name"], "dir": direction, "width": self.width(member["type"]),
                "leaves": []}
        if direction == "output":
            _, names = self.resolve(member["type"])
            self._leaves(port, member["name"], member["name"], member["type"], 0,
                         bool(BLOCK_PORT_TYPES.intersection(names)))
        self.ports.append(port)

    def _leaves(self, port, path, name, kind, lsb, block):
        node, names = self.resolve(kind)
        block = block or bool(BLOCK_PORT_TYPES.intersection(names))
        if node["kind"] == "PackedStructType":
            for field in node["members"]:
                self._leaves(port, f"{path}.{field['name']}", field["name"], field["type"],
                             lsb + field["bitOffset"], block)
            return
        if node["kind"] == "PackedArrayType":
            element, _ = self.resolve(node["elementType"])
            if element["kind"] in ("PackedStructType", "PackedArrayType") and (
                    element["kind"] == "PackedStructType" or self._holds_struct(element)):
                size = self.width(node["elementType"])
                left, right = self.bounds(node["range"])
                low, high = min(left, right), max(left, right)
                for item in range(low, high + 1):
                    offset = (item - low) if left >= right else (high - item)
                    self._leaves(port, f"{path}[{item}]", name, node["elementType"],
                                 lsb + offset * size, block)
                return
        width = self.width(kind)
        port["leaves"].append({"path": path, "name": name, "lsb": lsb, "width": width,
                               "class": classify(name), "block": block})

    def _holds_struct(self, node):
        while node["kind"] == "PackedArrayType":
            node, _ = self.resolve(node["elementType"])
        return node["kind"] == "PackedStructType"


def rtl_layout(slang, files, top, work):
    ast_file = os.path.join(work, "ast.json")
    command = [slang, "--top", top, "-q", "--ast-json", ast_file,
               "--ast-json-detailed-types"] + files
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise ValueError("slang failed:\n" + result.stdout + result.stderr)
    with open(ast_file) as handle:
        ast = json.load(handle)
    os.remove(ast_file)
    return Layout(ast, top)


# ----------------------------------------------------------------------------
# Netlist ports
# ----------------------------------------------------------------------------


def netlist_ports(path, top):
    """Direction and width of each port of module top in a Verilog netlist."""
    text = open(path).read()
    start = re.search(r"^\s*module\s+\\?" + re.escape(top) + r"\s*\(", text, re.M)
    if start is None:
        raise ValueError(f"module {top} not found in {path}")
    end = text.find("endmodule", start.end())
    body = text[start.end():end]
    header = body[:body.find(";")]
    order = [name.strip() for name in header.rstrip(") \n").split(",") if name.strip()]
    ports = {}
    for match in re.finditer(r"^\s*(input|output|inout)\s+(?:wire\s+|reg\s+)?(\[(\d+):(\d+)\]\s*)?([^;\s]+)\s*;",
                             body, re.M):
        direction, _, msb, lsb, name = match.groups()
        width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
        if msb is not None and int(lsb) != 0:
            raise ValueError(f"netlist port {name} is [{msb}:{lsb}], not based at 0")
        ports[name] = (direction, width)
    missing = [name for name in order if name not in ports]
    if missing:
        raise ValueError(f"no declaration for netlist ports {', '.join(missing)}")
    return ports


# ----------------------------------------------------------------------------
# Testbench
# ----------------------------------------------------------------------------


def testbench(top, ports, reset_cycles, idle_cycles):
    lines = ["`timescale 1ns / 1ps", "", "module gn_gate_reset_tb;", ""]
    lines.append(f"  reg {CLOCK} = 1'b0;")
    lines.append(f"  reg {RESET};")
    for port in ports:
        if port["name"] in (CLOCK, RESET):
            continue
        vector = f"[{port['width'] - 1}:0] "
        if port["dir"] == "input":
            lines.append(f"  reg {vector}{port['name']} = {port['width']}'d0;")
        else:
            lines.append(f"  wire {vector}{port['name']};")
    lines.append("")
    connections = ",\n".join(f"      .{p['name']}({p['name']})" for p in ports)
    lines += [f"  {top} u_dut (", connections, "  );", ""]
    lines.append(f"  always #{HALF_PERIOD_NS} {CLOCK} = ~{CLOCK};")
    lines.append("")

    checked = [(port, leaf) for port in ports for leaf in port["leaves"] if leaf["class"] == "control"]
    quiet = [(port, leaf) for port, leaf in checked
             if leaf["block"] and leaf_word(leaf["name"]) in QUIET_WORDS]
    lines.append(f"  reg [{max(len(checked), 1) - 1}:0] reported = 0;")
    lines.append(f"  reg [{max(len(quiet), 1) - 1}:0] reported_quiet = 0;")
    lines.append("  integer cycle;")
    lines.append("")

    # one report per leaf, at its first unknown cycle
    lines.append("  task check_known;")
    lines.append("    begin")
    for number, (port, leaf) in enumerate(checked):
        bits = f"{port['name']}[{leaf['lsb'] + leaf['width'] - 1}:{leaf['lsb']}]"
        lines.append(f"      if (!reported[{number}] && ^{bits} === 1'bx) begin")
        lines.append(f"        reported[{number}] = 1'b1;")
        lines.append(f"        $display(\"unknown %0d {leaf['path']} %b\", cycle, {bits});")
        lines.append("      end")
    lines += ["    end", "  endtask", ""]

    lines.append("  task check_quiet;")
    lines.append("    begin")
    for number, (port, leaf) in enumerate(quiet):
        bits = f"{port['name']}[{leaf['lsb'] + leaf['width'] - 1}:{leaf['lsb']}]"
        lines.append(f"      if (!reported_quiet[{number}] && {bits} !== {leaf['width']}'d0) begin")
        lines.append(f"        reported_quiet[{number}] = 1'b1;")
        lines.append(f"        $display(\"in_reset %0d {leaf['path']} %b\", cycle, {bits});")
        lines.append("      end")
    lines += ["    end", "  endtask", ""]

    # rst_ni goes from X to 0 at time 0, so every asynchronous clear sees an edge
    lines += [
        "  initial begin",
        f"    {RESET} = 1'b0;",
        f"    for (cycle = 0; cycle < {reset_cycles}; cycle = cycle + 1) begin",
        f"      @(negedge {CLOCK});",
        "      check_quiet;",
        "    end",
        f"    {RESET} = 1'b1;",
        "    #0.1;",
        "    check_known;",
        f"    for (cycle = {reset_cycles}; cycle < {reset_cycles + idle_cycles}; cycle = cycle + 1) begin",
        f"      @(negedge {CLOCK});",
        "      check_known;",
        "    end",
        "    $display(\"gate_reset_done %0d\", cycle);",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n", checked, quiet


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------


def read_file_list(path, seen):
    files = []
    base = os.path.dirname(os.path.abspath(path))
    for line in open(path):
        line = line.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f"):
            files += read_file_list(line[2:].strip(), seen)
        elif line not in seen:
            seen.add(line)
            files.append(line)
    return files


def fail(message):
    print(f"gate-reset: FAIL: {message}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--rtl", nargs="*", default=[], help="file lists (-f) and sources of the RTL")
    parser.add_argument("--models", nargs="*", default=[], help="cell and macro models")
    parser.add_argument("--work", required=True)
    parser.add_argument("--reset-cycles", type=int, default=8)
    parser.add_argument("--idle-cycles", type=int, default=200)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--slang", default="slang")
    parser.add_argument("--iverilog", default="iverilog")
    parser.add_argument("--vvp", default="vvp")
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    print(f"gate-reset: {args.top} from {args.netlist}")
    if not os.path.isfile(args.netlist):
        fail(f"no netlist {args.netlist}")
    for model in args.models:
        if not os.path.isfile(model):
            fail(f"no model {model}")

    seen = set()
    files = []
    for item in args.rtl:
        files += read_file_list(item, seen) if item.endswith(".f") else [item]
    try:
        layout = rtl_layout(args.slang, files, args.top, args.work)
        netlist = netlist_ports(args.netlist, args.top)
    except (ValueError, KeyError, OSError) as error:
        fail(str(error))

    # ports must agree between the RTL and the netlist
    problems = []
    names = set()
    for port in layout.ports:
        names.add(port["name"])
        found = netlist.get(port["name"])
        if found is None:
            problems.append(f"port {port['name']} missing from the netlist")
        elif found != (port["dir"], port["width"]):
            problems.append(f"port {port['name']} is {found[0]} [{found[1]}] in the netlist, "
                            f"{port['dir']} [{port['width']}] in the RTL")
    for name in sorted(set(netlist) - names):
        problems.append(f"netlist port {name} is not in the RTL")
    if CLOCK not in names or RESET not in names:
        problems.append(f"{args.top} lacks {CLOCK} or {RESET}")
    for port in layout.ports:
        if port["dir"] == "input" and port["name"] not in (CLOCK, RESET) and (
                port["name"].endswith("_ni") or "clk" in port["name"]):
            problems.append(f"input {port['name']} is a clock or an active-low input, which idle "
                            "zero does not fit")
        for leaf in port["leaves"]:
            if leaf["class"] is None:
                problems.append(f"output {leaf['path']} has no class (word '{leaf_word(leaf['name'])}')")
    if problems:
        for problem in problems:
            print(f"gate-reset: {problem}")
        fail(f"{len(problems)} port problems")

    # outputs by class
    leaves = [leaf for port in layout.ports for leaf in port["leaves"]]
    control = [leaf for leaf in leaves if leaf["class"] == "control"]
    data = [leaf for leaf in leaves if leaf["class"] == "data"]
    print(f"gate-reset: {len(control)} control leaves ({sum(l['width'] for l in control)} bits) checked, "
          f"{len(data)} data leaves ({sum(l['width'] for l in data)} bits) left out")
    for leaf in control:
        quiet = " (low in reset)" if leaf["block"] and leaf_word(leaf["name"]) in QUIET_WORDS else ""
        print(f"gate-reset:   control {leaf['path']} [{leaf['width']}]{quiet}")
    data_names = {}
    for leaf in data:
        key = re.sub(r"\[\d+\]", "[]", leaf["path"])
        data_names.setdefault(key, 0)
        data_names[key] += leaf["width"]
    for key in sorted(data_names):
        print(f"gate-reset:   data    {key} [{data_names[key]}]")

    text, checked, quiet = testbench(args.top, layout.ports, args.reset_cycles, args.idle_cycles)
    tb_file = os.path.join(args.work, "gn_gate_reset_tb.v")
    with open(tb_file, "w") as handle:
        handle.write(text)

    # compile
    sim = os.path.join(args.work, "sim.vvp")
    command = [args.iverilog, "-g2012", "-o", sim, "-s", "gn_gate_reset_tb", tb_file, args.netlist] + args.models
    result = subprocess.run(command, capture_output=True, text=True)
    messages = [line for line in (result.stdout + result.stderr).splitlines()
                if "sorry: ifnone with an edge-sensitive path is not supported" not in line]
    with open(os.path.join(args.work, "iverilog.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    if result.returncode != 0 or any("error" in line.lower() for line in messages):
        for line in messages[:20]:
            print(f"gate-reset: iverilog: {line}")
        fail(f"iverilog exit {result.returncode}")

    # run
    try:
        result = subprocess.run([args.vvp, "-n", sim], capture_output=True, text=True, timeout=args.timeout)
    except subprocess.TimeoutExpired:
        fail(f"simulation did not end within {args.timeout} s")
    with open(os.path.join(args.work, "vvp.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    unknown = []
    loud = []
    done = False
    for line in result.stdout.splitlines():
        fields = line.split()
        if fields and fields[0] == "unknown" and len(fields) == 4:
            unknown.append(fields[1:])
        elif fields and fields[0] == "in_reset" and len(fields) == 4:
            loud.append(fields[1:])
        elif fields and fields[0] == "gate_reset_done" and len(fields) == 2:
            done = int(fields[1]) == args.reset_cycles + args.idle_cycles
        elif line.startswith("warning: ce_in=") or line.startswith("VCD info") or not line.strip():
            continue
        elif re.match(r"^\S+:\d+: \$finish called at", line):
            continue
        else:
            fail(f"unparsed simulator line: {line}")
    if result.returncode != 0 or not done:
        fail(f"simulation exit {result.returncode} without its last cycle")

    for cycle, path, value in loud:
        print(f"gate-reset: FAIL: {path} = {value} in reset cycle {cycle}")
    for cycle, path, value in unknown:
        print(f"gate-reset: FAIL: {path} = {value} in cycle {int(cycle) - args.reset_cycles} after release")
    if loud or unknown:
        fail(f"{len(unknown)} control leaves unknown after reset, {len(loud)} block outputs active in reset")
    print(f"gate-reset: PASS {args.top}: {len(checked)} control leaves known for {args.idle_cycles} cycles "
          f"after a {args.reset_cycles}-cycle reset, {len(quiet)} block outputs low in reset")


if __name__ == "__main__":
    main()
