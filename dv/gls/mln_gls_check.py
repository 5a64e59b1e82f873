#!/usr/bin/env python3
"""Compare the netlist's retire trace with the reference commit log."""

import argparse
import re
import sys

SEQ_MODULO = 1 << 16
PRIV_LETTERS = {0: "U", 1: "S", 3: "M"}

RECORD_FIELDS = ("cycle speculative behind epoch seq pc insn priv rd_write rd_late rd_fp rd rd_wdata "
                 "mem_write mem_vaddr mem_size mem_wdata trap is_interrupt cause tval debug").split()
HEX_FIELDS = {"pc", "insn", "rd_wdata", "mem_vaddr", "mem_wdata", "tval"}


class Mismatch(Exception):
    pass


def parse_log_line(text, number):
    tokens = text.split()
    if tokens[0] == "T" and len(tokens) == 4:
        return {"trap": True, "pc": int(tokens[1], 16), "cause": int(tokens[2], 16), "tval": int(tokens[3], 16),
                "line": number, "text": text}
    if tokens[0] != "I" or len(tokens) < 4 or tokens[3] not in ("M", "S", "U"):
        raise ValueError(f"line {number} not understood: {text}")
    entry = {"trap": False, "pc": int(tokens[1], 16), "insn": int(tokens[2], 16), "priv": tokens[3], "reg": None,
             "mem": None, "line": number, "text": text}
    for token in tokens[4:]:
        register = re.fullmatch(r"([xf])(\d+)=([0-9a-f]+)", token)
        memory = re.fullmatch(r"m(\d+)@([0-9a-f]+)=([0-9a-f]+)", token)
        if register and entry["reg"] is None:
            entry["reg"] = (register.group(1) == "f", int(register.group(2)), int(register.group(3), 16))
        elif memory and entry["mem"] is None and memory.group(1) in ("1", "2", "4", "8"):
            entry["mem"] = (int(memory.group(1)), int(memory.group(2), 16), int(memory.group(3), 16))
        else:
            raise ValueError(f"line {number} not understood: {text}")
    return entry


def load_log(path):
    entries = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if text.strip():
                entries.append(parse_log_line(text.strip(), number))
    if not entries:
        raise ValueError(f"{path} is empty")
    return entries


# The policy stub of the testbench runs first: mlnspec write and read back, then a jump to 0x8000_0000
def stub_entries(policy):
    base = 0x87FFFF00
    insns = [(0x7C0 << 20) | (policy << 15) | (0b101 << 12) | 0x73,
             (0x7C0 << 20) | (0b010 << 12) | (5 << 7) | 0x73,
             (1 << 20) | (5 << 7) | 0x13,
             (31 << 20) | (5 << 15) | (0b001 << 12) | (5 << 7) | 0x13,
             (5 << 15) | 0x67]
    values = [None, policy, 1, 0x80000000, None]
    return [{"trap": False, "pc": base + 4 * index, "insn": insn, "priv": "M",
             "reg": None if value is None else (False, 5, value), "mem": None, "line": 0,
             "text": "policy stub"} for index, (insn, value) in enumerate(zip(insns, values))]


def is_counter_read(insn):
    csr = insn >> 20
    if insn & 0x7F != 0x73 or (insn >> 12) & 0b11 == 0:
        return False
    return 0xB00 <= csr <= 0xB1F or 0xC00 <= csr <= 0xC1F


def difference(record, entry):
    if record["trap"] != entry["trap"]:
        return "trap where the reference retires" if record["trap"] else "retire where the reference traps"
    if record["pc"] != entry["pc"]:
        return "pc"
    if entry["trap"]:
        if (record["is_interrupt"] << 63) | record["cause"] != entry["cause"]:
            return "trap cause"
        if record["tval"] != entry["tval"]:
            return "trap value"
        return ""
    if record["insn"] != entry["insn"]:
        return "instruction"
    if PRIV_LETTERS.get(record["priv"]) != entry["priv"]:
        return "privilege"
    if entry["reg"] is None and record["rd_write"]:
        return "extra register write"
    if entry["reg"] is not None:
        is_fp, index, value = entry["reg"]
        if not record["rd_write"]:
            return "missing register write"
        if bool(record["rd_fp"]) != is_fp or record["rd"] != index:
            return "destination register"
        if not record["rd_late"] and not is_counter_read(entry["insn"]) and record["rd_wdata"] != value:
            return "register value"
    if (entry["mem"] is not None) != bool(record["mem_write"]):
        return "missing memory write" if entry["mem"] is not None else "extra memory write"
    if entry["mem"] is not None:
        size, address, value = entry["mem"]
        mask = (1 << (8 * size)) - 1
        if 1 << record["mem_size"] != size:
            return "memory write size"
        if record["mem_vaddr"] != address:
            return "memory write address"
        if record["mem_wdata"] & mask != value:
            return "memory write data"
    return ""


class Checker:
    def __init__(self, entries, stub):
        self.entries = stub + entries
        self.stub_count = len(stub)
        self.next_entry = 0
        self.next_seq = None
        self.held = []
        self.lates = {}
        self.pending_lates = {}
        self.counts = {"records": 0, "committed": 0, "speculative": 0, "replayed": 0, "commits": 0, "fails": 0,
                       "dropped": 0, "late": 0, "after_log": 0}

    def compare(self, record):
        if self.next_seq is not None and record["seq"] != self.next_seq:
            raise Mismatch(f"seq {record['seq']} where {self.next_seq} is next", record)
        self.next_seq = (record["seq"] + 1) % SEQ_MODULO
        if self.next_entry >= len(self.entries):
            self.counts["after_log"] += 1
            return
        entry = self.entries[self.next_entry]
        what = difference(record, entry)
        if what:
            raise Mismatch(f"{what} against reference line {entry['line']} ({entry['text']})", record)
        self.next_entry += 1
        self.counts["committed"] += 1
        self.counts["speculative"] += record["speculative"]
        self.counts["replayed"] += record["behind"]
        if entry.get("reg") is not None and record["rd_late"]:
            self.expect_late(record["seq"], entry["reg"])

    def expect_late(self, seq, register):
        if seq in self.lates:
            self.check_late(self.lates.pop(seq), register)
        else:
            self.pending_lates[seq] = register

    def check_late(self, late, register):
        if (late["rd_fp"], late["rd"], late["wdata"]) != (int(register[0]), register[1], register[2]):
            raise Mismatch(f"late write {late} where the reference writes {register}", late)
        self.counts["late"] += 1

    def record(self, record):
        self.counts["records"] += 1
        if not record["speculative"]:
            if record["behind"] or record["epoch"]:
                raise Mismatch("behind or epoch set on a non-speculative record", record)
            if self.held:
                raise Mismatch(f"non-speculative record while {len(self.held)} records are held", record)
            self.compare(record)
        elif record["trap"]:
            raise Mismatch("speculative trap record", record)
        else:
            self.held.append(record)

    def late(self, late):
        if late["seq"] in self.pending_lates:
            self.check_late(late, self.pending_lates.pop(late["seq"]))
        else:
            self.lates[late["seq"]] = late

    def commit(self, epoch):
        self.counts["commits"] += 1
        records = [record for record in self.held if record["epoch"] == epoch]
        self.held = [record for record in self.held if record["epoch"] != epoch]
        base = self.next_seq if self.next_seq is not None else 0
        for record in sorted(records, key=lambda item: (item["seq"] - base) % SEQ_MODULO):
            self.compare(record)

    def fail(self, mask):
        self.counts["fails"] += 1
        kept = [record for record in self.held if not (mask >> record["epoch"]) & 1]
        self.counts["dropped"] += len(self.held) - len(kept)
        self.held = kept


def describe(item):
    return " ".join(f"{name}={value:x}" if name in HEX_FIELDS else f"{name}={value}" for name, value in item.items())


def parse_trace_line(text):
    tokens = text.split()
    if tokens[0] == "R" and len(tokens) == len(RECORD_FIELDS) + 1:
        return "R", {name: int(value, 16 if name in HEX_FIELDS else 10)
                     for name, value in zip(RECORD_FIELDS, tokens[1:])}
    if tokens[0] == "L" and len(tokens) == 6:
        return "L", {"cycle": int(tokens[1]), "seq": int(tokens[2]), "rd_fp": int(tokens[3]), "rd": int(tokens[4]),
                     "wdata": int(tokens[5], 16)}
    if tokens[0] == "C" and len(tokens) == 3:
        return "C", int(tokens[2])
    if tokens[0] == "F" and len(tokens) == 4:
        return "F", int(tokens[2], 2)
    raise ValueError(f"trace line not understood: {text}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace")
    parser.add_argument("commits")
    parser.add_argument("--policy", type=int, default=1)
    parser.add_argument("--data-fills", type=int, required=True, help="L1D fills that the testbench counted")
    options = parser.parse_args()

    checker = Checker(load_log(options.commits), stub_entries(options.policy))
    try:
        with open(options.trace) as handle:
            for text in handle:
                kind, value = parse_trace_line(text)
                if kind == "R":
                    checker.record(value)
                elif kind == "L":
                    checker.late(value)
                elif kind == "C":
                    checker.commit(value)
                else:
                    checker.fail(value)
    except Mismatch as error:
        print(f"mln_gls_check: FAIL, {error.args[0]}: {describe(error.args[1])}")
        return 1

    counts = checker.counts
    print("mln_gls_check: " + " ".join(f"{name}={value}" for name, value in counts.items())
          + f" data_fills={options.data_fills}")
    problems = []
    if checker.next_entry < len(checker.entries):
        entry = checker.entries[checker.next_entry]
        problems.append(f"reference line {entry['line']} never committed ({entry['text']})")
    if checker.pending_lates:
        problems.append(f"{len(checker.pending_lates)} late writes never came")
    for name, what in (("speculative", "no committed speculative record, so no checkpoint"),
                       ("replayed", "no committed replay"), ("commits", "no commit")):
        if counts[name] == 0:
            problems.append(what)
    if options.data_fills == 0:
        problems.append("no L1D miss")
    if problems:
        print("mln_gls_check: FAIL, " + "; ".join(problems))
        return 1
    print("mln_gls_check: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
