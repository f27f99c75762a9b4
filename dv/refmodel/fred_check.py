#!/usr/bin/env python3
import argparse
import os
import random
import subprocess
import sys

import softfloatpy as sf

HERE = os.path.dirname(os.path.abspath(__file__))

# funct6 of the OPFVV reductions
USUM, OSUM, MIN, MAX, WUSUM, WOSUM = 0x01, 0x03, 0x05, 0x07, 0x31, 0x33
NAMES = {USUM: "vfredusum", OSUM: "vfredosum", MIN: "vfredmin", MAX: "vfredmax", WUSUM: "vfwredusum",
         WOSUM: "vfwredosum"}
FLAG_NV = 16
BUILDS = {"a": {"vlen": 512, "lanes": 4, "sews": (32, 64)}, "e": {"vlen": 256, "lanes": 2, "sews": (32,)}}
LMULS = {0: 1, 1: 2, 2: 4, 3: 8, 5: 0.125, 6: 0.25, 7: 0.5}


class Format:
    def __init__(self, width):
        self.width = width
        self.mantissa = 23 if width == 32 else 52
        self.exponent_bits = 8 if width == 32 else 11
        self.sign = 1 << (width - 1)
        self.exponent_field = ((1 << self.exponent_bits) - 1) << self.mantissa
        self.quiet = 1 << (self.mantissa - 1)
        self.canonical = self.exponent_field | self.quiet

    def is_nan(self, raw):
        return (raw & self.exponent_field) == self.exponent_field and raw & ((1 << self.mantissa) - 1) != 0

    def is_signaling(self, raw):
        return self.is_nan(raw) and not raw & self.quiet

    def soft(self, raw):
        kind = sf.Float32 if self.width == 32 else sf.Float64
        return kind.from_bytes(raw.to_bytes(self.width // 8, "big"))


F32, F64 = Format(32), Format(64)


# REFERENCE OPERATIONS
# Sums come from softfloat. Minimum and maximum follow the RISC-V
# minimumNumber and maximumNumber rules, with -0 below +0.
class Arithmetic:
    def __init__(self, mode):
        self.mode = mode
        self.flags = 0

    def add(self, fmt, a, b):
        sf.set_rounding_mode(sf.RoundingMode(self.mode))
        sf.set_exception_flags(0)
        result = (sf.f32_add if fmt.width == 32 else sf.f64_add)(fmt.soft(a), fmt.soft(b))
        self.flags |= int(sf.get_exception_flags())
        if result.is_nan():
            return fmt.canonical
        return int.from_bytes(result.to_bytes(), "big")

    def min_max(self, fmt, a, b, is_max):
        if fmt.is_signaling(a) or fmt.is_signaling(b):
            self.flags |= FLAG_NV
        if fmt.is_nan(a) and fmt.is_nan(b):
            return fmt.canonical
        if fmt.is_nan(a):
            return b
        if fmt.is_nan(b):
            return a
        key = lambda raw: -(raw & ~fmt.sign) - 1 if raw & fmt.sign else raw
        if key(a) == key(b):
            return a
        return (a if key(a) > key(b) else b) if is_max else (a if key(a) < key(b) else b)

    def widen(self, raw):
        sf.set_exception_flags(0)
        result = sf.f32_to_f64(F32.soft(raw))
        self.flags |= int(sf.get_exception_flags())
        return F64.canonical if result.is_nan() else int.from_bytes(result.to_bytes(), "big")


def widen_keeping_kind(raw):
    if F32.is_nan(raw):
        return ((raw >> 31) << 63) | F64.exponent_field | ((raw & ((1 << 23) - 1)) << 29)
    return int.from_bytes(sf.f32_to_f64(F32.soft(raw)).to_bytes(), "big")


def expected(build, funct6, sew, vl, active, mode, old, start, elements):
    """The result of the interface specification's FP reduction order."""
    if vl == 0:
        return old, 0
    math = Arithmetic(mode)
    widening = funct6 in (WUSUM, WOSUM)
    fmt = F64 if widening else (F32 if sew == 32 else F64)
    present = [i for i in range(vl) if active[i]]

    if funct6 in (OSUM, WOSUM):
        result = start
        for i in present:
            value = math.widen(elements[i]) if widening else elements[i]
            result = math.add(fmt, result, value)
        return result, math.flags

    def combine(a, b):
        if a is None:
            return b
        if b is None:
            return a
        if funct6 in (MIN, MAX):
            return math.min_max(fmt, a, b, funct6 == MAX)
        return math.add(fmt, a, b)

    lanes = BUILDS[build]["lanes"]
    slots = 64 // sew if build == "a" else 1
    streams = {}
    for i in present:
        group, rest = divmod(i, lanes * slots)
        lane, slot = divmod(rest, slots)
        if widening:
            key, entry, value = (lane, 0), 2 * group + slot, widen_keeping_kind(elements[i])
        else:
            key, entry, value = (lane, slot), group, elements[i]
        partials = streams.setdefault(key, [None] * 4)
        partials[entry % 4] = combine(partials[entry % 4], value)

    def stream_result(key):
        partials = streams.get(key, [None] * 4)
        return combine(combine(partials[0], partials[1]), combine(partials[2], partials[3]))

    lane_results = []
    for lane in range(lanes):
        if not widening and slots == 2:
            lane_results.append(combine(stream_result((lane, 0)), stream_result((lane, 1))))
        else:
            lane_results.append(stream_result((lane, 0)))
    if lanes == 4:
        total = combine(combine(lane_results[0], lane_results[1]), combine(lane_results[2], lane_results[3]))
    else:
        total = combine(lane_results[0], lane_results[1])
    if total is None:
        return start, math.flags
    return combine(start, total), math.flags


# OPERANDS
def operand(rng, width, scale):
    fmt = F32 if width == 32 else F64
    top = (1 << fmt.exponent_bits) - 1
    sign = rng.getrandbits(1) << (width - 1)
    roll = rng.random()
    if roll < 0.04:
        return sign | fmt.canonical | rng.getrandbits(fmt.mantissa - 1)
    if roll < 0.07:
        return sign | fmt.exponent_field | (rng.getrandbits(fmt.mantissa - 1) or 1)
    if roll < 0.12:
        return sign
    if roll < 0.15:
        return sign | fmt.exponent_field
    if roll < 0.25:
        return sign | rng.getrandbits(fmt.mantissa) or 1
    if roll < 0.30:
        return sign | ((top - 1) << fmt.mantissa) | rng.getrandbits(fmt.mantissa)
    # Exponents near a common scale give carries, cancellations and ties
    exponent = max(1, min(top - 1, scale + rng.randint(-3, 3)))
    fraction = rng.choice([rng.getrandbits(fmt.mantissa), rng.getrandbits(3) << (fmt.mantissa - 3),
                           (1 << fmt.mantissa) - 1])
    return sign | (exponent << fmt.mantissa) | fraction


def cases(rng, count):
    for _ in range(count):
        build = rng.choice("ae")
        shape = BUILDS[build]
        sew = rng.choice(shape["sews"])
        ops = [USUM, OSUM, MIN, MAX] + ([WUSUM, WOSUM] if build == "a" and sew == 32 else [])
        funct6 = rng.choice(ops)
        lmul = rng.choice(list(LMULS))
        vlmax = int(shape["vlen"] * LMULS[lmul]) // sew
        if vlmax == 0:
            continue
        vl = rng.choice([0, 1, vlmax, vlmax, rng.randint(1, vlmax), rng.randint(1, vlmax)])
        density = rng.choice([1.0, 1.0, 0.5, 0.1, 0.0])
        active = [rng.random() < density for _ in range(vl)]
        vm = 1 if density == 1.0 and rng.random() < 0.5 else 0
        if vm:
            active = [True] * vl
        mode = rng.randrange(5)
        result_width = 2 * sew if funct6 in (WUSUM, WOSUM) else sew
        scale = rng.choice([1, 3, 100, 127 if sew == 32 else 1023, 250 if sew == 32 else 2040])
        elements = [operand(rng, sew, scale) for _ in range(vl)]
        start_scale = scale + (29 * 8 if result_width > sew else 0)
        start = rng.choice([operand(rng, result_width, start_scale), 0, 1 << (result_width - 1),
                            (F32 if result_width == 32 else F64).canonical])
        old = rng.getrandbits(result_width)
        yield build, funct6, sew, lmul, vl, vm, mode, old, start, active, elements


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=4000, help="reductions to check")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default=os.path.join(HERE, "..", "..", "build"))
    args = parser.parse_args()

    driver = os.path.join(args.build, "pv_fred_check")
    os.makedirs(args.build, exist_ok=True)
    subprocess.run(["g++", "-std=c++17", "-O2", "-frounding-math", "-Wall", "-Wextra", "-Werror", "-I", HERE,
                    os.path.join(HERE, "pv_fred_check.cpp"), os.path.join(HERE, "pv_refmodel.cpp"),
                    os.path.join(HERE, "pv_refmodel_fp.cpp"), "-o", driver], check=True)

    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    rng = random.Random(args.seed)
    checks = list(cases(rng, args.count))
    lines = []
    for build, funct6, sew, lmul, vl, vm, mode, old, start, active, elements in checks:
        mask = sum(1 << i for i, bit in enumerate(active) if bit)
        words = [build, f"{funct6:x}", str(sew), str(lmul), str(vl), str(vm), str(mode), f"{old:x}", f"{start:x}",
                 f"{mask:x}"] + [f"{value:x}" for value in elements]
        lines.append(" ".join(words) + "\n")
    run = subprocess.run([driver], input="".join(lines), capture_output=True, text=True)
    answers = run.stdout.split("\n")
    if run.returncode != 0 or len(answers) < len(checks):
        print(f"fred_check: driver failed after {len(answers) - 1} of {len(checks)} cases: {run.stderr.strip()}")
        return 1

    failures = 0
    for case, answer in zip(checks, answers):
        build, funct6, sew, lmul, vl, vm, mode, old, start, active, elements = case
        want = expected(build, funct6, sew, vl, active, mode, old, start, elements)
        words = answer.split()
        got = (int(words[0], 16), int(words[1], 16)) if len(words) == 2 and words[0] != "trap" else None
        if got != want:
            failures += 1
            if failures <= 10:
                print(f"FAIL PV-{build.upper()} {NAMES[funct6]} e{sew} lmul code {lmul} vl {vl} vm {vm} rm {mode} "
                      f"start {start:#x} mask {sum(1 << i for i, bit in enumerate(active) if bit):#x}: "
                      f"model {answer.strip()}, expected {want[0]:#x} flags {want[1]:#x}")
    print(f"fred_check: {len(checks) - failures} of {len(checks)} reductions agree with the specified order")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
