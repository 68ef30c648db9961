#!/usr/bin/env python3
# ============================================================================
# run_tests.py : run test targets and total their results
# ============================================================================
"""Run each make target given on the command line, keep its log under
build/logs, add up its 'N passed, N failed' lines (one per test binary, a repeated
total dropped, per-check tallies marked 'checks:' left out) and read its
'FAIL <case>' lines. Failing cases listed in dv/known_failures.txt are
reported as known issues instead of failures. A target that exits non-zero
for any other reason, or prints no closing line, fails.

The targets start in the order given, each once a job slot is free (a
target written 'name@a+b' also waits until targets a and b have finished,
and a '-known' target waits for its base target), and
every make started here draws its own jobs (Verilator's C++ compiles among
them) from the same jobserver. That is the calling make's under make -jN,
or else a new one of JOBS slots."""

import concurrent.futures
import os
import pathlib
import re
import select
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
LOGS = ROOT / "build" / "logs"
KNOWN = ROOT / "dv" / "known_failures.txt"
SECONDS = LOGS / "seconds.tsv"


class JobSlots:
    """Client of the GNU make jobserver. The first slot is the one this
    process already runs in, every further slot is a token of the pool."""

    def __init__(self):
        flags = os.environ.get("MAKEFLAGS", "")
        fifo = re.search(r"--jobserver-auth=fifo:(\S+)", flags)
        self.own = None
        if fifo:
            self.fd = os.open(fifo.group(1), os.O_RDWR)
        else:
            # A pipe jobserver's descriptors are not passed down reliably,
            # so without a named one a new pool is opened
            jobs = max(1, int(os.environ.get("JOBS", "2")))
            self.own = ROOT / "build" / f"jobserver.{os.getpid()}"
            self.own.parent.mkdir(parents=True, exist_ok=True)
            os.mkfifo(self.own)
            self.fd = os.open(self.own, os.O_RDWR)
            os.write(self.fd, b"+" * (jobs - 1))
            words = [word for word in flags.split()
                     if not word.startswith(("-j", "--jobserver"))]
            if words and not words[0].startswith("-") and "=" not in words[0]:
                words[0] = "-" + words[0]
            os.environ["MAKEFLAGS"] = " ".join(
                [f"-j{jobs}", f"--jobserver-auth=fifo:{self.own}"] + words)
        os.set_blocking(self.fd, False)
        self.lock = threading.Lock()
        self.free = True

    def acquire(self):
        # The own slot can come free while a token is awaited, so the pool
        # is polled instead of read with a blocking call
        while True:
            with self.lock:
                if self.free:
                    self.free = False
                    return None
            try:
                return os.read(self.fd, 1)
            except BlockingIOError:
                select.select([self.fd], [], [], 0.5)

    def release(self, token):
        if token is None:
            with self.lock:
                self.free = True
        else:
            os.write(self.fd, token)

    def close(self):
        if self.own:
            self.own.unlink(missing_ok=True)


def recorded_seconds():
    """Seconds of each target in the last run, to start the longest first."""
    if not SECONDS.exists():
        return {}
    rows = (line.split("\t") for line in SECONDS.read_text().splitlines())
    return {row[0]: float(row[1]) for row in rows if len(row) == 2}

TOTAL_RE = re.compile(r"^(?:\w+:\s*)?(\d+) passed, (\d+) failed")
FAIL_RE = re.compile(r"^FAIL[:\s]+([\w./-]+)")


def load_known():
    known = {}
    if not KNOWN.exists():
        return known
    for line in KNOWN.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        target, case = line.split()[:2]
        known.setdefault(target, set()).add(case)
    return known


def run_target(target, known):
    LOGS.mkdir(parents=True, exist_ok=True)
    log_path = LOGS / f"{target}.log"
    start = time.time()
    with open(log_path, "w") as log:
        proc = subprocess.run(["make", "--no-print-directory", target],
                              cwd=ROOT, stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, text=True)
        log.write(proc.stdout)
    seconds = time.time() - start

    counts = []
    fails = []
    for line in proc.stdout.splitlines():
        match = TOTAL_RE.match(line.strip())
        if match and not line.strip().startswith("checks:"):
            counts.append((int(match.group(1)), int(match.group(2))))
        match = FAIL_RE.match(line.strip())
        if match:
            fails.append(match.group(1))

    # A closing line that repeats the sum of the lines above it is a total
    if len(counts) > 2 and counts[-1] == tuple(map(sum, zip(*counts[:-1]))):
        counts = counts[:-1]
    passed = sum(c[0] for c in counts) if counts else None
    failed = sum(c[1] for c in counts) if counts else None

    expected = known.get(target, set())
    unknown = [case for case in fails if case not in expected]
    known_hits = [case for case in fails if case in expected]

    if passed is None:
        status = "ERROR (no closing line)"
        result = (0, 1, 0)
    elif failed and (unknown or len(fails) < failed):
        status = f"FAILED ({failed} failing)"
        result = (passed, failed - len(known_hits), len(known_hits))
    elif proc.returncode != 0 and not known_hits:
        status = f"ERROR (exit {proc.returncode})"
        result = (passed, max(failed, 1), 0)
    else:
        status = "ok" if not known_hits else f"ok, {len(known_hits)} known"
        result = (passed, 0, len(known_hits))

    report = [f"{target:<24} {status:<28} "
              f"{passed if passed is not None else '-':>6} passed "
              f"{seconds:7.1f} s   log {log_path.relative_to(ROOT)}"]
    if status.startswith(("FAILED", "ERROR")):
        report += ["    " + line for line in proc.stdout.splitlines()[-25:]]
    report += [f"    known failure: {case}" for case in known_hits]
    return result, "\n".join(report)


def run_in_slot(slots, token, target, known):
    try:
        start = time.time()
        result, report = run_target(target, known)
        return result, report, time.time() - start
    finally:
        slots.release(token)


def split_target(word):
    """'name@a+b' starts once a and b have finished. A '-known' target reuses
    the build of its base target, so it waits for that target."""
    name, _, after = word.partition("@")
    deps = [dep for dep in after.split("+") if dep]
    if name.endswith("-known"):
        deps.append(name[:-len("-known")])
    return name, deps


def main(words):
    if not words:
        print("no test targets defined")
        print("0 passed, 1 failed")
        return 1
    known = load_known()
    totals = [0, 0, 0]
    start = time.time()
    slots = JobSlots()
    seconds = {}
    plan = [split_target(word) for word in words]
    targets = [name for name, _ in plan]
    try:
        with concurrent.futures.ThreadPoolExecutor(max_workers=len(plan)) as pool:
            futures = {}
            # submit in the order given, a target with dependencies once
            # they are done, so a waiting target holds back only later ones
            for name, deps in plan:
                concurrent.futures.wait([futures[dep] for dep in deps if dep in futures])
                token = slots.acquire()
                futures[name] = pool.submit(run_in_slot, slots, token, name, known)
            for name in targets:
                result, report, seconds[name] = futures[name].result()
                print(report, flush=True)
                totals = [a + b for a, b in zip(totals, result)]
    finally:
        slots.close()
    LOGS.mkdir(parents=True, exist_ok=True)
    merged = {**recorded_seconds(), **seconds}
    SECONDS.write_text("".join(f"{target}\t{value:.1f}\n" for target, value in merged.items()))
    if totals[2]:
        print(f"{totals[2]} known failures, listed in doc/known_issues.rst")
    print(f"{len(targets)} targets in {time.time() - start:.0f} s")
    print(f"{totals[0]} passed, {totals[1]} failed")
    return 1 if totals[1] else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
