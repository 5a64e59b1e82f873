#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Each unit's share of the table follows its share of the RTL's logic lines.
Lines are drawn with shuf from a fixed random source, half from control logic
and half from datapath logic, and each drawn line gets the first operator of
a fixed list that applies to it. Rows are only ever added: an existing table
is read first and its lines are not drawn again.
"""
import argparse
import csv
import fnmatch
import hashlib
import math
import os
import re
import subprocess
import sys
from pathlib import Path

# Fixed operator lists: (name, pattern, replacement). Control lines get the
# logical operators, datapath lines the arithmetic and bitwise ones.
CONTROL_OPERATORS = [
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("drop-not", r"(?<![!=])!(?=[A-Za-z_(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
]
DATA_OPERATORS = [
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
    ("xor-to-or", r"(?<=\s)\^(?=\s)", "|"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("shift-left-to-right", r"<<(?!=)", ">>"),
    ("shift-right-to-left", r">>(?!=)", "<<"),
]
OPERATORS = {"control": CONTROL_OPERATORS, "datapath": DATA_OPERATORS}

# A control word starts a name or one of its underscore-separated parts
# (write_valid_i, take_cpf_i), so that block and clock do not count as lock
CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|(?<![A-Za-z0-9])(valid|ready|state|stall|hold|flush|kill|busy|grant|pending|"
    r"fire|done|full|empty|advance|take|retire|trap|lock|commit|restore|fail|squash|replay|"
    r"hit|mark)", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|"
                  r"output|typedef|logic\b|function|endfunction|for\b|end\b|begin\b|"
                  r"else\s*$|default|assert|\.)")
CONDITIONAL = re.compile(r"^\s*`(ifdef|ifndef)\b")
CONDITIONAL_END = re.compile(r"^\s*`endif\b")

# Control logic that every draw must reach with at least one control row
FOCUS_DEFAULT = os.environ.get("MUTANT_DRAW_FOCUS", "")


def rtl_files(unit):
    """Module files of a unit; packages hold no logic to mutate."""
    return [p for p in sorted(Path("rtl", unit).glob("*.sv")) if not p.name.endswith("_pkg.sv")]


def logic_lines(path):
    """Line numbers and text of the lines that hold logic: not blank, not a
    comment, not an assertion macro, and not inside `ifdef or `ifndef, which
    guard the RAM macro mapping and simulation-only checks."""
    result = []
    in_assertion = False
    in_comment = False
    depth = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        if CONDITIONAL.match(text):
            depth += 1
            continue
        if CONDITIONAL_END.match(text):
            depth = max(depth - 1, 0)
            continue
        if "`MLN_" in text:
            in_assertion = not text.rstrip().endswith(")")
            continue
        if in_assertion:
            in_assertion = not text.rstrip().endswith(")")
            continue
        if not stripped or stripped.startswith("//") or depth:
            continue
        result.append((number, text))
    return result


def candidate_lines(paths, taken):
    """Every line an operator applies to, split into control and datapath.

    A line whose text occurs more than once in its file is left out, because
    the runner could only find it by its recorded number once the file has
    changed, and so is a line that an earlier row already mutates."""
    control, datapath = [], []
    for path in paths:
        texts = [line.strip() for line in path.read_text().splitlines()]
        for number, text in logic_lines(path):
            if SKIP.match(text) or texts.count(text.strip()) > 1:
                continue
            if (str(path), text.strip()) in taken:
                continue
            line = f"{path}:{number}"
            if CONTROL_WORDS.search(text):
                if any(re.search(p, text) for _, p, _ in CONTROL_OPERATORS):
                    control.append(line)
            elif any(re.search(p, text) for _, p, _ in DATA_OPERATORS):
                datapath.append(line)
    return control, datapath


def shuf(lines, seed):
    """Shuffle with coreutils shuf and a fixed random source."""
    if not lines:
        return []
    source = Path("build/mutants/random_source")
    source.parent.mkdir(parents=True, exist_ok=True)
    stream = b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096))
    source.write_bytes(stream)
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines),
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text, seed, kind):
    """First applicable operator of the line's kind, from a line-dependent offset."""
    operators = OPERATORS[kind]
    start = int(hashlib.sha256(f"{seed}:{text}".encode()).hexdigest(), 16) % len(operators)
    for k in range(len(operators)):
        name, pattern, replacement = operators[(start + k) % len(operators)]
        match = re.search(pattern, text)
        if match:
            return name, text[:match.start()] + replacement + text[match.end():]
    return None, None


def unit_quotas(rows, named, count):
    """New rows per unit for a table of count rows.

    Every unit of rtl/ must hold at least its share of the RTL's logic lines
    times count, rounded down, and every named unit gets at least one new row.
    Rows left over go to the named units with the largest remainder of their
    exact share. Both sides add up to one, so no unit can be above its share
    without another being below it, and rounding down is the most that can
    hold for all units at once."""
    units = sorted(p.name for p in Path("rtl").iterdir() if p.is_dir() and rtl_files(p.name))
    lines = {unit: sum(len(logic_lines(path)) for path in rtl_files(unit)) for unit in units}
    total = sum(lines.values())
    held = {unit: sum(row["unit"] == unit for row in rows) for unit in units}
    exact = {unit: lines[unit] * count / total for unit in units}

    def needed(size):
        due = {unit: math.floor(lines[unit] * size / total) for unit in units}
        short = [unit for unit in units if unit not in named and held[unit] < due[unit]]
        new = {unit: max(1, due[unit] - held[unit]) for unit in named}
        return short, new, size - len(rows) - sum(new.values())

    short, quota, spare = needed(count)
    if short:
        sys.exit("draw: " + ", ".join(short) + " would fall below their share; name them in --units")
    if spare < 0:
        fits = next((size for size in range(count, count + 10 * len(units) + 100)
                     if not needed(size)[0] and needed(size)[2] >= 0), None)
        sys.exit(f"draw: the named units need more rows than --count {count} leaves; "
                 f"the smallest count that fits is {fits}")
    order = sorted(named, key=lambda unit: exact[unit] - held[unit] - quota[unit], reverse=True)
    for index in range(spare):
        quota[order[index % len(order)]] += 1

    print(f"{'unit':9} {'logic lines':>11} {'share':>6} {'rows due':>8} {'held':>4} {'new':>4}")
    for unit in units:
        print(f"{unit:9} {lines[unit]:11d} {100 * lines[unit] / total:5.1f}% {exact[unit]:8.2f} "
              f"{held[unit]:4d} {quota.get(unit, 0):4d}")
    print(f"{'all':9} {total:11d} {100:5.1f}% {count:8.2f} {len(rows):4d} {sum(quota.values()):4d}")
    return quota


def kind_quotas(quota, focus_units, seed):
    """Control and datapath rows per unit, half of all new rows control.

    A unit with an odd quota gives its odd row to control if it holds control
    logic that the draw must reach, else in shuf order until the control half
    is full."""
    wanted_control = (sum(quota.values()) + 1) // 2
    control = {unit: quota[unit] // 2 for unit in quota}
    odd = [unit for unit in quota if quota[unit] % 2]
    first = [unit for unit in odd if unit in focus_units]
    rest = shuf([unit for unit in odd if unit not in focus_units], seed)
    for unit in first + rest:
        if sum(control.values()) < wanted_control:
            control[unit] += 1
    return control


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", required=True,
                        help="comma-separated unit=test pairs, e.g. priv=unit-priv")
    parser.add_argument("--count", type=int, default=30, help="rows in the table after the draw")
    parser.add_argument("--focus", default=FOCUS_DEFAULT,
                        help="comma-separated file patterns, each to get at least one new control row "
                             "(default: MUTANT_DRAW_FOCUS)")
    parser.add_argument("--seed", default="mullion")
    args = parser.parse_args()

    units = dict(pair.split("=", 1) for pair in args.units.split(","))
    table = Path(args.table)
    rows = list(csv.DictReader(table.open(), delimiter="\t")) if table.exists() else []
    taken = {(row["file"], row["old"]) for row in rows}
    focus = [pattern for pattern in args.focus.split(",") if pattern]

    quota = unit_quotas(rows, units, args.count)
    focus_units = {Path(pattern).parent.name for pattern in focus}
    control_quota = kind_quotas(quota, focus_units, args.seed)

    picks = []
    for unit in sorted(quota):
        control, datapath = candidate_lines(rtl_files(unit), taken)
        control, datapath = shuf(control, args.seed), shuf(datapath, args.seed)

        # Each focus pattern takes the first of its own lines in the shuffled order
        ordered = []
        for pattern in focus:
            if Path(pattern).parent.name != unit:
                continue
            match = next((item for item in control if fnmatch.fnmatch(item.rsplit(":", 1)[0], pattern)
                          and item not in ordered), None)
            if match is None:
                sys.exit(f"draw: no control line left in {pattern}")
            ordered.append(match)
        control = ordered + [item for item in control if item not in ordered]
        if len(ordered) > control_quota[unit]:
            sys.exit(f"draw: unit {unit} has {len(ordered)} focus patterns but {control_quota[unit]} control rows")

        wanted = {"control": control_quota[unit], "datapath": quota[unit] - control_quota[unit]}
        pools = {"control": control, "datapath": datapath}
        for kind in ("control", "datapath"):
            for item in pools[kind]:
                if wanted[kind] == 0:
                    break
                file, line = item.rsplit(":", 1)
                text = Path(file).read_text().splitlines()[int(line) - 1]
                operator, new = mutate(text, args.seed, kind)
                if operator is None:
                    continue
                picks.append({"id": "", "unit": unit, "file": file, "line": line, "kind": kind,
                              "operator": operator, "old": text.strip(), "new": new.strip(),
                              "test": units[unit]})
                wanted[kind] -= 1
            if wanted[kind]:
                sys.exit(f"draw: unit {unit} has {wanted[kind]} {kind} lines too few")

    # Rows keep their IDs; new rows continue from the highest one
    last = max((int(row["id"][1:]) for row in rows), default=0)
    for number, row in enumerate(picks, last + 1):
        row["id"] = f"M{number:02d}"
    fields = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + picks)
    control = sum(row["kind"] == "control" for row in picks)
    print(f"{len(picks)} rows added ({control} control), {len(rows) + len(picks)} in {table}")


if __name__ == "__main__":
    sys.exit(main())
