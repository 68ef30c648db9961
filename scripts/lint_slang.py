#!/usr/bin/env python3
# ============================================================================
# lint_slang.py : slang warnings against the waiver list
# ============================================================================
"""Run slang with -Weverything on each top and compare its warnings with
rtl/lint/slang_waivers.tsv. A waiver names the reason, the warning option,
the file and the text of the source line, so it follows the line when lines
above it move. The run fails on an error, on a warning without a waiver, on
a waiver that no warning matches any more, on a waiver whose reason is not
defined, and on a diagnostics file that cannot be read.

usage: lint_slang.py [--write] WAIVERS JSON_DIR TOP [TOP ...] -- SLANG ARGS

With --write, the warnings without a waiver are appended to the waiver list
under the reason 'unreviewed', which is not defined, so the next run still
fails until each new line is given a reason by hand."""

import json
import pathlib
import subprocess
import sys


def source_text(location, cache):
    path, line, _ = location.rsplit(":", 2)
    if path not in cache:
        cache[path] = pathlib.Path(path).read_text().split("\n")
    return path, " ".join(cache[path][int(line) - 1].split())


def read_waivers(path):
    reasons = {}
    waivers = {}
    for number, raw in enumerate(path.read_text().split("\n"), 1):
        line = raw.rstrip()
        if not line or line.startswith("##"):
            continue
        if line.startswith("# reason "):
            tag, _, text = line[len("# reason "):].partition(":")
            reasons[tag.strip()] = text.strip()
            continue
        if line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4:
            raise SystemExit(f"lint: {path}:{number}: expected 4 tab-separated fields")
        tag, option, file, text = fields
        waivers[(option, file, text)] = (tag, number)
    return reasons, waivers


def main():
    args = sys.argv[1:]
    write = args[:1] == ["--write"]
    if write:
        args = args[1:]
    if "--" not in args or len(args[:args.index("--")]) < 3:
        raise SystemExit(__doc__)
    split = args.index("--")
    waiver_path = pathlib.Path(args[0])
    json_dir = pathlib.Path(args[1])
    tops = args[2:split]
    slang_args = args[split + 1:]

    reasons, waivers = read_waivers(waiver_path)
    used = set()
    unwaived = []
    failed = False
    cache = {}
    json_dir.mkdir(parents=True, exist_ok=True)

    for top in tops:
        report = json_dir / f"slang_{top}.json"
        report.unlink(missing_ok=True)
        run = subprocess.run(slang_args + ["--top", top, "-q", "--diag-json", str(report)],
                             stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        try:
            diagnostics = json.loads(report.read_text())
        except (OSError, ValueError) as error:
            print(run.stdout)
            print(f"lint: {top}: no readable diagnostics ({error})")
            return 1
        if run.returncode != 0:
            failed = True
        counts = {"warning": 0, "waived": 0}
        for item in diagnostics:
            severity = item.get("severity")
            if severity == "note":
                continue
            if severity != "warning":
                print(f"{item.get('location')}: {severity}: {item.get('message')}")
                failed = True
                continue
            counts["warning"] += 1
            path, text = source_text(item["location"], cache)
            key = (item["optionName"], path, text)
            if key in waivers:
                used.add(key)
                counts["waived"] += 1
                continue
            print(f"{item['location']}: warning: {item['message']} [-W{item['optionName']}]")
            unwaived.append(key)
        print(f"slang: {top}: {counts['warning']} warnings, {counts['waived']} waived, "
              f"exit {run.returncode}")

    for key, (tag, number) in sorted(waivers.items(), key=lambda entry: entry[1][1]):
        if tag not in reasons:
            print(f"lint: {waiver_path}:{number}: reason '{tag}' is not defined")
            failed = True
        if key not in used:
            print(f"lint: {waiver_path}:{number}: waiver matches no warning")
            failed = True

    if unwaived:
        failed = True
        if write:
            with waiver_path.open("a") as out:
                for option, path, text in dict.fromkeys(unwaived):
                    out.write(f"unreviewed\t{option}\t{path}\t{text}\n")
            print(f"lint: {len(set(unwaived))} new waivers written as 'unreviewed'")

    print(f"slang: {'failed' if failed else 'clean'}, {len(unwaived)} warnings without a waiver")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
