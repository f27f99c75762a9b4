#!/usr/bin/env python3
import argparse
import os
import sys

import softfloatpy as sf

import fpu_ref as ref

# The estimate tables come from the specification's definition, as coded for the block's own test
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fpu_blocks"))
import rec7_ref  # noqa: E402

OPFVV, OPFVF = 1, 5

# name: funct6, forms, kind
SINGLE = {
    "vfadd": (0x00, "vv vf", "add"),
    "vfsub": (0x02, "vv vf", "sub"),
    "vfrsub": (0x27, "vf", "rsub"),
    "vfmul": (0x24, "vv vf", "mul"),
    "vfmin": (0x04, "vv vf", "min"),
    "vfmax": (0x06, "vv vf", "max"),
    "vfsgnj": (0x08, "vv vf", "sgnj"),
    "vfsgnjn": (0x09, "vv vf", "sgnjn"),
    "vfsgnjx": (0x0A, "vv vf", "sgnjx"),
    "vfmadd": (0x28, "vv vf", "madd"),
    "vfnmadd": (0x29, "vv vf", "nmadd"),
    "vfmsub": (0x2A, "vv vf", "msub"),
    "vfnmsub": (0x2B, "vv vf", "nmsub"),
    "vfmacc": (0x2C, "vv vf", "macc"),
    "vfnmacc": (0x2D, "vv vf", "nmacc"),
    "vfmsac": (0x2E, "vv vf", "msac"),
    "vfnmsac": (0x2F, "vv vf", "nmsac"),
    "vfclass": (0x13, "vv", "class"),
    "vfdiv": (0x20, "vv vf", "div"),
    "vfrdiv": (0x21, "vf", "rdiv"),
    "vfsqrt": (0x13, "vv", "sqrt"),
    "vfrec7": (0x13, "vv", "rec7"),
    "vfrsqrt7": (0x13, "vv", "rsqrt7"),
    "vfmerge": (0x17, "vf", "merge"),
    "vfmv": (0x17, "vf", "move"),
    "vmfeq": (0x18, "vv vf", "eq"),
    "vmfle": (0x19, "vv vf", "le"),
    "vmflt": (0x1B, "vv vf", "lt"),
    "vmfne": (0x1C, "vv vf", "ne"),
    "vmfgt": (0x1D, "vf", "gt"),
    "vmfge": (0x1F, "vf", "ge"),
}

WIDE = {
    "vfwadd": (0x30, "vv vf", "add"),
    "vfwsub": (0x32, "vv vf", "sub"),
    "vfwadd.w": (0x34, "vv vf", "add"),
    "vfwsub.w": (0x36, "vv vf", "sub"),
    "vfwmul": (0x38, "vv vf", "mul"),
    "vfwmacc": (0x3C, "vv vf", "macc"),
    "vfwnmacc": (0x3D, "vv vf", "nmacc"),
    "vfwmsac": (0x3E, "vv vf", "msac"),
    "vfwnmsac": (0x3F, "vv vf", "nmsac"),
}

COMPARES = ("eq", "le", "lt", "ne", "gt", "ge")

# Conversions: vs1 code, shape (single, wide, narrow), source and destination kinds
CONVERT = {
    "vfcvt.xu.f.v": (0x00, "single", "f", "u"),
    "vfcvt.x.f.v": (0x01, "single", "f", "i"),
    "vfcvt.f.xu.v": (0x02, "single", "u", "f"),
    "vfcvt.f.x.v": (0x03, "single", "i", "f"),
    "vfcvt.rtz.xu.f.v": (0x06, "single", "f", "u"),
    "vfcvt.rtz.x.f.v": (0x07, "single", "f", "i"),
    "vfwcvt.xu.f.v": (0x08, "wide", "f", "u"),
    "vfwcvt.x.f.v": (0x09, "wide", "f", "i"),
    "vfwcvt.f.xu.v": (0x0A, "wide", "u", "f"),
    "vfwcvt.f.x.v": (0x0B, "wide", "i", "f"),
    "vfwcvt.f.f.v": (0x0C, "wide", "f", "f"),
    "vfwcvt.rtz.xu.f.v": (0x0E, "wide", "f", "u"),
    "vfwcvt.rtz.x.f.v": (0x0F, "wide", "f", "i"),
    "vfncvt.xu.f.w": (0x10, "narrow", "f", "u"),
    "vfncvt.x.f.w": (0x11, "narrow", "f", "i"),
    "vfncvt.f.xu.w": (0x12, "narrow", "u", "f"),
    "vfncvt.f.x.w": (0x13, "narrow", "i", "f"),
    "vfncvt.f.f.w": (0x14, "narrow", "f", "f"),
    "vfncvt.rod.f.f.w": (0x15, "narrow", "f", "f"),
    "vfncvt.rtz.xu.f.w": (0x16, "narrow", "f", "u"),
    "vfncvt.rtz.x.f.w": (0x17, "narrow", "f", "i"),
}


def float_format(bits):
    return ref.F32 if bits == 32 else ref.F64


def to_integer(src_bits, value, signed, bits, rm):
    fmt = float_format(src_bits)
    width = max(bits, 32)
    name = f"f{src_bits}_to_{'i' if signed else 'ui'}{width}"
    function = getattr(sf, name)
    result, flags = ref.run(rm, lambda: function(fmt.wrap(value), ref.ROUNDING[rm], True).to_int())
    if bits == 16:
        # Out of the 16-bit range: saturate and raise invalid alone
        low, high = (-(1 << 15), (1 << 15) - 1) if signed else (0, (1 << 16) - 1)
        if result > high or result < low:
            result = high if result > high else low
            flags = 16
    return result & ((1 << bits) - 1), flags


def from_integer(src_bits, value, signed, dst_bits, rm):
    if signed and value >> (src_bits - 1):
        value -= 1 << src_bits
    width = max(src_bits, 32)
    kind = "i" if signed else "ui"
    holder = getattr(sf, ("Int" if signed else "UInt") + str(width)).from_int(value)
    function = getattr(sf, f"{kind}{width}_to_f{dst_bits}")
    result, flags = ref.run(rm, lambda: function(holder))
    return float_format(dst_bits).unwrap(result), flags


def float_to_float(src_bits, value, dst_bits, rm, odd):
    src = float_format(src_bits)
    dst = float_format(dst_bits)
    if src_bits < dst_bits:
        result, flags = ref.run(rm, lambda: src.wrap(value).to_f64())
        return dst.canonical(dst.unwrap(result)), flags
    # Round to odd: truncate, then set the last bit of an inexact result
    result, flags = ref.run(ref.RTZ if odd else rm, lambda: sf.f64_to_f32(src.wrap(value)))
    result = dst.unwrap(result)
    if odd and flags & 1 and not dst.is_nan(result):
        result |= 1
    return dst.canonical(result), flags


def convert(name, sew, value, rm):
    code, shape, source, dest = CONVERT[name]
    src_bits = 2 * sew if shape == "narrow" else sew
    dst_bits = 2 * sew if shape == "wide" else sew
    if code in (0x06, 0x07, 0x0E, 0x0F, 0x16, 0x17):
        rm = ref.RTZ
    if source == "f" and dest == "f":
        return float_to_float(src_bits, value, dst_bits, rm, code == 0x15)
    if source == "f":
        return to_integer(src_bits, value, dest == "i", dst_bits, rm)
    return from_integer(src_bits, value, source == "i", dst_bits, rm)


def arith(fmt, rm, kind, x, y, z):
    """x is vs2, y is vs1 or the scalar, z the old destination."""
    neg = fmt.sign
    w = fmt.wrap
    cls = fmt.cls
    if kind == "add":
        action = lambda: cls.add(w(x), w(y))
    elif kind == "sub":
        action = lambda: cls.sub(w(x), w(y))
    elif kind == "rsub":
        action = lambda: cls.sub(w(y), w(x))
    elif kind == "mul":
        action = lambda: cls.mul(w(x), w(y))
    elif kind == "div":
        action = lambda: cls.div(w(x), w(y))
    elif kind == "rdiv":
        action = lambda: cls.div(w(y), w(x))
    elif kind == "sqrt":
        action = lambda: w(x).sqrt()
    elif kind == "macc":
        action = lambda: cls.mul_add(w(y), w(x), w(z))
    elif kind == "nmacc":
        action = lambda: cls.mul_add(w(y ^ neg), w(x), w(z ^ neg))
    elif kind == "msac":
        action = lambda: cls.mul_add(w(y), w(x), w(z ^ neg))
    elif kind == "nmsac":
        action = lambda: cls.mul_add(w(y ^ neg), w(x), w(z))
    elif kind == "madd":
        action = lambda: cls.mul_add(w(y), w(z), w(x))
    elif kind == "nmadd":
        action = lambda: cls.mul_add(w(y ^ neg), w(z), w(x ^ neg))
    elif kind == "msub":
        action = lambda: cls.mul_add(w(y), w(z), w(x ^ neg))
    else:
        action = lambda: cls.mul_add(w(y ^ neg), w(z), w(x))
    value, flags = ref.run(rm, action)
    return fmt.canonical(fmt.unwrap(value)), flags


def to_double(value):
    """FP32 to FP64 as a separate exact step, with its own invalid flag."""
    result, flags = ref.run(ref.RNE, lambda: ref.F32.wrap(value).to_f64())
    return ref.F64.canonical(ref.F64.unwrap(result)), flags


def element_result(kind, fmt, rm, x, y, z, mask):
    if kind in ("min", "max"):
        return ref.minmax(fmt, x, y, kind == "max")
    if kind in ("sgnj", "sgnjn", "sgnjx"):
        return ref.sign_inject(fmt, x, y, ("sgnj", "sgnjn", "sgnjx").index(kind))
    if kind == "class":
        return ref.classify(fmt, x)
    if kind == "rec7":
        return rec7_ref.rec7(x, fmt.exp_bits, fmt.man_bits, rm)
    if kind == "rsqrt7":
        return rec7_ref.rsqrt7(x, fmt.exp_bits, fmt.man_bits)
    if kind == "merge":
        return (y if mask else x), 0
    if kind == "move":
        return y, 0
    if kind in COMPARES:
        return ref.compare(fmt, x, y, kind)
    return arith(fmt, rm, kind, x, y, z)


class Machine:
    def __init__(self, vlen, elen):
        self.vlen = vlen
        self.elen = elen
        self.vlenb = vlen // 8
        self.regs = bytearray(32 * self.vlenb)

    def get(self, reg, index, bits):
        at = reg * self.vlenb + index * bits // 8
        return int.from_bytes(self.regs[at:at + bits // 8], "little")

    def put(self, reg, index, bits, value):
        at = reg * self.vlenb + index * bits // 8
        self.regs[at:at + bits // 8] = value.to_bytes(bits // 8, "little")

    def bit(self, reg, index):
        return (self.regs[reg * self.vlenb + index // 8] >> (index % 8)) & 1

    def set_bit(self, reg, index, value):
        at = reg * self.vlenb + index // 8
        self.regs[at] = (self.regs[at] & ~(1 << (index % 8))) | (value << (index % 8))


def execute(m, t):
    """Run one instruction on the machine image and return its fflags."""
    sew = t["sew"]
    wide = t["wide"]
    fmt = ref.F32 if sew == 32 else ref.F64
    dfmt = ref.F64 if wide else fmt
    kind = t["kind"]
    flags = 0
    scalar = t["rs1"]
    if sew == 32:
        scalar = scalar & 0xFFFFFFFF if scalar >> 32 == 0xFFFFFFFF else ref.F32.qnan
    if t["kind"] == "convert":
        shape = CONVERT[t["name"]][1]
        src_bits = 2 * sew if shape == "narrow" else sew
        dst_bits = 2 * sew if shape == "wide" else sew
        for i in range(t["vstart"], t["vl"]):
            if t["vm"] or m.bit(0, i):
                value, f = convert(t["name"], sew, m.get(t["vs2"], i, src_bits), t["frm"])
                flags |= f
                m.put(t["vd"], i, dst_bits, value)
        return flags
    for i in range(t["vstart"], t["vl"]):
        active = t["vm"] or m.bit(0, i)
        if kind == "merge":
            active = True
        if not active:
            continue
        if wide:
            x_wide = t["name"].endswith(".w")
            x = m.get(t["vs2"], i, 64) if x_wide else m.get(t["vs2"], i, 32)
            y = m.get(t["vs1"], i, 32) if t["form"] == "vv" else scalar
            z = m.get(t["vd"], i, 64)
            convert_flags = 0
            if not x_wide:
                x, f = to_double(x)
                convert_flags |= f
            y, f = to_double(y)
            convert_flags |= f
            value, f = arith(ref.F64, t["frm"], kind, x, y, z)
            flags |= f | convert_flags
            m.put(t["vd"], i, 64, value)
            continue
        x = m.get(t["vs2"], i, sew)
        y = m.get(t["vs1"], i, sew) if t["form"] == "vv" else scalar
        z = m.get(t["vd"], i, sew) if kind not in COMPARES else 0
        value, f = element_result(kind, fmt, t["frm"], x, y, z, m.bit(0, i))
        flags |= f
        if kind in COMPARES:
            m.set_bit(t["vd"], i, value)
        else:
            m.put(t["vd"], i, dfmt.bits, value)
    return flags


LMUL_CODE = {1: 0, 2: 1, 4: 2, 8: 3, 0.5: 7}


def integer_value(bits, rng):
    pick = rng.randrange(6)
    if pick == 0:
        return rng.choice([0, 1, (1 << bits) - 1, 1 << (bits - 1), (1 << (bits - 1)) - 1])
    if pick == 1:
        return rng.getrandbits(rng.randrange(1, bits + 1))
    if pick == 2:
        return ((1 << bits) - rng.getrandbits(rng.randrange(1, bits))) % (1 << bits)
    return rng.getrandbits(bits)


def float_near_integer(fmt, rng, bits):
    """Values around the integer range edges and halfway points."""
    scale = rng.choice([0, 1, 2, bits // 2, bits - 2, bits - 1, bits, bits + 1])
    value = float(rng.choice([1, -1])) * (2.0 ** scale) + rng.choice([0, 0.5, -0.5, 1.5, -1, 0.25])
    if fmt.bits == 32:
        return ref.F32.unwrap(sf.Float32.from_float(value))
    return ref.F64.unwrap(sf.Float64.from_float(value))


def fill_convert(m, t, rng):
    code, shape, source, dest = CONVERT[t["name"]]
    sew = t["sew"]
    src_bits = 2 * sew if shape == "narrow" else sew
    dst_bits = 2 * sew if shape == "wide" else sew
    for r in range(t["vs2"], t["vs2"] + t["s2regs"]):
        for i in range(m.vlenb * 8 // src_bits):
            if source == "f":
                fmt = float_format(src_bits)
                value = float_near_integer(fmt, rng, dst_bits) if rng.randrange(3) == 0 else ref.value(fmt, rng)
            else:
                value = integer_value(src_bits, rng)
            m.regs[r * m.vlenb + i * src_bits // 8:r * m.vlenb + (i + 1) * src_bits // 8] = \
                value.to_bytes(src_bits // 8, "little")


class Generator:
    def __init__(self, seed, vlen, elen):
        self.rng = ref.make_rng(seed)
        self.vlen = vlen
        self.elen = elen

    def convert_config(self, name):
        rng = self.rng
        code, shape, source, dest = CONVERT[name]
        if shape == "single":
            sew = 32 if self.elen == 32 else rng.choice([32, 64])
        elif source == "f" and dest == "f":
            sew = 32
        elif (shape == "wide" and source == "f") or (shape == "narrow" and dest == "f"):
            sew = 32
        else:
            sew = 16 if self.elen == 32 else rng.choice([16, 32])
        lmuls = [1, 2, 4] if shape != "single" else [1, 2, 4, 8]
        if shape != "single" and sew == 16 and self.elen == 64:
            lmuls.append(0.5)
        lmul = rng.choice(lmuls)
        vlmax = int(self.vlen * lmul) // sew
        pick = rng.randrange(10)
        vl = 0 if pick == 0 else 1 if pick == 1 else vlmax if pick < 6 else rng.randint(1, vlmax)
        regs = max(1, int(lmul))
        return {
            "name": name, "kind": "convert", "funct6": 0x12, "form": "vv", "wide": False, "sew": sew,
            "lmul": lmul, "vl": vl, "vstart": rng.randrange(vlmax) if rng.randrange(4) == 0 else 0,
            "vm": rng.randrange(2), "frm": rng.randrange(5), "rs1": 0, "code": code, "shape": shape,
            "dregs": 2 * regs if shape == "wide" else regs,
            "s2regs": 2 * regs if shape == "narrow" else regs,
            "s1regs": 0,
        }

    def config(self, name):
        rng = self.rng
        if name in CONVERT:
            return self.convert_config(name)
        wide = name in WIDE
        funct6, forms, kind = WIDE[name] if wide else SINGLE[name]
        form = rng.choice(forms.split())
        sew = 32 if wide or self.elen == 32 else rng.choice([32, 64])
        lmuls = [1, 2, 4] if wide else [1, 2, 4, 8]
        if sew == 32 and self.elen == 64:
            lmuls.append(0.5)
        lmul = rng.choice(lmuls)
        vlmax = int(self.vlen * lmul) // sew
        pick = rng.randrange(10)
        vl = 0 if pick == 0 else 1 if pick == 1 else vlmax if pick < 6 else rng.randint(1, vlmax)
        vstart = rng.randrange(vlmax) if rng.randrange(4) == 0 else 0
        vm = 1 if kind == "move" else 0 if kind == "merge" else rng.randrange(2)
        frm = rng.randrange(5)
        fmt = ref.F32 if sew == 32 else ref.F64
        rs1 = ref.value(fmt, rng)
        if sew == 32:
            rs1 |= 0xFFFFFFFF << 32
            if rng.randrange(12) == 0:
                rs1 ^= 1 << rng.randrange(32, 64)
        regs = max(1, int(lmul))
        return {
            "name": name, "kind": kind, "funct6": funct6, "form": form, "wide": wide, "sew": sew,
            "lmul": lmul, "vl": vl, "vstart": vstart, "vm": vm, "frm": frm, "rs1": rs1,
            "dregs": 1 if kind in COMPARES else (2 * regs if wide else regs),
            "s2regs": 2 * regs if name.endswith(".w") else regs,
            "s1regs": regs if form == "vv" and kind not in ("class", "sqrt", "rec7", "rsqrt7") else 0,
        }

    def place(self, t, used):
        rng = self.rng

        def pick(count, allow_v0):
            for _ in range(60):
                base = rng.randrange(32 // count) * count
                if base == 0 and not allow_v0:
                    continue
                if all(r not in used for r in range(base, base + count)):
                    return base
            return None

        vd = pick(t["dregs"], False)
        if vd is None:
            return False
        used.update(range(vd, vd + t["dregs"]))
        same_width = not t["wide"] and t["kind"] not in COMPARES + ("move", "convert")
        if same_width and rng.randrange(4) == 0:
            vs2 = vd
        else:
            vs2 = pick(t["s2regs"], True)
            if vs2 is None:
                return False
            used.update(range(vs2, vs2 + t["s2regs"]))
        vs1 = 0
        if t["s1regs"]:
            vs1 = pick(t["s1regs"], True)
            if vs1 is None:
                return False
            used.update(range(vs1, vs1 + t["s1regs"]))
        if t["kind"] == "class":
            vs1 = 0x10
        if t["kind"] == "sqrt":
            vs1 = 0
        if t["kind"] in ("rec7", "rsqrt7"):
            vs1 = 0x05 if t["kind"] == "rec7" else 0x04
        if t["kind"] == "convert":
            vs1 = t["code"]
        if t["kind"] == "move":
            vs2 = 0
        t.update(vd=vd, vs2=vs2, vs1=vs1)
        return True

    def fill(self, m, t):
        """Values of the instruction's own formats in its registers."""
        rng = self.rng
        narrow = ref.F32 if t["sew"] == 32 else ref.F64

        def fill_reg(reg, count, fmt):
            for r in range(reg, reg + count):
                for i in range(m.vlenb * 8 // fmt.bits):
                    m.put(r, i, fmt.bits, ref.value(fmt, rng))

        if t["kind"] == "convert":
            fill_convert(m, t, rng)
            return
        if t["kind"] in COMPARES:
            fill_reg(t["vd"], 1, narrow)
        else:
            fill_reg(t["vd"], t["dregs"], ref.F64 if t["wide"] else narrow)
        if t["kind"] != "move" and t["vs2"] != t["vd"]:
            fill_reg(t["vs2"], t["s2regs"], ref.F64 if t["name"].endswith(".w") else narrow)
        if t["s1regs"]:
            fill_reg(t["vs1"], t["s1regs"], narrow)
        # Ties and cancellations: the addend is placed against the product
        count = min(t["vl"], int(self.vlen * t["lmul"]) // t["sew"])
        if t["wide"] or t["kind"] in ("class", "move", "merge", "mul", "div", "rdiv", "sqrt", "rec7",
                                      "rsqrt7"):
            return
        for i in range(count):
            if rng.randrange(3):
                continue
            x = m.get(t["vs2"], i, narrow.bits)
            if t["kind"] in COMPARES and t["s1regs"]:
                m.put(t["vs1"], i, narrow.bits, x)
            elif t["kind"] in ("add", "sub") and t["s1regs"]:
                m.put(t["vs1"], i, narrow.bits, ref.tie_addend(narrow, rng, x, narrow.one))
            elif t["kind"] in ("macc", "nmacc", "msac", "nmsac") and t["vs2"] != t["vd"]:
                y = m.get(t["vs1"], i, narrow.bits) if t["s1regs"] else t["rs1"] & narrow.mask
                m.put(t["vd"], i, narrow.bits, ref.tie_addend(narrow, rng, x, y))

    # The instructions of a batch touch disjoint registers, so the expected
    # image does not depend on the order in which the unit finishes them.
    def batch(self, names, size):
        m = Machine(self.vlen, self.elen)
        for b in range(len(m.regs)):
            m.regs[b] = self.rng.getrandbits(8)
        used = {0}
        insns = []
        for _ in range(size):
            t = self.config(self.rng.choice(names))
            if not self.place(t, used):
                break
            insns.append(t)
        for t in insns:
            self.fill(m, t)
        before = bytes(m.regs)
        for t in insns:
            t["fflags"] = execute(m, t)
        return before, insns, bytes(m.regs)


def write_image(out, image, vlenb):
    for r in range(32):
        out.write(image[r * vlenb:(r + 1) * vlenb][::-1].hex() + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--batches", type=int, default=300)
    parser.add_argument("--vlen", type=int, default=512)
    parser.add_argument("--elen", type=int, default=64)
    parser.add_argument("--convert", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    gen = Generator(args.seed, args.vlen, args.elen)
    names = sorted(SINGLE) + (sorted(WIDE) if args.elen == 64 else [])
    if args.convert:
        names += [n for n in sorted(CONVERT) if args.elen == 64 or CONVERT[n][1] == "single" or
                  (CONVERT[n][2] != "f") != (CONVERT[n][3] != "f") and
                  ((CONVERT[n][1] == "wide") == (CONVERT[n][2] != "f"))]
    with open(args.out, "w") as out:
        # A sweep of every operation first, then random batches
        plan = [([name], 1) for name in names for _ in range(4)]
        plan += [(names, gen.rng.randint(1, 4)) for _ in range(args.batches)]
        for pool, size in plan:
            before, insns, after = gen.batch(pool, size)
            out.write(f"batch {len(insns)}\n")
            write_image(out, before, args.vlen // 8)
            for t in insns:
                funct3 = OPFVV if t["form"] == "vv" else OPFVF
                vsew = {16: 1, 32: 2, 64: 3}[t["sew"]]
                out.write(
                    f"insn {t['funct6']:x} {funct3:x} {t['vm']:x} {t['vd']:x} {t['vs2']:x} {t['vs1']:x} "
                    f"{t['rs1']:x} {vsew:x} {LMUL_CODE[t['lmul']]:x} {t['vl']:x} {t['vstart']:x} "
                    f"{t['frm']:x} {t['fflags']:x} {t['dregs']:x} {t['s2regs']:x} {t['s1regs']:x} "
                    f"{t['name']}\n")
            write_image(out, after, args.vlen // 8)


if __name__ == "__main__":
    main()
