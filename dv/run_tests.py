#!/usr/bin/env python3
"""Build and run the tests of dv/tests.list and print 'N passed, N failed'."""

import argparse
import itertools
import pathlib
import queue
import re
import subprocess
import sys
import threading
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
BAD_LINE = re.compile(r"^(\[[^\]]*\]\s*)?(%Error|%Fatal|ERROR|FATAL)")
DATA_DIR = ROOT / "build" / "cov" / "data"

# The top bench's watchdog when a test names none
TOP_LIMIT_US = 15000


def read_list(path):
    entries = []
    if not path.exists():
        return entries
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            entries.append(line.split())
    return entries


def watchdog_us(test):
    limits = [int(arg.split("=", 1)[1]) for arg in test[2:] if arg.startswith("+limit_us=")]
    if limits:
        return limits[0]
    return TOP_LIMIT_US if test[1] == "top" else 0


def sim_binary(target, coverage):
    return ROOT / "build" / ("cov" if coverage else "") / target / "sim"


def data_file(name):
    return DATA_DIR / f"{name}.dat"


def build(target, log_dir, timeout, coverage=False, jobs=0):
    log = log_dir / f"build_{target}.log"
    command = ["make", "--no-print-directory", "build", f"TB={target}"]
    if coverage:
        command.append("COVERAGE=1")
    if jobs:
        command.append(f"SIM_JOBS={jobs}")
    with log.open("w") as handle:
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
            return result.returncode == 0
        except subprocess.TimeoutExpired:
            return False


def run(test, log_dir, timeout, binary=None, data=None):
    """Pass means exit status 0, no error line and a TEST PASSED line.

    With a data file named, the test also has to write its coverage data,
    which is kept only when it passes.
    """
    name, target, plusargs = test[0], test[1], test[2:]
    binary = binary or ROOT / "build" / target / "sim"
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        plusargs = plusargs + [f"+verilator+seed+{zlib.crc32(name.encode()) % 1000000 + 1}"]
    command = [str(binary), "+verilator+rand+reset+2"] + plusargs
    if data:
        partial = data.with_name(data.name + ".part")
        data.unlink(missing_ok=True)
        partial.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{partial}")
    log = log_dir / f"{name}.log"
    start = time.monotonic()
    if not binary.exists():
        log.write_text("no simulator binary\n")
        return name, False, "missing build", 0.0
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
            code = result.returncode
        except subprocess.TimeoutExpired:
            return name, False, f"timeout after {timeout} s", time.monotonic() - start
    elapsed = time.monotonic() - start
    lines = log.read_text(errors="replace").splitlines()[1:]
    if code != 0:
        return name, False, f"exit status {code}", elapsed
    if any(BAD_LINE.match(line) for line in lines):
        return name, False, "error in log", elapsed
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return name, False, "no TEST PASSED line", elapsed
    if data:
        if not partial.exists():
            return name, False, "no coverage data written", elapsed
        partial.rename(data)
    return name, True, "", elapsed


def run_suite(tests, jobs, args, coverage, known):
    """Build every bench once and run its tests, returning one result per test.

    The top bench builds first on every core, since its tests are the
    longest. Then one pool of single-core workers builds the unit benches,
    runs the top-level tests by watchdog, longest first, and runs each unit
    bench's tests once it is built, so no core waits for a build it does
    not need.
    """
    log_dir = ROOT / "build" / "tests"
    log_dir.mkdir(parents=True, exist_ok=True)
    if coverage:
        DATA_DIR.mkdir(parents=True, exist_ok=True)
        for test in tests:
            data_file(test[0]).unlink(missing_ok=True)
    work = queue.PriorityQueue()
    results = queue.Queue()
    order = itertools.count()
    by_length = sorted(tests, key=lambda test: -watchdog_us(test))

    def build_task(target, build_jobs=1):
        start = time.monotonic()
        try:
            built = build(target, log_dir, args.build_timeout, coverage, build_jobs)
        except OSError:
            built = False
        if built:
            print(f"BUILT {target} ({time.monotonic() - start:.0f} s)", flush=True)
        else:
            print(f"BUILD FAILED {target} (build/tests/build_{target}.log)", flush=True)
        for test in by_length:
            if test[1] != target:
                continue
            if not built:
                results.put((test[0], False, "build failed", 0.0))
            else:
                work.put((1 if target == "top" else 2, next(order), run_task, test))

    def run_task(test):
        data = data_file(test[0]) if coverage else None
        try:
            results.put(run(test, log_dir, args.timeout, sim_binary(test[1], coverage), data))
        except OSError as error:
            results.put((test[0], False, f"runner error: {error}", 0.0))

    def worker():
        while True:
            _, _, task, item = work.get()
            if task is None:
                return
            task(item)

    targets = list(dict.fromkeys(test[1] for test in tests))
    if "top" in targets:
        build_task("top", build_jobs=0)
    for target in targets:
        if target != "top":
            work.put((0, next(order), build_task, target))
    threads = [threading.Thread(target=worker, daemon=True) for _ in range(max(1, jobs))]
    for thread in threads:
        thread.start()

    done = []
    for _ in tests:
        done.append(results.get())
        name, passed, reason, elapsed = done[-1]
        status = "PASS" if passed else ("KNOWN" if name in known else "FAIL")
        detail = f" {reason}, build/tests/{name}.log" if not passed else ""
        print(f"{status:5} {name} ({elapsed:.1f} s){detail}", flush=True)
    for _ in threads:
        work.put((9, next(order), None, None))
    return done


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=1, help="tests run in parallel")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds per build")
    parser.add_argument("--tests", default="dv/tests.list", help="test list")
    parser.add_argument("--known", default="dv/known_issues.list", help="known issues list")
    parser.add_argument("--coverage", action="store_true",
                        help="build into build/cov and keep each passing test's coverage data")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    tests = read_list(ROOT / args.tests)
    known = {entry[0]: " ".join(entry[1:]) for entry in read_list(ROOT / args.known)}
    if args.names:
        tests = [test for test in tests if test[0] in args.names]
    results = run_suite(tests, args.jobs, args, args.coverage, known)

    passed = sum(1 for result in results if result[1])
    failed = [result[0] for result in results if not result[1]]
    unexpected = [name for name in failed if name not in known]
    for name in failed:
        if name in known:
            print(f"known issue: {name}: {known[name]}")
    for name, passed_now, _, _ in results:
        if passed_now and name in known:
            print(f"known issue now passes: {name}")
    # Listed known issues are reported above and kept out of the failed count
    print(f"{passed} passed, {len(unexpected)} failed")
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
