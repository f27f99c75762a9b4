#!/usr/bin/env python3
"""Write FP reduction cases for the permute unit testbench, with results from Berkeley SoftFloat (softfloatpy)."""
import argparse
import random

import softfloatpy as sf

ROUNDING = [
    sf.RoundingMode.NEAR_EVEN,
    sf.RoundingMode.MIN_MAG,
    sf.RoundingMode.MIN,
    sf.RoundingMode.MAX,
    sf.RoundingMode.NEAR_MAX_MAG,
]
FLAG_NV = 0x10

# Operation codes shared with tb_pv_perm
USUM, OSUM, MIN, MAX, WUSUM, WOSUM = range(6)

sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)


class Format:
    def __init__(self, bits, exp_bits):
        self.bits = bits
        self.exp_bits = exp_bits
        self.man_bits = bits - 1 - exp_bits
        self.sign = 1 << (bits - 1)
        self.exp_all = ((1 << exp_bits) - 1) << self.man_bits
        self.qnan = self.exp_all | 1 << (self.man_bits - 1)
        self.cls = sf.Float32 if bits == 32 else sf.Float64

    def wrap(self, value):
        return self.cls.from_bytes(value.to_bytes(self.bits // 8, "big"))

    def unwrap(self, value):
        return int.from_bytes(value.to_bytes(), "big")

    def is_nan(self, value):
        return (value & ~self.sign) > self.exp_all

    def is_snan(self, value):
        return self.is_nan(value) and not (value >> (self.man_bits - 1)) & 1


F32 = Format(32, 8)
F64 = Format(64, 11)


def add(fmt, rm, a, b, flags):
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_exception_flags(0)
    op = sf.f32_add if fmt is F32 else sf.f64_add
    result = fmt.unwrap(op(fmt.wrap(a), fmt.wrap(b)))
    flags[0] |= sf.get_exception_flags()
    return fmt.qnan if fmt.is_nan(result) else result


def widen(value):
    """FP32 to FP64 exactly, with a signalling NaN kept signalling."""
    if F32.is_nan(value):
        return (value & F32.sign) << 32 | F64.exp_all | (value & ((1 << F32.man_bits) - 1)) << 29
    return F64.unwrap(sf.f32_to_f64(F32.wrap(value)))


def order_key(fmt, value):
    magnitude = value & ~fmt.sign
    return -magnitude if value & fmt.sign else magnitude


def min_max(fmt, a, b, is_max, flags):
    if fmt.is_snan(a) or fmt.is_snan(b):
        flags[0] |= FLAG_NV
    if fmt.is_nan(a) and fmt.is_nan(b):
        return fmt.qnan
    if fmt.is_nan(a):
        return b
    if fmt.is_nan(b):
        return a
    x, y = order_key(fmt, a), order_key(fmt, b)
    if x == y:
        return b if bool(a & fmt.sign) == is_max else a
    return a if (x < y) != is_max else b


def combine_absent(combine, left, right):
    """Absent values are None, and combining with one performs no operation."""
    if left is None:
        return right
    if right is None:
        return left
    return combine(left, right)


def tree(lanes, per_word, widening, start, leaves, combine):
    """The order of the interface section FP reduction order, with absent leaves as None."""
    group_size = lanes * per_word
    streams = 1 if widening else per_word
    partials = [[[None] * 4 for _ in range(streams)] for _ in range(lanes)]
    for i, value in enumerate(leaves):
        group, rest = divmod(i, group_size)
        lane, slot = divmod(rest, per_word)
        stream, entry = (0, 2 * group + slot) if widening else (slot, group)
        part = partials[lane][stream]
        part[entry % 4] = combine_absent(combine, part[entry % 4], value)
    lane_values = []
    for lane in range(lanes):
        sums = []
        for part in partials[lane]:
            low = combine_absent(combine, part[0], part[1])
            high = combine_absent(combine, part[2], part[3])
            sums.append(combine_absent(combine, low, high))
        value = sums[0] if len(sums) == 1 else combine_absent(combine, sums[0], sums[1])
        lane_values.append(value)
    if lanes == 4:
        low = combine_absent(combine, lane_values[0], lane_values[1])
        high = combine_absent(combine, lane_values[2], lane_values[3])
        total = combine_absent(combine, low, high)
    else:
        total = combine_absent(combine, lane_values[0], lane_values[1])
    return combine_absent(combine, start, total)


def special(fmt, rng):
    pick = rng.randrange(16)
    sign = rng.getrandbits(1) * fmt.sign
    man = rng.getrandbits(fmt.man_bits)
    if pick == 0:
        return sign
    if pick == 1:
        return sign | fmt.exp_all
    if pick == 2:
        return fmt.exp_all | 1 << (fmt.man_bits - 1) | (man >> 1)
    if pick == 3:
        return sign | fmt.exp_all | (man >> 1) | 1
    if pick == 4:
        return sign | man
    if pick == 5:
        return sign | (fmt.exp_all - (1 << fmt.man_bits)) | man
    return None


def element(fmt, rng, base_exp, plain=False):
    value = special(fmt, rng) if not plain and rng.randrange(6) == 0 else None
    if value is not None:
        return value
    exp_max = (1 << fmt.exp_bits) - 2
    exponent = max(1, min(exp_max, base_exp + rng.randint(-6, 6)))
    return rng.getrandbits(1) * fmt.sign | exponent << fmt.man_bits | rng.getrandbits(fmt.man_bits)


def make_case(rng, build, measure=None, plain=False):
    if measure:
        op, sew, lmul = measure
    else:
        ops = [USUM, OSUM, MIN, MAX] + ([WUSUM, WOSUM] if build == "a" else [])
        op = rng.choice(ops)
        sew = 64 if build == "a" and op < WUSUM and rng.randrange(2) else 32
        lmul = rng.randint(0 if sew == 64 or build == "e" else -1, 3)
    vlen = 512 if build == "a" else 256
    vlmax = vlen * (2**lmul) // sew if lmul >= 0 else vlen // (sew * 2 ** (-lmul))
    vlmax = int(vlmax)
    if measure:
        vl, vm, rm = vlmax, 1, 0
    else:
        vl = rng.choice([vlmax, vlmax, 1, rng.randint(1, vlmax)])
        vm = rng.randrange(2)
        rm = rng.randrange(5)
    narrow = F32 if sew == 32 else F64
    wide = F64 if op >= WUSUM else narrow
    base_exp = rng.randint(1, (1 << narrow.exp_bits) - 2)
    if rng.randrange(4) == 0:
        base_exp = rng.choice([1, 3, (1 << narrow.exp_bits) - 3])
    elems = [element(narrow, rng, base_exp, plain) for _ in range(vlmax)]
    density = rng.choice([0.0, 0.5, 0.9, 1.0])
    mask = [1 if rng.random() < density else 0 for _ in range(vlmax)]
    init = element(wide, rng, base_exp if wide is narrow else base_exp + 896, plain)

    flags = [0]
    leaves = [elems[i] if i < vl and (vm or mask[i]) else None for i in range(vlmax)]
    if op >= WUSUM:
        leaves = [None if value is None else widen(value) for value in leaves]
    lanes = 4 if build == "a" else 2
    per_word = 64 // sew if build == "a" else 1
    if op in (MIN, MAX):
        combine = lambda a, b: min_max(wide, a, b, op == MAX, flags)
    else:
        combine = lambda a, b: add(wide, rm, a, b, flags)
    if op in (OSUM, WOSUM):
        result = init
        for value in leaves:
            result = combine_absent(combine, result, value)
    else:
        result = tree(lanes, per_word, op == WUSUM, init, leaves, combine)
    fields = [op, sew, lmul & 7, vl, vm, rm, init, result, flags[0], vlmax]
    return " ".join(f"{v:x}" for v in fields + elems + mask)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=["a", "e"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--out", required=True)
    parser.add_argument("--squash-pair", action="store_true")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    if args.squash_pair:
        # The testbench squashes the first sum in mid-group and checks the second,
        # which has no NaN or infinity to hide a wrong order.
        lines = [
            make_case(rng, "a", (WUSUM, 32, 3)),
            make_case(rng, "a", (WUSUM, 32, 1), plain=True),
        ]
    else:
        lines = [make_case(rng, args.build) for _ in range(args.count)]
        lines.append(make_case(rng, args.build, (USUM, 32, 3)))
        lines.append(make_case(rng, args.build, (OSUM, 32, 3)))
    if args.build == "a" and not args.squash_pair:
        lines.append(make_case(rng, args.build, (USUM, 64, 3)))
        lines.append(make_case(rng, args.build, (OSUM, 64, 3)))
        lines.append(make_case(rng, args.build, (WUSUM, 32, 3)))
        lines.append(make_case(rng, args.build, (WOSUM, 32, 3)))
    with open(args.out, "w") as out:
        out.write(f"{len(lines)}\n")
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
