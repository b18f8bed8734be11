#!/usr/bin/env python3
"""Run tests of dv/tests.list on a gate-level build (build/gls unless told)."""

import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import time

DV = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(DV))

import run_tests  # noqa: E402


def run_vvp(image, log_dir, timeout):
    name = pathlib.Path(image).stem
    log = log_dir / f"{name}.log"
    start = time.monotonic()
    with log.open("w") as handle:
        try:
            result = subprocess.run(["vvp", "-n", image], stdout=handle, stderr=subprocess.STDOUT,
                                    timeout=timeout, check=False)
        except subprocess.TimeoutExpired:
            return name, False, f"timeout after {timeout} s", time.monotonic() - start
    elapsed = time.monotonic() - start
    lines = log.read_text(errors="replace").splitlines()
    if result.returncode != 0:
        return name, False, f"exit status {result.returncode}", elapsed
    if any(run_tests.BAD_LINE.match(line) for line in lines):
        return name, False, "error in log", elapsed
    if not any(line.strip() == "TEST PASSED" for line in lines):
        return name, False, "no TEST PASSED line", elapsed
    return name, True, "", elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=2, help="tests run in parallel")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--target", default="gls", help="build folder of the Verilator image")
    parser.add_argument("--vvp", action="append", default=[], help="Icarus image to run as well")
    parser.add_argument("names", nargs="+", help="tests to run")
    args = parser.parse_args()

    # Same plusargs and seeds as the RTL run
    listed = {entry[0]: entry for entry in run_tests.read_list(DV / "tests.list")}
    missing = [name for name in args.names if name not in listed]
    for name in missing:
        print(f"FAIL  {name} not in dv/tests.list")
    tests = [[name, args.target] + listed[name][2:] for name in args.names if name in listed]

    log_dir = DV.parent / "build" / args.target / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    failed = len(missing)
    total = len(args.names) + len(args.vvp)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run_tests.run, test, log_dir, args.timeout) for test in tests]
        futures += [pool.submit(run_vvp, image, log_dir, args.timeout) for image in args.vvp]
        for future in concurrent.futures.as_completed(futures):
            name, passed, reason, elapsed = future.result()
            detail = "" if passed else f" {reason}, build/{args.target}/logs/{name}.log"
            print(f"{'PASS' if passed else 'FAIL':5} {name} ({elapsed:.1f} s){detail}", flush=True)
            failed += 0 if passed else 1

    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
