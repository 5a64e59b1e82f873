#!/usr/bin/env python3
"""Run the mutant rows of the table against their tests.

Every model gets one copy of the tree in which each row of the tests that
run it is planted as an alternative of the row's statement, picked at time 0
by the number in MLN_MUTANT (M32 is 32, none or empty is the unmutated
design). The copy's models are built once and each row runs its own test.
A row whose statement cannot be rewritten safely gets a copy of its own with
the line replaced, and a row listed as equivalent is proved by
equivalence/prove.py instead of simulated.

A mutant is killed when its test fails and the run that failed passes on the
same copy with no mutant selected. A build error or a wall-clock time-out is
not a kill, and a row whose line is gone is reported, not run.
The summary exits non-zero when any row is neither killed nor proved and the
waiver list does not name it.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

COPY = ["Makefile", "rtl", "dv", "sw", "syn"]
# How far a repeated line may have moved from its recorded number
SEARCH_WINDOW = 10
# The copy's make runs alone, outside the jobserver of the make that called
# us
BUILD_ENV = {key: value for key, value in os.environ.items()
             if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "MLN_MUTANT")}
# Variables set on every make command line in a copy (--make-var)
COPY_MAKE_VARS = []
# The top-level tests all run the large core model, so their rows share one
# copy and one build of it. Every other test has a copy of its own.
COPY_OF_TEST = {test: "core" for test in ("mutant-spec", "mutant-mlp", "mutant-top", "mutant-debug", "mutant-fp",
                                           "mutant-irq")}
# Copies from the longest to the shortest, so that make -j does not end on a
# long one; a copy missing here goes last
COPY_ORDER = ["core", "unit-pipe", "unit-lsu", "unit-fetch", "unit-mmu", "unit-decode", "unit-priv", "unit-spec",
              "mutant-fpu"]
FIELDS = ["id", "unit", "test", "verdict", "route", "build_seconds", "test_seconds", "build_cpu", "test_cpu",
          "detail"]
SELECT = "mutant_select"

# Read once at time 0. Anything but a positive decimal number reads as -1,
# which no row knows, so a mistyped selection stops the run.
SELECT_READ = ('$c32("[]{ const char* text = std::getenv(\\"MLN_MUTANT\\"); if (!text || !*text) return 0; '
               'char* end; const unsigned long number = std::strtoul(text, &end, 10); '
               'return (*end || number == 0) ? -1 : static_cast<int>(number); }()")')

LABEL = re.compile(r"^((?:default|[\w']+(?:::\w+)*)(?:\s*,\s*[\w']+(?:::\w+)*)*)\s*:(?!:)\s*")
BOUNDARY_WORD = re.compile(r"\b(begin|end|else|endcase|endfunction|endgenerate)(\s*:\s*\w+)?$")
LABEL_ALONE = re.compile(r"^(default|[\w']+(::\w+)*)\s*:$")
LVALUE = re.compile(r"^\{?[\w.]+(\s*,\s*[\w.]+)*\}?$")
# The first failing run of a top-level test, and the targets in make's error lines
FAIL_LABEL = re.compile(r"^FAIL ([\w.+-]+)(?::|$)", re.MULTILINE)
MAKE_ERROR = re.compile(r"^make(?:\[\d+\])?: \*\*\* \[[^\]]*?: ([\w.-]+)\] Error", re.MULTILINE)


def load_rows(table, units):
    rows = list(csv.DictReader((line for line in open(table) if not line.startswith("#")), delimiter="\t"))
    if units:
        wanted = set(units.split(","))
        rows = [row for row in rows if row["unit"] in wanted]
    return rows


def load_waivers(path):
    if not Path(path).exists():
        return {}
    return {row["id"]: row for row in csv.DictReader(open(path), delimiter="\t")}


def number(row):
    return int(re.sub(r"\D", "", row["id"]))


def find_line(lines, text, recorded):
    """Index of the row's line: its text if it occurs once in the file, else
    the occurrence nearest to the recorded number within the window."""
    matches = [i for i, line in enumerate(lines) if line.strip() == text]
    if len(matches) > 1:
        matches = [i for i in matches if abs(i - recorded) <= SEARCH_WINDOW]
    if not matches:
        return None
    return min(matches, key=lambda i: abs(i - recorded))


def code(line):
    return line.split("//", 1)[0].strip()


def depth_change(text):
    return sum(text.count(c) for c in "([{") - sum(text.count(c) for c in ")]}")


def matching_paren(text, start):
    """Index of the parenthesis that closes the one at start."""
    level = 0
    for i in range(start, len(text)):
        if text[i] == "(":
            level += 1
        elif text[i] == ")":
            level -= 1
            if level == 0:
                return i
    return None


def assignment_split(text):
    """Position and length of the assignment operator at nesting depth 0."""
    level = 0
    for i, c in enumerate(text):
        if c in "([{":
            level += 1
        elif c in ")]}":
            level -= 1
        elif level == 0 and c == "=" and text[i + 1:i + 2] != "=" and text[i - 1:i] not in ("=", "!", ">", "<"):
            return i, 1
        elif level == 0 and text[i:i + 2] == "<=":
            return i, 2
    return None


def statement_extent(lines, index):
    """First and last line of the statement that holds line index, or None
    when it is not plain code."""
    start = index
    previous = index - 1
    while previous >= 0:
        text = code(lines[previous])
        if not text:
            previous -= 1
            continue
        if text.endswith(";") or BOUNDARY_WORD.search(text) or LABEL_ALONE.match(text) or "/*" in text:
            break
        start = previous
        previous -= 1
    if any("/*" in line or "*/" in line or line.lstrip().startswith("`") for line in lines[start:index + 1]):
        return None

    first = code(lines[start])
    body = LABEL.sub("", first, count=1)
    condition = re.match(r"^(end\s+)?(else\s+)?if\s*\(", body)
    if condition:
        # An if condition ends at the parenthesis that closes it
        text = body[condition.end() - 1:]
        for end in range(start, min(start + 40, len(lines))):
            if end > start:
                text += "\n" + code(lines[end])
            if matching_paren(text, 0) is not None:
                return start, end
        return None
    level = 0
    for end in range(start, min(start + 40, len(lines))):
        text = code(lines[end])
        if "/*" in lines[end] or lines[end].lstrip().startswith("`"):
            return None
        level += depth_change(text)
        if level == 0 and text.endswith(";"):
            return start, end
    return None


def plain_lvalue(text):
    """A variable, a select of one or a concatenation of them, and not a
    declaration."""
    return LVALUE.match(re.sub(r"\[.*?\]", "", text).strip()) is not None


def shape(statement):
    """Split a statement into (kind, label, head, expression, tail), or None."""
    label_match = LABEL.match(statement)
    label = label_match.group(0) if label_match else ""
    body = statement[len(label):]
    if label and body.startswith(("if", "assign")):
        return None

    condition = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\(", body)
    if condition:
        opening = condition.end() - 1
        closing = matching_paren(body, opening)
        return "condition", label, body[:opening + 1], body[opening + 1:closing], body[closing:]

    if body.startswith("assign "):
        split = assignment_split(body[len("assign "):])
        if split is None or not body.endswith(";"):
            return None
        at = len("assign ") + split[0] + split[1]
        head, expression = body[:at], body[at:-1]
        if "'{" in expression or not plain_lvalue(head[len("assign "):-1]):
            return None
        return "continuous", label, head, expression, ";"

    if body.startswith("return ") and body.endswith(";"):
        return "procedural", label, "", body, ""
    split = assignment_split(body)
    if split is None or not body.endswith(";"):
        return None
    if not plain_lvalue(body[:split[0]]):
        return None
    return "procedural", label, "", body, ""


def plan_file(path, rows):
    """Locate every row of one file and shape its statement. Returns the
    statements to rewrite, keyed by their first line, and the rows that fall
    back to a copy of their own (or are gone) with the reason."""
    lines = Path(path).read_text().splitlines()
    statements = {}
    fallbacks = {}
    for row in rows:
        index = find_line(lines, row["old"], int(row["line"]) - 1)
        if index is None:
            fallbacks[row["id"]] = ("gone", "line no longer in the file")
            continue
        extent = statement_extent(lines, index)
        if extent is None:
            fallbacks[row["id"]] = ("own", "statement not found")
            continue
        start, end = extent
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        old = [code(line) for line in lines[start:end + 1]]
        new = list(old)
        new[index - start] = code(indent + row["new"])
        old_shape = shape("\n".join(old))
        new_shape = shape("\n".join(new))
        if old_shape is None or new_shape is None:
            fallbacks[row["id"]] = ("own", "statement shape not handled")
            continue
        same = (old_shape[0] == new_shape[0] and old_shape[1] == new_shape[1]
                and (old_shape[0] == "procedural" or (old_shape[2] == new_shape[2] and old_shape[4] == new_shape[4])))
        if not same:
            fallbacks[row["id"]] = ("own", "change outside the expression")
            continue
        if old_shape[3] == new_shape[3]:
            fallbacks[row["id"]] = ("own", "change not seen in the statement")
            continue
        overlap = [key for key, item in statements.items() if key != start and key <= end and start <= item["end"]]
        if overlap or (start in statements and statements[start]["end"] != end):
            fallbacks[row["id"]] = ("own", "statement overlaps another row's")
            continue
        item = statements.setdefault(start, dict(end=end, shape=old_shape, indent=lines[start][: len(lines[start])
                                                                                           - len(lines[start].lstrip())],
                                                alternatives=[]))
        item["alternatives"].append((number(row), new_shape[3]))
    return statements, fallbacks


def rewrite(item):
    """The statement with every alternative of its rows, as lines."""
    kind, label, head, expression, tail = item["shape"]
    indent = item["indent"]
    if kind == "procedural":
        text = indent + label
        for choice, alternative in item["alternatives"]:
            text += f"if ({SELECT} == {choice}) begin\n{alternative}\nend else "
        return text + f"begin\n{expression}\nend"
    choices = "".join(f"({SELECT} == {choice}) ? ({alternative}) : " for choice, alternative in item["alternatives"])
    return indent + label + head + "(" + choices + "(" + expression + "))" + tail


def module_header_end(lines):
    """Index of the line that closes the port list of the file's module."""
    start = next((i for i, line in enumerate(lines) if re.match(r"^\s*module\s+\w+", code(line))), None)
    if start is None:
        return None
    level = 0
    for i in range(start, len(lines)):
        text = code(lines[i])
        level += depth_change(text)
        if level == 0 and text.endswith(";"):
            return i
    return None


def plan_copy(rows):
    """The rows that a shared copy carries, per file, and those
    that fall back."""
    by_file = {}
    for row in rows:
        by_file.setdefault(row["file"], []).append(row)
    files = {}
    fallbacks = {}
    for path, file_rows in by_file.items():
        if not Path(path).exists():
            fallbacks.update({row["id"]: ("gone", "file no longer in the tree") for row in file_rows})
            continue
        lines = Path(path).read_text().splitlines()
        if module_header_end(lines) is None:
            fallbacks.update({row["id"]: ("own", "no module to hold the selection") for row in file_rows})
            continue
        statements, file_fallbacks = plan_file(path, file_rows)
        fallbacks.update(file_fallbacks)
        if statements:
            files[path] = statements
    return files, fallbacks


def plant(work, files, known):
    """Write the alternatives into the copy at work. Every mutated module
    reads the selection itself and stops on a number that no row of the copy
    knows."""
    for path, statements in files.items():
        target = work / path
        lines = target.read_text().splitlines()
        for start in sorted(statements, reverse=True):
            item = statements[start]
            lines[start:item["end"] + 1] = rewrite(item).split("\n")
        header = module_header_end(lines)
        choices = ", ".join(str(choice) for choice in sorted(known))
        lines[header + 1:header + 1] = [
            f"  int unsigned {SELECT};",
            "  initial begin",
            f"    {SELECT} = {SELECT_READ};",
            f"    if (({SELECT} != 0) && !({SELECT} inside {{{choices}}})) begin",
            f'      $fatal(1, "mutant %0d is not planted in this copy", {SELECT});',
            "    end",
            "  end",
        ]
        target.write_text("\n".join(lines) + "\n")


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


def children_cpu():
    """CPU of the finished children. It is the CPU of one build or run only
    while a single job runs in this process, as under make."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def make(work, target, timeout, mutant=0, variables=()):
    """Run make in the copy. Returns (status, output, wall, cpu), status None
    on a time-out."""
    env = dict(BUILD_ENV)
    if mutant:
        env["MLN_MUTANT"] = str(mutant)
    start, cpu = time.monotonic(), children_cpu()
    # The make runs in a session of its own, so that a time-out ends the
    # simulations below it too
    process = subprocess.Popen(["make", "-s", target] + COPY_MAKE_VARS + list(variables), cwd=work, env=env,
                               stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=timeout)
        status = process.returncode
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        status, output = None, f"no result within {timeout} s"
    return status, output, time.monotonic() - start, children_cpu() - cpu


def result_line(row_id, unit, test, verdict, route, build, test_run, detail):
    last = detail.strip().splitlines()[-1] if detail.strip() else ""
    return "\t".join([row_id, unit, test, verdict, route, f"{build[0]:.0f}", f"{test_run[0]:.0f}",
                      f"{build[1]:.0f}", f"{test_run[1]:.0f}", last.replace("\t", " ")]) + "\n"


def test_verdict(status, output):
    if status is None:
        return "timeout", output
    if status != 0:
        return "killed", ""
    return "survived", output[-400:]


def run_own(row, root, timeout, seeds, results):
    """Today's route for one row: a copy of its own with the line replaced."""
    work = root / row["id"]
    copy_tree(work, seeds)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = find_line(lines, row["old"], int(row["line"]) - 1)
    zero = (0, 0)
    if index is None:
        verdict, detail, build, test_run = "gone", "line no longer in the file", zero, zero
    else:
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines))
        status, output, *build = make(work, f"{row['test']}-build", timeout)
        test_run = zero
        if status is None:
            verdict, detail = "timeout", output
        elif status != 0:
            verdict, detail = "build-error", output[-400:]
        else:
            status, output, *test_run = make(work, row["test"], timeout)
            verdict, detail = test_verdict(status, output)
    (results / f"{row['id']}.result").write_text(
        result_line(row["id"], row["unit"], row["test"], verdict, "own", build, test_run, detail))
    if verdict == "killed":
        shutil.rmtree(work, ignore_errors=True)


def failed_run(test, output):
    """How to repeat only the failing part of a test: the make target and
    variables, and the line that its passing output must hold, or None. The
    top-level tests print FAIL LABEL for the run that failed and take
    MUTANT_ONLY=LABEL to run only that one. A unit test that is made of
    targets named TEST-PART names the part that failed in make's error line."""
    label = FAIL_LABEL.search(output)
    if label:
        return test, [f"MUTANT_ONLY={label.group(1)}"], f"PASS {label.group(1)}"
    parts = [part for part in MAKE_ERROR.findall(output) if part.startswith(test + "-")]
    if parts:
        return parts[0], [], None
    return None


def run_copy(name, rows, root, timeout, seeds, results):
    """One copy for the rows of the tests that share its models: build, then
    each row against its own test. A kill counts only once the run that
    failed has passed unmutated on the copy, so the failure is the mutant's.
    A part of a test is repeated alone where the test says which part
    failed, and the whole test otherwise, at most once per part."""
    files, fallbacks = plan_copy(rows)
    shared = [row for row in rows if row["id"] not in fallbacks]
    tests = list(dict.fromkeys(row["test"] for row in rows))
    work = root / name
    zero = (0, 0)
    summary = results / f"{name}.result"
    summary.unlink(missing_ok=True)
    for row in rows:
        (results / f"{row['id']}.result").unlink(missing_ok=True)

    def add(first, second):
        return tuple(a + b for a, b in zip(first, second))

    if shared:
        copy_tree(work, seeds)
        plant(work, files, [number(row) for row in shared])
        build, status, output = zero, 0, ""
        for test in tests:
            status, output, *step = make(work, f"{test}-build", timeout)
            build = add(build, step)
            if status != 0:
                break
        if status != 0:
            # A copy that does not build sends all its rows to copies of their own
            summary.write_text(result_line(name, "-", ",".join(tests), "build-error" if status else "timeout",
                                           "copy", build, zero, output[-400:]))
            fallbacks.update({row["id"]: ("own", "the shared copy did not build") for row in shared})
            shared = []
        else:
            baseline, failed, known = zero, [], {}

            def unmutated(target, variables, expect):
                """Run a test or a part of it unmutated, once; returns its make
                status and whether it passed."""
                nonlocal baseline
                key = (target, *variables)
                if key not in known:
                    status, output, *step = make(work, target, timeout, variables=variables)
                    baseline = add(baseline, step)
                    passed = status == 0 and (expect is None or re.search(rf"^{re.escape(expect)}\b", output,
                                                                          re.MULTILINE) is not None)
                    known[key] = (status, passed)
                    if status != 0:
                        failed.append(f"{' '.join(key)}: {output[-300:]}")
                return known[key]

            def confirm(row, output):
                """Whether the failure of the row's test is the mutant's."""
                part = failed_run(row["test"], output)
                if part is not None:
                    status, passed = unmutated(*part)
                    if passed or status != 0:
                        return passed
                # The test ran but did not run the part alone, so the whole test runs
                return unmutated(row["test"], [], None)[1]

            verdicts = []
            for row in shared:
                status, output, *test_run = make(work, row["test"], timeout, number(row))
                verdict, detail = test_verdict(status, output)
                if verdict == "killed" and not confirm(row, output):
                    verdict, detail = "no-baseline", "the run that failed fails unmutated too"
                verdicts.append(verdict)
                (results / f"{row['id']}.result").write_text(
                    result_line(row["id"], row["unit"], row["test"], verdict, "shared", zero, test_run, detail))
            summary.write_text(result_line(name, "-", ",".join(tests), "failed" if failed else "passed", "copy",
                                           build, baseline, " ".join(failed)))

            # A copy is kept for its logs only when a row needs a look
            if all(verdict == "killed" for verdict in verdicts):
                shutil.rmtree(work, ignore_errors=True)

    for row in rows:
        if row["id"] in fallbacks:
            reason, detail = fallbacks[row["id"]]
            if reason == "gone":
                (results / f"{row['id']}.result").write_text(
                    result_line(row["id"], row["unit"], row["test"], "gone", "-", zero, zero, detail))
            else:
                run_own(row, root, timeout, seeds, results)


def run_proof(row, timeout, results):
    command = [sys.executable, str(Path(__file__).resolve().parent / "equivalence" / "prove.py"), row["id"],
               "--work", str(results.parent / "equivalence"), "--timeout", str(timeout)]
    start, cpu = time.monotonic(), children_cpu()
    try:
        result = subprocess.run(command, capture_output=True, text=True, timeout=timeout + 60)
        verdict = "equivalent" if result.returncode == 0 else "not-proved"
        detail = "" if result.returncode == 0 else (result.stdout + result.stderr)[-400:]
    except subprocess.TimeoutExpired:
        verdict, detail = "not-proved", f"no result within {timeout} s"
    (results / f"{row['id']}.result").write_text(
        result_line(row["id"], row["unit"], row["test"], verdict, "proof", (0, 0),
                    (time.monotonic() - start, children_cpu() - cpu), detail))


def jobs(rows, waivers):
    """Make jobs: one per shared copy, one per row with a copy of its own,
    one per proof, longest first."""
    proofs = [row["id"] for row in rows if waivers.get(row["id"], {}).get("kind") == "equivalent"]
    tests = {}
    for row in rows:
        if row["id"] not in proofs:
            tests.setdefault(COPY_OF_TEST.get(row["test"], row["test"]), []).append(row)
    rank = {copy: index for index, copy in enumerate(COPY_ORDER)}
    return sorted(tests, key=lambda copy: rank.get(copy, len(COPY_ORDER))) + proofs, tests


def report(rows, results_dir, waivers, copies):
    """Print one line per copy and per row and the totals; return the exit
    status."""
    if not rows:
        print("no mutant rows selected")
        return 1

    def read(name):
        path = results_dir / f"{name}.result"
        if not path.exists():
            return None
        values = path.read_text().rstrip("\n").split("\t")
        return dict(zip(FIELDS, values + [""] * (len(FIELDS) - len(values))))

    status = 0
    for test in copies:
        fields = read(test)
        if fields is None:
            continue
        print(f"copy {test:14} {fields['verdict']:11} build {fields['build_seconds']:>4} s "
              f"({fields['build_cpu']:>5} s CPU), unmutated test {fields['test_seconds']:>4} s")
        if fields["verdict"] != "passed":
            print(f"  the unmutated copy of {test} did not pass: {fields['detail']}")
            status = 1

    passed = 0
    bad = []
    own = []
    for row in rows:
        fields = read(row["id"]) or dict(id=row["id"], verdict="no-result", route="-", build_seconds="0",
                                         test_seconds="0", detail="the row did not report")
        verdict = fields["verdict"]
        note = ""
        if verdict in ("killed", "equivalent"):
            passed += 1
        elif row["id"] in waivers and waivers[row["id"]].get("kind", "waived") == "waived":
            note = "  waived"
        else:
            bad.append(row["id"])
        if fields["route"] == "own":
            own.append(row["id"])
        print(f"{row['id']} {row['unit']:8} {row['test']:14} {verdict:11} {fields['route']:6} "
              f"build {fields['build_seconds']:>4} s test {fields['test_seconds']:>4} s"
              + (f"  {fields['detail']}" if verdict not in ("killed", "equivalent") and fields["detail"] else "")
              + note)
    print(f"{passed} killed or proved, {len(rows) - passed} not")
    if own:
        print("rows run in a copy of their own: " + " ".join(own))
    if bad:
        print("not killed and not waived: " + " ".join(bad))
        status = 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--units", help="comma-separated units to run (default: all)")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--root", default="build/mutants", help="folder of the copies")
    parser.add_argument("--seed", action="append", default=[],
                        help="SOURCE=PATH: copy a built file or folder into each copy at PATH")
    parser.add_argument("--list", action="store_true", help="print the jobs, longest first")
    parser.add_argument("--plan", action="store_true", help="print how each row is planted")
    parser.add_argument("--job", help="run one job of --list (default: every job, then the summary)")
    parser.add_argument("--jobs", type=int, default=1, help="jobs run at once without --job")
    parser.add_argument("--results", help="folder of the result files")
    parser.add_argument("--summary", action="store_true", help="report the result files of the rows")
    parser.add_argument("--make-var", action="append", default=[],
                        help="NAME=VALUE: set on the make command lines in the copies")
    args = parser.parse_args()
    COPY_MAKE_VARS.extend(args.make_var)

    rows = load_rows(args.table, args.units)
    waivers = load_waivers(args.waivers)
    job_names, tests = jobs(rows, waivers)
    if args.list:
        print(" ".join(job_names))
        return 0
    if args.plan:
        for test, test_rows in tests.items():
            files, fallbacks = plan_copy(test_rows)
            for row in test_rows:
                how = fallbacks.get(row["id"], ("shared", ""))
                print(f"{row['id']} {test} {how[0]} {how[1]}")
            for path, statements in files.items():
                for start, item in sorted(statements.items()):
                    print(f"--- {path}:{start + 1}")
                    print(rewrite(item))
        return 0

    root = Path(args.root).resolve()
    results_dir = Path(args.results or root / "results").resolve()
    results_dir.mkdir(parents=True, exist_ok=True)
    if args.summary:
        return report(rows, results_dir, waivers, list(tests))

    def run_job(name):
        if name in tests:
            run_copy(name, tests[name], root, args.timeout, args.seed, results_dir)
        else:
            run_proof(next(row for row in rows if row["id"] == name), args.timeout, results_dir)

    if args.job is None:
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            list(pool.map(run_job, job_names))
        return report(rows, results_dir, waivers, list(tests))
    if args.job not in job_names:
        print(f"no such job in the units run: {args.job}")
        return 1
    run_job(args.job)
    return 0

if __name__ == "__main__":
    sys.exit(main())
