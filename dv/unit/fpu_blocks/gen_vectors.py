#!/usr/bin/env python3
"""Write operation vectors for the FPU lane blocks from Berkeley SoftFloat (softfloatpy)."""

import argparse
import os
import random
import sys

import softfloatpy as sf


MODES = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
RTZ = 1
NV = 0x10
NX = 0x01

# FORMATS
FP32 = dict(width=32, exp=8, frac=23, cls=sf.Float32)
FP64 = dict(width=64, exp=11, frac=52, cls=sf.Float64)
INTS = {
    (16, True): None,
    (16, False): None,
    (32, True): sf.Int32,
    (32, False): sf.UInt32,
    (64, True): sf.Int64,
    (64, False): sf.UInt64,
}


def to_obj(cls, bits, width):
    return cls.from_bytes(bits.to_bytes(width // 8, "big"))


def to_bits(obj):
    return int.from_bytes(obj.to_bytes(), "big")


def run(func, rm):
    sf.set_rounding_mode(MODES[rm])
    sf.set_exception_flags(0)
    result = func()
    return to_bits(result), int(sf.get_exception_flags())


def fp_bits(fmt, sign, exp, frac):
    return (sign << (fmt["width"] - 1)) | (exp << fmt["frac"]) | frac


# CONVERSION REFERENCE
def float_to_int(fmt, bits, width, signed, rm):
    name = "f%d_to_%s%d" % (fmt["width"], "i" if signed else "ui", max(width, 32))
    func = getattr(sf, name)
    x = to_obj(fmt["cls"], bits, fmt["width"])
    result, flags = run(lambda: func(x, MODES[rm], True), rm)
    if width == 16:
        # Narrowing to 16 bits saturates the 32-bit result and keeps only the invalid flag
        value = result - (1 << 32) if signed and result >> 31 else result
        low, high = (-(1 << 15), (1 << 15) - 1) if signed else (0, (1 << 16) - 1)
        if value > high:
            return high, NV
        if value < low:
            return low & 0xFFFF, NV
        return value & 0xFFFF, flags
    return result, flags


def int_to_float(fmt, bits, width, signed, rm):
    if width == 16:
        value = bits - (1 << 16) if signed and bits >> 15 else bits
        width = 32
        bits = value & 0xFFFFFFFF
    name = "%s%d_to_f%d" % ("i" if signed else "ui", width, fmt["width"])
    func = getattr(sf, name)
    x = to_obj(INTS[(width, signed)], bits, width)
    return run(lambda: func(x), rm)


def float_to_float(src, dst, bits, rm, odd=False):
    func = getattr(sf, "f%d_to_f%d" % (src["width"], dst["width"]))
    x = to_obj(src["cls"], bits, src["width"])
    if not odd:
        return run(lambda: func(x), rm)
    # Round to odd is truncation with the inexact result forced odd
    result, flags = run(lambda: func(x), RTZ)
    if flags & NX:
        result |= 1
    return result, flags


# OPERAND SOURCES
def special_floats(fmt):
    e_max = (1 << fmt["exp"]) - 1
    f_max = (1 << fmt["frac"]) - 1
    quiet = 1 << (fmt["frac"] - 1)
    values = []
    for sign in (0, 1):
        values += [
            fp_bits(fmt, sign, 0, 0),
            fp_bits(fmt, sign, 0, 1),
            fp_bits(fmt, sign, 0, f_max),
            fp_bits(fmt, sign, 0, quiet),
            fp_bits(fmt, sign, 1, 0),
            fp_bits(fmt, sign, e_max - 1, f_max),
            fp_bits(fmt, sign, e_max, 0),
            fp_bits(fmt, sign, e_max, quiet),
            fp_bits(fmt, sign, e_max, 1),
            fp_bits(fmt, sign, e_max, quiet | 5),
        ]
    return values


def float_near(fmt, unbiased, rng):
    bias = (1 << (fmt["exp"] - 1)) - 1
    exp = unbiased + bias
    if exp <= 0:
        return fp_bits(fmt, rng.getrandbits(1), 0, rng.getrandbits(fmt["frac"]))
    if exp >= (1 << fmt["exp"]) - 1:
        exp = (1 << fmt["exp"]) - 2
    frac_w = fmt["frac"]
    choice = rng.randrange(6)
    if choice == 0:
        frac = 0
    elif choice == 1:
        frac = (1 << frac_w) - 1
    elif choice == 2:
        # exact half at a random position
        pos = rng.randrange(frac_w)
        frac = (rng.getrandbits(frac_w) & ~((1 << (pos + 1)) - 1)) | (1 << pos)
    elif choice == 3:
        pos = rng.randrange(frac_w)
        frac = (rng.getrandbits(frac_w) | ((1 << pos) - 1)) & ((1 << frac_w) - 1)
    else:
        frac = rng.getrandbits(frac_w)
    return fp_bits(fmt, rng.getrandbits(1), exp, frac)


def float_operand(fmt, lo, hi, rng):
    pick = rng.random()
    if pick < 0.1:
        return rng.getrandbits(fmt["width"])
    if pick < 0.15:
        return rng.choice(special_floats(fmt))
    return float_near(fmt, rng.randint(lo, hi), rng)


def special_ints(width):
    mask = (1 << width) - 1
    top = 1 << (width - 1)
    return [0, 1, mask, top, top - 1, top + 1, mask - 1, 2, 3, 0x01000001 & mask,
            0x00FFFFFF & mask, ((1 << 53) + 1) & mask, ((1 << 54) + 2) & mask,
            ((1 << 25) + 3) & mask, ((1 << 24) + 1) & mask, ((1 << 25) + 2) & mask]


def int_operand(width, rng):
    pick = rng.random()
    if pick < 0.1:
        return rng.choice(special_ints(width))
    bits = rng.randint(1, width)
    value = rng.getrandbits(bits)
    if rng.random() < 0.3:
        value |= 1 << (bits - 1)
    if rng.random() < 0.5:
        value = (-value) & ((1 << width) - 1)
    return value


# CONVERSION OPERATIONS
# (name, op, sew, position width, source kind, destination kind)
#   kinds: ("f", fmt) or ("i", width, signed)
def cvt_operations():
    ops = []
    for sew, fmt, width in ((2, FP32, 32), (3, FP64, 64)):
        ops += [
            ("vfcvt.xu.f.%d" % width, 0b00000, sew, width, ("f", fmt), ("i", width, False), False),
            ("vfcvt.x.f.%d" % width, 0b00001, sew, width, ("f", fmt), ("i", width, True), False),
            ("vfcvt.f.xu.%d" % width, 0b00010, sew, width, ("i", width, False), ("f", fmt), False),
            ("vfcvt.f.x.%d" % width, 0b00011, sew, width, ("i", width, True), ("f", fmt), False),
            ("vfcvt.rtz.xu.f.%d" % width, 0b00110, sew, width, ("f", fmt), ("i", width, False), True),
            ("vfcvt.rtz.x.f.%d" % width, 0b00111, sew, width, ("f", fmt), ("i", width, True), True),
        ]
    ops += [
        ("vfwcvt.f.xu.16", 0b01010, 1, 32, ("i", 16, False), ("f", FP32), False),
        ("vfwcvt.f.x.16", 0b01011, 1, 32, ("i", 16, True), ("f", FP32), False),
        ("vfwcvt.xu.f.32", 0b01000, 2, 64, ("f", FP32), ("i", 64, False), False),
        ("vfwcvt.x.f.32", 0b01001, 2, 64, ("f", FP32), ("i", 64, True), False),
        ("vfwcvt.f.xu.32", 0b01010, 2, 64, ("i", 32, False), ("f", FP64), False),
        ("vfwcvt.f.x.32", 0b01011, 2, 64, ("i", 32, True), ("f", FP64), False),
        ("vfwcvt.f.f.32", 0b01100, 2, 64, ("f", FP32), ("f", FP64), False),
        ("vfwcvt.rtz.xu.f.32", 0b01110, 2, 64, ("f", FP32), ("i", 64, False), True),
        ("vfwcvt.rtz.x.f.32", 0b01111, 2, 64, ("f", FP32), ("i", 64, True), True),
        ("vfncvt.xu.f.16", 0b10000, 1, 32, ("f", FP32), ("i", 16, False), False),
        ("vfncvt.x.f.16", 0b10001, 1, 32, ("f", FP32), ("i", 16, True), False),
        ("vfncvt.rtz.xu.f.16", 0b10110, 1, 32, ("f", FP32), ("i", 16, False), True),
        ("vfncvt.rtz.x.f.16", 0b10111, 1, 32, ("f", FP32), ("i", 16, True), True),
        ("vfncvt.xu.f.32", 0b10000, 2, 64, ("f", FP64), ("i", 32, False), False),
        ("vfncvt.x.f.32", 0b10001, 2, 64, ("f", FP64), ("i", 32, True), False),
        ("vfncvt.f.xu.32", 0b10010, 2, 64, ("i", 64, False), ("f", FP32), False),
        ("vfncvt.f.x.32", 0b10011, 2, 64, ("i", 64, True), ("f", FP32), False),
        ("vfncvt.f.f.32", 0b10100, 2, 64, ("f", FP64), ("f", FP32), False),
        ("vfncvt.rod.f.f.32", 0b10101, 2, 64, ("f", FP64), ("f", FP32), False),
        ("vfncvt.rtz.xu.f.32", 0b10110, 2, 64, ("f", FP64), ("i", 32, False), True),
        ("vfncvt.rtz.x.f.32", 0b10111, 2, 64, ("f", FP64), ("i", 32, True), True),
    ]
    return ops


def cvt_reference(op, src, dst, bits, rm):
    name, _, _, _, _, _, rtz = op
    if rtz:
        rm = RTZ
    if src[0] == "f" and dst[0] == "i":
        return float_to_int(src[1], bits, dst[1], dst[2], rm)
    if src[0] == "i":
        return int_to_float(dst[1], bits, src[1], src[2], rm)
    return float_to_float(src[1], dst[1], bits, rm, odd=".rod." in name)


def cvt_source(src, dst, rng):
    if src[0] == "i":
        return int_operand(src[1], rng)
    fmt = src[1]
    if dst[0] == "i":
        return float_operand(fmt, -3, dst[1] + 2, rng)
    if dst[1] is FP32 and fmt is FP64:
        return float_operand(fmt, -155, 130, rng)
    return float_operand(fmt, -150, 127, rng)


def cvt_sources(op, count, rng):
    src, dst = op[4], op[5]
    values = []
    if src[0] == "i":
        values += special_ints(src[1])
    else:
        values += special_floats(src[1])
        fmt = src[1]
        if dst[0] == "i":
            for unbiased in range(-2, dst[1] + 2):
                for frac_pick in range(4):
                    values.append(float_near(fmt, unbiased, rng))
            for value in (0.5, 1.5, 2.5, -0.5, -1.5, -2.5, 0.25, 0.75, -0.75, 65535.5,
                          -32768.5, 32767.5, 2.0**31, -2.0**31, 2.0**32 - 1, 2.0**63, -2.0**63,
                          2.0**64, 4294967295.5, -1.0, -0.0):
                values.append(float_from_python(fmt, value))
    if src[0] == "f" and dst[0] == "f" and dst[1] is FP32 and src[1] is FP64:
        # just below the smallest FP32 normal, where tininess depends on the rounding
        for _ in range(200):
            frac = ((1 << 52) - (1 << 29)) | rng.getrandbits(29)
            values.append(fp_bits(FP64, rng.getrandbits(1), 1023 - 127, frac))
    for _ in range(count):
        values.append(cvt_source(src, dst, rng))
    return values


def float_from_python(fmt, value):
    result, _ = run(lambda: sf.f64_to_f32(to_obj(sf.Float64, python_bits(value), 64))
                    if fmt is FP32 else to_obj(sf.Float64, python_bits(value), 64), 0)
    return result


def python_bits(value):
    import struct
    return struct.unpack(">Q", struct.pack(">d", value))[0]


def write_cvt(path, count, build_e, rng):
    lines = []
    for op in cvt_operations():
        name, code, sew, pos_w, src, dst, _ = op
        if build_e and pos_w == 64:
            continue
        sources = cvt_sources(op, count, rng)
        positions = 1 if (pos_w == 64 or build_e) else 2
        dst_w = dst[1]["width"] if dst[0] == "f" else dst[1]
        dst_mask = (1 << dst_w) - 1
        src_w = src[1]["width"] if src[0] == "f" else src[1]
        for rm in range(5):
            order = sources[:]
            rng.shuffle(order)
            # every source in every mode, packed positions at a time
            for first in range(0, len(order), positions):
                word = 0
                enable = 0
                expect = 0
                mask = 0
                flags = 0
                for slot in range(positions):
                    if first + slot >= len(order):
                        break
                    bits = order[first + slot] & ((1 << src_w) - 1)
                    result, elem_flags = cvt_reference(op, src, dst, bits, rm)
                    word |= bits << (32 * slot)
                    on = rng.random() < 0.9
                    if on:
                        enable |= 1 << (4 * slot)
                        mask |= ((1 << pos_w) - 1) << (pos_w * slot)
                        expect |= (result & dst_mask) << (pos_w * slot)
                        flags |= elem_flags
                    if build_e or positions == 1:
                        break
                # a disabled byte above the position's lowest must not matter
                enable |= rng.getrandbits(8) & ~0x11 if pos_w == 32 else rng.getrandbits(8) & ~0x01
                if build_e:
                    enable &= 0x0F
                lines.append("%02x %x %x %016x %02x %016x %016x %02x %s" % (
                    code, sew, rm, word, enable, expect, mask, flags, name))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines)


# DIVIDE AND SQUARE ROOT
def div_sources(fmt, count, rng, sqrt):
    specials = special_floats(fmt)
    bias = (1 << (fmt["exp"] - 1)) - 1
    one = fp_bits(fmt, 0, bias, 0)
    pairs = []
    for a in specials + [one]:
        for b in ([0] if sqrt else specials + [one]):
            pairs.append((a, b))
    exp_max = bias
    for _ in range(count):
        if sqrt:
            a = float_operand(fmt, -bias - fmt["frac"], exp_max, rng)
            if rng.random() < 0.8:
                a &= ~(1 << (fmt["width"] - 1))
            if rng.random() < 0.2:
                # exact squares
                root = float_near(fmt, rng.randint(-bias // 2, bias // 2), rng)
                root &= ~((1 << (fmt["frac"] // 2 + 1)) - 1) & ~(1 << (fmt["width"] - 1))
                a, _ = run(lambda: getattr(sf, "f%d_mul" % fmt["width"])(
                    to_obj(fmt["cls"], root, fmt["width"]), to_obj(fmt["cls"], root, fmt["width"])), 0)
            pairs.append((a, 0))
        else:
            a = float_operand(fmt, -bias - fmt["frac"], exp_max, rng)
            b = float_operand(fmt, -bias - fmt["frac"], exp_max, rng)
            pick = rng.random()
            if pick < 0.15:
                # quotients near the subnormal and overflow edges
                ea = rng.randint(-bias, exp_max)
                eb = ea + rng.choice([bias - 2, bias - 1, bias, bias + 1, bias + fmt["frac"]])
                eb = -eb if rng.random() < 0.5 else eb
                a = float_near(fmt, ea, rng)
                b = float_near(fmt, max(-bias - fmt["frac"], min(exp_max, ea - eb)), rng)
            elif pick < 0.35:
                # Division by a power of two into the subnormal range is the only way a quotient
                # lands exactly halfway between two results
                eb = rng.randint(1, bias)
                ea = eb - bias - rng.randint(0, fmt["frac"] + 1)
                a = float_near(fmt, max(ea, 1 - bias), rng)
                b = fp_bits(fmt, rng.getrandbits(1), eb + bias, 0)
            elif pick < 0.5:
                # quotients just below the smallest normal, which round up to it or stay tiny
                bias_bits = fp_bits(fmt, 0, bias, 0)
                a = fp_bits(fmt, rng.getrandbits(1), 1, rng.getrandbits(4))
                b = bias_bits | rng.randint(1, 40)
            elif pick < 0.55:
                # exact quotients
                b = float_near(fmt, rng.randint(-20, 20), rng)
                q = float_near(fmt, rng.randint(-20, 20), rng)
                b &= ~((1 << (fmt["frac"] // 2)) - 1)
                q &= ~((1 << (fmt["frac"] // 2)) - 1)
                a, _ = run(lambda: getattr(sf, "f%d_mul" % fmt["width"])(
                    to_obj(fmt["cls"], b, fmt["width"]), to_obj(fmt["cls"], q, fmt["width"])), 0)
            pairs.append((a, b))
    return pairs


def write_div(path, count, build_e, rng):
    lines = []
    for fmt, fp64 in ((FP32, 0), (FP64, 1)):
        if build_e and fp64:
            continue
        width = fmt["width"]
        for sqrt in (0, 1):
            name = ("vfsqrt." if sqrt else "vfdiv.") + str(width)
            pairs = div_sources(fmt, count, rng, sqrt)
            for rm in range(5):
                for a, b in pairs:
                    x = to_obj(fmt["cls"], a, width)
                    y = to_obj(fmt["cls"], b, width)
                    if sqrt:
                        result, flags = run(lambda: getattr(sf, "f%d_sqrt" % width)(x), rm)
                    else:
                        result, flags = run(lambda: getattr(sf, "f%d_div" % width)(x, y), rm)
                    lines.append("%x %x %x %016x %016x %016x %02x %s" % (
                        sqrt, fp64, rm, a, b, result, flags, name))
    rng.shuffle(lines)
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines)


# RECIPROCAL ESTIMATES
def write_rec7(path, count, build_e, rng):
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    import rec7_ref

    lines = []
    for fmt, fp64 in ((FP32, 0), (FP64, 1)):
        if build_e and fp64:
            continue
        width = fmt["width"]
        bias = (1 << (fmt["exp"] - 1)) - 1
        for rsqrt in (0, 1):
            name = ("vfrsqrt7." if rsqrt else "vfrec7.") + str(width)
            sources = special_floats(fmt)
            # every table entry of both exponent parities, and the subnormal edges
            for index in range(128):
                for exp in (bias - 1, bias, 1, 2, 2 * bias - 1, 2 * bias, 0):
                    for sign in (0, 1):
                        frac = (index << (fmt["frac"] - 7)) | rng.getrandbits(fmt["frac"] - 7)
                        sources.append(fp_bits(fmt, sign, exp, frac))
            for shift in range(fmt["frac"]):
                sources.append(fp_bits(fmt, rng.getrandbits(1), 0,
                                       (1 << shift) | (rng.getrandbits(shift) if shift else 0)))
            for _ in range(count):
                value = float_operand(fmt, -bias - fmt["frac"], bias, rng)
                if rsqrt and rng.random() < 0.75:
                    value &= ~(1 << (width - 1))
                sources.append(value)
            for rm in range(5):
                order = sources[:]
                rng.shuffle(order)
                positions = 1 if (fp64 or build_e) else 2
                for first in range(0, len(order), positions):
                    word = 0
                    enable = 0
                    expect = 0
                    mask = 0
                    flags = 0
                    for slot in range(positions):
                        if first + slot >= len(order):
                            break
                        bits = order[first + slot]
                        if rsqrt:
                            result, elem_flags = rec7_ref.rsqrt7(bits, fmt["exp"], fmt["frac"])
                        else:
                            result, elem_flags = rec7_ref.rec7(bits, fmt["exp"], fmt["frac"], rm)
                        word |= bits << (32 * slot)
                        if rng.random() < 0.9:
                            enable |= 1 << slot
                            mask |= ((1 << width) - 1) << (32 * slot)
                            expect |= result << (32 * slot)
                            flags |= elem_flags
                    if fp64:
                        enable |= rng.getrandbits(1) << 1
                    lines.append("%x %x %x %016x %x %016x %016x %02x %s" % (
                        rsqrt, fp64, rm, word, enable, expect, mask, flags, name))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=2000)
    parser.add_argument("--build-e", action="store_true")
    parser.add_argument("--blocks", default="cvt,divsqrt,rec7")
    args = parser.parse_args()
    blocks = args.blocks.split(",")
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    os.makedirs(args.out, exist_ok=True)
    rng = random.Random(args.seed)
    writers = {"cvt": write_cvt, "divsqrt": write_div, "rec7": write_rec7}
    counts = {}
    for block in blocks:
        counts[block] = writers[block](os.path.join(args.out, block + ".vec"), args.count,
                                       args.build_e, rng)
    for block, lines in counts.items():
        print("%s: %d vectors" % (block, lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
