#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

A mutant is killed when its test fails. A build error or a wall-clock
time-out is not a kill, and a row whose line is gone is reported, not run.
Exits non-zero when any mutant survives that the waiver list does not name.
"""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys
import time
from pathlib import Path

COPY = ["Makefile", "rtl", "dv", "sw", "syn"]
# How far a repeated line may have moved from its recorded number
SEARCH_WINDOW = 10
# The copy's make runs alone, outside the jobserver of the make that called us.
BUILD_ENV = {key: value for key, value in os.environ.items()
             if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
# Tests from the longest row to the shortest, so that a parallel run does not
# end on a long one; a test missing here goes last
TEST_ORDER = ["mutant-spec", "mutant-fp", "mutant-mlp", "mutant-top", "mutant-debug", "unit-lsu", "unit-spec", "mutant-fpu", "unit-fetch",
              "unit-pipe", "unit-mmu", "unit-priv", "unit-decode"]
FIELDS = ["id", "unit", "test", "verdict", "build_seconds", "test_seconds", "detail"]


def load_rows(table, units):
    rows = list(csv.DictReader((line for line in open(table) if not line.startswith("#")), delimiter="\t"))
    if units:
        wanted = set(units.split(","))
        rows = [row for row in rows if row["unit"] in wanted]
    rank = {test: index for index, test in enumerate(TEST_ORDER)}
    return sorted(rows, key=lambda row: rank.get(row["test"], len(TEST_ORDER)))


def copy_tree(work, seeds):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in COPY:
        source = Path(item)
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, work / item)

    # Programs and vectors that do not depend on the RTL are copied in with
    # their times, so the copy's make finds them up to date
    for seed in seeds:
        source, target = seed.split("=", 1)
        source = Path(source)
        if source.is_dir():
            shutil.copytree(source, work / target, dirs_exist_ok=True)
        elif source.exists():
            (work / target).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, work / target)


def find_line(lines, text, recorded):
    """Index of the row's line: its text if it occurs once in the file, else
    the occurrence nearest to the recorded number within the window."""
    matches = [i for i, line in enumerate(lines) if line.strip() == text]
    if len(matches) > 1:
        matches = [i for i in matches if abs(i - recorded) <= SEARCH_WINDOW]
    if not matches:
        return None
    return min(matches, key=lambda i: abs(i - recorded))


def run_one(row, root, timeout, seeds):
    work = root / row["id"]
    copy_tree(work, seeds)

    # The line is found by its text, so that edits elsewhere in the file do
    # not lose it
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = find_line(lines, row["old"], int(row["line"]) - 1)
    if index is None:
        return "gone", "line no longer in the file", 0, 0
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    start = time.monotonic()
    try:
        result = subprocess.run(["make", "-s", f"{row['test']}-build"], cwd=work,
                                env=BUILD_ENV, capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", f"build not done within {timeout} s", time.monotonic() - start, 0
    built = time.monotonic()
    if result.returncode != 0:
        return "build-error", (result.stdout + result.stderr)[-400:], built - start, 0
    try:
        test = subprocess.run(["make", "-s", row["test"]], cwd=work, env=BUILD_ENV,
                              capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout", f"no result within {timeout} s", built - start, time.monotonic() - built
    tested = time.monotonic()
    if test.returncode != 0:
        return "killed", "", built - start, tested - built
    return "survived", (test.stdout + test.stderr)[-400:], built - start, tested - built


def result_line(row, verdict, detail, build_seconds, test_seconds):
    last = detail.strip().splitlines()[-1] if detail.strip() else ""
    return "\t".join([row["id"], row["unit"], row["test"], verdict, f"{build_seconds:.0f}",
                      f"{test_seconds:.0f}", last.replace("\t", " ")])


def report(rows, results, waived):
    """Print one line per row and the totals; return the exit status."""
    if not rows:
        print("no mutant rows selected")
        return 1
    killed = 0
    bad = []
    for row in rows:
        fields = results.get(row["id"])
        if fields is None:
            fields = dict(id=row["id"], unit=row["unit"], test=row["test"], verdict="no-result",
                          build_seconds="0", test_seconds="0", detail="the row did not report")
        verdict = fields["verdict"]
        note = ""
        if verdict == "killed":
            killed += 1
        elif row["id"] in waived:
            note = "  waived"
        else:
            bad.append(row["id"])
        print(f"{row['id']} {row['unit']:8} {row['test']:14} {verdict:11} "
              f"build {fields['build_seconds']:>4} s test {fields['test_seconds']:>4} s"
              + (f"  {fields['detail']}" if verdict != "killed" and fields["detail"] else "") + note)
    print(f"{killed} passed, {len(rows) - killed} failed")
    if bad:
        print("not killed and not waived: " + " ".join(bad))
        return 1
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--units", help="comma-separated units to run (default: all)")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--root", default="build/mutants", help="folder of the copies")
    parser.add_argument("--seed", action="append", default=[],
                        help="SOURCE=PATH: copy a built file or folder into each copy at PATH")
    parser.add_argument("--list", action="store_true", help="print the row IDs, longest test first")
    parser.add_argument("--tests", action="store_true", help="with --list, print each row as ID:TEST")
    parser.add_argument("--ids", help="comma-separated rows to run, each writing RESULTS/ID.result")
    parser.add_argument("--results", help="folder of the result files")
    parser.add_argument("--summary", action="store_true", help="report the result files of the rows")
    parser.add_argument("--ccache", help="compiler cache folder for the copies (default: the one in the environment)")
    args = parser.parse_args()

    rows = load_rows(args.table, args.units)
    if args.list:
        print(" ".join(f"{row['id']}:{row['test']}" if args.tests else row["id"] for row in rows))
        return 0

    waived = set()
    if Path(args.waivers).exists():
        waived = {row["id"] for row in csv.DictReader(open(args.waivers), delimiter="\t")}
    root = Path(args.root).resolve()
    root.mkdir(parents=True, exist_ok=True)
    results_dir = Path(args.results or root / "results").resolve()
    results_dir.mkdir(parents=True, exist_ok=True)

    if args.summary:
        results = {}
        for row in rows:
            path = results_dir / f"{row['id']}.result"
            if path.exists():
                values = path.read_text().rstrip("\n").split("\t")
                results[row["id"]] = dict(zip(FIELDS, values + [""] * (len(FIELDS) - len(values))))
        return report(rows, results, waived)

    if args.ids:
        wanted = args.ids.split(",")
        unknown = set(wanted) - {row["id"] for row in rows}
        if unknown:
            print("no such row in the units run: " + " ".join(sorted(unknown)))
            return 1
        rows = [row for row in rows if row["id"] in wanted]

    # The copies share the compiler cache of the tree, whose own builds of the
    # same models fill it. Paths are hashed relative to the tree, so a copy
    # recompiles only the files that its mutation changes.
    if args.ccache:
        if shutil.which("ccache") is None:
            print("ccache not found; install it or run without a compiler cache")
            return 1
        BUILD_ENV.update(CCACHE_DIR=str(Path(args.ccache).resolve()), CCACHE_BASEDIR=str(Path.cwd()),
                         CCACHE_NOHASHDIR="1", OBJCACHE="ccache")

    def one(row):
        result = results_dir / f"{row['id']}.result"
        result.unlink(missing_ok=True)
        verdict, detail, build_seconds, test_seconds = run_one(row, root, args.timeout, args.seed)
        line = result_line(row, verdict, detail, build_seconds, test_seconds)
        result.write_text(line + "\n")
        if verdict == "killed":
            shutil.rmtree(root / row["id"], ignore_errors=True)
        return row["id"], dict(zip(FIELDS, line.split("\t")))

    results = {}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for key, fields in pool.map(one, rows):
            results[key] = fields
    if args.ids:
        for row in rows:
            fields = results[row["id"]]
            print(f"{row['id']} {row['unit']} {row['test']} {fields['verdict']}"
                  f" (build {fields['build_seconds']} s, test {fields['test_seconds']} s)")
        return 0
    return report(rows, results, waived)


if __name__ == "__main__":
    sys.exit(main())
