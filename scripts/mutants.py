#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL faults
# ============================================================================
"""The mutants are deliberate test bugs. Each row of dv/mutants/mutants.tsv
names one line of one RTL file, the text it holds, the faulty text that
replaces it and the unit test that must catch it. 'draw' picks new lines with
shuf from a fixed seed and adds rows; it never changes existing rows.

'run' places every row in one copy of the committed tree (mutant_schema.py),
each behind a selection read from GN_MUTANT (the test-top rows in a second
copy of their own), builds each testbench there once and runs each case
that a row names once without a selection. Each row then runs its case with
its selection, and a kill counts when the same case passed without one.
Otherwise the row runs its whole target, and that is printed, except for a
survivor listed in dv/known_failures.txt, which runs its whole target only in
make regress (SUITE=regress). A row that
cannot be placed is applied to a copy of its own, as --copy does for every
row. A kill is a failing case that is not a known failure, the cycle
watchdog or an assertion that stops the simulation; a build error or a
wall-clock time-out is not a kill. Rows start longest first, each once a job
slot of the shared jobserver is free, and stop at their first kill."""

import argparse
import hashlib
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

from run_tests import FAIL_RE, JobSlots, load_known

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = pathlib.Path(os.environ.get("MUTANT_WORK", ROOT / "build" / "mutants"))
WALL_SECONDS = int(os.environ.get("MUTANT_SECONDS", "2400"))
FAILED_RE = re.compile(r"^\d+ passed, [1-9]\d* failed")
# Expiry messages of the testbenches' cycle watchdogs, printed as they fire
WATCHDOG_RE = re.compile(r"^\[[\w./-]+\] watchdog\b|cycle watchdog expired")
# A concurrent assertion that fails, and the stop it causes
ASSERTION_RE = re.compile(r"Assertion failed in ([\w.$]+)")
FAIL_LINE_RE = re.compile(r"^FAIL\b", re.M)
STOPPED_RE = re.compile(r"^%Error: .*Verilog \$(stop|fatal)", re.M)
HEADER = ["id", "unit", "class", "file", "line", "old", "new", "test", "ci"]
SCHEMA = WORK / "schema"
# The gn_top rows get a schema copy of their own with only their faults,
# so that its build reuses the objects of the product's build through
# ccache for every unchanged block
TOP_SCHEMA = WORK / "schema-top"
TOP_TARGETS = ("test-top",)
SELECT_ENV = "GN_MUTANT"

# ci values of rows that are not run here: waived, and proved equivalent
# by a tool (their proof target runs them)
SKIPPED = ("waived", "proved")

# Targets whose cases run one at a time: the make variable of the run
# arguments and the argument that picks one case
CASE_TARGETS = {
    "test-pu": ("PU_RUN_ARGS", "+test={}"),
    "test-top": ("TB_RUN_ARGS", "--test {}"),
    "test-top-full": ("TB_RUN_ARGS", "--test {}"),
}

# Testbench binaries of each target, by the part name that a row's case
# gives ('test-ctl pu4:irq_timer'): the binary, the make variable of its run
# arguments (or the arguments) and the argument that picks one case. A part
# without one runs whole.
MEM_PARTS = {"secded": "Vgn_mem_secded_tb", "fifo": "Vgn_mem_fifo_tb", "wfifo": "Vgn_wfifo",
             "abuf": "Vgn_abuf", "accbuf": "Vgn_accbuf"}
PARTS = {
    "test-ctl": {f"pu{pus}": (f"build/ctl/pu{pus}/Vgn_ctl_tb", "CTL_RUN", "+test={}")
                 for pus in (4, 2, 16)},
    "test-dma": {"tb": ("build/dma/Vgn_dma_tb", "DMA_RUN_ARGS", "{}"),
                 "track": ("build/dma/track/Vgn_dma_track_fv", "DMA_RUN_ARGS", None)},
    "test-mem": {part: (f"build/mem/{part}/{binary}", "MEM_RUN_ARGS", None)
                 for part, binary in MEM_PARTS.items()},
    "test-vec": {"vec": ("build/vec/Vgn_vec", "VEC_RUN_ARGS", None)},
    "test-vec-sfu": {"sfu": ("build/vec_sfu/Vgn_vec_sfu_tb", "SFU_RUN_ARGS", None)},
    "test-vec-topk": {"topk": ("build/vec_topk/Vgn_vec_topk", "TOPK_RUN_ARGS", "+test={}")},
    "test-vec-dot2": {"dot2": ("build/vec_dot2/Vgn_vec_dot2", "DOT2_RUN_ARGS", None)},
    "test-link": {"link": ("build/link/Vgn_link_tb", "LINK_RUN_ARGS", None)},
    "test-therm": {"therm": ("build/therm/Vgn_thermal_tb", "THERM_RUN_ARGS", None)},
    "test-array": {"d8": ("build/array/d8/Vgn_array_harness",
                          "+verilator+rand+reset+2 +verilator+seed+7", "+test={}")},
    "test-pu": {"pu": ("build/pu/Vgn_pu_tb", "PU_RUN_ARGS", "+test={}")},
    "test-top": {"dual": ("build/top/dual/tb/gn_tb", "TB_RUN_ARGS", "--test {}")},
}

# Targets whose whole run without a selection costs more than confirming
# each kill by its case, so a kill without a named case stays unconfirmed
NO_BASELINE = ("test-top", "test-top-full")

# Order of the targets when no earlier run has timed them, longest first
TARGET_ORDER = ["test-top-full", "test-top", "test-pu", "test-ctl", "test-dma", "test-array",
                "test-mem", "test-vec-sfu", "test-vec-topk", "test-vec", "test-vec-dot2", "test-link",
                "test-therm"]

# Run folders of the unit tests, each given per row, so that rows of one
# target run side by side in the schema copy
LOG_VARIABLES = ["ARRAY_LOGS", "DMA_LOGS", "MEM_LOGS", "PU_LOGS", "THERM_LOGS", "TOP_LOGS",
                 "TOP_FULL_LOGS"]

# Unit of each RTL file, by module name prefix, and its own test
UNITS = [
    ("gn_perf", "ctl"), ("gn_pe", "array"), ("gn_array", "array"),
    ("gn_sram", "mem"), ("gn_secded", "mem"), ("gn_fifo", "mem"),
    ("gn_wfifo", "mem"), ("gn_bankbuf", "mem"), ("gn_abuf", "mem"),
    ("gn_accbuf", "mem"), ("gn_rst", "mem"),
    ("gn_dma", "dma"), ("gn_vec", "vec"), ("gn_seq", "pu"), ("gn_pu", "pu"),
    ("gn_ring", "ctl"), ("gn_cmd", "ctl"), ("gn_dist", "ctl"),
    ("gn_regs", "ctl"), ("gn_errlog", "ctl"), ("gn_irq", "ctl"),
    ("gn_ctl", "ctl"), ("gn_top", "ctl"), ("gn_link", "link"), ("gn_thermal", "therm"),
]

# Test each unit's rows run; the array rows use the quick 8x8 build
UNIT_TEST = {
    "array": "test-array ARRAY_DIMS=8", "mem": "test-mem", "dma": "test-dma",
    "vec": "test-vec", "pu": "test-pu", "ctl": "test-ctl", "link": "test-link", "therm": "test-therm",
}

# Fixed list of fault operators, tried in order on a drawn line
OPERATORS = [
    (r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"),
    (r">=", ">"), (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="), (r"\+ 1\b(?!')", "+ 2"), (r"- 1\b(?!')", "- 2"),
    (r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"), (r"~", ""), (r"!(?!=)", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|cnt|ptr|seq|busy|done|grant|req|enable|"
    r"_en\b|err|full|empty|last|first|pend|hold|cancel|abort|clear|idle")


def unit_of(path):
    name = path.stem
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    return None


def committed_text(path):
    """The file as committed, so that a draw never sees work in progress."""
    rel = str(path.relative_to(ROOT))
    return subprocess.run(["git", "show", f"HEAD:{rel}"], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout


def candidate_lines(path):
    """Logic lines outside comments and the assertion section."""
    lines = committed_text(path).splitlines()
    in_checks = False
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_checks = True
        if in_checks:
            if stripped.startswith("`endif"):
                in_checks = False
            continue
        if not stripped or stripped.startswith("//"):
            continue
        if re.match(r"(input|output|logic|localparam|parameter|typedef|"
                    r"import|module|endmodule|function|end|begin)\b",
                    stripped):
            continue
        if "assert" in stripped or "$" in stripped:
            continue
        yield number, text


def mutate(text):
    code = text.split("//", 1)[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            start, end = match.span()
            return code[:start] + replacement + code[end:] + text[len(code):]
    return None


NOTE = ("# Deliberate test bugs: each row is a one-line fault applied to a copy\n"
        "# of the repository by scripts/mutants.py, never to the product.\n")


def read_table():
    if not TABLE.exists():
        return []
    lines = [line for line in TABLE.read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    return [dict(zip(HEADER, line.split("\t"))) for line in lines[1:]]


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with open(TABLE, "w") as out:
        out.write(NOTE)
        out.write("\t".join(HEADER) + "\n")
        for row in rows:
            out.write("\t".join(str(row[key]) for key in HEADER) + "\n")


def draw(count, units, seed):
    """Draw count rows spread evenly over the units, half of them on
    control lines, each unit's lines shuffled by shuf from a fixed seed."""
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = {}
    tracked = subprocess.run(["git", "ls-files", "rtl"], cwd=ROOT,
                             capture_output=True, text=True,
                             check=True).stdout.split()
    for path in sorted(ROOT / rel for rel in tracked
                       if pathlib.Path(rel).name.startswith("gn_")
                       and rel.endswith(".sv")):
        unit = unit_of(path)
        if unit is None or (units and unit not in units):
            continue
        rel = str(path.relative_to(ROOT))
        for number, text in candidate_lines(path):
            if mutate(text) is None or (rel, str(number)) in taken:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            pool.setdefault((unit, kind), []).append(f"{rel}\t{number}")
    names = sorted({unit for unit, _ in pool})
    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for index in range(count):
        unit = names[index % len(names)]
        turn = index // len(names) + index % len(names)
        kind = "control" if turn % 2 == 0 else "data"
        if not pool.get((unit, kind)):
            kind = "data" if kind == "control" else "control"
        entries = pool[(unit, kind)]
        picked = subprocess.run(
            ["shuf", "-n", "1", f"--random-source={seed_file(seed + index)}"],
            input="\n".join(entries), capture_output=True, text=True,
            check=True).stdout.strip()
        entries.remove(picked)
        rel, number = picked.split("\t")
        text = committed_text(ROOT / rel).splitlines()[int(number) - 1]
        rows.append({
            "id": f"M{next_id:02d}", "unit": unit, "class": kind,
            "file": rel, "line": number, "old": text.strip(),
            "new": mutate(text).strip(), "test": UNIT_TEST[unit],
            "ci": "yes"})
        next_id += 1
    write_table(rows)
    print(f"table has {len(rows)} rows")


def seed_file(seed):
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"seed{seed}.bin"
    data = bytearray()
    state = seed
    while len(data) < 1 << 16:
        state = (state * 6364136223846793005 + 1442695040888963407) % (1 << 64)
        data += state.to_bytes(8, "little")
    path.write_bytes(bytes(data))
    return path


def stop(proc, sig):
    try:
        os.killpg(proc.pid, sig)
    except ProcessLookupError:
        pass


def reports_failure(line, known_cases):
    """A failing case that the design as committed does not fail too, or a
    cycle watchdog that fired."""
    match = FAIL_RE.match(line)
    if match:
        return match.group(1) not in known_cases
    if known_cases:
        return False
    return FAILED_RE.match(line) is not None or WATCHDOG_RE.search(line) is not None


# ----------------------------------------------------------------------------
# One test run
# ----------------------------------------------------------------------------

def test_command(row, logs=None):
    """make with the row's target, line-buffered so that a failing case is
    seen as it is printed. logs gives the run folders of its own."""
    command = ["make", "--no-print-directory"] + row["test"].split()
    if logs:
        command += [f"{name}={logs}/{name.lower()}" for name in LOG_VARIABLES]
    if shutil.which("stdbuf"):
        command = ["stdbuf", "-oL", "-eL"] + command
    return command


# CPU seconds of the commands run, by the account of the thread that ran them
CPU = {}
ACCOUNT = threading.local()
CPU_LOCK = threading.Lock()


def charge(seconds, account=None):
    with CPU_LOCK:
        name = account or getattr(ACCOUNT, "name", "other")
        CPU[name] = CPU.get(name, 0.0) + seconds
    ACCOUNT.spent = getattr(ACCOUNT, "spent", 0.0) + seconds


def account(name):
    ACCOUNT.name = name
    ACCOUNT.spent = 0.0


def watch(command, cwd, env, known_cases, stop_at_failure=True, wait_for_case=False,
          charge_to=None):
    """Run command, stop at the first failure it reports. Returns a dict
    with the output, exit status, whether it was stopped, whether the wall
    clock ran out and the failing case's name if one was printed."""
    output = []
    failure = None
    case = None
    timed_out = threading.Event()
    proc = subprocess.Popen(command, cwd=cwd, env=env, text=True,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            start_new_session=True)

    def time_out():
        timed_out.set()
        stop(proc, signal.SIGKILL)

    timer = threading.Timer(WALL_SECONDS, time_out)
    timer.start()
    for line in proc.stdout:
        output.append(line)
        text = line.strip()
        if not reports_failure(text, known_cases):
            continue
        failure = failure or text
        match = FAIL_RE.match(text)
        if match:
            case = match.group(1)
        # a watchdog line names no case, so a case target runs on to the
        # FAIL line that follows it
        if stop_at_failure and (case or not wait_for_case):
            stop(proc, signal.SIGTERM)
            break
    proc.stdout.close()
    # the user and system time of the command and of every process it waited for
    _, status, usage = os.wait4(proc.pid, 0)
    proc.returncode = os.waitstatus_to_exitcode(status)
    timer.cancel()
    charge(usage.ru_utime + usage.ru_stime, charge_to)
    return {"output": "".join(output), "status": proc.returncode,
            "stopped": failure is not None and stop_at_failure,
            "failure": failure, "case": case,
            "timed_out": timed_out.is_set() and failure is None}


def verdict(result):
    """Outcome of a row's run, by the rules of the per-row copy."""
    if result["timed_out"]:
        return "survived (time-out)"
    if result["failure"] is not None:
        return "killed"
    # an assertion that stops the simulator aborts the testbench
    if result["status"] < 0 and not STOPPED_RE.search(result["output"]):
        return f"not run to the end (signal {-result['status']})"
    # make names the target whose recipe failed: a file under build/ is the
    # simulator build, anything else is a test run that reported a failure
    output = result["output"]
    failed_targets = re.findall(r"\*\*\* \[[^\]]*?: ([^\]\s]+)\] Error", output)
    if any(target.startswith("build/") for target in failed_targets):
        return "build error"
    totals = re.findall(r"(\d+) passed, (\d+) failed", output)
    if result["status"] != 0 or any(int(failed) for _, failed in totals):
        return "killed"
    return "survived"


def passes(result, known_cases):
    """A run with no failure beyond the known cases and a closing line."""
    if result["timed_out"] or result["status"] is None or result["status"] < 0:
        return False
    lines = result["output"].splitlines()
    fails = [match.group(1) for match in map(FAIL_RE.match, (line.strip() for line in lines)) if match]
    totals = [(int(a), int(b)) for a, b in re.findall(r"^(\d+) passed, (\d+) failed$",
                                                      result["output"], re.M)]
    if not totals or any(case not in known_cases for case in fails):
        return False
    if result["status"] != 0 and not fails:
        return False
    return sum(passed for passed, _ in totals) > 0 or bool(fails)


# ----------------------------------------------------------------------------
# Named cases
# ----------------------------------------------------------------------------

def row_case(row):
    """The row's target, the make words of its whole run and its case as
    (part, name), name None for a part that runs whole, or None."""
    words = row["test"].split()
    target, make_words, case = words[0], [], None
    for word in words[1:]:
        if word.startswith("PU_RUN_ARGS=+test="):
            case = ("pu", word.split("=", 2)[2])
        elif "=" in word:
            make_words.append(word)
        else:
            part, _, name = word.partition(":")
            case = (part, name or None)
    return target, make_words, case


def whole_row(row):
    """The row with its case dropped, so that its test is the whole target."""
    target, make_words, _ = row_case(row)
    return dict(row, test=" ".join([target] + make_words))


def case_label(case):
    return case[0] + (f":{case[1]}" if case[1] else "")


def evidence_of(case, result):
    """The case, and the assertion when one failed before any failing case
    was printed."""
    output = result["output"]
    failure = FAIL_LINE_RE.search(output)
    assertion = ASSERTION_RE.search(output[:failure.start()] if failure else output)
    return case_label(case) + (f", assertion {assertion.group(1)}" if assertion else "")


def line_buffered(command):
    return (["stdbuf", "-oL", "-eL"] if shutil.which("stdbuf") else []) + command


def make_binaries(target, cwd, part=None):
    """Build the target's testbench binaries, or one part's, under cwd in
    one make."""
    binaries = [binary for name, (binary, _, _) in PARTS[target].items()
                if part in (None, name)]
    return watch(["make", "--no-print-directory"] + binaries, cwd, test_env(), set(),
                 stop_at_failure=False)


# ----------------------------------------------------------------------------
# Per-row copy
# ----------------------------------------------------------------------------

def run_one(row, schema=None):
    """The row applied to a copy of its own. With a schema copy its case
    runs first, confirmed there without a selection, then its whole target."""
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    # The committed tree, so that work in progress never leaks into a run
    copy.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", "HEAD"], cwd=ROOT,
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(copy)], input=archive, check=True)
    (copy / "build").mkdir(exist_ok=True)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone", None, ""
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    name, _, case = row_case(row)
    known_cases = load_known().get(name, set())
    note = ""
    if schema is not None and case and name in PARTS and case[0] in PARTS[name]:
        built = make_binaries(name, copy, case[0])
        (copy / "build.log").write_text(built["output"])
        if built["status"] != 0:
            return "build error", None, ""
        command = schema.case_command(name, case, root=copy)
        result = watch(command, copy, test_env(), known_cases, wait_for_case=bool(case[1]))
        (copy / "case.log").write_text(result["output"])
        if verdict(result) == "killed":
            if schema.reference(name, case):
                shutil.rmtree(copy / "build", ignore_errors=True)
                return "killed", evidence_of(case, result), ""
            note = "the case fails without a selection"
        else:
            note = f"the case did not kill ({verdict(result)})"
    result = watch(test_command(whole_row(row)), copy, test_env(), known_cases)
    (copy / "mutant.log").write_text(result["output"])
    outcome = verdict(result)
    if outcome == "killed":
        shutil.rmtree(copy / "build", ignore_errors=True)
    return outcome, result["case"] or result["failure"], note


def test_env(selection=None):
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    env.setdefault("CCACHE_BASEDIR", str(ROOT))
    env.pop(SELECT_ENV, None)
    if selection is not None:
        env[SELECT_ENV] = str(selection)
    return env


# ----------------------------------------------------------------------------
# Schema copy
# ----------------------------------------------------------------------------

def schema_stamp(rows):
    """What the schema copy is made from: the committed RTL, tests and make
    files, the placement script and the faults of the rows."""
    trees = subprocess.run(["git", "rev-parse", "HEAD:rtl", "HEAD:Makefile"],
                           cwd=ROOT, capture_output=True, text=True, check=True).stdout.split()
    # every test folder but the table, whose case columns do not move a fault
    trees += [line for line in subprocess.run(["git", "ls-tree", "HEAD", "dv/"], cwd=ROOT,
                                              capture_output=True, text=True,
                                              check=True).stdout.splitlines()
              if not line.endswith("\tdv/mutants")]
    script = (ROOT / "scripts" / "mutant_schema.py").read_bytes()
    text = json.dumps([trees, hashlib.sha256(script).hexdigest(),
                       [[row[key] for key in ("id", "file", "line", "old", "new")]
                        for row in rows]])
    return hashlib.sha256(text.encode()).hexdigest()


def make_schema(rows, reuse=False, folder=SCHEMA):
    """One copy of the committed tree with every row that can be wrapped.
    Returns the ids placed and a reason for each row left to a copy. With
    reuse, a copy made from the same stamp keeps its builds."""
    stamp = schema_stamp(rows)
    record = folder / "build" / "mutants" / "schema.json"
    if reuse and record.exists():
        saved = json.loads(record.read_text())
        if saved["stamp"] == stamp:
            print("mutants: the schema copy is reused")
            return saved["placed"], saved["left"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", "HEAD"], cwd=ROOT,
                             capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", str(folder)], input=archive, check=True)
    (folder / "build").mkdir(exist_ok=True)
    try:
        import mutant_schema
    except ImportError as error:
        raise SystemExit(f"mutants: the schema copy needs pyslang ({error})")
    placed, left, errors = mutant_schema.place(folder, rows)
    if errors:
        # the checker could not read the RTL, so no placement is trusted
        for error in errors:
            print(f"mutants: schema check error {error}")
        raise SystemExit("mutants: the schema check did not parse the RTL")
    record.parent.mkdir(parents=True, exist_ok=True)
    record.write_text(json.dumps({"stamp": stamp, "placed": placed, "left": left}))
    return placed, left


def make_database(command, folder=SCHEMA):
    """Prerequisites of the command's target and the variables of the make
    files, with the command's own settings, from make's database in the
    schema copy."""
    target = command[0]
    output = subprocess.run(["make", "-pq", "--no-print-directory"] + command, cwd=folder,
                            capture_output=True, text=True).stdout
    prerequisites = []
    variables = {}
    for line in output.splitlines():
        if line.startswith(target + ":") and not prerequisites:
            prerequisites = [word for word in line.split(":", 1)[1].split() if "/" in word]
        match = re.match(r"^([A-Z][A-Z0-9_]*) :?= (.*)$", line)
        if match:
            variables[match.group(1)] = match.group(2)
    return prerequisites, variables


class Schema:
    """Builds, baselines and case checks of the schema copy, each done once."""

    def __init__(self, root=SCHEMA):
        self.root = root
        self.lock = threading.Lock()
        self.builds = {}
        self.variables = {}
        self.baselines = {}
        self.cases = {}
        self.case_locks = {}
        self.seconds = {}

    def _key_lock(self, key):
        with self.lock:
            return self.case_locks.setdefault(key, threading.Lock())

    def prime(self, target):
        """Build every testbench binary of the target once."""
        start = time.time()
        log = self.root / f"build/mutants/prime-{target}.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        _, variables = make_database([target], self.root)
        self.variables[target] = variables
        result = make_binaries(target, self.root)
        log.write_text(result["output"])
        binary = next(iter(PARTS[target].values()))[0]
        self.builds[target] = ("ok", (binary, variables)) if result["status"] == 0 else \
            ("failed", "schema build failed")
        self.seconds[f"build {target}"] = time.time() - start

    def case_command(self, target, case, root=None):
        """The binary of the case's part with its run arguments and the
        argument that picks the case."""
        root = root or self.root
        binary, arguments, form = PARTS[target][case[0]]
        variables = self.variables.get(target, {})
        words = (variables.get(arguments, "") if arguments in variables else
                 "" if arguments.isupper() else arguments).split()
        if case[1]:
            words += form.format(case[1]).split()
        return line_buffered([str(root / binary)] + words)

    def reference(self, target, case):
        """The case run without a selection, once. A kill by the case counts
        only if this passed."""
        key = (target, case)
        with self._key_lock(key):
            if key not in self.cases:
                start = time.time()
                known_cases = load_known().get(target, set())
                name = re.sub(r"[^\w.-]", "_", case_label(case))
                log = self.root / f"build/mutants/logs/reference/{target}-{name}.log"
                log.parent.mkdir(parents=True, exist_ok=True)
                if self.builds.get(target, ("failed",))[0] != "ok":
                    self.cases[key] = False
                    log.write_text("not built\n")
                else:
                    result = watch(self.case_command(target, case), self.root, test_env(),
                                   known_cases, stop_at_failure=False,
                                   charge_to=f"references {target}")
                    log.write_text(result["output"])
                    self.cases[key] = passes(result, known_cases) and result["status"] == 0
                self.seconds[f"reference {target} {case_label(case)}"] = time.time() - start
            return self.cases[key]

    def baseline(self, row, log=None):
        """The row's own command run whole without a selection, once. It
        must pass for a kill of that command to count."""
        key = row["test"]
        with self._key_lock(("baseline", key)):
            if key in self.baselines:
                return self.baselines[key]
            start = time.time()
            number = len(self.baselines) + 1
            target = key.split()[0]
            known_cases = load_known().get(target, set())
            logs = f"build/mutants/logs/baseline-{number}"
            result = watch(test_command(row, logs), self.root, test_env(), known_cases,
                           stop_at_failure=False, charge_to=f"baselines {target}")
            log = log or self.root / logs / "baseline.log"
            log.parent.mkdir(parents=True, exist_ok=True)
            log.write_text(f"{key}\n" + result["output"])
            state = verdict(result)
            self.baselines[key] = ("build error" if state == "build error"
                                   else "passed" if passes(result, known_cases) else "failed")
            self.seconds[f"baseline {key}"] = time.time() - start
            return self.baselines[key]

    def case_passes(self, row, case):
        """The case that killed the row's whole run of test-pu or test-top,
        run alone without a selection."""
        target = row["test"].split()[0]
        part = next(iter(PARTS[target]))
        return self.reference(target, (part, case))


# FAIL lines of the shard runner that name no case
NOT_A_CASE = re.compile(r"^(shard_\d+|list|regress_only|arguments)$")


def run_whole(schema, row):
    """The row's whole target in the schema copy with its selection. A kill
    of test-pu or test-top is confirmed by its case alone without a
    selection, any other kill by the whole target without one."""
    row = whole_row(row)
    target = row["test"].split()[0]
    known_cases = load_known().get(target, set())
    logs = f"build/mutants/logs/{row['id']}"
    result = watch(test_command(row, logs), schema.root, test_env(int(row["id"][1:])), known_cases,
                   wait_for_case=target in CASE_TARGETS)
    log = schema.root / logs / "mutant.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(result["output"])
    outcome = verdict(result)
    if outcome != "killed":
        return outcome, None
    case = result["case"]
    if target in CASE_TARGETS and case and not NOT_A_CASE.match(case):
        if not schema.case_passes(row, case):
            return "killed, not confirmed (the case fails without the selection)", case
        return "killed", case
    evidence = (result["failure"] or f"exit status {result['status']}")[:100]
    if target in NO_BASELINE:
        return "killed, not confirmed (no case named)", evidence
    state = schema.baseline(row)
    if state != "passed":
        return f"killed, not confirmed (the test without a selection: {state})", evidence
    return "killed", evidence


def run_schema_row(schema, row):
    """The row's case in the schema copy with its selection, then, unless
    that gave a confirmed kill, its whole target. Returns the outcome, its
    evidence and why the whole target ran."""
    target, _, case = row_case(row)
    state, detail = schema.builds.get(target, ("failed", "not primed"))
    if state != "ok":
        return f"not run ({detail})", None, ""
    if not case or target not in PARTS or case[0] not in PARTS[target]:
        note = "no case named"
    else:
        known_cases = load_known().get(target, set())
        result = watch(schema.case_command(target, case), schema.root, test_env(int(row["id"][1:])),
                       known_cases, wait_for_case=bool(case[1]))
        log = schema.root / f"build/mutants/logs/{row['id']}/case.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        log.write_text(" ".join(schema.case_command(target, case)) + "\n" + result["output"])
        outcome = verdict(result)
        if outcome == "killed":
            if schema.reference(target, case):
                return "killed", evidence_of(case, result), ""
            note = "the case fails without a selection"
        else:
            note = f"the case did not kill ({outcome})"
    # A listed survivor has run its whole target in make regress, so CI
    # stops at its case and reports it as the known survivor it is.
    if (note != "no case named" and os.environ.get("SUITE") != "regress"
            and row["id"] in load_known().get("mutants-run", set())):
        return "survived its case (listed, whole target in make regress)", None, ""
    account(f"whole runs {target}")
    result, evidence = run_whole(schema, row)
    return result, evidence, note


# ----------------------------------------------------------------------------
# Whole table
# ----------------------------------------------------------------------------

class Scheduler:
    """Tasks started in order once their dependencies are done, each in a
    slot of the shared jobserver."""

    def __init__(self, slots):
        self.slots = slots
        self.done = set()
        self.condition = threading.Condition()
        self.threads = []

    def run(self, tasks):
        pending = list(tasks)
        while pending:
            with self.condition:
                while not any(task[1] <= self.done for task in pending):
                    self.condition.wait()
            token = self.slots.acquire()
            # the best task that is ready once the slot is held
            with self.condition:
                task = next(task for task in pending if task[1] <= self.done)
            pending.remove(task)
            thread = threading.Thread(target=self._run, args=(task, token))
            thread.start()
            self.threads.append(thread)
        for thread in self.threads:
            thread.join()

    def _run(self, task, token):
        name, _, work = task
        try:
            work()
        finally:
            self.slots.release(token)
            with self.condition:
                self.done.add(name)
                self.condition.notify_all()


def write_status(path, rows, outcomes, started):
    lines = ["# Mutant outcomes", "",
             f"Run of scripts/mutants.py started {started} UTC, last written "
             f"{time.strftime('%H:%M:%S', time.gmtime())} UTC.", "",
             "| Row | Unit | Test | Outcome | Evidence | Mode | Seconds | CPU s |",
             "|-----|------|------|---------|----------|------|---------|-------|"]
    for row in rows:
        outcome = outcomes.get(row["id"])
        if outcome is None:
            lines.append(f"| {row['id']} | {row['unit']} | {row['test']} | not finished | | | |")
            continue
        result, evidence, note, mode, seconds, cpu = outcome
        lines.append(f"| {row['id']} | {row['unit']} | {row['test']} | {result} | "
                     f"{evidence or ''}{' (whole target: ' + note + ')' if note else ''} | "
                     f"{mode} | {seconds:.0f} | {cpu:.0f} |")
    with CPU_LOCK:
        lines += ["", "| CPU account | CPU s |", "|-------------|-------|"]
        lines += [f"| {name} | {value:.0f} |" for name, value in sorted(CPU.items())]
    pathlib.Path(path).write_text("\n".join(lines) + "\n")


ROW_SECONDS = WORK / "seconds.json"


def run(ids=None, copy_only=False, status_path=None, reuse=False):
    rows = read_table()
    if not rows:
        print("no mutant table")
        print("0 passed, 1 failed")
        return 1
    if ids:
        rows = [row for row in rows if row["id"] in ids]
    skipped = {row["id"]: row["ci"] for row in rows if row["ci"] in SKIPPED}
    active = [row for row in rows if row["id"] not in skipped]
    started = time.strftime("%Y-%m-%d %H:%M:%S", time.gmtime())

    top_rows = [row for row in active if row["test"].split()[0] in TOP_TARGETS]
    if copy_only:
        placed, left = [], {row["id"]: "--copy" for row in active}
    else:
        placed, left = make_schema([row for row in active if row not in top_rows], reuse)
        if top_rows:
            placed_top, left_top = make_schema(top_rows, reuse, TOP_SCHEMA)
            placed += placed_top
            left.update(left_top)
        reasons = {}
        for reason in left.values():
            reasons[reason] = reasons.get(reason, 0) + 1
        print(f"mutants: {len(placed)} rows in the schema copies, {len(left)} in copies of their own"
              + "".join(f", {count} {reason}" for reason, count in sorted(reasons.items())))
        for row_id, reason in sorted(left.items()):
            print(f"mutants: {row_id} in a copy of its own ({reason})")

    # Seconds of each row in the last run, else the order of its target
    seconds = json.loads(ROW_SECONDS.read_text()) if ROW_SECONDS.exists() else {}

    def estimate(row):
        if row["id"] in seconds:
            return seconds[row["id"]]
        target = row["test"].split()[0]
        rank = TARGET_ORDER.index(target) if target in TARGET_ORDER else len(TARGET_ORDER)
        return -rank
    outcomes = {}
    lock = threading.Lock()
    schemas = {"": Schema(SCHEMA), "top": Schema(TOP_SCHEMA)}

    def schema_of(target):
        return schemas["top" if target in TOP_TARGETS else ""]

    def finish(row, result, evidence, note, mode, start):
        with lock:
            outcomes[row["id"]] = (result, evidence, note, mode, time.time() - start,
                                   ACCOUNT.spent)
            if status_path:
                write_status(status_path, rows, outcomes, started)

    def schema_task(row):
        def work():
            account(f"rows {row['test'].split()[0]}")
            start = time.time()
            result, evidence, note = run_schema_row(schema_of(row["test"].split()[0]), row)
            finish(row, result, evidence, note, "schema", start)
        return work

    def copy_task(row):
        def work():
            account(f"copies {row['test'].split()[0]}")
            start = time.time()
            result, evidence, note = run_one(row, None if copy_only else
                                             schema_of(row["test"].split()[0]))
            finish(row, result, evidence, note, "copy", start)
        return work

    def prime_task(target):
        def work():
            account(f"build {target}")
            schema_of(target).prime(target)
        return work

    def reference_task(target, case):
        def work():
            account(f"references {target}")
            schema_of(target).reference(target, case)
        return work

    # Builds first, then the cases without a selection, then the rows,
    # longest first. Rows in copies of their own confirm their case in the
    # schema copy, so they wait for its build too. The gn_top build and its
    # rows come last, so that the product's build has filled the ccache.
    tasks = []
    targets = [] if copy_only else sorted({row["test"].split()[0] for row in active
                                           if row["test"].split()[0] in PARTS},
                                          key=lambda target: TARGET_ORDER.index(target)
                                          if target in TARGET_ORDER else len(TARGET_ORDER))
    for target in targets:
        tasks.append((f"prime {target}", set(), prime_task(target)))
    cases = {}
    for row in active:
        target, _, case = row_case(row)
        if target in targets and case and case[0] in PARTS[target]:
            cases.setdefault((target, case), row)
    for (target, case), row in sorted(cases.items(), key=lambda item: -estimate(item[1])):
        tasks.append((f"reference {target} {case_label(case)}", {f"prime {target}"},
                      reference_task(target, case)))
    for row in sorted(active, key=lambda row: -estimate(row)):
        target = row["test"].split()[0]
        needs = {f"prime {target}"} if target in targets else set()
        if row["id"] in placed:
            tasks.append((row["id"], needs, schema_task(row)))
        else:
            tasks.append((row["id"], needs, copy_task(row)))

    tasks.sort(key=lambda task: any(target in task[0] or f"prime {target}" in task[1]
                                    for target in TOP_TARGETS))
    slots = JobSlots()
    try:
        Scheduler(slots).run(tasks)
    finally:
        slots.close()
    if status_path:
        write_status(status_path, rows, outcomes, started)
    WORK.mkdir(parents=True, exist_ok=True)
    seconds.update({row_id: outcome[5] for row_id, outcome in outcomes.items()})
    ROW_SECONDS.write_text(json.dumps(seconds, indent=0, sort_keys=True))

    for schema in schemas.values():
        for name, value in sorted(schema.seconds.items()):
            print(f"mutants: {name} took {value:.0f} s")
    for name, value in sorted(CPU.items()):
        print(f"mutants: CPU seconds of {name}: {value:.0f}")
    print(f"mutants: CPU seconds of every command run: {sum(CPU.values()):.0f}")
    killed = failed = listed = survived = whole = 0
    known = load_known().get("mutants-run", set())
    for row in rows:
        if row["id"] in skipped:
            print(f"{row['id']} {row['unit']:<6} {row['file']}:{row['line']} {skipped[row['id']]}")
            continue
        result, evidence, note, mode, elapsed, _ = outcomes.get(row["id"],
                                                             ("not run", None, "", "-", 0, 0))
        print(f"{row['id']} {row['unit']:<6} {row['file']}:{row['line']} {result}"
              f"{' by ' + evidence if evidence and result == 'killed' else ''} ({mode}, {elapsed:.0f} s)")
        if note:
            whole += 1
            print(f"{row['id']} ran its whole target: {note}")
        if result == "killed":
            killed += 1
            continue
        failed += 1
        if result.startswith("survived"):
            survived += 1
            listed += row["id"] in known
        print(f"FAIL {row['id']}: {result}")
    proved = sum(1 for state in skipped.values() if state == "proved")
    waived = sum(1 for state in skipped.values() if state == "waived")
    other = failed - survived
    print(f"mutants: {len(rows)} rows, {killed} killed, {proved} proved, {waived} waived, "
          f"{survived} survived ({listed} listed)"
          + (f", {other} not decided" if other else "")
          + f", {whole} ran their whole target")
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", type=int, default=1)
    draw_cmd.add_argument("--units", nargs="*", default=[])
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--all", action="store_true")
    run_cmd.add_argument("--ids", nargs="*", default=[])
    run_cmd.add_argument("--copy", action="store_true",
                         help="apply each row to a copy of its own and run its whole target")
    run_cmd.add_argument("--status", help="markdown file rewritten as each row ends")
    run_cmd.add_argument("--reuse", action="store_true",
                         help="keep a schema copy made from the same tree and rows")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.units, args.seed)
        return 0
    return run(args.ids, args.copy, args.status, args.reuse)


if __name__ == "__main__":
    sys.exit(main())
