#!/usr/bin/env python3
# ============================================================================
# gn_cov_summary.py : merge and total the gn_top coverage data
# ============================================================================
"""Check the shard logs and per-test data files of make coverage, merge the
files with verilator_coverage and print the line, branch and cover-property
counts per RTL file, per unit and in total after the listed exclusions.
Any missing file, unparsed record or stale exclusion fails the run."""

import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent

# Unit of each RTL file, by name prefix, first match wins
UNITS = [
    ("gn_top", "top"), ("gn_rst", "top"), ("gn_pkg", "pkg"),
    ("gn_sram", "mem"), ("gn_secded", "mem"), ("gn_fifo", "mem"), ("gn_wfifo", "mem"),
    ("gn_bankbuf", "mem"), ("gn_abuf", "mem"), ("gn_accbuf", "mem"),
    ("gn_pe", "array"), ("gn_array", "array"),
    ("gn_vec", "vec"), ("gn_dma", "dma"),
    ("gn_seq", "pu"), ("gn_pu", "pu"),
    ("gn_link", "link"), ("gn_thermal", "therm"),
    ("gn_cmd", "ctl"), ("gn_ring", "ctl"), ("gn_dist", "ctl"), ("gn_regs", "ctl"),
    ("gn_errlog", "ctl"), ("gn_irq", "ctl"), ("gn_perf", "ctl"), ("gn_ctl", "ctl"),
]

SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed$")
RESULT = re.compile(r"^(PASS|FAIL) (\S+) \(")
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def fail(text):
    print(f"coverage: {text}")
    sys.exit(1)


def unit_of(path):
    name = pathlib.Path(path).name
    for prefix, unit in UNITS:
        if name.startswith(prefix):
            return unit
    fail(f"no unit for {path}")


# ----------------------------------------------------------------------------
# Shard logs and data files
# ----------------------------------------------------------------------------

def read_logs(logs, shards, partial):
    tests = {}
    unfinished = 0
    for shard in range(shards):
        log = logs / f"shard_{shard}.log"
        if not log.exists():
            fail(f"{log} missing")
        closing = None
        for line in log.read_text(errors="replace").splitlines():
            result = RESULT.match(line)
            if result:
                tests[result.group(2)] = result.group(1)
            if SUMMARY.match(line):
                closing = line
        if closing is None:
            if not partial:
                fail(f"{log} has no closing line, the shard did not finish")
            unfinished += 1
    return tests, unfinished


def read_known(path):
    known = set()
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) == 2 and fields[0] == "test-top":
            known.add(fields[1])
    return known


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split("|")]
        if len(fields) != 3 or not all(fields):
            fail(f"{path}:{number}: expected 'files | rule | reason'")
        files, rule, reason = fields
        if rule not in ("all", "synthesis-off") and not rule.startswith(("text ", "function ")):
            fail(f"{path}:{number}: unknown rule '{rule}'")
        rules.append({"files": files, "rule": rule, "reason": reason, "line": number, "points": 0})
    return rules


def synthesis_off_lines(path):
    """Line numbers between `ifndef SYNTHESIS and its `endif"""
    lines = set()
    depth = 0
    for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
        word = text.strip().split()[0] if text.strip() else ""
        if depth:
            if word in ("`ifdef", "`ifndef"):
                depth += 1
            elif word == "`endif":
                depth -= 1
            lines.add(number)
        elif word == "`ifndef" and text.split()[1] == "SYNTHESIS":
            depth = 1
            lines.add(number)
    return lines


def function_lines(path, name):
    """Line numbers of the function called name, through its endfunction"""
    lines = set()
    inside = False
    for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
        if not inside and re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", text):
            inside = True
        if inside:
            lines.add(number)
            if re.search(r"\bendfunction\b", text):
                inside = False
    return lines


def excluded_by(rules, path, line, cache):
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["files"]):
            continue
        if rule["rule"] == "all":
            return rule
        if rule["rule"] == "synthesis-off":
            key = ("off", path)
            if key not in cache:
                cache[key] = synthesis_off_lines(path)
            if line in cache[key]:
                return rule
            continue
        if rule["rule"].startswith("function "):
            key = (rule["rule"], path)
            if key not in cache:
                cache[key] = function_lines(path, rule["rule"][9:])
            if line in cache[key]:
                return rule
            continue
        key = ("text", path)
        if key not in cache:
            cache[key] = (ROOT / path).read_text().splitlines()
        if re.search(rule["rule"][5:], cache[key][line - 1]):
            return rule
    return None


# ----------------------------------------------------------------------------
# Coverage records
# ----------------------------------------------------------------------------

def read_points(merged):
    points = []
    lines = merged.read_text().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        fail(f"{merged} has no coverage header")
    for number, line in enumerate(lines[1:], 2):
        record = RECORD.match(line)
        if not record:
            fail(f"{merged}:{number}: unparsed line")
        keys = {}
        for item in record.group(1).split("\001")[1:]:
            key, _, value = item.partition("\002")
            keys[key] = value
        if "f" not in keys or "l" not in keys or "page" not in keys:
            fail(f"{merged}:{number}: record without file, line or page")
        keys["count"] = int(record.group(2))
        points.append(keys)
    return points


def kind_of(point):
    page = point["page"].split("/")[0]
    if page == "v_line":
        return "line"
    if page == "v_branch":
        return "branch"
    if page == "v_user":
        return "user"
    fail(f"unknown coverage page {point['page']}")


def ratio(hit, total):
    return f"{hit:>6} / {total:<6} {100.0 * hit / total:6.1f} %" if total else f"{'-':>6} / {0:<6} {'-':>6}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", type=pathlib.Path, required=True)
    parser.add_argument("--shards", type=int, required=True)
    parser.add_argument("--data", type=pathlib.Path, required=True)
    parser.add_argument("--exclude", type=pathlib.Path, required=True)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    parser.add_argument("--partial", action="store_true",
                        help="total a stopped run, which then fails after its figures")
    args = parser.parse_args()

    # Tests against data files
    # A stopped shard may have written the file of a test whose result line
    # it never printed, so a partial run allows one extra file per shard.
    tests, unfinished = read_logs(args.logs, args.shards, args.partial)
    files = sorted(args.data.glob("top.*"))
    if not tests:
        fail("no test ran")
    extra = len(files) - len(tests)
    if extra < 0 or extra > unfinished:
        fail(f"{len(tests)} tests ran but {len(files)} data files were written")

    # Merge and annotate
    merged = args.out / "merged.dat"
    for command in ([args.verilator_coverage, "--write", str(merged)] + [str(f) for f in files],
                    [args.verilator_coverage, "--annotate", str(args.out / "annotated"),
                     "--annotate-min", "1", str(merged)]):
        run = subprocess.run(command, capture_output=True, text=True)
        if run.returncode != 0:
            fail(f"{command[1]} failed: {run.stderr.strip()}")

    # Totals per file after exclusions
    rules = read_exclusions(args.exclude)
    cache = {}
    # Each parameterization of a module has its own points, so a point of the
    # source (file, line, column, kind and label) is hit if any of them is.
    covers = collections.Counter()
    cover_points = collections.Counter()
    source_points = {}
    module_points = collections.Counter()
    for point in read_points(merged):
        path = point["f"]
        kind = kind_of(point)
        if kind == "user":
            name = re.sub(r"^c_", "", point.get("o", point["page"]).split(".")[-1])
            covers[name] += point["count"]
            cover_points[name] += 1
            continue
        key = (path, int(point["l"]), point.get("n", ""), kind, point.get("o", ""))
        source_points[key] = max(source_points.get(key, 0), point["count"])
        if path.startswith("rtl/") and not excluded_by(rules, path, int(point["l"]), cache):
            module_points[kind] += 1
            module_points[kind + "_hit"] += point["count"] > 0

    per_file = collections.defaultdict(lambda: collections.Counter())
    for (path, line, _, kind, _), count in source_points.items():
        rule = excluded_by(rules, path, line, cache)
        if rule:
            rule["points"] += 1
            continue
        if not path.startswith("rtl/"):
            fail(f"point outside rtl/ with no exclusion: {path}:{line}")
        per_file[path][kind] += 1
        per_file[path][kind + "_hit"] += count > 0

    report = []
    if args.partial:
        report.append(f"PARTIAL RUN: {unfinished} of {args.shards} shards stopped before their end, "
                      f"{extra} data files of tests without a result line included")
    report.append(f"tests run: {len(tests)}, passed {sum(v == 'PASS' for v in tests.values())}, "
                  f"failed {sum(v == 'FAIL' for v in tests.values())}, data files {len(files)}")
    report.append("")
    report.append(f"{'file':<34} {'lines hit / total':>26}   {'branches hit / total':>26}")
    units = collections.defaultdict(lambda: collections.Counter())
    total = collections.Counter()
    for path in sorted(per_file):
        counts = per_file[path]
        units[unit_of(path)].update(counts)
        total.update(counts)
        report.append(f"{path:<34} {ratio(counts['line_hit'], counts['line'])}   "
                      f"{ratio(counts['branch_hit'], counts['branch'])}")
    report.append("")
    report.append(f"{'unit':<34} {'lines hit / total':>26}   {'branches hit / total':>26}")
    for unit in sorted(units):
        counts = units[unit]
        report.append(f"{unit:<34} {ratio(counts['line_hit'], counts['line'])}   "
                      f"{ratio(counts['branch_hit'], counts['branch'])}")
    report.append(f"{'total':<34} {ratio(total['line_hit'], total['line'])}   "
                  f"{ratio(total['branch_hit'], total['branch'])}")
    report.append(f"{'total, parameterizations apart':<34} "
                  f"{ratio(module_points['line_hit'], module_points['line'])}   "
                  f"{ratio(module_points['branch_hit'], module_points['branch'])}")
    listed = [line.strip() for line in (ROOT / "rtl" / "gn_top.f").read_text().splitlines()
              if line.strip().endswith(".sv")]
    missing = [path for path in listed if path not in per_file]
    report.append("")
    report.append("RTL files with no coverage point in this build: " + (", ".join(missing) or "none"))
    report.append("")
    report.append("exclusions")
    for rule in rules:
        report.append(f"  {rule['files']} | {rule['rule']}: {rule['points']} points ({rule['reason']})")
    report.append("")
    report.append("cover properties (hits, points)")
    for name in sorted(covers):
        report.append(f"  {name:<32} {covers[name]:>10} {cover_points[name]:>4}")

    text = "\n".join(report) + "\n"
    (args.out / "summary.txt").write_text(text)
    print(text, end="")

    # Checks that fail the target once the figures are out
    stale = [rule for rule in rules if rule["points"] == 0]
    if stale:
        fail("exclusions that match no point: " + ", ".join(f"line {rule['line']}" for rule in stale))
    if not covers:
        fail("no cover property in the data")
    unknown = sorted(name for name, status in tests.items()
                     if status == "FAIL" and name not in read_known(args.known))
    if unknown:
        fail("failing tests not listed as known failures: " + ", ".join(unknown))
    if args.partial:
        fail("partial run, the figures cover only the tests listed in the shard logs")


if __name__ == "__main__":
    main()
