#!/usr/bin/env python3
"""Layout results table: one row per unit from the flow's own reports."""

import json
import pathlib
import re
import sys

COLUMNS = ("Unit", "Cells", "Area (um2)", "Utilization", "Setup WC (ps)", "Hold WC (ps)",
           "Setup BC (ps)", "Hold BC (ps)", "DRC", "Unrouted", "Run time (min)", "Peak memory (GB)")


class ReportError(Exception):
    pass


def section(text, title):
    match = re.search(r"^== " + re.escape(title) + r"\n(.*?)(?=^== |\Z)", text, re.M | re.S)
    if not match:
        raise ReportError(f"no section '{title}'")
    return match.group(1)


def number(pattern, text, what):
    match = re.search(pattern, text, re.M)
    if not match:
        raise ReportError(f"no {what}")
    return match.group(1)


def last_metric(log_dir, key_suffix):
    # The latest stage that reports the figure is the routed one
    for path in sorted(log_dir.glob("*.json"), reverse=True):
        metrics = json.loads(path.read_text())
        for key, value in metrics.items():
            if key.endswith(key_suffix) and isinstance(value, (int, float)):
                return value
    raise ReportError(f"no metric *{key_suffix} in {log_dir}")


def run_cost(log_dir):
    seconds = 0
    peak_kb = 0
    logs = 0
    pattern = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+)(?:\.\d+)?\[h:\]min:sec.*Peak memory: (\d+)KB")
    for path in sorted(log_dir.glob("*.log")):
        for match in pattern.finditer(path.read_text(errors="replace")):
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + int(secs)
            peak_kb = max(peak_kb, int(memory))
            logs += 1
    if logs == 0:
        raise ReportError(f"no run time in the logs of {log_dir}")
    return seconds, peak_kb


def row(pnr_dir, unit):
    name = f"mln_{unit}"
    report_path = pnr_dir / f"{name}_pnr.txt"
    if not report_path.exists():
        raise ReportError(f"no report {report_path}")
    report = report_path.read_text()
    routing = section(report, "Routing")
    timing = section(report, "Timing per corner")
    slack = {}
    for corner in ("WC", "BC"):
        fields = number(rf"^{corner}\s+(\S+(?:\s+\S+){{5}})\s*$", timing, f"{corner} timing").split()
        slack[corner] = (float(fields[0]), float(fields[3]))
    log_dir = pnr_dir / "logs" / "asap7" / name / "base"
    seconds, peak_kb = run_cost(log_dir)
    return (unit,
            number(r"^instances (\d+)", routing, "instance count"),
            f"{last_metric(log_dir, '__design__instance__area'):.0f}",
            f"{last_metric(log_dir, '__design__instance__utilization'):.2f}",
            f"{slack['WC'][0]:.1f}", f"{slack['WC'][1]:.1f}",
            f"{slack['BC'][0]:.1f}", f"{slack['BC'][1]:.1f}",
            number(r"^router violations (\d+)", routing, "router violation count"),
            number(r"^unrouted nets (\d+)", routing, "unrouted net count"),
            f"{seconds / 60:.0f}", f"{peak_kb / 1048576:.1f}")


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_table.py PNR_DIR UNIT...")
    pnr_dir = pathlib.Path(sys.argv[1])
    rows = []
    failed = False
    for unit in sys.argv[2:]:
        try:
            rows.append(row(pnr_dir, unit))
        except (ReportError, OSError, ValueError) as error:
            print(f"pnr-table: {unit}: {error}", file=sys.stderr)
            failed = True
    print(".. list-table::\n   :header-rows: 1\n")
    for cells in [COLUMNS, *rows]:
        print("   * - " + "\n     - ".join(str(cell) for cell in cells))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
