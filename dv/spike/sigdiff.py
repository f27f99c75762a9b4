#!/usr/bin/env python3
import argparse
import sys

DUMP_CSR = 0x800
DUMP_TRAPS = 0x1000
DATA = 0x2000
CSR_NAMES = ["vl", "vtype", "vstart", "vxsat", "vxrm", "vlenb", "trap count", "fcsr"]
TRAP_FIELDS = ["mcause", "mepc", "mtval", "vstart"]


def read(path):
    words = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if len(text) != 16:
                raise ValueError(f"{path}:{number}: unparsed signature line {text!r}")
            words.append(int(text, 16))
    return words


def describe(offset, vlenb):
    if offset < 32 * vlenb:
        return f"v{offset // vlenb} byte {offset % vlenb}"
    if offset < DUMP_CSR:
        return f"register dump +{offset:#x}"
    if offset < DUMP_TRAPS:
        index = (offset - DUMP_CSR) // 8
        return CSR_NAMES[index] if index < len(CSR_NAMES) else f"csr dump +{offset - DUMP_CSR:#x}"
    if offset < DATA:
        record = (offset - DUMP_TRAPS) // 32
        return f"trap {record} {TRAP_FIELDS[(offset // 8) % 4]}"
    return f"data +{offset - DATA:#x}"


def traps(words):
    count = words[(DUMP_CSR // 8) + 6]
    base = DUMP_TRAPS // 8
    return [tuple(words[base + 4 * i: base + 4 * i + 4]) for i in range(min(count, 64))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("expected")
    parser.add_argument("actual")
    parser.add_argument("--vlenb", type=int, default=64)
    parser.add_argument("--limit", type=int, default=12)
    args = parser.parse_args()

    expected = read(args.expected)
    actual = read(args.actual)
    if len(expected) != len(actual):
        print(f"signature length {len(expected)} against {len(actual)}")
        return 1

    differences = [i for i in range(len(expected)) if expected[i] != actual[i]]
    for index in differences[: args.limit]:
        print(f"  {describe(index * 8, args.vlenb):24s} spike {expected[index]:016x}  model {actual[index]:016x}")
    if len(differences) > args.limit:
        print(f"  ... {len(differences) - args.limit} more words differ")
    if differences:
        print("  traps (mcause mepc mtval vstart), spike then model:")
        for record in traps(expected):
            print("   S " + " ".join(f"{v:x}" for v in record))
        for record in traps(actual):
            print("   M " + " ".join(f"{v:x}" for v in record))
        return 1
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except ValueError as error:
        print(error)
        sys.exit(1)
