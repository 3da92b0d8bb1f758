#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys
import time

MASK64 = (1 << 64) - 1

RULE_LINE = "-" * 16
INSN_LINE = re.compile(r"^0x([0-9a-f]+):\s+([0-9a-f]{4}|[0-9a-f]{8})(\s|$)")
PC_LINE = re.compile(r"^ pc\s+([0-9a-f]{16})$")
REGISTER_FIELD = re.compile(r"x(\d+)/\w+\s+([0-9a-f]{16})")


class TraceError(Exception):
    pass


def sign_extend(value, width):
    value &= (1 << width) - 1
    if value >> (width - 1):
        value -= 1 << width
    return value


def bits(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


# DECODE
# Each decoder returns (kind, detail). Kinds: "load", "store", "atomic",
# "branch", "jump", "ecall", "other". Memory details are (mnemonic, size,
# signed, base, offset, reg) where reg is rd for loads and rs2 for stores.
# Atomic details are (mnemonic, size, funct5, order, base, rs2, rd), order
# holding rl in bit 0 and aq in bit 1. Jump details are (base, offset, link),
# base None for a PC-relative jump.

LOADS = {
    0: ("lb", 1, 1),
    1: ("lh", 2, 1),
    2: ("lw", 4, 1),
    3: ("ld", 8, 1),
    4: ("lbu", 1, 0),
    5: ("lhu", 2, 0),
    6: ("lwu", 4, 0),
}
STORES = {0: ("sb", 1), 1: ("sh", 2), 2: ("sw", 4), 3: ("sd", 8)}
AMO_NAMES = {
    0x00: "amoadd",
    0x01: "amoswap",
    0x04: "amoxor",
    0x08: "amoor",
    0x0C: "amoand",
    0x10: "amomin",
    0x14: "amomax",
    0x18: "amominu",
    0x1C: "amomaxu",
}
FUNCT5_LR = 0x02
FUNCT5_SC = 0x03
LINK_REGISTERS = (1, 5)


def decode_32(word):
    opcode = word & 0x7F
    rd = bits(word, 11, 7)
    funct3 = bits(word, 14, 12)
    rs1 = bits(word, 19, 15)
    rs2 = bits(word, 24, 20)

    if opcode == 0x03:
        if funct3 not in LOADS:
            raise TraceError("reserved load encoding %08x" % word)
        name, size, signed = LOADS[funct3]
        return "load", (name, size, signed, rs1, sign_extend(word >> 20, 12), rd)
    if opcode == 0x23:
        if funct3 not in STORES:
            raise TraceError("reserved store encoding %08x" % word)
        name, size = STORES[funct3]
        offset = sign_extend((bits(word, 31, 25) << 5) | rd, 12)
        return "store", (name, size, 0, rs1, offset, rs2)
    if opcode == 0x2F:
        funct5 = bits(word, 31, 27)
        order = bits(word, 26, 25)
        if funct3 not in (2, 3) or (funct5 == FUNCT5_LR and rs2 != 0):
            raise TraceError("reserved atomic encoding %08x" % word)
        if funct5 == FUNCT5_LR:
            name = "lr"
        elif funct5 == FUNCT5_SC:
            name = "sc"
        elif funct5 in AMO_NAMES:
            name = AMO_NAMES[funct5]
        else:
            raise TraceError("reserved atomic encoding %08x" % word)
        size = 4 if funct3 == 2 else 8
        return "atomic", ("%s.%s" % (name, "w" if size == 4 else "d"), size, funct5, order, rs1, rs2, rd)
    if opcode in (0x07, 0x27):
        raise TraceError("unsupported memory instruction %08x" % word)

    if opcode == 0x63:
        offset = (
            (bits(word, 31, 31) << 12)
            | (bits(word, 7, 7) << 11)
            | (bits(word, 30, 25) << 5)
            | (bits(word, 11, 8) << 1)
        )
        return "branch", (funct3, rs1, rs2, sign_extend(offset, 13))
    if opcode == 0x6F:
        offset = (
            (bits(word, 31, 31) << 20)
            | (bits(word, 19, 12) << 12)
            | (bits(word, 20, 20) << 11)
            | (bits(word, 30, 21) << 1)
        )
        return "jump", (None, sign_extend(offset, 21), rd)
    if opcode == 0x67:
        return "jump", (rs1, sign_extend(word >> 20, 12), rd)
    if word == 0x00000073:
        return "ecall", None
    return "other", None


def decode_16(half):
    quadrant = half & 3
    funct3 = bits(half, 15, 13)
    rd_prime = bits(half, 4, 2) + 8
    rs1_prime = bits(half, 9, 7) + 8
    rd = bits(half, 11, 7)
    rs2 = bits(half, 6, 2)

    if half == 0:
        raise TraceError("illegal compressed instruction 0000")

    if quadrant == 0:
        word_offset = (bits(half, 12, 10) << 3) | (bits(half, 6, 6) << 2) | (bits(half, 5, 5) << 6)
        double_offset = (bits(half, 12, 10) << 3) | (bits(half, 6, 5) << 6)
        if funct3 == 2:
            return "load", ("c.lw", 4, 1, rs1_prime, word_offset, rd_prime)
        if funct3 == 3:
            return "load", ("c.ld", 8, 1, rs1_prime, double_offset, rd_prime)
        if funct3 == 6:
            return "store", ("c.sw", 4, 0, rs1_prime, word_offset, rd_prime)
        if funct3 == 7:
            return "store", ("c.sd", 8, 0, rs1_prime, double_offset, rd_prime)
        if funct3 != 0:
            raise TraceError("unsupported compressed memory instruction %04x" % half)
        return "other", None

    if quadrant == 1:
        if funct3 == 5:
            offset = (
                (bits(half, 12, 12) << 11)
                | (bits(half, 11, 11) << 4)
                | (bits(half, 10, 9) << 8)
                | (bits(half, 8, 8) << 10)
                | (bits(half, 7, 7) << 6)
                | (bits(half, 6, 6) << 7)
                | (bits(half, 5, 3) << 1)
                | (bits(half, 2, 2) << 5)
            )
            return "jump", (None, sign_extend(offset, 12), 0)
        if funct3 in (6, 7):
            offset = (
                (bits(half, 12, 12) << 8)
                | (bits(half, 11, 10) << 3)
                | (bits(half, 6, 5) << 6)
                | (bits(half, 4, 3) << 1)
                | (bits(half, 2, 2) << 5)
            )
            # c.beqz and c.bnez compare against x0 like beq and bne
            return "branch", (funct3 - 6, rs1_prime, 0, sign_extend(offset, 9))
        return "other", None

    if funct3 == 2:
        offset = (bits(half, 12, 12) << 5) | (bits(half, 6, 4) << 2) | (bits(half, 3, 2) << 6)
        if rd == 0:
            raise TraceError("reserved c.lwsp encoding %04x" % half)
        return "load", ("c.lwsp", 4, 1, 2, offset, rd)
    if funct3 == 3:
        offset = (bits(half, 12, 12) << 5) | (bits(half, 6, 5) << 3) | (bits(half, 4, 2) << 6)
        if rd == 0:
            raise TraceError("reserved c.ldsp encoding %04x" % half)
        return "load", ("c.ldsp", 8, 1, 2, offset, rd)
    if funct3 == 6:
        offset = (bits(half, 12, 9) << 2) | (bits(half, 8, 7) << 6)
        return "store", ("c.swsp", 4, 0, 2, offset, rs2)
    if funct3 == 7:
        offset = (bits(half, 12, 10) << 3) | (bits(half, 9, 7) << 6)
        return "store", ("c.sdsp", 8, 0, 2, offset, rs2)
    if funct3 in (1, 5):
        raise TraceError("unsupported compressed memory instruction %04x" % half)
    if funct3 == 4 and rs2 == 0 and rd != 0:
        # c.jalr links ra, c.jr does not
        return "jump", (rd, 0, bits(half, 12, 12))
    return "other", None


def decode(encoding):
    if len(encoding) == 8:
        return decode_32(int(encoding, 16))
    return decode_16(int(encoding, 16))


# LOG PARSER
def read_states(stream, encodings):
    """Yield (pc, registers) for every executed instruction, in order."""
    pending_pc = None
    registers = []
    for number, line in enumerate(stream, 1):
        line = line.rstrip("\n")
        try:
            if pending_pc is not None:
                fields = REGISTER_FIELD.findall(line)
                if len(fields) != 4:
                    raise TraceError("expected four registers")
                for index, value in fields:
                    if int(index) != len(registers):
                        raise TraceError("register out of order")
                    registers.append(int(value, 16))
                if len(registers) == 32:
                    yield pending_pc, registers
                    pending_pc = None
                    registers = []
                continue

            if line == "" or line == RULE_LINE or line.startswith("IN:"):
                continue
            match = PC_LINE.match(line)
            if match:
                pending_pc = int(match.group(1), 16)
                continue
            match = INSN_LINE.match(line)
            if match:
                pc = int(match.group(1), 16)
                encoding = match.group(2)
                if encodings.setdefault(pc, encoding) != encoding:
                    raise TraceError("instruction at %x changed" % pc)
                continue
            raise TraceError("unrecognised line")
        except TraceError as error:
            raise TraceError("log line %d: %s: %r" % (number, error, line)) from None
    if pending_pc is not None:
        raise TraceError("log ends inside a register dump")


def branch_taken(condition, left, right):
    signed_left = sign_extend(left, 64)
    signed_right = sign_extend(right, 64)
    if condition == 0:
        return left == right
    if condition == 1:
        return left != right
    if condition == 4:
        return signed_left < signed_right
    if condition == 5:
        return signed_left >= signed_right
    if condition == 6:
        return left < right
    if condition == 7:
        return left >= right
    raise TraceError("reserved branch condition %d" % condition)


def expected_next_pc(pc, encoding, kind, detail, registers):
    length = len(encoding) // 2
    if kind == "branch":
        condition, rs1, rs2, offset = detail
        if branch_taken(condition, registers[rs1], registers[rs2]):
            return (pc + offset) & MASK64
    elif kind == "jump":
        base, offset, _ = detail
        if base is None:
            return (pc + offset) & MASK64
        return (registers[base] + offset) & MASK64 & ~1
    return (pc + length) & MASK64


def collect_ops(states, encodings, statistics):
    """Turn consecutive register states into memory ops and calls and returns.

    An op is [kind, pc, addr, size, signed, value, reg, func, data], kind one
    of LOAD, STORE, AMO, LR and SC. Value is rd after a load, LR, AMO or SC and
    the source register of a store. Func holds funct5 and the ordering bits as
    the trace writes them, data the source register of an AMO or SC. A load,
    LR or AMO with rd = x0 gets value None here and is filled in from the
    rebuilt memory later. A call or return is (position, kind, pc, target),
    position being the number of memory ops before it.
    """
    ops = []
    flows = []
    previous = None
    for pc, registers in states:
        if previous is not None:
            before_pc, before = previous
            encoding = encodings.get(before_pc)
            if encoding is None:
                raise TraceError("no instruction logged at %x" % before_pc)
            kind, detail = decode(encoding)
            statistics["instructions"] += 1

            next_pc = expected_next_pc(before_pc, encoding, kind, detail, before)
            if pc != next_pc:
                raise TraceError(
                    "pc %x follows %x but %x was expected, the log missed an instruction"
                    % (pc, before_pc, next_pc)
                )

            if kind in ("load", "store"):
                name, size, signed, base, offset, reg = detail
                address = (before[base] + offset) & MASK64
                if kind == "load":
                    value = registers[reg] if reg != 0 else None
                    ops.append([LOAD, before_pc, address, size, signed, value, reg, 0, 0])
                else:
                    ops.append([STORE, before_pc, address, size, 0, before[reg], reg, 0, 0])
                statistics[name] = statistics.get(name, 0) + 1
            elif kind == "atomic":
                name, size, funct5, order, base, source, reg = detail
                address = before[base]
                if address % size:
                    raise TraceError("%s at %x to misaligned address %x" % (name, before_pc, address))
                value = registers[reg] if reg != 0 else None
                func = (funct5 if funct5 in AMO_NAMES else 0) | ((order & 1) << 5) | ((order >> 1) << 6)
                if funct5 == FUNCT5_SC:
                    if value is None:
                        raise TraceError("sc at %x writes its result to x0" % before_pc)
                    ops.append([SC, before_pc, address, size, 1, value, reg, func, before[source]])
                elif funct5 == FUNCT5_LR:
                    ops.append([LR, before_pc, address, size, 1, value, reg, func, 0])
                else:
                    ops.append([AMO, before_pc, address, size, 1, value, reg, func, before[source]])
                statistics[name] = statistics.get(name, 0) + 1
            elif kind == "jump":
                # the usual hints: link in ra or t0 is a call, a jump through them without link a return
                base, _, link = detail
                if link in LINK_REGISTERS:
                    flows.append((len(ops), "C", before_pc, pc))
                elif base in LINK_REGISTERS and link == 0:
                    flows.append((len(ops), "R", before_pc, pc))
        previous = (pc, registers)

    if previous is None:
        raise TraceError("log holds no instructions")

    # The exit call is the last instruction and has no state after it.
    final_pc, final = previous
    encoding = encodings.get(final_pc)
    if encoding is None or decode(encoding)[0] != "ecall" or final[17] not in (93, 94):
        raise TraceError("program did not end with an exit call at %x" % final_pc)
    statistics["instructions"] += 1
    return ops, flows


# MEMORY REBUILD
LOAD, STORE, AMO, LR, SC = range(5)
RECORD = {LOAD: "L", STORE: "S", AMO: "A", LR: "LR", SC: "SC"}
READS = (LOAD, AMO, LR)


def extend(raw, size, signed):
    return sign_extend(raw, 8 * size) & MASK64 if signed else raw


def amo_result(func, old, operand, size):
    """New memory value of an AMO, both operands cut to the access size."""
    width = 8 * size
    mask = (1 << width) - 1
    old &= mask
    operand &= mask
    funct5 = func & 0x1F
    if funct5 == 0x00:
        return (old + operand) & mask
    if funct5 == 0x01:
        return operand
    if funct5 == 0x04:
        return old ^ operand
    if funct5 == 0x08:
        return old | operand
    if funct5 == 0x0C:
        return old & operand
    if funct5 in (0x10, 0x14):
        smaller = sign_extend(old, width) < sign_extend(operand, width)
        return old if smaller == (funct5 == 0x10) else operand
    if funct5 in (0x18, 0x1C):
        smaller = old < operand
        return old if smaller == (funct5 == 0x18) else operand
    raise TraceError("AMO function %02x" % funct5)


def check_load_value(op, raw):
    """Check that the value in rd is raw extended as the access does."""
    kind, pc, address, size, signed, value = op[:6]
    expected = extend(raw, size, signed)
    if value != expected:
        raise TraceError(
            "%s at %x from %x: rd holds %016x, memory gives %016x" % (RECORD[kind], pc, address, value, expected)
        )


def rebuild_initial_memory(ops):
    """Derive initial bytes from reads of bytes not yet written."""
    initial = {}
    written = set()
    for op in ops:
        kind, pc, address, size, signed, value = op[:6]
        span = range(address, address + size)
        if kind in READS and value is not None:
            width = 8 * size
            raw = value & ((1 << width) - 1)
            if extend(raw, size, signed) != value:
                raise TraceError("%s at %x: rd %016x is not a %d-byte extension" % (RECORD[kind], pc, value, size))
            for index in range(size):
                byte_address = address + index
                byte = (raw >> (8 * index)) & 0xFF
                if byte_address in written:
                    continue
                if initial.setdefault(byte_address, byte) != byte:
                    raise TraceError(
                        "byte at %x changed to %02x without a store (%s at %x)" % (byte_address, byte, RECORD[kind], pc)
                    )
        elif kind == AMO and (op[7] & 0x1F) != 0x01:
            # the write of an AMO into x0 depends on bytes nothing else may reveal
            if any(byte not in written and byte not in initial for byte in span):
                raise TraceError("AMO at %x into x0 reads bytes of unknown value" % pc)
        if kind in (STORE, AMO) or (kind == SC and value == 0):
            written.update(span)
    doublewords = {}
    for byte_address, byte in initial.items():
        aligned = byte_address & ~7
        doublewords[aligned] = doublewords.get(aligned, 0) | (byte << (8 * (byte_address - aligned)))
    return doublewords


def replay(doublewords, ops, fill_unknown):
    """Replay ops on a byte memory and check every value read.

    An SC that succeeds needs an LR of its address since the last SC. One that
    fails while an LR of its line holds is refused, because the reservation of
    the LSU covers the whole line and would let it succeed. Returns the final
    memory and the set of bytes written.
    """
    memory = {}
    written = set()
    reserved = None
    for aligned, value in doublewords.items():
        for index in range(8):
            memory[aligned + index] = (value >> (8 * index)) & 0xFF
    for op in ops:
        kind, pc, address, size, signed, value, _, func, data = op
        if kind == STORE:
            store_bytes(memory, written, address, size, value)
            continue
        if kind == SC:
            if value == 0 and reserved != address:
                raise TraceError("sc at %x to %x succeeds without an LR of that address" % (pc, address))
            if value == 1 and reserved is not None and reserved >> 6 == address >> 6:
                raise TraceError("sc at %x to %x fails with an LR of its line held" % (pc, address))
            if value not in (0, 1):
                raise TraceError("sc at %x returns %x" % (pc, value))
            if value == 0:
                store_bytes(memory, written, address, size, data)
            reserved = None
            continue
        raw = 0
        for index in range(size):
            raw |= memory.get(address + index, 0) << (8 * index)
        if value is None:
            if not fill_unknown:
                raise TraceError("%s at %x has no value" % (RECORD[kind], pc))
            op[5] = extend(raw, size, signed)
        else:
            check_load_value(op, raw)
        if kind == LR:
            reserved = address
        elif kind == AMO:
            store_bytes(memory, written, address, size, amo_result(func, raw, data, size))
    return memory, written


def store_bytes(memory, written, address, size, data):
    for index in range(size):
        memory[address + index] = (data >> (8 * index)) & 0xFF
        written.add(address + index)


def final_doublewords(doublewords, memory, written):
    """Doublewords holding a written byte: (mask of bytes known, value)."""
    finals = {}
    for byte_address in written:
        aligned = byte_address & ~7
        if aligned in finals:
            continue
        mask = 0
        value = 0
        for index in range(8):
            if aligned in doublewords or aligned + index in written:
                mask |= 1 << index
                value |= memory.get(aligned + index, 0) << (8 * index)
        finals[aligned] = (mask, value)
    return finals


# OUTPUT
def write_trace(path, doublewords, ops, flows, finals):
    with open(path, "w") as out:
        for aligned in sorted(doublewords):
            out.write("M %x %x\n" % (aligned, doublewords[aligned]))
        next_flow = 0
        for position in range(len(ops) + 1):
            while next_flow < len(flows) and flows[next_flow][0] == position:
                _, kind, pc, target = flows[next_flow]
                out.write("%s %x %x\n" % (kind, pc, target))
                next_flow += 1
            if position == len(ops):
                break
            kind, pc, address, size, signed, value, _, func, data = ops[position]
            if kind == STORE:
                out.write("S %x %x %d %x\n" % (pc, address, size, value))
            elif kind == LOAD:
                out.write("L %x %x %d %d %x\n" % (pc, address, size, signed, value))
            elif kind == LR:
                out.write("LR %x %x %d %x %x\n" % (pc, address, size, func, value))
            else:
                out.write("%s %x %x %d %x %x %x\n" % (RECORD[kind], pc, address, size, func, data, value))
        for aligned in sorted(finals):
            out.write("F %x %x %x\n" % (aligned, finals[aligned][0], finals[aligned][1]))


def read_trace(path):
    """Read a trace file back for the self-check."""
    doublewords = {}
    ops = []
    flows = []
    finals = {}
    with open(path) as trace:
        for number, line in enumerate(trace, 1):
            fields = line.split()
            try:
                numbers = [int(field, 16) for field in fields[1:]]
                record = fields[0]
                if finals and record != "F":
                    raise ValueError
                if record == "M" and len(numbers) == 2 and not ops and not flows and numbers[0] % 8 == 0:
                    doublewords[numbers[0]] = numbers[1]
                elif record in ("C", "R") and len(numbers) == 2:
                    flows.append((len(ops), record, numbers[0], numbers[1]))
                elif record == "L" and len(numbers) == 5 and numbers[3] in (0, 1):
                    ops.append([LOAD] + numbers + [None, 0, 0])
                elif record == "S" and len(numbers) == 4:
                    ops.append([STORE] + numbers[:3] + [0, numbers[3], None, 0, 0])
                elif record == "LR" and len(numbers) == 5 and numbers[2] in (4, 8):
                    ops.append([LR] + numbers[:3] + [1, numbers[4], None, numbers[3], 0])
                elif record in ("A", "SC") and len(numbers) == 6 and numbers[2] in (4, 8):
                    kind = AMO if record == "A" else SC
                    ops.append([kind] + numbers[:3] + [1, numbers[5], None, numbers[3], numbers[4]])
                elif record == "F" and len(numbers) == 3 and numbers[0] % 8 == 0 and 0 < numbers[1] < 256:
                    finals[numbers[0]] = (numbers[1], numbers[2])
                else:
                    raise ValueError
                if ops and ops[-1][3] not in (1, 2, 4, 8):
                    raise ValueError
            except (ValueError, IndexError):
                raise TraceError("%s line %d is malformed: %r" % (path, number, line)) from None
    return doublewords, ops, flows, finals


# MAIN
def run(arguments):
    command = [arguments.qemu, "-one-insn-per-tb", "-d", "in_asm,cpu,nochain"]
    if arguments.log:
        command += ["-D", arguments.log]
    command.append(arguments.program)

    encodings = {}
    statistics = {"instructions": 0}
    start = time.monotonic()
    try:
        process = subprocess.Popen(
            command, stdin=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True, errors="replace"
        )
    except OSError as error:
        raise TraceError("cannot start %s: %s" % (arguments.qemu, error)) from None

    # QEMU writes the log to stderr unless -D is given.
    try:
        if arguments.log:
            process.stderr.read()
            process.wait()
            with open(arguments.log) as stream:
                ops, flows = collect_ops(read_states(stream, encodings), encodings, statistics)
        else:
            ops, flows = collect_ops(read_states(process.stderr, encodings), encodings, statistics)
    except TraceError:
        # a crash also cuts the log short, so report the exit status first
        process.kill()
        status = process.wait()
        if status not in (0, -9):
            raise TraceError("%s exited with status %d" % (arguments.program, status)) from None
        raise
    status = process.wait()
    if status != 0:
        raise TraceError("%s exited with status %d" % (arguments.program, status))

    doublewords = rebuild_initial_memory(ops)
    memory, written = replay(doublewords, ops, fill_unknown=True)
    finals = final_doublewords(doublewords, memory, written)
    partial = arguments.output + ".tmp"
    write_trace(partial, doublewords, ops, flows, finals)

    # SELF-CHECK
    written_flows = flows
    written_finals = finals
    doublewords, ops, flows, finals = read_trace(partial)
    memory, written = replay(doublewords, ops, fill_unknown=False)
    if flows != written_flows:
        raise TraceError("%s: calls and returns read back differ from those written" % partial)
    if finals != written_finals or finals != final_doublewords(doublewords, memory, written):
        raise TraceError("%s: final doublewords read back differ from the replay" % partial)
    os.replace(partial, arguments.output)

    loads = sum(1 for op in ops if op[0] == LOAD)
    stores = sum(1 for op in ops if op[0] == STORE)
    atomics = len(ops) - loads - stores
    elapsed = time.monotonic() - start
    print(
        "%s: %d instructions, %d loads, %d stores, %d atomics, %d calls, %d returns, %d initial doublewords, %.2f s"
        % (arguments.output, statistics["instructions"], loads, stores, atomics,
           sum(1 for flow in flows if flow[1] == "C"), sum(1 for flow in flows if flow[1] == "R"),
           len(doublewords), elapsed)
    )
    if arguments.verbose:
        for name in sorted(statistics):
            if name != "instructions":
                print("  %-7s %d" % (name, statistics[name]))


def main():
    parser = argparse.ArgumentParser(description="Write the memory-op trace of a program run under QEMU.")
    parser.add_argument("program", help="static RISC-V ELF that exits through the exit call")
    parser.add_argument("output", help="trace file to write")
    parser.add_argument("--qemu", default="qemu-riscv64", help="user-mode emulator to run")
    parser.add_argument("--log", help="keep the raw emulator log in this file")
    parser.add_argument("--verbose", action="store_true", help="print a count per instruction")
    arguments = parser.parse_args()
    try:
        run(arguments)
    except (TraceError, OSError) as error:
        print("iss_trace: error: %s" % error, file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
