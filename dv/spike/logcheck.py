#!/usr/bin/env python3
import re
import sys

LINE = re.compile(r"^core\s+\d+: [0-3] 0x([0-9a-f]{16}) \(0x([0-9a-f]{8})\)(.*)$")
TOKEN = re.compile(
    r"\s+(?:"
    r"(?P<vtype>e\d+ m(?:f)?\d+ l\d+)"
    r"|[xf]\d+ +0x[0-9a-f]+"
    r"|c\d+_\w+ 0x[0-9a-f]+"
    r"|v\d+ +0x[0-9a-f]+"
    r"|mem 0x[0-9a-f]+(?: 0x[0-9a-f]+)?"
    r")"
)
TRACE = re.compile(r"^0x([0-9a-f]{16}) ([0-9a-f]{8}) vl \d+ vtype 0x[0-9a-f]{16} vstart \d+>\d+( trap (\d+) 0x[0-9a-f]{16})?$")


def main(log_path, trace_path):
    spike_vector = set()
    with open(log_path, errors="replace") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            match = LINE.match(line)
            if not match:
                print(f"{log_path}:{number}: unparsed line {line[:80]!r}")
                return 1
            tail = match.group(3)
            position = 0
            vector = False
            while position < len(tail):
                token = TOKEN.match(tail, position)
                if not token:
                    print(f"{log_path}:{number}: unparsed field {tail[position:position + 40]!r}")
                    return 1
                vector |= token.group("vtype") is not None
                position = token.end()
            if vector:
                spike_vector.add(int(match.group(1), 16))

    model_all = set()
    model_done = set()
    with open(trace_path) as handle:
        for number, line in enumerate(handle, 1):
            match = TRACE.match(line.rstrip("\n"))
            if not match:
                print(f"{trace_path}:{number}: unparsed line {line.strip()[:80]!r}")
                return 1
            pc = int(match.group(1), 16)
            insn = int(match.group(2), 16)
            model_all.add(pc)
            configure = (insn & 0x7F) == 0x57 and ((insn >> 12) & 7) == 7
            csr = (insn & 0x7F) == 0x73
            if not match.group(3) and not configure and not csr:
                model_done.add(pc)

    missing = sorted(model_done - spike_vector)
    extra = sorted(spike_vector - model_all)
    for pc in missing[:5]:
        print(f"vector instruction at {pc:#x} retired in the model but not in Spike")
    for pc in extra[:5]:
        print(f"vector instruction at {pc:#x} retired in Spike but never reached the model")
    return 1 if missing or extra else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1], sys.argv[2]))
