#!/usr/bin/env python3
"""Memory trace of an RV64 program from the qemu-user register log"""

import argparse
import os
import re
import struct
import subprocess
import sys
import tempfile

MASK64 = (1 << 64) - 1
PT_LOAD = 1

LOAD_OPS = {0: (1, "s"), 1: (2, "s"), 2: (4, "s"), 3: (8, "s"), 4: (1, "u"), 5: (2, "u"), 6: (4, "u")}
AMO_OPS = {0b00000: "add", 0b00001: "swap", 0b00100: "xor", 0b01100: "and", 0b01000: "or",
           0b10000: "min", 0b10100: "max", 0b11000: "minu", 0b11100: "maxu"}
FUNCT5_LR = 0b00010
FUNCT5_SC = 0b00011

STATE_PC = re.compile(r"^ pc\s+([0-9a-f]{16})\s*$")
STATE_REG = re.compile(r"x(\d+)/\w+\s+([0-9a-f]{16})")


class TraceError(Exception):
    pass


def sign_extend(value, size):
    bits = 8 * size
    value &= (1 << bits) - 1
    if value >> (bits - 1):
        value -= 1 << bits
    return value & MASK64


def truncate(value, size):
    return value & ((1 << (8 * size)) - 1)


def read_elf(path):
    """Return the loaded image (address to byte), the entry point and the .comment text"""
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise TraceError(f"{path} is not a little-endian ELF64 file")
    machine = struct.unpack_from("<H", data, 18)[0]
    if machine != 243:
        raise TraceError(f"{path} is not a RISC-V ELF file (machine {machine})")
    entry, phoff, shoff = struct.unpack_from("<QQQ", data, 24)
    phentsize, phnum, shentsize, shnum, shstrndx = struct.unpack_from("<HHHHH", data, 54)

    # Load segments, zero-filled past the file size
    image = {}
    for index in range(phnum):
        offset = phoff + index * phentsize
        p_type, _, p_offset, p_vaddr, _, p_filesz, p_memsz, _ = struct.unpack_from("<IIQQQQQQ", data, offset)
        if p_type != PT_LOAD:
            continue
        contents = data[p_offset:p_offset + p_filesz] + bytes(p_memsz - p_filesz)
        for position, byte in enumerate(contents):
            image[p_vaddr + position] = byte

    # Find the compiler identification
    comment = ""
    if shoff and shstrndx < shnum:
        names_offset = struct.unpack_from("<Q", data, shoff + shstrndx * shentsize + 24)[0]
        for index in range(shnum):
            header = shoff + index * shentsize
            name_index = struct.unpack_from("<I", data, header)[0]
            section_offset, section_size = struct.unpack_from("<QQ", data, header + 24)
            name = data[names_offset + name_index:data.index(b"\0", names_offset + name_index)]
            if name == b".comment":
                raw = data[section_offset:section_offset + section_size]
                comment = "; ".join(part.decode("ascii", "replace") for part in raw.split(b"\0") if part)
    return image, entry, comment


def read_states(log_path):
    """Yield (pc, registers) for every instruction in the qemu -d cpu log"""
    pc = None
    registers = {}
    with open(log_path, "r", encoding="ascii", errors="replace") as log:
        for line in log:
            match = STATE_PC.match(line)
            if match:
                if pc is not None:
                    if len(registers) != 32:
                        raise TraceError(f"register dump at pc {pc:x} has {len(registers)} registers")
                    yield pc, [registers[index] for index in range(32)]
                pc = int(match.group(1), 16)
                registers = {}
                continue
            for number, value in STATE_REG.findall(line):
                registers[int(number)] = int(value, 16)
    if pc is not None:
        if len(registers) != 32:
            raise TraceError(f"register dump at pc {pc:x} has {len(registers)} registers")
        yield pc, [registers[index] for index in range(32)]


def amo_result(op, old, operand, size):
    old = truncate(old, size)
    operand = truncate(operand, size)
    signed_old = sign_extend(old, size)
    signed_operand = sign_extend(operand, size)
    as_signed = lambda value: value - (1 << 64) if value >> 63 else value
    if op == "add":
        return truncate(old + operand, size)
    if op == "swap":
        return operand
    if op == "xor":
        return old ^ operand
    if op == "and":
        return old & operand
    if op == "or":
        return old | operand
    if op == "min":
        return old if as_signed(signed_old) <= as_signed(signed_operand) else operand
    if op == "max":
        return old if as_signed(signed_old) >= as_signed(signed_operand) else operand
    if op == "minu":
        return min(old, operand)
    if op == "maxu":
        return max(old, operand)
    raise TraceError(f"unknown AMO operation {op}")


def fence_sets(bits):
    return "".join(name for name, mask in (("i", 8), ("o", 4), ("r", 2), ("w", 1)) if bits & mask) or "0"


class Memory:
    """Bytes written by the program over the ELF image, with the image words that were read first"""

    def __init__(self, image):
        self.image = image
        self.written = {}
        self.initial_words = set()

    def read(self, address, size, pc):
        value = 0
        for offset in range(size):
            byte_address = (address + offset) & MASK64
            if byte_address in self.written:
                byte = self.written[byte_address]
            elif byte_address in self.image:
                byte = self.image[byte_address]
                self.initial_words.add(byte_address & ~7)
            else:
                raise TraceError(f"pc {pc:x} reads byte {byte_address:x}, which is neither in the image nor written")
            value |= byte << (8 * offset)
        return value

    def write(self, address, size, value):
        for offset in range(size):
            self.written[(address + offset) & MASK64] = (value >> (8 * offset)) & 0xFF

    def initial_word(self, address):
        return sum(self.image.get(address + offset, 0) << (8 * offset) for offset in range(8))


def convert(image, states, max_ops):
    """Return the init words and the op records of one run"""
    memory = Memory(image)
    records = []
    instructions = 0
    previous = None

    def fetch(pc):
        try:
            return sum(image[pc + offset] << (8 * offset) for offset in range(4))
        except KeyError:
            raise TraceError(f"pc {pc:x} is outside the loaded image") from None

    def emit(pc, kind, size, ext, address, value, data, op, order):
        if len(records) >= max_ops:
            raise TraceError(f"more than {max_ops} memory ops; shorten the program")
        records.append((len(records), pc, kind, size, ext, address & MASK64, value & MASK64, data & MASK64, op, order))

    def step(pc, before, after):
        word = fetch(pc)
        if word & 3 != 3:
            raise TraceError(f"pc {pc:x} holds a compressed instruction, which the programs must not use")
        opcode = word & 0x7F
        rd = (word >> 7) & 0x1F
        funct3 = (word >> 12) & 7
        rs1 = (word >> 15) & 0x1F
        rs2 = (word >> 20) & 0x1F
        base = before[rs1]

        # Loads
        if opcode == 0x03:
            if funct3 not in LOAD_OPS:
                raise TraceError(f"pc {pc:x}: unknown load {word:08x}")
            size, ext = LOAD_OPS[funct3]
            address = (base + imm_i(word)) & MASK64
            raw = memory.read(address, size, pc)
            value = sign_extend(raw, size) if ext == "s" else raw
            check_register(pc, rd, after, value)
            emit(pc, "load", size, ext, address, value, 0, "-", "-")

        # Stores
        elif opcode == 0x23:
            if funct3 > 3:
                raise TraceError(f"pc {pc:x}: unknown store {word:08x}")
            size = 1 << funct3
            address = (base + imm_s(word)) & MASK64
            data = before[rs2]
            memory.write(address, size, data)
            emit(pc, "store", size, "-", address, truncate(data, size), data, "-", "-")

        # AMO, LR and SC
        elif opcode == 0x2F:
            if funct3 not in (2, 3):
                raise TraceError(f"pc {pc:x}: unknown atomic {word:08x}")
            size = 4 if funct3 == 2 else 8
            funct5 = word >> 27
            order = {0: "-", 1: "rl", 2: "aq", 3: "aqrl"}[(word >> 25) & 3]
            address = base
            if address % size:
                raise TraceError(f"pc {pc:x}: misaligned atomic at {address:x}")
            if funct5 == FUNCT5_LR:
                value = sign_extend(memory.read(address, size, pc), size)
                check_register(pc, rd, after, value)
                emit(pc, "lr", size, "s", address, value, 0, "-", order)
            elif funct5 == FUNCT5_SC:
                if rd == 0:
                    raise TraceError(f"pc {pc:x}: SC to x0 leaves its result unknown")
                result = after[rd]
                if result not in (0, 1):
                    raise TraceError(f"pc {pc:x}: SC result {result:x} is neither 0 nor 1")
                data = before[rs2]
                if result == 0:
                    memory.write(address, size, data)
                emit(pc, "sc", size, "-", address, result, data, "-", order)
            elif funct5 in AMO_OPS:
                op = AMO_OPS[funct5]
                old = memory.read(address, size, pc)
                value = sign_extend(old, size)
                check_register(pc, rd, after, value)
                data = before[rs2]
                memory.write(address, size, amo_result(op, old, data, size))
                emit(pc, "amo", size, "s", address, value, data, op, order)
            else:
                raise TraceError(f"pc {pc:x}: unknown atomic {word:08x}")

        # Fences
        elif opcode == 0x0F:
            if funct3 != 0:
                raise TraceError(f"pc {pc:x}: FENCE.I or an unknown MISC-MEM op {word:08x}")
            pred = (word >> 24) & 0xF
            succ = (word >> 20) & 0xF
            if word >> 28 == 0b1000 and pred == 0b0011 and succ == 0b0011:
                op = "tso"
            else:
                op = f"{fence_sets(pred)}.{fence_sets(succ)}"
            emit(pc, "fence", 0, "-", 0, 0, 0, op, "-")

        # Floating-point and vector memory ops are not expected
        elif opcode in (0x07, 0x27):
            raise TraceError(f"pc {pc:x}: floating-point memory op {word:08x}")

    for state in states:
        instructions += 1
        if previous is not None:
            step(previous[0], previous[1], state[1])
        previous = state

    # The last instruction is the exit system call, which has no memory access
    if previous is not None and fetch(previous[0]) & 0x7F in (0x03, 0x23, 0x2F):
        raise TraceError(f"the log ends on a memory op at pc {previous[0]:x}")

    init = [(address, memory.initial_word(address)) for address in sorted(memory.initial_words)]
    return init, records, instructions


def imm_i(word):
    return _signed(word >> 20, 12)


def imm_s(word):
    return _signed(((word >> 25) << 5) | ((word >> 7) & 0x1F), 12)


def _signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def check_register(pc, rd, after, value):
    # A result written to x0 is lost, so the memory image supplies it
    if rd != 0 and after[rd] != value:
        raise TraceError(f"pc {pc:x}: x{rd} got {after[rd]:016x}, the store stream gives {value:016x}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("elf")
    parser.add_argument("trace")
    parser.add_argument("--source", required=True, help="program source named in the trace header")
    parser.add_argument("--qemu", default="qemu-riscv64")
    parser.add_argument("--max-ops", type=int, default=5000)
    parser.add_argument("--keep-log", help="also keep the qemu register log at this path")
    args = parser.parse_args()
    name = os.path.splitext(os.path.basename(args.trace))[0]

    try:
        image, _, comment = read_elf(args.elf)
        version = subprocess.run([args.qemu, "--version"], capture_output=True, text=True, check=True)
        qemu_version = version.stdout.splitlines()[0].strip()

        # Run one instruction per block so that qemu logs the registers before every instruction
        with tempfile.TemporaryDirectory() as work:
            log_path = args.keep_log or os.path.join(work, "cpu.log")
            print(f"iss_trace: {name}: running {args.elf} on {args.qemu}", flush=True)
            run = subprocess.run([args.qemu, "-one-insn-per-tb", "-d", "cpu,nochain", "-D", log_path, args.elf],
                                 capture_output=True, text=True, timeout=300)
            if run.returncode != 0:
                detail = run.stderr.strip().splitlines()[-1:] or ["no message"]
                raise TraceError(f"{args.elf} exited with status {run.returncode} ({detail[0]}); "
                                 "a status from the program means that its self-check failed")
            init, records, instructions = convert(image, read_states(log_path), args.max_ops)
            if instructions == 0:
                raise TraceError(f"{log_path} holds no CPU state")
    except (TraceError, OSError, subprocess.SubprocessError) as error:
        print(f"iss_trace: {name}: FAILED: {error}", file=sys.stderr)
        return 1

    # Write the trace
    command = f"scripts/iss_trace.py --source {args.source} {args.elf} {args.trace}"
    with open(args.trace, "w", encoding="ascii") as trace:
        trace.write(f"# {name}: generated by make programs ({command}), do not edit\n")
        trace.write(f"# simulator: {qemu_version}\n")
        trace.write(f"# compiler: {comment or 'unknown'}\n")
        trace.write(f"# {instructions} instructions, {len(records)} memory ops, {len(init)} initial doublewords\n")
        trace.write("# init address value\n")
        trace.write("# seq pc kind size ext address value data op order\n")
        for address, value in init:
            trace.write(f"init {address:016x} {value:016x}\n")
        for seq, pc, kind, size, ext, address, value, data, op, order in records:
            trace.write(f"{seq} {pc:016x} {kind} {size} {ext} {address:016x} {value:016x} {data:016x} {op} {order}\n")
        trace.write(f"end {len(records)}\n")
    print(f"iss_trace: {name}: {instructions} instructions, {len(records)} memory ops, "
          f"{len(init)} initial doublewords, wrote {args.trace}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
