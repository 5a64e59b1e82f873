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
from pathlib import Path

COPY = ["Makefile", "rtl", "dv", "sw", "syn"]
# How far a line may have moved from its recorded number
SEARCH_WINDOW = 10
# Test runs are short, so unoptimized C++ builds much faster and costs little
BUILD_ENV = dict(os.environ, OPT_FAST="-O0", OPT_SLOW="-O0", OPT_GLOBAL="-O0")
BUILD_ERROR = ("%Error", "error:", "Error 1", "make: *** No rule")


def run_one(row, root, timeout):
    work = root / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in COPY:
        source = Path(item)
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("build"))
        elif source.exists():
            shutil.copy2(source, work / item)

    # The line is found by its text, nearest to the recorded number, so that
    # edits elsewhere in the file do not lose it
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    recorded = int(row["line"]) - 1
    matches = [i for i, text in enumerate(lines)
               if text.strip() == row["old"] and abs(i - recorded) <= SEARCH_WINDOW]
    if not matches:
        return row, "gone", "line no longer in the file"
    index = min(matches, key=lambda i: abs(i - recorded))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    build = subprocess.run(["make", "-s", f"{row['test']}-build"], cwd=work, env=BUILD_ENV,
                           capture_output=True, text=True, timeout=timeout)
    if build.returncode != 0:
        return row, "build-error", (build.stdout + build.stderr)[-400:]
    try:
        test = subprocess.run(["make", "-s", row["test"]], cwd=work, env=BUILD_ENV,
                              capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", f"no result within {timeout} s"
    if test.returncode != 0:
        return row, "killed", ""
    return row, "survived", (test.stdout + test.stderr)[-400:]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--units", help="comma-separated units to run (default: all)")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    rows = list(csv.DictReader(open(args.table), delimiter="\t"))
    if args.units:
        wanted = set(args.units.split(","))
        rows = [row for row in rows if row["unit"] in wanted]
    waived = set()
    if Path(args.waivers).exists():
        waived = {row["id"] for row in csv.DictReader(open(args.waivers), delimiter="\t")}

    root = Path("build/mutants").resolve()
    root.mkdir(parents=True, exist_ok=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, verdict, detail in pool.map(lambda r: run_one(r, root, args.timeout), rows):
            results.append((row, verdict))
            print(f"{row['id']} {row['unit']:8} {row['test']:14} {verdict}"
                  + (f"  {detail.splitlines()[-1] if detail else ''}" if verdict != "killed" else ""),
                  flush=True)

    killed = sum(v == "killed" for _, v in results)
    bad = [r["id"] for r, v in results if v != "killed" and r["id"] not in waived]
    print(f"{killed} passed, {len(results) - killed} failed")
    if bad:
        print("not killed and not waived: " + " ".join(bad))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
