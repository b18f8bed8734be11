#!/usr/bin/env python3
"""Line, branch and cover-point coverage of rtl/ over the tests of dv/tests.list."""

import argparse
import collections
import itertools
import os
import pathlib
import queue
import shlex
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from run_tests import BAD_LINE, read_list  # noqa: E402

COV_DIR = ROOT / "build" / "cov"
DATA_DIR = COV_DIR / "data"
LOG_DIR = COV_DIR / "logs"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.tsv"
TARGET = 90.0


class StepError(Exception):
    pass


def read_exclusions():
    """Rows of file, line or first-last, reason; a malformed row is an error."""
    rows = []
    if not EXCLUSIONS.exists():
        raise StepError(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        where = f"exclusions.tsv:{number}"
        if len(fields) != 3 or not fields[2].strip():
            raise StepError(f"{where}: expected file, lines and a reason separated by tabs")
        path, span, reason = (field.strip() for field in fields)
        source = ROOT / path
        if not path.startswith("rtl/") or not source.is_file():
            raise StepError(f"{where}: {path} is not an RTL file")
        first, _, last = span.partition("-")
        try:
            first, last = int(first), int(last or first)
        except ValueError as error:
            raise StepError(f"{where}: bad line range {span}") from error
        length = len(source.read_text().splitlines())
        if not 1 <= first <= last <= length:
            raise StepError(f"{where}: lines {span} outside {path} ({length} lines)")
        rows.append((path, first, last, reason, number))
    return rows


def build(bench, flags, jobs, timeout):
    mdir = COV_DIR / bench
    log = LOG_DIR / f"build_{bench}.log"
    command = (["nice", os.environ.get("VERILATOR", "verilator")] + flags +
               ["--coverage-line", "--coverage-user", "-j", str(jobs), "--build-jobs", str(jobs),
                "--Mdir", str(mdir),
                "-o", "sim", "--top-module", f"tb_{bench}", "-f", f"dv/tb/{bench}/tb.f",
                "rtl/lint/verilator.vlt"])
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return False
    return result.returncode == 0 and (mdir / "sim").exists()


def run(test, timeout):
    """Same pass rule as make test; the data file is kept only for a pass."""
    name, bench, plusargs = test[0], test[1], test[2:]
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        plusargs = plusargs + [f"+verilator+seed+{zlib.crc32(name.encode()) % 1000000 + 1}"]
    data = DATA_DIR / f"{name}.dat"
    partial = DATA_DIR / f"{name}.dat.part"
    data.unlink(missing_ok=True)
    partial.unlink(missing_ok=True)
    command = ["nice", str(COV_DIR / bench / "sim"), "+verilator+rand+reset+2"] + plusargs
    command.append(f"+verilator+coverage+file+{partial}")
    log = LOG_DIR / f"{name}.log"
    start = time.monotonic()
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return name, f"timeout after {timeout} s", time.monotonic() - start
    elapsed = time.monotonic() - start
    lines = log.read_text(errors="replace").splitlines()[1:]
    if result.returncode != 0:
        return name, f"exit status {result.returncode}", elapsed
    if any(BAD_LINE.match(line) for line in lines):
        return name, "error in log", elapsed
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return name, "no TEST PASSED line", elapsed
    if not partial.exists():
        return name, "no coverage data written", elapsed
    partial.rename(data)
    return name, "", elapsed


def parse_point(text):
    """One 'C' line of a Verilator data file into its key fields and count."""
    body, _, count = text.rpartition("' ")
    fields = {}
    for item in body[3:].split("\x01"):
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields, int(count)


def read_points(merged):
    """Points summed over instances, keyed by file, line, column, type and arm."""
    points = collections.Counter()
    for text in merged.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        fields, count = parse_point(text)
        path = fields.get("f", "")
        if os.path.isabs(path):
            path = os.path.relpath(path, ROOT)
        if not path.startswith("rtl/"):
            continue
        kind = fields.get("page", "").split("/", 1)[0]
        key = (path, int(fields.get("l", "0")), fields.get("n", ""), kind,
               fields.get("o", ""))
        points[key] += count
    return points


def excluded(exclusions, path, line):
    return next((row for row in exclusions if row[0] == path and row[1] <= line <= row[2]),
                None)


def report(points, exclusions, tests, failures, unknown_rtl):
    """Write report.txt and return the total line figure and any gate failures."""
    per_file = collections.defaultdict(lambda: [0, 0, 0, []])
    covers = []
    used_rows = collections.Counter()
    problems = []
    notes = []
    for (path, line, column, kind, arm), count in sorted(points.items()):
        if kind == "v_user":
            covers.append((path, line, arm, count))
            continue
        row = excluded(exclusions, path, line)
        entry = per_file[path]
        if row:
            used_rows[row[4]] += 1
            entry[2] += 1
            if count:
                notes.append(f"{path}:{line} is excluded (exclusions.tsv:{row[4]}) but was hit")
            continue
        entry[1] += 1
        if count:
            entry[0] += 1
        else:
            entry[3].append(f"{line}:{arm}")
    # A row of a file that no bench of this run instantiates cannot be checked
    seen = {key[0] for key in points}
    for row in exclusions:
        if row[0] in seen and not used_rows[row[4]]:
            problems.append(f"exclusions.tsv:{row[4]} ({row[0]} {row[1]}-{row[2]}) matches no point")

    hit = sum(entry[0] for entry in per_file.values())
    total = sum(entry[1] for entry in per_file.values())
    percent = 100.0 * hit / total if total else 0.0
    out = [f"tests run: {len(tests)}, failed: {len(failures)}"]
    out += [f"  FAIL {name}: {reason}" for name, reason in failures]
    out += ["", f"{'file':44} {'hit':>6} {'points':>6} {'excl':>5} {'line %':>7}"]
    units = collections.defaultdict(lambda: [0, 0])
    for path, (file_hit, file_total, file_excluded, _) in sorted(per_file.items()):
        share = 100.0 * file_hit / file_total if file_total else 100.0
        out.append(f"{path:44} {file_hit:6} {file_total:6} {file_excluded:5} {share:7.1f}")
        unit = path.split("/")[1]
        units[unit][0] += file_hit
        units[unit][1] += file_total
    out += ["", f"{'unit':12} {'hit':>6} {'points':>6} {'line %':>7}"]
    for unit, (unit_hit, unit_total) in sorted(units.items()):
        out.append(f"{unit:12} {unit_hit:6} {unit_total:6} "
                   f"{100.0 * unit_hit / unit_total if unit_total else 100.0:7.1f}")
    out += ["", f"TOTAL line and branch coverage {hit}/{total} = {percent:.1f}% "
            f"(target {TARGET:.0f}%)"]
    covered = sum(1 for cover in covers if cover[3])
    out.append(f"cover points hit {covered}/{len(covers)}")
    out += [f"  {'hit' if count else 'MISSED'} {path}:{line} {arm} ({count})"
            for path, line, arm, count in covers]
    if unknown_rtl:
        out += ["", "RTL files with no coverage point in any bench:"]
        out += [f"  {path}" for path in unknown_rtl]
    out += ["", "uncovered points, least-covered files first (line:arm):"]
    ranked = sorted(per_file.items(), key=lambda item: item[1][0] / max(item[1][1], 1))
    for path, (_, _, _, missed) in ranked:
        if missed:
            out.append(f"  {path}: {' '.join(missed)}")
    # Random initial state can take a combinational default arm before reset
    if notes:
        out += ["", "excluded points that were hit (check their reasons):"]
        out += [f"  {note}" for note in notes]
    if problems:
        out += ["", "exclusion problems:"] + [f"  {problem}" for problem in problems]
    (COV_DIR / "report.txt").write_text("\n".join(out) + "\n")
    print("\n".join(out))
    return percent, total, covers, problems


def simulated_time(test):
    """The +limit_us of a test, to start the longest ones first."""
    limits = [arg.split("=", 1)[1] for arg in test[2:] if arg.startswith("+limit_us=")]
    return int(limits[0]) if limits and limits[0].isdigit() else 0


def run_all(benches, tests, flags, args):
    """After the top bench, builds and tests share one pool of single-job workers.

    A bench's tests are queued as soon as it is built. The unit benches and
    their short tests go ahead of the top-level tests, so a run cut short
    still has every unit bench in its figures.
    """
    work = queue.PriorityQueue()
    results = queue.Queue()
    order = itertools.count()

    def build_task(bench):
        start = time.monotonic()
        built = build(bench, flags, args.jobs if bench == "top" else 1, args.build_timeout)
        state = "BUILT" if built else "BUILD FAILED"
        print(f"{state} {bench} ({time.monotonic() - start:.0f} s)", flush=True)
        for test in tests:
            if test[1] != bench:
                continue
            if not built:
                results.put((test[0], "build failed", 0.0))
            elif args.resume and (DATA_DIR / f"{test[0]}.dat").exists():
                results.put((test[0], "", -1.0))
            else:
                work.put((2 if bench == "top" else 0, next(order), run_task, test))

    def run_task(test):
        results.put(run(test, args.timeout))

    def worker():
        while True:
            _, _, task, item = work.get()
            if task is None:
                return
            task(item)

    # The top bench is the largest build, so it builds alone on every job
    if "top" in benches:
        build_task("top")
    for bench in benches:
        if bench != "top":
            work.put((1, next(order), build_task, bench))
    threads = [threading.Thread(target=worker, daemon=True) for _ in range(max(1, args.jobs))]
    for thread in threads:
        thread.start()
    failures = []
    for _ in tests:
        name, reason, elapsed = results.get()
        if reason:
            failures.append((name, reason))
        if elapsed < 0:
            print(f"KEPT  {name} (data of an earlier pass)", flush=True)
            continue
        state = "FAIL" if reason else "PASS"
        detail = f" {reason}, build/cov/logs/{name}.log" if reason else ""
        print(f"{state:5} {name} ({elapsed:.0f} s){detail}", flush=True)
    for _ in threads:
        work.put((9, next(order), None, None))
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=3, help="parallel tests and build jobs")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=3600, help="seconds per build")
    parser.add_argument("--flags", default="", help="Verilator flags of the simulation build")
    parser.add_argument("--no-run", action="store_true",
                        help="report from the data files already in build/cov/data")
    parser.add_argument("--resume", action="store_true",
                        help="keep the data file of a test that passed in an earlier run")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    tests = list({entry[0]: entry for entry in read_list(ROOT / "dv" / "tests.list")}.values())
    known = {entry[0] for entry in read_list(ROOT / "dv" / "known_issues.list")}
    if args.names:
        missing = sorted(set(args.names) - {test[0] for test in tests})
        if missing:
            print(f"not in dv/tests.list: {' '.join(missing)}")
            return 1
        tests = [test for test in tests if test[0] in args.names]
    skipped = [test[0] for test in tests if test[0] in known]
    tests = [test for test in tests if test[0] not in known]
    for name in skipped:
        print(f"SKIP  {name} (known issue)")
    COV_DIR.mkdir(parents=True, exist_ok=True)
    DATA_DIR.mkdir(exist_ok=True)
    LOG_DIR.mkdir(exist_ok=True)
    try:
        exclusions = read_exclusions()
    except StepError as error:
        print(f"ERROR {error}")
        return 1

    # Top-level tests are the longest, so they are queued first
    benches = list(dict.fromkeys(test[1] for test in tests))
    benches.sort(key=lambda bench: bench != "top")
    tests.sort(key=lambda test: (test[1] != "top", -simulated_time(test)))
    failures = []
    if not args.no_run:
        failures += run_all(benches, tests, shlex.split(args.flags), args)
    data = []
    for test in tests:
        path = DATA_DIR / f"{test[0]}.dat"
        if path.exists():
            data.append(path)
        elif args.no_run:
            failures.append((test[0], "no data file"))
    if not data:
        print("ERROR no coverage data to merge")
        return 1

    # Merge and annotate
    merged = COV_DIR / "merged.dat"
    annotated = COV_DIR / "annotated"
    tool = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    for command in ([tool, "--write", str(merged)] + [str(path) for path in data],
                    [tool, "--annotate", str(annotated), "--annotate-min", "1", str(merged)]):
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, check=False)
        if result.returncode != 0:
            print(f"ERROR {command[1]} failed:\n{result.stdout}{result.stderr}")
            return 1

    points = read_points(merged)
    seen = {key[0] for key in points}
    sources = subprocess.run(["git", "ls-files", "rtl/*.sv"], cwd=ROOT, capture_output=True,
                             text=True, check=True).stdout.split()
    unknown_rtl = sorted(path for path in sources
                         if path not in seen and not path.endswith("_pkg.sv"))
    percent, total, covers, problems = report(points, exclusions, tests, failures, unknown_rtl)
    status = 0
    if failures:
        print(f"coverage FAILED: {len(failures)} test(s) did not pass")
        status = 1
    if not total:
        print("coverage FAILED: no RTL coverage points")
        status = 1
    if percent < TARGET:
        print(f"coverage FAILED: {percent:.1f}% is below {TARGET:.0f}%")
        status = 1
    if any(not cover[3] for cover in covers):
        print("coverage FAILED: a cover point was never hit")
        status = 1
    if problems:
        print("coverage FAILED: exclusions.tsv does not match the RTL")
        status = 1
    if args.names:
        print("note: a test subset was run, so the figures cover that subset only")
    print("report in build/cov/report.txt, annotated sources in build/cov/annotated")
    return status


if __name__ == "__main__":
    sys.exit(main())
