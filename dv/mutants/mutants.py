#!/usr/bin/env python3
"""Planted RTL faults: draw lines into the table, or run the table.

Every row of mutants.tsv is a deliberate test bug. It is applied to a copy of
the repository, never to the product, and the row's test must fail on it.
"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("drop-invert", r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|busy|enable|en_|_en\b|grant|req|full|empty|stall|"
    r"\bif\b|case|count|ptr|done|first|last|lock|drain|halt|mode|flag"
)


def candidate_lines(unit):
    """Lines of a unit's RTL that carry logic and at least one operator."""
    rows = []
    folder = os.path.join(ROOT, "rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join("rtl", unit, name)
        with open(os.path.join(ROOT, path)) as handle:
            in_assert = False
            for number, text in enumerate(handle, start=1):
                code = text.split("//")[0].rstrip()
                if "`SX_" in code:
                    in_assert = True
                if in_assert:
                    if code.endswith(")"):
                        in_assert = False
                    continue
                if not code.strip() or re.match(r"\s*(input|output|logic|localparam|parameter|typedef|import|module|`)", code):
                    continue
                if "=" not in code and "if" not in code and "?" not in code:
                    continue
                # Reset branches and loop headers make no useful faults
                if "rst" in code or re.match(r"\s*for\s*\(", code):
                    continue
                for _, pattern, _ in OPERATORS:
                    if re.search(pattern, code):
                        kind = "control" if CONTROL_WORDS.search(code) else "data"
                        rows.append((path, number, kind, text.rstrip("\n")))
                        break
    return rows


def mutate(text):
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            new = code[: match.start()] + replacement + code[match.end():]
            return name, new + sep + comment
    return None, None


def shuf(items, count, seed):
    """Draw with coreutils shuf and a fixed random source."""
    source = os.path.join(ROOT, "build", "mutants", "seed-%s" % seed)
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "wb") as handle:
        handle.write((seed * 4096).encode())
    lines = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + source],
        input=lines, capture_output=True, text=True, check=True)
    return [items[int(index)] for index in result.stdout.split()]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        lines = [line.rstrip("\n") for line in handle if not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines if line]


def within(candidate, ranges):
    """Whether a candidate line lies in one of the FILE[:FIRST-LAST] ranges."""
    if not ranges:
        return True
    for text in ranges:
        path, _, span = text.partition(":")
        first, _, last = span.partition("-")
        if candidate[0] == path and int(first or 1) <= candidate[1] <= int(last or candidate[1]):
            return True
    return False


def draw(args):
    rows = read_table()
    next_id = max([int(row["id"][1:]) for row in rows] + [args.first_id - 1]) + 1
    taken = {(row["file"], row["line"]) for row in rows}
    added = []
    for kind, count in (("control", args.count - args.count // 2), ("data", args.count // 2)):
        pool = [c for c in candidate_lines(args.unit) if c[2] == kind and (c[0], str(c[1])) not in taken
                and within(c, args.only)]
        for path, number, _, text in shuf(pool, count, args.seed + kind):
            _, new = mutate(text)
            added.append({
                "id": "M%02d" % next_id, "unit": args.unit, "file": path, "line": str(number),
                "class": kind, "old": text.strip(), "new": new.strip(), "test": args.test,
            })
            next_id += 1
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
            handle.write("#" + "\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in added:
        print("\t".join(row[column] for column in COLUMNS))


def tests_by_name():
    tests = {}
    with open(os.path.join(ROOT, "dv", "tests.list")) as handle:
        for line in handle:
            fields = line.split("#")[0].split()
            if fields:
                tests[fields[0]] = (fields[1], fields[2:])
    return tests


def read_equivalent():
    """Rows whose survival is answered by an equivalence proof, with reasons."""
    path = os.path.join(ROOT, "dv", "mutants", "equivalent.tsv")
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        rows = [line.rstrip("\n").split("\t", 1) for line in handle if line.strip() and not line.startswith("#")]
    return {row[0]: row[1] for row in rows}


def prove_equivalent(row, work, timeout):
    """Run eqy on the row's module, original against mutated."""
    proof = os.path.join(work, "equiv")
    shutil.rmtree(proof, ignore_errors=True)
    os.makedirs(proof)
    with open(os.path.join(ROOT, row["file"])) as handle:
        top = re.search(r"^module\s+(\w+)", handle.read(), re.M).group(1)
    # Packages first, then every module of the unit and of rtl/common, so that
    # a module with submodules elaborates. Only the gate side reads the mutant.
    # The submodules are the same on both sides, so we keep them as boxes whose
    # outputs are free, which proves the mutated module for any submodule.
    def listing(folder):
        return [os.path.join("rtl", folder, name)
                for name in sorted(os.listdir(os.path.join(ROOT, "rtl", folder))) if name.endswith(".sv")]
    files = listing("common") + listing(row["unit"])
    packages = [name for name in files if name.endswith("_pkg.sv")]
    packages.sort(key=lambda name: name != os.path.join("rtl", "common", "sx_pkg.sv"))
    files = packages + [name for name in files if not name.endswith("_pkg.sv")]
    include = "-I " + os.path.join(ROOT, "rtl", "common")
    sections = []
    for side, base in (("gold", ROOT), ("gate", work)):
        sources = [os.path.join(base if name == row["file"] else ROOT, name) for name in files]
        sections.append("[%s]\nread_slang --best-effort-hierarchy -DSYNTHESIS %s %s --top %s\n"
                        "hierarchy -top %s\nblackbox =* =%s %%d\nprep -top %s\nmemory_map\n"
                        % (side, include, " ".join(sources), top, top, top, top))
    with open(os.path.join(proof, "proof.eqy"), "w") as handle:
        handle.write("\n".join(sections) + "\n[strategy sat]\nuse sat\n")
    try:
        result = subprocess.run(["eqy", "-j", "4", "-f", "proof.eqy"], cwd=proof, capture_output=True,
                                text=True, timeout=2 * timeout, env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0 and "DONE (PASS" in result.stdout


def run_one(row, tests, timeout, equivalent=None):
    work = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for folder in ("rtl", "dv", "syn"):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
    shutil.copy(os.path.join(ROOT, "Makefile"), work)
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # Edits above the line move it; a unique copy of its text still counts
        matches = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row["id"], "line gone"
        number = matches[0]
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)
    bench, plusargs = tests[row["test"]]
    build = subprocess.run(["make", "-s", "build", "TB=" + bench], cwd=work,
                           capture_output=True, text=True)
    if build.returncode != 0:
        return row["id"], "build error"
    try:
        run = subprocess.run([os.path.join(work, "build", bench, "sim")] + plusargs, cwd=work,
                             capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row["id"], "wall-clock timeout"
    log = run.stdout + run.stderr
    if run.returncode == 0 and "TEST PASSED" in log:
        if equivalent and row["id"] in equivalent and prove_equivalent(row, work, timeout):
            return row["id"], "equivalent"
        return row["id"], "survived"
    return row["id"], "killed"


def read_waivers():
    """Survivors shown equivalent, at most two, each with its reason."""
    path = os.path.join(ROOT, "dv", "mutants", "waivers.tsv")
    if not os.path.exists(path):
        return {}
    with open(path) as handle:
        rows = [line.rstrip("\n").split("\t", 1) for line in handle if line.strip() and not line.startswith("#")]
    if len(rows) > 2:
        raise SystemExit("more than two waived mutants")
    return {row[0]: row[1] for row in rows}


def run(args):
    rows = [row for row in read_table() if not args.units or row["unit"] in args.units]
    waivers = read_waivers()
    equivalent = read_equivalent()
    tests = tests_by_name()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for mutant, outcome in pool.map(lambda row: run_one(row, tests, args.timeout, equivalent), rows):
            results[mutant] = outcome
            print("%s %s" % (mutant, outcome), flush=True)
    for mutant, outcome in sorted(results.items()):
        if outcome == "survived" and mutant in waivers:
            results[mutant] = "waived"
            print("%s waived: %s" % (mutant, waivers[mutant]))
    counts = {kind: sum(1 for outcome in results.values() if outcome == kind)
              for kind in ("killed", "equivalent", "waived")}
    failed = len(results) - sum(counts.values())
    print("mutants: %d killed, %d proved equivalent, %d waived, %d not killed"
          % (counts["killed"], counts["equivalent"], counts["waived"], failed))
    return 0 if failed == 0 and results else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("unit")
    draw_parser.add_argument("count", type=int)
    draw_parser.add_argument("test")
    draw_parser.add_argument("--seed", default="sx")
    draw_parser.add_argument("--only", action="append", metavar="FILE[:FIRST-LAST]",
                             help="draw only from these files or line ranges (repeatable)")
    draw_parser.add_argument("--first-id", type=int, default=1,
                             help="lowest id to give, for a block of ids kept apart from other draws")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("units", nargs="*")
    run_parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count())
    run_parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
