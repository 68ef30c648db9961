#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw and run one-line RTL faults
# ============================================================================
"""The mutants are deliberate test bugs. Each row of dv/mutants/mutants.tsv
names one line of one RTL file, the text it holds, the faulty text that
replaces it and the unit test that must catch it. 'draw' picks new lines with
shuf from a fixed seed and adds rows; it never changes existing rows. 'run'
applies each row to a copy of the repository under build/mutants and runs
its test there. A mutant is killed when the test reports a failing case or
its cycle watchdog fires; a build error or a wall-clock time-out is not a
kill.

A copy builds into its own build folder through the ccache of the main
build, so only the C++ files that the mutated line changes are compiled
again. The test stops at its first failing case or watchdog expiry, since
one is enough for a kill, and a survivor runs every case. Rows start longest test first, each
once a job slot of the shared jobserver is free."""

import argparse
import concurrent.futures
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

from run_tests import FAIL_RE, JobSlots, load_known, recorded_seconds

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
WALL_SECONDS = int(os.environ.get("MUTANT_SECONDS", "2400"))
FAILED_RE = re.compile(r"^\d+ passed, [1-9]\d* failed")
# Expiry messages of the testbenches' cycle watchdogs, printed as they fire
WATCHDOG_RE = re.compile(r"^\[[\w./-]+\] watchdog\b|cycle watchdog expired")
HEADER = ["id", "unit", "class", "file", "line", "old", "new", "test", "ci"]

# Unit of each RTL file, by module name prefix, and its own test
UNITS = [
    ("gn_perf", "ctl"), ("gn_pe", "array"), ("gn_array", "array"),
    ("gn_sram", "mem"), ("gn_secded", "mem"), ("gn_fifo", "mem"),
    ("gn_wfifo", "mem"), ("gn_bankbuf", "mem"), ("gn_abuf", "mem"),
    ("gn_accbuf", "mem"), ("gn_rst_sync", "mem"),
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


def test_command(row):
    """make with the row's target, line-buffered so that a failing case is
    seen as it is printed."""
    command = ["make", "--no-print-directory"] + row["test"].split()
    if shutil.which("stdbuf"):
        command = ["stdbuf", "-oL", "-eL"] + command
    return command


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


def run_test(row, copy):
    known_cases = load_known().get(row["test"].split()[0], set())
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    env.setdefault("CCACHE_BASEDIR", str(ROOT))
    output = []
    failed = False
    timed_out = threading.Event()
    proc = subprocess.Popen(test_command(row), cwd=copy, env=env, text=True,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            start_new_session=True)

    def time_out():
        timed_out.set()
        stop(proc, signal.SIGKILL)

    timer = threading.Timer(WALL_SECONDS, time_out)
    timer.start()
    for line in proc.stdout:
        output.append(line)
        if reports_failure(line.strip(), known_cases):
            failed = True
            stop(proc, signal.SIGTERM)
            break
    proc.stdout.close()
    proc.wait()
    timer.cancel()
    return "".join(output), proc.returncode, failed, timed_out.is_set() and not failed


def run_one(row):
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
        return "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    output, status, stopped, timed_out = run_test(row, copy)
    (copy / "mutant.log").write_text(output)
    if timed_out:
        return "survived (time-out)"
    if status < 0 and not stopped:
        return f"not run to the end (signal {-status})"
    if stopped:
        shutil.rmtree(copy / "build", ignore_errors=True)
        return "killed"
    # make names the target whose recipe failed: a file under build/ is the
    # simulator build, anything else is a test run that reported a failure
    failed_targets = re.findall(r"\*\*\* \[[^\]]*?: ([^\]\s]+)\] Error", output)
    if any(target.startswith("build/") for target in failed_targets):
        return "build error"
    totals = re.findall(r"(\d+) passed, (\d+) failed", output)
    if status != 0 or any(int(failed) for _, failed in totals):
        shutil.rmtree(copy / "build", ignore_errors=True)
        return "killed"
    return "survived"


def run_in_slot(slots, token, row):
    try:
        start = time.time()
        return run_one(row), time.time() - start
    finally:
        slots.release(token)


def run(ci_only, ids=None):
    rows = read_table()
    if not rows:
        print("no mutant table")
        print("0 passed, 1 failed")
        return 1
    selected = [row for row in rows if row["ci"] == "yes" or not ci_only]
    if ids:
        selected = [row for row in selected if row["id"] in ids]
    seconds = recorded_seconds()
    order = sorted(selected, key=lambda row: -seconds.get(row["test"].split()[0], 0))
    slots = JobSlots()
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(order) or 1) as pool:
            futures = {}
            for row in order:
                token = slots.acquire()
                futures[row["id"]] = pool.submit(run_in_slot, slots, token, row)
            results = [futures[row["id"]].result() for row in selected]
    finally:
        slots.close()
    killed = 0
    for row, (result, elapsed) in zip(selected, results):
        print(f"{row['id']} {row['unit']:<6} {row['file']}:{row['line']} "
              f"{result} ({elapsed:.0f} s)")
        if result == "killed":
            killed += 1
        else:
            print(f"FAIL {row['id']}: {result}")
    print(f"{killed} passed, {len(selected) - killed} failed")
    return 0 if killed == len(selected) else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_cmd = sub.add_parser("draw")
    draw_cmd.add_argument("--count", type=int, default=30)
    draw_cmd.add_argument("--seed", type=int, default=1)
    draw_cmd.add_argument("--units", nargs="*", default=[])
    run_cmd = sub.add_parser("run")
    run_cmd.add_argument("--ci", action="store_true")
    run_cmd.add_argument("--all", action="store_true")
    run_cmd.add_argument("--ids", nargs="*", default=[])
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.count, args.units, args.seed)
        return 0
    return run(args.ci, args.ids)


if __name__ == "__main__":
    sys.exit(main())
