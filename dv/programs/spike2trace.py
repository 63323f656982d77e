#!/usr/bin/env python3
"""usage: spike2trace.py PROGRAM.elf COMMITS.log OUT.trace

One line per record, hex without 0x. A comment line naming the program and this
script comes first, then the initial memory image.
  M <addr> <8-byte value>
  L <size> <unsigned> <vaddr> <value as the register receives it>
  S <size> <vaddr> <data>
  A <function> <size> <vaddr> <operand> <old value>
  LR <size> <vaddr> <value>
  SC <size> <vaddr> <data> <result>
  F
"""
import os
import re
import struct
import sys

PROGRAM_BASE = 0x80000000
AMO_NAMES = {0x00: "add", 0x01: "swap", 0x04: "xor", 0x0C: "and", 0x08: "or",
             0x10: "min", 0x14: "max", 0x18: "minu", 0x1C: "maxu"}
MASK64 = (1 << 64) - 1
LINE = re.compile(r"core\s+\d+:\s+(\d)\s+0x([0-9a-f]+)\s+\(0x([0-9a-f]+)\)(.*)")


def fail(message):
    sys.exit("spike2trace: " + message)


def sign_extend(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def data_image(path):
    """Little-endian doublewords of every allocated, initialized, non-code section."""
    with open(path, "rb") as handle:
        elf = handle.read()
    if elf[:4] != b"\x7fELF" or elf[4] != 2:
        fail(path + " is not a 64-bit ELF file")
    shoff, = struct.unpack_from("<Q", elf, 0x28)
    shentsize, shnum = struct.unpack_from("<HH", elf, 0x3A)
    image = {}
    for i in range(shnum):
        _, kind, flags, addr, offset, size = struct.unpack_from("<IIQQQQ", elf, shoff + i * shentsize)
        if kind != 1 or not flags & 2 or flags & 4:
            continue
        for k in range(size):
            image[addr + k] = elf[offset + k]
    words = {}
    for addr in image:
        words.setdefault(addr & ~7, 0)
    for word in words:
        words[word] = sum(image.get(word + k, 0) << (8 * k) for k in range(8))
    return image, words


def decode(log_path):
    """Yield (pc, instruction, register writes, memory fields) per commit."""
    with open(log_path) as handle:
        for number, text in enumerate(handle, 1):
            match = LINE.match(text)
            if not match:
                fail("%s:%d: unparsed line: %s" % (log_path, number, text.strip()))
            tokens = match.group(4).split()
            writes, memory = {}, []
            k = 0
            while k < len(tokens):
                token = tokens[k]
                if token == "mem":
                    fields = [int(tokens[k + 1], 16)]
                    k += 2
                    if k < len(tokens) and tokens[k].startswith("0x"):
                        fields.append(int(tokens[k], 16))
                        k += 1
                    memory.append(fields)
                elif re.fullmatch(r"x\d+", token):
                    writes[int(token[1:])] = int(tokens[k + 1], 16)
                    k += 2
                elif re.fullmatch(r"[cf]\d+(_\w+)?", token):
                    k += 2
                else:
                    fail("%s:%d: unknown field %s" % (log_path, number, token))
            yield number, int(match.group(2), 16), int(match.group(3), 16), writes, memory


def convert(log_path):
    registers = [0] * 32
    operations = []
    started = False
    for number, pc, insn, writes, memory in decode(log_path):
        started = started or pc >= PROGRAM_BASE
        opcode, rd, funct3 = insn & 0x7F, (insn >> 7) & 31, (insn >> 12) & 7
        rs1, rs2 = registers[(insn >> 15) & 31], registers[(insn >> 20) & 31]
        where = "%s:%d" % (log_path, number)
        operation = None

        if opcode == 0x03:
            size = 1 << (funct3 & 3)
            address = (rs1 + sign_extend(insn >> 20, 12)) & MASK64
            if rd == 0:
                fail(where + ": load to x0 has no logged value")
            operation = ("L", size, funct3 >> 2, address, writes[rd])
        elif opcode == 0x23:
            size = 1 << (funct3 & 3)
            offset = sign_extend(((insn >> 25) << 5) | ((insn >> 7) & 31), 12)
            address = (rs1 + offset) & MASK64
            operation = ("S", size, address, rs2 & ((1 << (8 * size)) - 1))
        elif opcode == 0x2F:
            size = {2: 4, 3: 8}[funct3]
            funct5 = insn >> 27
            if rd == 0:
                fail(where + ": atomic to x0 has no logged value")
            if funct5 == 0x02:
                operation = ("LR", size, rs1, writes[rd])
            elif funct5 == 0x03:
                operation = ("SC", size, rs1, rs2 & ((1 << (8 * size)) - 1), writes[rd])
            else:
                operation = ("A", AMO_NAMES[funct5], size, rs1, rs2 & ((1 << (8 * size)) - 1), writes[rd])
        elif opcode == 0x0F and funct3 == 0:
            operation = ("F",)
        elif memory:
            fail(where + ": memory access by an instruction the script does not decode")

        if operation and started:
            operations.append((where, operation, memory))
        for register, value in writes.items():
            registers[register] = value
    return operations


def amo_result(name, size, old, operand):
    bits = 8 * size
    mask = (1 << bits) - 1
    a, b = old & mask, operand & mask
    signed_a, signed_b = sign_extend(a, bits), sign_extend(b, bits)
    return {"swap": b, "add": a + b, "xor": a ^ b, "and": a & b, "or": a | b,
            "min": a if signed_a < signed_b else b, "max": a if signed_a > signed_b else b,
            "minu": min(a, b), "maxu": max(a, b)}[name] & mask


# Replays the trace on flat memory and compares every value with the log. Spike's
# memory reads zero outside the ELF image, so a word read before any write is added
# to the image, because the testbench memory is not zero there.
def check(operations, image, words):
    memory = dict(image)

    def read(address, size):
        for k in range(size):
            if address + k not in memory:
                word = (address + k) & ~7
                words.setdefault(word, 0)
                for byte in range(8):
                    memory.setdefault(word + byte, 0)
        return sum(memory[address + k] << (8 * k) for k in range(size))

    def write(address, size, value):
        for k in range(size):
            memory[address + k] = (value >> (8 * k)) & 0xFF

    def expect(where, what, got, wanted):
        if got != wanted:
            fail("%s: %s is %x, replay gives %x" % (where, what, got, wanted))

    for where, operation, logged in operations:
        kind = operation[0]
        if kind == "F":
            continue
        address = operation[3] if kind in ("L", "A") else operation[2]
        size = operation[2] if kind == "A" else operation[1]
        if logged and logged[0][0] != address:
            fail("%s: decoded address %x, logged %x" % (where, address, logged[0][0]))
        if kind == "L":
            value = read(address, size)
            if not operation[2]:
                value = sign_extend(value, 8 * size) & MASK64
            expect(where, "load value", operation[4], value)
        elif kind == "S":
            expect(where, "store data", logged[0][1], operation[3])
            write(address, size, operation[3])
        elif kind == "LR":
            expect(where, "LR value", operation[3], sign_extend(read(address, size), 8 * size) & MASK64)
        elif kind == "SC":
            if operation[4] == 0:
                expect(where, "SC data", logged[-1][1], operation[3])
                write(address, size, operation[3])
        else:
            old = read(address, size)
            expect(where, "AMO old value", operation[5], sign_extend(old, 8 * size) & MASK64)
            new = amo_result(operation[1], size, old, operation[4])
            expect(where, "AMO new value", logged[-1][1], new)
            write(address, size, new)


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    elf_path, log_path, out_path = sys.argv[1:]
    image, words = data_image(elf_path)
    operations = convert(log_path)
    if not operations:
        fail(log_path + " holds no memory operation")
    check(operations, image, words)
    program = os.path.splitext(os.path.basename(elf_path))[0] + ".c"
    with open(out_path, "w") as out:
        out.write("# Generated from Spike's commit log of dv/programs/%s by dv/programs/spike2trace.py\n"
                  % program)
        for word in sorted(words):
            out.write("M %x %016x\n" % (word, words[word]))
        for _, operation, _ in operations:
            fields = [operation[0]] + ["%x" % f if isinstance(f, int) else f for f in operation[1:]]
            out.write(" ".join(fields) + "\n")


if __name__ == "__main__":
    main()
