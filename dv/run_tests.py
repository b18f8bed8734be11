#!/usr/bin/env python3
"""Build and run the tests of dv/tests.list and print 'N passed, N failed'."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time
import zlib

ROOT = pathlib.Path(__file__).resolve().parent.parent
BAD_LINE = re.compile(r"^(\[[^\]]*\]\s*)?(%Error|%Fatal|ERROR|FATAL)")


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
    return limits[0] if limits else 0


def build(target, log_dir, timeout):
    log = log_dir / f"build_{target}.log"
    with log.open("w") as handle:
        try:
            result = subprocess.run(["make", "--no-print-directory", "build", f"TB={target}"],
                                    cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
            return result.returncode == 0
        except subprocess.TimeoutExpired:
            return False


def run(test, log_dir, timeout):
    name, target, plusargs = test[0], test[1], test[2:]
    binary = ROOT / "build" / target / "sim"
    if not any(arg.startswith("+verilator+seed+") for arg in plusargs):
        plusargs = plusargs + [f"+verilator+seed+{zlib.crc32(name.encode()) % 1000000 + 1}"]
    command = [str(binary), "+verilator+rand+reset+2"] + plusargs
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
    return name, True, "", elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=1, help="tests run in parallel")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds per build")
    parser.add_argument("--tests", default="dv/tests.list", help="test list")
    parser.add_argument("--known", default="dv/known_issues.list", help="known issues list")
    parser.add_argument("names", nargs="*", help="run only these tests")
    args = parser.parse_args()

    tests = read_list(ROOT / args.tests)
    known = {entry[0]: " ".join(entry[1:]) for entry in read_list(ROOT / args.known)}
    if args.names:
        tests = [test for test in tests if test[0] in args.names]
    log_dir = ROOT / "build" / "tests"
    log_dir.mkdir(parents=True, exist_ok=True)

    # Builds first, one at a time, since each one uses every core
    built = {}
    for target in dict.fromkeys(test[1] for test in tests):
        built[target] = build(target, log_dir, args.build_timeout)
        if not built[target]:
            print(f"BUILD FAILED {target} (build/tests/build_{target}.log)", flush=True)

    # Top-level tests are the longest, and their watchdog tells their length,
    # so they start first, longest first, to keep the tail short
    queue = sorted(tests, key=lambda test: (test[1] != "top", -watchdog_us(test)))
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = []
        for test in queue:
            if built[test[1]]:
                futures.append(pool.submit(run, test, log_dir, args.timeout))
            else:
                results.append((test[0], False, "build failed", 0.0))
                status = "KNOWN" if test[0] in known else "FAIL"
                print(f"{status:5} {test[0]} build failed, build/tests/build_{test[1]}.log")
        for future in concurrent.futures.as_completed(futures):
            results.append(future.result())
            name, passed, reason, elapsed = results[-1]
            status = "PASS" if passed else ("KNOWN" if name in known else "FAIL")
            detail = f" {reason}, build/tests/{name}.log" if not passed else ""
            print(f"{status:5} {name} ({elapsed:.1f} s){detail}", flush=True)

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
