#!/usr/bin/env python3
"""Merge the coverage data of make test and report rtl/ lines, branches and cover points."""

import argparse
import collections
import os
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

COV_DIR = ROOT / "build" / "cov"
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.tsv"
TARGET = 90.0


class StepError(Exception):
    pass


def read_exclusions():
    """Rows of file, line or first-last, first line's text, reason.

    A malformed row, or a first line that does not carry the row's text, is an
    error, so a row cannot drift onto other code when lines above it move.
    """
    rows = []
    if not EXCLUSIONS.exists():
        raise StepError(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        where = f"exclusions.tsv:{number}"
        if len(fields) != 4 or not all(field.strip() for field in fields[2:]):
            raise StepError(f"{where}: expected file, lines, first line's text and a reason "
                            "separated by tabs")
        path, span, carried, reason = (field.strip() for field in fields)
        source = ROOT / path
        if not path.startswith("rtl/") or not source.is_file():
            raise StepError(f"{where}: {path} is not an RTL file")
        first, _, last = span.partition("-")
        try:
            first, last = int(first), int(last or first)
        except ValueError as error:
            raise StepError(f"{where}: bad line range {span}") from error
        lines = source.read_text().splitlines()
        if not 1 <= first <= last <= len(lines):
            raise StepError(f"{where}: lines {span} outside {path} ({len(lines)} lines)")
        # Blanks collapsed, so that the formatter realigning a line is no drift
        if " ".join(carried.split()) not in " ".join(lines[first - 1].split()):
            raise StepError(f"{where}: {path}:{first} does not carry '{carried}'")
        rows.append((path, first, last, reason, number))
    return rows


def parse_point(text):
    """One 'C' line of a Verilator data file into its key fields and count."""
    body, _, count = text.rpartition("' ")
    fields = {}
    for item in body[3:].split("\x01"):
        key, _, value = item.partition("\x02")
        fields[key] = value
    return fields, int(count)


def read_points(merged):
    """Points summed over instances, keyed by file, line, column, type and arm.

    Line and branch points count under rtl/ only, and cover properties count
    under rtl/ and dv/, so that the bind files of dv/coverage are included.
    """
    points = collections.Counter()
    for text in merged.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        fields, count = parse_point(text)
        path = fields.get("f", "")
        if os.path.isabs(path):
            path = os.path.relpath(path, ROOT)
        kind = fields.get("page", "").split("/", 1)[0]
        if not (path.startswith("rtl/") or (kind == "v_user" and path.startswith("dv/"))):
            continue
        key = (path, int(fields.get("l", "0")), fields.get("n", ""), kind,
               fields.get("o", ""))
        points[key] += count
    return points


def excluded(exclusions, path, line):
    return next((row for row in exclusions if row[0] == path and row[1] <= line <= row[2]),
                None)


def report(points, exclusions, summary, failures, unknown_rtl):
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
    out = [summary]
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


def gather(tests, known, results):
    """Data files to merge, known-issue tests left out, and tests that fail the run.

    A known-issue test counts only when it passed and so wrote its data.
    """
    reasons = {name: reason for name, passed, reason, _ in results if not passed}
    data, left_out, failures = [], [], []
    for test in tests:
        name = test[0]
        path = run_tests.data_file(name)
        binary = run_tests.sim_binary(test[1], coverage=True)
        if path.exists() and binary.exists() and path.stat().st_mtime < binary.stat().st_mtime:
            failures.append((name, f"data older than build/cov/{test[1]}/sim"))
        elif path.exists():
            data.append(path)
        elif name in known:
            left_out.append(name)
        else:
            reason = reasons.get(name, "no data file (failed or not run in make test)")
            failures.append((name, reason))
    return data, left_out, failures


def merge(data):
    """Merged data file and annotated sources, or None if a step failed."""
    merged = COV_DIR / "merged.dat"
    annotated = COV_DIR / "annotated"
    merged.unlink(missing_ok=True)
    tool = os.environ.get("VERILATOR_COVERAGE", "verilator_coverage")
    for command in ([tool, "--write", str(merged)] + [str(path) for path in data],
                    [tool, "--annotate", str(annotated), "--annotate-min", "1", str(merged)]):
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, check=False)
        if result.returncode != 0:
            print(f"ERROR {command[1]} failed:\n{result.stdout}{result.stderr}")
            return None
    return merged if merged.exists() else None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("-j", "--jobs", type=int, default=3, help="parallel tests of a subset run")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per test")
    parser.add_argument("--build-timeout", type=int, default=1800, help="seconds per build")
    parser.add_argument("names", nargs="*",
                        help="run these tests instrumented and report on them alone")
    args = parser.parse_args()

    tests = list({entry[0]: entry
                  for entry in run_tests.read_list(ROOT / "dv" / "tests.list")}.values())
    known = {entry[0] for entry in run_tests.read_list(ROOT / "dv" / "known_issues.list")}
    if args.names:
        missing = sorted(set(args.names) - {test[0] for test in tests})
        if missing:
            print(f"not in dv/tests.list: {' '.join(missing)}")
            return 1
        tests = [test for test in tests if test[0] in args.names]
    try:
        exclusions = read_exclusions()
    except StepError as error:
        print(f"ERROR {error}")
        return 1

    # A subset runs here, the whole list comes from make test
    results = []
    if args.names:
        results = run_tests.run_suite(tests, args.jobs, args, True, known)
    data, left_out, failures = gather(tests, known, results)
    if not data:
        print("ERROR no coverage data to merge")
        return 1
    merged = merge(data)
    if not merged:
        return 1

    points = read_points(merged)
    seen = {key[0] for key in points}
    sources = subprocess.run(["git", "ls-files", "rtl/*.sv"], cwd=ROOT, capture_output=True,
                             text=True, check=True).stdout.split()
    unknown_rtl = sorted(path for path in sources if path not in seen
                         and not path.endswith("_pkg.sv") and not args.names)
    summary = (f"tests: {len(data)} merged, {len(left_out)} known issues left out, "
               f"{len(failures)} without data")
    summary += "".join(f"\n  LEFT OUT {name} (known issue, no data)" for name in left_out)
    percent, total, covers, problems = report(points, exclusions, summary, failures, unknown_rtl)
    status = 0
    if failures:
        print(f"coverage FAILED: {len(failures)} test(s) wrote no usable data")
        status = 1
    if not total:
        print("coverage FAILED: no RTL coverage points")
        status = 1
    if percent < TARGET:
        print(f"coverage FAILED: {percent:.1f}% is below {TARGET:.0f}%")
        status = 1
    if not covers and not args.names:
        print("coverage FAILED: no cover points in the data")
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
