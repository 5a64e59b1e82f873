#!/usr/bin/env python3
"""Prove a mutant row equivalent to the design with a SymbiYosys miter.

The row's mutation is applied to a copy of its file, whose module is renamed
with a _mutant suffix, and the miter of the row runs both modules from reset
on the same inputs. The proof passes only when SymbiYosys reports PASS.
"""
import argparse
import csv
import re
import shutil
import subprocess
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
from run import find_line  # noqa: E402

HERE = Path(__file__).resolve().parent

# Per row: the miter, the sources it reads besides the mutated file, and the
# engine and induction depth
PROOFS = {
    "M97": {
        "miter": "mln_walker_miter.sv",
        "engine": "smtbmc bitwuzla",
        "depth": 4,
        "sources": ["rtl/common/mln_assert.svh", "rtl/pkg/mln_pkg.sv", "rtl/mmu/mln_mmu_pkg.sv",
                    "rtl/mmu/mln_pmp.sv", "rtl/mmu/mln_mmu_walker.sv"],
    },
    "M39": {
        "miter": "mln_regstate_control_miter.sv",
        "engine": "smtbmc bitwuzla",
        "depth": 2,
        "sources": ["rtl/common/mln_assert.svh", "rtl/pkg/mln_pkg.sv", "rtl/regstate/mln_regstate_control.sv"],
        # The integer and FP files of the large and the small build
        "configurations": {
            "int_large": {"NumCheckpoints": 2, "HasZero": 1, "NumReadPorts": 4, "NumWritePorts": 2},
            "int_small": {"NumCheckpoints": 1, "HasZero": 1, "NumReadPorts": 4, "NumWritePorts": 2},
            "fp_large": {"NumCheckpoints": 2, "HasZero": 0, "NumReadPorts": 3, "NumWritePorts": 1},
            "fp_small": {"NumCheckpoints": 1, "HasZero": 0, "NumReadPorts": 3, "NumWritePorts": 1},
        },
    },
}

SBY = """[options]
mode prove
depth {depth}
timeout {timeout}

[engines]
{engine}

[script]
read_slang -DFORMAL -DSYNTHESIS -I . {reads} --top {top}{parameters}
prep -top {top}
async2sync

[files]
{files}
"""


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("row")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutants/equivalence")
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    if args.row not in PROOFS:
        print(f"prove: no proof set up for {args.row}")
        return 1
    rows = {row["id"]: row for row in csv.DictReader(open(args.table), delimiter="\t")}
    row = rows[args.row]
    proof = PROOFS[args.row]

    work = Path(args.work) / args.row
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)

    # Mutated copy of the row's file, as run.py applies it
    source = Path(row["file"])
    lines = source.read_text().splitlines(keepends=True)
    index = find_line(lines, row["old"], int(row["line"]) - 1)
    if index is None:
        print(f"prove: the line of {args.row} is no longer in {source}")
        return 1
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    module = source.stem
    text, count = re.subn(rf"^module {module}\b", f"module {module}_mutant", "".join(lines),
                          flags=re.MULTILINE)
    if count != 1:
        print(f"prove: module {module} not found in {source}")
        return 1
    mutant = work / f"{module}_mutant.sv"
    mutant.write_text(text)

    files = [Path(path).resolve() for path in proof["sources"]] + [mutant.resolve(), HERE / proof["miter"]]
    reads = " ".join(path.name for path in files if path.suffix == ".sv")
    top = Path(proof["miter"]).stem
    passed = True
    for name, parameters in proof.get("configurations", {"proof": {}}).items():
        settings = "".join(f" -G {key}={value}" for key, value in parameters.items())
        (work / f"{name}.sby").write_text(SBY.format(timeout=args.timeout, depth=proof["depth"],
                                                     engine=proof["engine"], reads=reads, top=top,
                                                     parameters=settings,
                                                     files="\n".join(str(path) for path in files)))
        result = subprocess.run(["sby", "-f", f"{name}.sby"], cwd=work, capture_output=True, text=True)
        status_file = work / name / "status"
        status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
        print(result.stdout[-2000:])
        print(f"prove {args.row} {name}: {status}")
        passed = passed and result.returncode == 0 and status == "PASS"
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
