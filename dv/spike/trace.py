#!/usr/bin/env python3
import argparse
import re
import struct
import sys

COMMIT = re.compile(r"core\s+\d+: \d 0x([0-9a-f]+) \(0x([0-9a-f]+)\)(.*)$")

LOAD_FUNCT3 = {0: (1, "s"), 1: (2, "s"), 2: (4, "s"), 3: (8, "s"), 4: (1, "u"), 5: (2, "u"), 6: (4, "u")}

# (quadrant, funct3) of the RV64C integer loads and stores
COMPRESSED = {
    (0, 2): ("L", 4, "s"),
    (0, 3): ("L", 8, "s"),
    (0, 6): ("S", 4, None),
    (0, 7): ("S", 8, None),
    (2, 2): ("L", 4, "s"),
    (2, 3): ("L", 8, "s"),
    (2, 6): ("S", 4, None),
    (2, 7): ("S", 8, None),
}
COMPRESSED_FLOAT = {(0, 1), (0, 5), (2, 1), (2, 5)}


class TraceError(Exception):
    pass


def decode(word):
    if word & 3 == 3:
        opcode = word & 0x7F
        funct3 = (word >> 12) & 7
        if opcode == 0x03 and funct3 in LOAD_FUNCT3:
            return ("L",) + LOAD_FUNCT3[funct3]
        if opcode == 0x23 and funct3 < 4:
            return ("S", 1 << funct3, None)
        if opcode == 0x2F:
            return ("A", 0, None)
        if opcode in (0x07, 0x27):
            return ("F", 0, None)
        return None
    key = (word & 3, word >> 13)
    if key in COMPRESSED:
        return COMPRESSED[key]
    if key in COMPRESSED_FLOAT:
        return ("F", 0, None)
    return None


def read_elf(path):
    with open(path, "rb") as handle:
        data = handle.read()
    if data[:4] != b"\x7fELF" or data[4] != 2 or data[5] != 1:
        raise TraceError(f"{path} is not a little-endian ELF64 file")
    entry, header_offset = struct.unpack_from("<QQ", data, 24)
    header_size, header_count = struct.unpack_from("<HH", data, 54)
    image = {}
    for index in range(header_count):
        fields = struct.unpack_from("<IIQQQQQQ", data, header_offset + index * header_size)
        kind, _, offset, _, address, file_size, memory_size, _ = fields
        if kind != 1:
            continue
        for position in range(memory_size):
            image[address + position] = data[offset + position] if position < file_size else 0
    return entry, image


def parse_log(path, entry):
    # from the ELF entry, past the boot code, to the self-loop after main returns
    operations = []
    started = False
    previous_pc = None
    with open(path) as log:
        for number, line in enumerate(log, 1):
            match = COMMIT.match(line)
            if not match:
                raise TraceError(f"log line {number} is not a commit: {line.strip()}")
            pc = int(match.group(1), 16)
            word = int(match.group(2), 16)
            fields = match.group(3).split()

            if not started:
                if pc != entry:
                    continue
                started = True
            if pc == previous_pc:
                return operations
            previous_pc = pc

            decoded = decode(word)
            if decoded is None:
                if "mem" in fields:
                    raise TraceError(f"log line {number}: memory access by an unknown instruction 0x{word:x}")
                continue
            kind, size, sign = decoded
            if kind == "A":
                raise TraceError(f"log line {number}: atomic at pc 0x{pc:x}, the replay has no atomics")
            if kind == "F":
                raise TraceError(f"log line {number}: floating-point access at pc 0x{pc:x}")
            if "mem" not in fields:
                raise TraceError(f"log line {number}: no memory field for 0x{word:x}")

            at = fields.index("mem")
            address = int(fields[at + 1], 16)
            if address % size:
                raise TraceError(f"log line {number}: misaligned access at 0x{address:x}")
            if kind == "L":
                if at < 2 or not fields[0].startswith("x"):
                    raise TraceError(f"log line {number}: load without a register write")
                value = int(fields[1], 16)
                operations.append(("L", pc, address, size, sign, value))
            else:
                text = fields[at + 2]
                if len(text) != 2 + 2 * size:
                    raise TraceError(f"log line {number}: store data {text} is not {size} bytes")
                operations.append(("S", pc, address, size, None, int(text, 16)))
    raise TraceError("log ends before the program reached its final loop")


def initial_doublewords(operations):
    # doublewords a load reads before any store has written them
    written = set()
    needed = set()
    for kind, _, address, size, _, _ in operations:
        span = range(address, address + size)
        if kind == "S":
            written.update(span)
        else:
            needed.update(byte & ~7 for byte in span if byte not in written)
    return sorted(needed)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("log")
    parser.add_argument("source", help="program source named in the first line of the trace")
    parser.add_argument("output")
    args = parser.parse_args()

    try:
        entry, image = read_elf(args.elf)
        operations = parse_log(args.log, entry)
    except TraceError as error:
        sys.exit(f"trace.py: {error}")
    doublewords = initial_doublewords(operations)
    loads = sum(1 for operation in operations if operation[0] == "L")

    with open(args.output, "w") as trace:
        trace.write(f"# generated by dv/spike/trace.py from {args.source}\n")
        trace.write(f"# {loads} loads, {len(operations) - loads} stores, {len(doublewords)} initial doublewords\n")
        for address in doublewords:
            value = sum(image.get(address + byte, 0) << (8 * byte) for byte in range(8))
            trace.write(f"M {address:016x} {value:016x}\n")
        for kind, pc, address, size, sign, value in operations:
            if kind == "L":
                trace.write(f"L {address:016x} {size} {sign} {value:016x} {pc:016x}\n")
            else:
                trace.write(f"S {address:016x} {size} {value:0{2 * size}x} {pc:016x}\n")


if __name__ == "__main__":
    main()
