#!/usr/bin/env python3
"""Summary of a set of runs against the known failures.

Usage: mln_tb_known.py KNOWN_FAILURES RESULT_DIR SET RUN...
"""

import os
import re
import sys


def read_known(path):
    """Expected failure of each listed run, as a compiled pattern."""
    known = {}
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            parts = [part.strip() for part in line.rstrip("\n").split("\t")]
            if len(parts) != 3 or not all(parts):
                raise ValueError(f"{path}:{number}: expected run, failure and reason separated by tabs")
            run, pattern, _ = parts
            if run in known:
                raise ValueError(f"{path}:{number}: {run} is listed twice")
            try:
                known[run] = re.compile(pattern)
            except re.error as error:
                raise ValueError(f"{path}:{number}: {error}") from error
    return known


def is_known(known, run, line):
    """True when the run is listed and its FAIL line is the one it is listed for."""
    prefix = f"FAIL {run}: "
    if run not in known or not line.startswith(prefix):
        return False
    return known[run].fullmatch(line[len(prefix):].rstrip("\n")) is not None


def read_result(folder, run):
    try:
        with open(os.path.join(folder, f"{run}.result"), encoding="utf-8", errors="replace") as handle:
            line = handle.readline().rstrip("\n")
    except OSError:
        line = ""
    return line or f"FAIL {run}: no result"


def main():
    if len(sys.argv) < 4:
        print("usage: mln_tb_known.py KNOWN_FAILURES RESULT_DIR SET RUN...")
        return 2
    path, folder, name, runs = sys.argv[1], sys.argv[2], sys.argv[3], sys.argv[4:]
    try:
        known = read_known(path)
    except (OSError, ValueError) as error:
        print(f"{name}: known failures not read: {error}")
        return 1

    passed = failed = expected = 0
    for run in runs:
        line = read_result(folder, run)
        if line.startswith("PASS"):
            passed += 1
            if run in known:
                print(f"PASS {run} is listed in {path} and can be removed")
        elif is_known(known, run, line):
            expected += 1
        else:
            failed += 1
            if run in known:
                print(f"UNEXPECTED {line} (listed for: {known[run].pattern})")
            else:
                print(f"UNEXPECTED {line}")
    print(f"known failures: {expected}, listed with their expected failures and reasons in {path}")
    print(f"{name}: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
