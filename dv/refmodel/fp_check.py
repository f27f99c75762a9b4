#!/usr/bin/env python3
import argparse
import os
import random
import subprocess
import sys

import softfloatpy as sf

HERE = os.path.dirname(os.path.abspath(__file__))
OPERATIONS = ["add", "sub", "mul", "div", "sqrt", "fma", "f2i", "f2u", "i2f", "u2f", "f2f"]


def operand(rng, width):
    mantissa = 23 if width == 32 else 52
    exponent_bits = 8 if width == 32 else 11
    bias = (1 << (exponent_bits - 1)) - 1
    top = (1 << exponent_bits) - 1
    sign = rng.getrandbits(1) << (width - 1)
    roll = rng.random()
    if roll < 0.15:
        return rng.getrandbits(width)
    if roll < 0.30:
        special = rng.choice([0, top << mantissa, (top << mantissa) | 1, (top << mantissa) | (1 << (mantissa - 1)),
                              1, (1 << mantissa) - 1, ((top - 1) << mantissa) | ((1 << mantissa) - 1)])
        return sign | special
    # Nearby exponents and short significands give exact ties and cancellations
    exponent = rng.choice([rng.randint(0, 3), bias + rng.randint(-30, 30), top - 1 - rng.randint(0, 3),
                           rng.randint(0, top - 1)])
    fraction = rng.choice([rng.getrandbits(mantissa), rng.getrandbits(4) << (mantissa - 4),
                           (rng.getrandbits(3) << (mantissa - 3)) | rng.getrandbits(2), (1 << mantissa) - 1])
    return sign | (exponent << mantissa) | fraction


def value(width, raw):
    kind = sf.Float32 if width == 32 else sf.Float64
    return kind.from_bytes(raw.to_bytes(width // 8, "big"))


def encoding(result):
    return int.from_bytes(result.to_bytes(), "big")


def expected(op, width, mode, a, b, c):
    prefix = "f32" if width == 32 else "f64"
    call = lambda name: getattr(sf, f"{prefix}_{name}")
    sf.set_rounding_mode(sf.RoundingMode(mode))
    sf.set_exception_flags(0)
    x, y, z = value(width, a), value(width, b), value(width, c)
    if op in ("f2i", "f2u"):
        name = ("to_i" if op == "f2i" else "to_ui") + str(width)
        result = call(name)(x, sf.RoundingMode(mode), True).to_int() & ((1 << width) - 1)
        if x.is_nan():
            result = (1 << (width - 1)) - 1 if op == "f2i" else (1 << width) - 1
        return result, int(sf.get_exception_flags())
    if op in ("i2f", "u2f"):
        signed = op == "i2f"
        number = a - (1 << width) if signed and a >> (width - 1) else a
        kind = getattr(sf, ("Int" if signed else "UInt") + str(width))
        result = getattr(sf, ("i" if signed else "ui") + f"{width}_to_{prefix}")(kind.from_int(number))
        out_width = width
    elif op == "f2f":
        result = call("to_f64" if width == 32 else "to_f32")(x)
        out_width = 96 - width
    else:
        functions = {"add": lambda: call("add")(x, y), "sub": lambda: call("sub")(x, y),
                     "mul": lambda: call("mul")(x, y), "div": lambda: call("div")(x, y),
                     "sqrt": lambda: call("sqrt")(x), "fma": lambda: call("mul_add")(x, y, z)}
        result = functions[op]()
        out_width = width
    flags = int(sf.get_exception_flags())
    # RISC-V returns the canonical NaN
    if result.is_nan():
        return (0x7FC00000 if out_width == 32 else 0x7FF8000000000000), flags
    return encoding(result), flags


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=3000, help="vectors per operation, format and mode")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", default=os.path.join(HERE, "..", "..", "build"))
    args = parser.parse_args()

    driver = os.path.join(args.build, "pv_fp_check")
    os.makedirs(args.build, exist_ok=True)
    subprocess.run(["g++", "-std=c++17", "-O2", "-Wall", "-Wextra", "-Werror", "-I", HERE,
                    os.path.join(HERE, "pv_fp_check.cpp"), os.path.join(HERE, "pv_refmodel.cpp"), "-o", driver],
                   check=True)

    rng = random.Random(args.seed)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    cases = []
    for width in (32, 64):
        for op in OPERATIONS:
            for mode in range(5):
                for _ in range(args.count):
                    if op in ("i2f", "u2f"):
                        a = rng.choice([rng.getrandbits(width), rng.getrandbits(rng.randint(1, width))])
                    else:
                        a = operand(rng, width)
                    cases.append((op, width, mode, a, operand(rng, width), operand(rng, width)))

    text = "".join(f"{op} {width} {mode} {a:x} {b:x} {c:x}\n" for op, width, mode, a, b, c in cases)
    run = subprocess.run([driver], input=text, capture_output=True, text=True)
    lines = run.stdout.split("\n")
    if run.returncode != 0 or len(lines) < len(cases):
        print(f"fp_check: driver failed: {run.stderr.strip()}")
        return 1

    failures = 0
    for case, line in zip(cases, lines):
        result, flags = (int(token, 16) for token in line.split())
        want, want_flags = expected(*case)
        if (result, flags) != (want, want_flags):
            failures += 1
            if failures <= 20:
                op, width, mode, a, b, c = case
                print(f"FAIL {op} f{width} rm {mode} {a:#x} {b:#x} {c:#x}: "
                      f"model {result:#x} flags {flags:#x}, softfloat {want:#x} flags {want_flags:#x}")
    print(f"fp_check: {len(cases) - failures} of {len(cases)} vectors agree with softfloat")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
