#!/usr/bin/env python3
"""Turn a QEMU RISC-V execution log into the Mullion commit log."""

import argparse
import re
import struct
import sys

RAM_BASE = 0x8000_0000
RAM_SIZE = 128 << 20
FINISHER = 0x0010_0000
FINISH_PASS = 0x5555
FINISH_FAIL = 0x3333
MASK64 = (1 << 64) - 1

TRACE_RE = re.compile(r"^Trace \d+: 0x[0-9a-f]+ \[([0-9a-f]+)/([0-9a-f]+)/([0-9a-f]+)/([0-9a-f]+)\]")
INSN_RE = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]{4}|[0-9a-f]{8})\s")
TRAP_RE = re.compile(
    r"^riscv_cpu_do_interrupt: hart:\d+, async:(\d), cause:([0-9a-f]+), "
    r"epc:0x([0-9a-f]+), tval:0x([0-9a-f]+), desc=\S+$")
STOPPED_RE = re.compile(r"^Stopped execution of TB chain before 0x[0-9a-f]+ \[([0-9a-f]+)\]")
GPR_RE = re.compile(r"x(\d+)/\w+\s+([0-9a-f]{16})")
FPR_RE = re.compile(r"f(\d+)/\w+\s+([0-9a-f]{16})")
CSR_RE = re.compile(r"^ (\w+)\s+([0-9a-f]{16})$")
IGNORED_RE = re.compile(r"^(-+|IN:.*| V\s+=\s+\d|\s*)$")

# TB flag field holding the privilege level
PRIV_SHIFT = 22
PRIV_NAMES = {0: "U", 1: "S", 3: "M"}


class ConvertError(Exception):
    pass


def sext(value, bits):
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


class Insn:
    """Fields of one decoded instruction that the commit log depends on."""

    def __init__(self):
        self.rd = 0
        self.rs1 = 0
        self.rs2 = 0
        self.imm = 0
        self.kind = None
        self.size = 0
        self.amo_op = None
        self.rd_fp = False
        self.rs2_fp = False
        self.fp = False


AMO_OPS = {
    0b00001: "swap", 0b00000: "add", 0b00100: "xor", 0b01100: "and",
    0b01000: "or", 0b10000: "min", 0b10100: "max", 0b11000: "minu",
    0b11100: "maxu", 0b00010: "lr", 0b00011: "sc",
}


def decode32(word):
    insn = Insn()
    opcode = word & 0x7F
    funct3 = bits(word, 14, 12)
    rd = bits(word, 11, 7)
    insn.rs1 = bits(word, 19, 15)
    insn.rs2 = bits(word, 24, 20)

    if opcode in (0x37, 0x17, 0x6F, 0x67, 0x13, 0x1B, 0x33, 0x3B):
        insn.rd = rd
    elif opcode == 0x03:
        insn.rd = rd
        insn.kind = "load"
        insn.size = 1 << (funct3 & 3)
        insn.imm = sext(bits(word, 31, 20), 12)
    elif opcode == 0x23:
        insn.kind = "store"
        insn.size = 1 << (funct3 & 3)
        insn.imm = sext((bits(word, 31, 25) << 5) | bits(word, 11, 7), 12)
    elif opcode == 0x2F:
        insn.rd = rd
        insn.size = 4 if funct3 == 2 else 8
        op = AMO_OPS.get(bits(word, 31, 27))
        if op is None:
            raise ConvertError("unknown AMO encoding %08x" % word)
        insn.kind = op if op in ("lr", "sc") else "amo"
        insn.amo_op = op
    elif opcode == 0x73:
        if funct3 != 0:
            insn.rd = rd
    elif opcode in (0x63, 0x0F):
        pass
    elif opcode == 0x07 and funct3 in (2, 3):
        insn.fp = True
        insn.rd = rd
        insn.rd_fp = True
        insn.kind = "load"
        insn.size = 4 if funct3 == 2 else 8
        insn.imm = sext(bits(word, 31, 20), 12)
    elif opcode == 0x27 and funct3 in (2, 3):
        insn.fp = True
        insn.rs2_fp = True
        insn.kind = "store"
        insn.size = 4 if funct3 == 2 else 8
        insn.imm = sext((bits(word, 31, 25) << 5) | bits(word, 11, 7), 12)
    elif opcode in (0x43, 0x47, 0x4B, 0x4F):
        insn.fp = True
        insn.rd = rd
        insn.rd_fp = True
    elif opcode == 0x53:
        insn.fp = True
        insn.rd = rd
        # compares, fclass, fmv.x and conversions to integer write an integer register
        insn.rd_fp = bits(word, 31, 27) not in (0b10100, 0b11000, 0b11100)
    else:
        raise ConvertError("instruction %08x retired with an opcode outside RV64GC" % word)
    return insn


def decode16(half):
    insn = Insn()
    quadrant = half & 3
    funct3 = bits(half, 15, 13)
    full_rd = bits(half, 11, 7)
    full_rs2 = bits(half, 6, 2)
    short_rd = bits(half, 4, 2) + 8
    short_rs1 = bits(half, 9, 7) + 8
    word_offset = (bits(half, 12, 10) << 3) | (bits(half, 6, 6) << 2) | (bits(half, 5, 5) << 6)
    double_offset = (bits(half, 12, 10) << 3) | (bits(half, 6, 5) << 6)

    if quadrant == 0:
        if funct3 == 0b000:
            insn.rd = short_rd
        elif funct3 in (0b010, 0b011):
            insn.rd = short_rd
            insn.rs1 = short_rs1
            insn.kind = "load"
            insn.size = 4 if funct3 == 0b010 else 8
            insn.imm = word_offset if funct3 == 0b010 else double_offset
        elif funct3 in (0b110, 0b111):
            insn.rs1 = short_rs1
            insn.rs2 = short_rd
            insn.kind = "store"
            insn.size = 4 if funct3 == 0b110 else 8
            insn.imm = word_offset if funct3 == 0b110 else double_offset
        elif funct3 == 0b001:
            insn.fp = True
            insn.rd = short_rd
            insn.rd_fp = True
            insn.rs1 = short_rs1
            insn.kind = "load"
            insn.size = 8
            insn.imm = double_offset
        elif funct3 == 0b101:
            insn.fp = True
            insn.rs1 = short_rs1
            insn.rs2 = short_rd
            insn.rs2_fp = True
            insn.kind = "store"
            insn.size = 8
            insn.imm = double_offset
        else:
            raise ConvertError("reserved compressed encoding %04x retired" % half)
    elif quadrant == 1:
        if funct3 in (0b000, 0b001, 0b010, 0b011):
            insn.rd = full_rd
        elif funct3 == 0b100:
            insn.rd = short_rs1
    elif quadrant == 2:
        if funct3 == 0b000:
            insn.rd = full_rd
        elif funct3 == 0b001:
            insn.fp = True
            insn.rd = full_rd
            insn.rd_fp = True
            insn.rs1 = 2
            insn.kind = "load"
            insn.size = 8
            insn.imm = (bits(half, 12, 12) << 5) | (bits(half, 6, 5) << 3) | (bits(half, 4, 2) << 6)
        elif funct3 == 0b101:
            insn.fp = True
            insn.rs1 = 2
            insn.rs2 = full_rs2
            insn.rs2_fp = True
            insn.kind = "store"
            insn.size = 8
            insn.imm = (bits(half, 12, 10) << 3) | (bits(half, 9, 7) << 6)
        elif funct3 in (0b010, 0b011):
            insn.rd = full_rd
            insn.rs1 = 2
            insn.kind = "load"
            if funct3 == 0b010:
                insn.size = 4
                insn.imm = (bits(half, 12, 12) << 5) | (bits(half, 6, 4) << 2) | (bits(half, 3, 2) << 6)
            else:
                insn.size = 8
                insn.imm = (bits(half, 12, 12) << 5) | (bits(half, 6, 5) << 3) | (bits(half, 4, 2) << 6)
        elif funct3 == 0b100:
            if full_rs2 != 0:
                insn.rd = full_rd
            elif bits(half, 12, 12) and full_rd != 0:
                insn.rd = 1
        elif funct3 in (0b110, 0b111):
            insn.rs1 = 2
            insn.rs2 = full_rs2
            insn.kind = "store"
            if funct3 == 0b110:
                insn.size = 4
                insn.imm = (bits(half, 12, 9) << 2) | (bits(half, 8, 7) << 6)
            else:
                insn.size = 8
                insn.imm = (bits(half, 12, 10) << 3) | (bits(half, 9, 7) << 6)
        else:
            raise ConvertError("reserved compressed encoding %04x retired" % half)
    else:
        raise ConvertError("bad compressed encoding %04x" % half)
    return insn


def amo_result(op, old, operand, size):
    width = size * 8
    mask = (1 << width) - 1
    old &= mask
    operand &= mask
    if op == "swap":
        return operand
    if op == "add":
        return (old + operand) & mask
    if op == "xor":
        return old ^ operand
    if op == "and":
        return old & operand
    if op == "or":
        return old | operand
    if op == "min":
        return old if sext(old, width) <= sext(operand, width) else operand
    if op == "max":
        return old if sext(old, width) >= sext(operand, width) else operand
    if op == "minu":
        return min(old, operand)
    if op == "maxu":
        return max(old, operand)
    raise ConvertError("unknown AMO %s" % op)


class ShadowMemory:
    """RAM image kept in step with the program's own writes.

    We need it only for AMOs whose rd is x0, where the old value is not
    visible in any register. Loads refresh it, which also picks up PTE
    A/D bits that QEMU sets behind our back.
    """

    def __init__(self):
        self.ram = bytearray(RAM_SIZE)

    def load_elf(self, path):
        with open(path, "rb") as handle:
            image = handle.read()
        if image[:4] != b"\x7fELF" or image[4] != 2:
            raise ConvertError("%s is not a 64-bit ELF" % path)
        phoff, = struct.unpack_from("<Q", image, 0x20)
        phentsize, phnum = struct.unpack_from("<HH", image, 0x36)
        for index in range(phnum):
            base = phoff + index * phentsize
            ptype, _, offset, _, paddr, filesz, _, _ = struct.unpack_from("<IIQQQQQQ", image, base)
            if ptype != 1 or filesz == 0:
                continue
            if paddr < RAM_BASE or paddr + filesz > RAM_BASE + RAM_SIZE:
                raise ConvertError("ELF segment at %x lies outside RAM" % paddr)
            start = paddr - RAM_BASE
            self.ram[start:start + filesz] = image[offset:offset + filesz]

    def in_ram(self, address, size):
        return RAM_BASE <= address and address + size <= RAM_BASE + RAM_SIZE

    def read(self, address, size):
        if not self.in_ram(address, size):
            raise ConvertError("shadow read outside RAM at %x" % address)
        start = address - RAM_BASE
        return int.from_bytes(self.ram[start:start + size], "little")

    def write(self, address, size, value):
        if self.in_ram(address, size):
            start = address - RAM_BASE
            self.ram[start:start + size] = (value & ((1 << (8 * size)) - 1)).to_bytes(size, "little")


class State:
    def __init__(self, pc, priv, fp):
        self.pc = pc
        self.priv = priv
        self.fp = fp
        self.gpr = [None] * 32
        self.fpr = [None] * 32
        self.csr = {}

    def complete(self):
        return self.gpr[31] is not None and (not self.fp or self.fpr[31] is not None)


class Converter:
    def __init__(self, memory, output, fp):
        self.memory = memory
        self.output = output
        self.fp = fp
        self.encodings = {}
        self.state = None
        self.pending = None
        self.pending_traps = []
        self.in_boot = True
        self.events = 0
        self.last_write = None
        self.finished = False

    # address translation for the shadow memory

    def translate(self, state, vaddr):
        satp = state.csr.get("satp", 0)
        priv = state.priv
        mstatus = state.csr.get("mstatus", 0)
        if priv == 3 and bits(mstatus, 17, 17):
            priv = bits(mstatus, 12, 11)
        if priv == 3 or (satp >> 60) != 8:
            return vaddr
        table = (satp & ((1 << 44) - 1)) << 12
        for level in (2, 1, 0):
            index = bits(vaddr, 12 + 9 * level + 8, 12 + 9 * level)
            pte = self.memory.read(table + index * 8, 8)
            if not pte & 1:
                raise ConvertError("shadow walk of %x found an invalid PTE" % vaddr)
            ppn = bits(pte, 53, 10)
            if pte & 0xA:
                offset_bits = 12 + 9 * level
                page = (ppn << 12) & ~((1 << offset_bits) - 1)
                return page | (vaddr & ((1 << offset_bits) - 1))
            table = ppn << 12
        raise ConvertError("shadow walk of %x found no leaf" % vaddr)

    # events

    def emit(self, line):
        self.output.write(line + "\n")
        self.events += 1

    def emit_trap(self, pc, cause, tval):
        self.emit("T %016x %016x %016x" % (pc, cause, tval))
        self.last_write = None

    def retire(self, before, after):
        text = self.encodings.get(before.pc)
        if text is None:
            raise ConvertError("no encoding seen for pc %x" % before.pc)
        word = int(text, 16)
        insn = decode16(word) if len(text) == 4 else decode32(word)
        fields = ["I", "%016x" % before.pc, "%08x" % word, PRIV_NAMES[before.priv]]

        if insn.fp and not self.fp:
            raise ConvertError("FP instruction %s at %x retired, but the log has no FP registers" % (text, before.pc))
        int_rd = 0 if insn.rd_fp else insn.rd
        changed = [index for index in range(1, 32) if before.gpr[index] != after.gpr[index]]
        changed_fp = [index for index in range(32) if before.fpr[index] != after.fpr[index]] if self.fp else []
        if after is before:
            changed = []
            changed_fp = []
        extra = [index for index in changed if index != int_rd]
        if extra:
            raise ConvertError("pc %x changed x%d, which it does not write" % (before.pc, extra[0]))
        extra = [index for index in changed_fp if not insn.rd_fp or index != insn.rd]
        if extra:
            raise ConvertError("pc %x changed f%d, which it does not write" % (before.pc, extra[0]))
        if int_rd != 0:
            if after is before:
                raise ConvertError("last instruction at %x writes x%d" % (before.pc, int_rd))
            fields.append("x%d=%016x" % (int_rd, after.gpr[int_rd]))
        if insn.rd_fp:
            if after is before:
                raise ConvertError("last instruction at %x writes f%d" % (before.pc, insn.rd))
            fields.append("f%d=%016x" % (insn.rd, after.fpr[insn.rd]))

        write = self.memory_write(insn, before, after)
        if write is not None:
            size, vaddr, value = write
            fields.append("m%d@%016x=%016x" % (size, vaddr, value))
            self.last_write = write
        else:
            self.last_write = None
        self.emit(" ".join(fields))

        # QEMU runs on for a few instructions after the finisher write
        if write is not None and write[1] == FINISHER:
            self.finished = True

    def memory_write(self, insn, before, after):
        if insn.kind is None:
            return None
        vaddr = (before.gpr[insn.rs1] + insn.imm) & MASK64
        size = insn.size
        mask = (1 << (8 * size)) - 1

        if insn.kind == "load":
            if insn.rd_fp and after is not before:
                self.memory.write(self.translate(before, vaddr), size, after.fpr[insn.rd])
            elif insn.rd != 0 and after is not before:
                self.memory.write(self.translate(before, vaddr), size, after.gpr[insn.rd])
            return None
        if insn.kind == "lr":
            if insn.rd != 0:
                self.memory.write(self.translate(before, vaddr), size, after.gpr[insn.rd])
            return None
        if insn.kind == "sc":
            if insn.rd != 0 and after.gpr[insn.rd] != 0:
                return None
            if insn.rd == 0:
                raise ConvertError("sc at %x with rd=x0 hides its outcome" % before.pc)
            value = before.gpr[insn.rs2] & mask
        elif insn.kind == "store":
            value = (before.fpr[insn.rs2] if insn.rs2_fp else before.gpr[insn.rs2]) & mask
        else:
            paddr = self.translate(before, vaddr)
            if insn.rd != 0:
                old = after.gpr[insn.rd] & mask
            else:
                old = self.memory.read(paddr, size)
            value = amo_result(insn.amo_op, old, before.gpr[insn.rs2], size)

        self.memory.write(self.translate(before, vaddr), size, value)
        return size, vaddr, value

    # log records

    def on_state(self, state):
        if self.in_boot:
            if state.pc < RAM_BASE:
                return
            self.in_boot = False
        if self.pending is not None:
            self.retire(self.pending, state)
            if self.finished:
                self.pending = None
                return
            for trap in self.pending_traps:
                self.emit_trap(*trap)
        self.pending = state
        self.pending_traps = []

    def on_trap(self, is_async, cause, epc, tval):
        if self.in_boot:
            raise ConvertError("trap before reaching RAM")
        if is_async:
            cause |= 1 << 63
        if not is_async and self.pending is not None and not self.pending_traps and epc == self.pending.pc:
            self.emit_trap(epc, cause, tval)
            self.pending = None
        elif self.pending is not None:
            self.pending_traps.append((epc, cause, tval))
        else:
            self.emit_trap(epc, cause, tval)

    def finish(self):
        if self.pending is not None:
            if self.pending_traps:
                raise ConvertError("log ends between an instruction and the trap after it")
            self.retire(self.pending, self.pending)
            self.pending = None

    def run(self, lines):
        for number, raw in enumerate(lines, 1):
            line = raw.rstrip("\n")
            try:
                self.parse_line(line)
            except ConvertError as error:
                raise ConvertError("line %d: %s" % (number, error)) from None

    def parse_line(self, line):
        if self.finished:
            return
        if self.state is not None and not self.state.complete():
            if line.startswith(" x"):
                for index, value in GPR_RE.findall(line):
                    self.state.gpr[int(index)] = int(value, 16)
                if self.state.complete():
                    self.on_state(self.state)
                return
            if line.startswith(" f") and self.fp and FPR_RE.match(line, 1):
                for index, value in FPR_RE.findall(line):
                    self.state.fpr[int(index)] = int(value, 16)
                if self.state.complete():
                    self.on_state(self.state)
                return
            match = CSR_RE.match(line)
            if match:
                self.state.csr[match.group(1)] = int(match.group(2), 16)
                return
            if line.startswith(" V "):
                return
            raise ConvertError("unparsed line in a register dump: %r" % line)

        match = TRACE_RE.match(line)
        if match:
            pc = int(match.group(2), 16)
            flags = int(match.group(3), 16)
            priv = bits(flags, PRIV_SHIFT + 1, PRIV_SHIFT)
            if priv not in PRIV_NAMES:
                raise ConvertError("unknown privilege %d" % priv)
            self.state = State(pc, priv, self.fp)
            return
        match = INSN_RE.match(line)
        if match:
            self.encodings[int(match.group(1), 16)] = match.group(2)
            return
        match = STOPPED_RE.match(line)
        if match:
            # The TB was entered but not executed, and it will be traced again
            if self.pending is not None and self.pending.pc == int(match.group(1), 16):
                self.pending = None
            return
        match = TRAP_RE.match(line)
        if match:
            self.on_trap(match.group(1) == "1", int(match.group(2), 16),
                         int(match.group(3), 16), int(match.group(4), 16))
            return
        if IGNORED_RE.match(line):
            return
        raise ConvertError("unparsed line: %r" % line)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("log", help="QEMU log written with -d cpu,int,exec,nochain,in_asm")
    parser.add_argument("--elf", required=True, help="program image, to seed the shadow RAM")
    parser.add_argument("-o", "--output", default="-", help="commit log (default stdout)")
    parser.add_argument("--fp", action="store_true",
                        help="the log also dumps the FP registers (-d fpu); record FP register writes")
    parser.add_argument("--expect-pass", action="store_true",
                        help="fail unless the last event is a pass write to the test finisher")
    args = parser.parse_args()

    memory = ShadowMemory()
    output = sys.stdout if args.output == "-" else open(args.output, "w")
    converter = Converter(memory, output, args.fp)
    try:
        memory.load_elf(args.elf)
        with open(args.log, errors="replace") as log:
            converter.run(log)
        converter.finish()
    except ConvertError as error:
        sys.stderr.write("qemu2commits: %s: %s\n" % (args.log, error))
        return 1
    finally:
        if output is not sys.stdout:
            output.close()

    if converter.events == 0:
        sys.stderr.write("qemu2commits: %s: no instruction retired in RAM\n" % args.log)
        return 1
    if args.expect_pass:
        last = converter.last_write
        if last is None or last[1] != FINISHER or last[0] != 4:
            sys.stderr.write("qemu2commits: %s: program did not end at the test finisher\n" % args.log)
            return 1
        if last[2] != FINISH_PASS:
            code = last[2] >> 16 if last[2] & 0xFFFF == FINISH_FAIL else last[2]
            sys.stderr.write("qemu2commits: %s: program failed with code %d\n" % (args.log, code))
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
