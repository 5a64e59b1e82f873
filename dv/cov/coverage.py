#!/usr/bin/env python3
"""Merge the coverage databases of make test and check them against the targets.

Usage: coverage.py --out DIR --exclusions TSV --points TSV --newer-than FILE
                   --known KNOWN_FAILURES DATABASE...
"""

import argparse
import fnmatch
import os
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tb"))
from mln_tb_known import is_known, read_known, read_result  # noqa: E402

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
# Line-coverage points that are arms of a decision; "block" points are straight code
ARM_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def fields(key):
    # Keys hold pairs as \x01name\x02value
    result = {}
    for part in key.split("\x01")[1:]:
        name, _, value = part.partition("\x02")
        result[name] = value
    return result


def read_points(path):
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            if not line.startswith("C '"):
                raise ValueError(f"{path}:{number}: not a coverage record")
            key, _, count = line[3:].rstrip("\n").rpartition("' ")
            yield key, fields(key), int(count)


def read_table(path, columns):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            parts = line.rstrip("\n").split("\t")
            if len(parts) != columns or not all(part.strip() for part in parts):
                raise ValueError(f"{path}:{number}: expected {columns} tab-separated columns")
            rows.append([part.strip() for part in parts])
    return rows


class Exclusions:
    """Rows of file, source text of the point's first line, point kind, reason."""

    def __init__(self, path):
        self.rows = read_table(path, 4)
        self.used = [0] * len(self.rows)
        self.sources = {}

    def text(self, path, line):
        if path not in self.sources:
            with open(path, encoding="utf-8") as handle:
                self.sources[path] = [text.strip() for text in handle]
        lines = self.sources[path]
        return lines[line - 1] if 0 < line <= len(lines) else None

    def match(self, point):
        for index, (path, text, kind, _) in enumerate(self.rows):
            if point["f"] != path:
                continue
            if text != "*" and self.text(path, int(point["l"])) != text:
                continue
            if kind != "*" and point.get("o") != kind:
                continue
            self.used[index] += 1
            return True
        return False


def stopped_as_listed(known, path):
    """A suite run writes its database only when it reaches its verdict PASS, so a listed run that
    failed on a missed cover point must have one."""
    folder = os.path.dirname(path)
    run = os.path.basename(path).rsplit(".", 1)[0]
    if not is_known(known, run, read_result(folder, run)):
        return False
    try:
        with open(os.path.join(folder, f"{run}.log"), encoding="utf-8", errors="replace") as handle:
            return not any(line.startswith("mln_tb: PASS") for line in handle)
    except OSError:
        return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--points", required=True)
    parser.add_argument("--newer-than", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("databases", nargs="+")
    options = parser.parse_args()

    failures = []
    try:
        known = read_known(options.known)
    except (OSError, ValueError) as error:
        failures.append(f"known failures not read: {error}")
        known = {}
    reference = os.path.getmtime(options.newer_than)
    present = []
    for path in options.databases:
        if not os.path.isfile(path):
            if stopped_as_listed(known, path):
                print(f"coverage: {path} missing, not counted (the run stopped at its listed known failure)")
            else:
                failures.append(f"database {path} missing")
        elif os.path.getmtime(path) < reference:
            failures.append(f"database {path} is older than {options.newer_than}")
        else:
            present.append(path)
    if not present:
        failures.append("no coverage database")
        return report(failures)

    # Merge with the tool, then read the merged file
    os.makedirs(options.out, exist_ok=True)
    merged = os.path.join(options.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + present, check=True)

    exclusions = Exclusions(options.exclusions)
    kept = os.path.join(options.out, "rtl.dat")
    arms = {}
    with open(kept, "w", encoding="utf-8") as handle:
        handle.write("# SystemC::Coverage-3\n")
        for key, point, count in read_points(merged):
            if point.get("t") not in ("line", "branch") or not point.get("f", "").startswith("rtl/"):
                continue
            if exclusions.match(point):
                continue
            handle.write(f"C '{key}' {count}\n")
            if point.get("o") in ARM_KINDS:
                arm = (point["f"], point["l"], point.get("n"), point["o"])
                arms[arm] = arms.get(arm, 0) + count
    for index, row in enumerate(exclusions.rows):
        if not exclusions.used[index]:
            failures.append(f"exclusion matches no point: {' '.join(row[:3])}")

    # Lines are the lcov lines of the tool's info output
    info = os.path.join(options.out, "rtl.info")
    subprocess.run(["verilator_coverage", "--write-info", info, kept], check=True)
    lines = {}
    source = None
    with open(info, encoding="utf-8") as handle:
        for text in handle:
            if text.startswith("SF:"):
                source = text[3:].strip()
            elif text.startswith("DA:"):
                number, count = text[3:].split(",")[:2]
                lines[(source, number)] = int(count)
    if not lines or not arms:
        failures.append("no RTL line or branch point in the databases")
        return report(failures)

    per_module = {}
    for (source, _), count in lines.items():
        total, hit = per_module.get(source, (0, 0))
        per_module[source] = (total + 1, hit + (count > 0))
    line_hit = sum(1 for count in lines.values() if count > 0)
    arm_hit = sum(1 for count in arms.values() if count > 0)
    line_rate = 100.0 * line_hit / len(lines)
    arm_rate = 100.0 * arm_hit / len(arms)

    with open(os.path.join(options.out, "files.txt"), "w", encoding="utf-8") as handle:
        for source, (total, hit) in sorted(per_module.items(), key=lambda item: item[1][1] - item[1][0]):
            handle.write(f"{source} {total - hit} of {total} lines not hit\n")
    print(f"coverage: {len(present)} databases, {sum(exclusions.used)} points excluded")
    print(f"coverage: lines {line_rate:.1f}% ({line_hit} of {len(lines)}), target {LINE_TARGET:.0f}%")
    print(f"coverage: branches {arm_rate:.1f}% ({arm_hit} of {len(arms)}), target {BRANCH_TARGET:.0f}%")
    print(f"coverage: least covered files in {options.out}/files.txt")
    if line_rate < LINE_TARGET:
        failures.append(f"line coverage {line_rate:.1f}% below {LINE_TARGET:.0f}%")
    if arm_rate < BRANCH_TARGET:
        failures.append(f"branch coverage {arm_rate:.1f}% below {BRANCH_TARGET:.0f}%")

    # Cover points: hits summed over the runs that the row names
    user = {}
    for path in present:
        hits = user.setdefault(path, {})
        with open(path, encoding="utf-8", errors="replace") as handle:
            for text in handle:
                if "\x01t\x02user" in text:
                    key, _, count = text[3:].rstrip("\n").rpartition("' ")
                    name = fields(key).get("o", "")
                    hits[name] = hits.get(name, 0) + int(count)
    for name, minimum, pattern, _ in read_table(options.points, 4):
        total = 0
        found = False
        for path in present:
            if fnmatch.fnmatch(os.path.basename(path), pattern) and name in user[path]:
                found = True
                total += user[path][name]
        if not found:
            failures.append(f"cover point {name} is in no database of {pattern}")
        elif total < int(minimum):
            failures.append(f"cover point {name} hit {total} times in {pattern}, at least {minimum} required")
        print(f"coverage: cover {name} {total} (at least {minimum}, runs {pattern})")
    return report(failures)


def report(failures):
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if not failures:
        print("coverage: PASS")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
