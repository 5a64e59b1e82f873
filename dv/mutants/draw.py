#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic
and half from datapath logic, and each drawn line gets the first operator of
a fixed list that applies to it. Rows are only ever added: an existing table
is read first and its lines are not drawn again.
"""
import argparse
import csv
import hashlib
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

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|stall|hold|flush|kill|busy|grant|pending|"
    r"fire|done|full|empty|advance|take|retire|trap|lock)\w*", re.IGNORECASE)
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|"
                  r"output|typedef|logic\b|function|endfunction|for\b|end\b|begin\b|"
                  r"else\s*$|default|assert|\.)")


def candidate_lines(paths):
    """Every line an operator applies to, split into control and datapath."""
    control, datapath = [], []
    for path in paths:
        in_assertion = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if "`MLN_" in text:
                in_assertion = not text.rstrip().endswith(")")
                continue
            if in_assertion:
                in_assertion = not text.rstrip().endswith(")")
                continue
            if SKIP.match(text):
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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--units", required=True,
                        help="comma-separated unit=test pairs, e.g. priv=unit-priv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="mullion")
    args = parser.parse_args()

    units = dict(pair.split("=", 1) for pair in args.units.split(","))
    table = Path(args.table)
    rows = list(csv.DictReader(table.open(), delimiter="\t")) if table.exists() else []
    drawn = {(row["file"], row["line"]) for row in rows}

    paths = []
    for unit in units:
        paths += sorted(Path("rtl", unit).glob("*.sv"))
    control, datapath = candidate_lines([p for p in paths if not p.name.endswith("_pkg.sv")])

    wanted = args.count - len(rows)
    picks = []
    for pool, kind in ((shuf(control, args.seed), "control"), (shuf(datapath, args.seed), "datapath")):
        quota = (wanted + (kind == "control")) // 2
        for item in pool:
            if quota == 0:
                break
            file, line = item.rsplit(":", 1)
            if (file, line) in drawn:
                continue
            text = Path(file).read_text().splitlines()[int(line) - 1]
            operator, new = mutate(text, args.seed, kind)
            if operator is None:
                continue
            unit = Path(file).parent.name
            picks.append({"id": "", "unit": unit, "file": file, "line": line, "kind": kind,
                          "operator": operator, "old": text.strip(), "new": new.strip(),
                          "test": units[unit]})
            drawn.add((file, line))
            quota -= 1

    # Rows keep their IDs; new rows continue from the highest one
    last = max((int(row["id"][1:]) for row in rows), default=0)
    for number, row in enumerate(picks, last + 1):
        row["id"] = f"M{number:02d}"
    fields = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows + picks)
    print(f"{len(picks)} rows added, {len(rows) + len(picks)} in {table}")


if __name__ == "__main__":
    sys.exit(main())
