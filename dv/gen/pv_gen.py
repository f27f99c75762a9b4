#!/usr/bin/env python3
import argparse
import random
import sys

DATA_BASE = 0x801E0000
DATA_BYTES = 0x20000
RESULT_OFFSET = 0x1C000  # results of observed instructions, up to the region end
NOMEM_BASE = 0x80200000
PAGE = 0x1000

SEWS = [8, 16, 32, 64]
LMULS = [-3, -2, -1, 0, 1, 2, 3]
LMUL_NAME = {-3: "mf8", -2: "mf4", -1: "mf2", 0: "m1", 1: "m2", 2: "m4", 3: "m8"}

# INTEGER OPERATIONS
# name: (kind, forms)
SIMPLE = {
    "vadd": "vv vx vi", "vsub": "vv vx", "vrsub": "vx vi",
    "vminu": "vv vx", "vmin": "vv vx", "vmaxu": "vv vx", "vmax": "vv vx",
    "vand": "vv vx vi", "vor": "vv vx vi", "vxor": "vv vx vi",
    "vsll": "vv vx vi", "vsrl": "vv vx vi", "vsra": "vv vx vi",
    "vsaddu": "vv vx vi", "vsadd": "vv vx vi", "vssubu": "vv vx", "vssub": "vv vx",
    "vssrl": "vv vx vi", "vssra": "vv vx vi",
    "vaaddu": "vv vx", "vaadd": "vv vx", "vasubu": "vv vx", "vasub": "vv vx",
}
UNSIGNED_IMM = {"vsll", "vsrl", "vsra", "vssrl", "vssra", "vnsrl", "vnsra", "vnclipu", "vnclip"}
COMPARE = {
    "vmseq": "vv vx vi", "vmsne": "vv vx vi", "vmsltu": "vv vx", "vmslt": "vv vx",
    "vmsleu": "vv vx vi", "vmsle": "vv vx vi", "vmsgtu": "vx vi", "vmsgt": "vx vi",
}
CARRY_OUT = {"vmadc": "vvm vxm vim vv vx vi", "vmsbc": "vvm vxm vv vx"}
CARRY = {"vadc": "vvm vxm vim", "vsbc": "vvm vxm"}
WIDEN = {"vwaddu": "vv vx", "vwadd": "vv vx", "vwsubu": "vv vx", "vwsub": "vv vx",
         "vwaddu.w": "wv wx", "vwadd.w": "wv wx", "vwsubu.w": "wv wx", "vwsub.w": "wv wx"}
NARROW = {"vnsrl": "wv wx wi", "vnsra": "wv wx wi", "vnclipu": "wv wx wi", "vnclip": "wv wx wi"}
MULTIPLY = {
    "vmul": "vv vx", "vmulh": "vv vx", "vmulhu": "vv vx", "vmulhsu": "vv vx",
    "vdivu": "vv vx", "vdiv": "vv vx", "vremu": "vv vx", "vrem": "vv vx", "vsmul": "vv vx",
}
MULTIPLY_ADD = {"vmacc": "vv vx", "vnmsac": "vv vx", "vmadd": "vv vx", "vnmsub": "vv vx"}
WIDEN_MULTIPLY = {"vwmul": "vv vx", "vwmulu": "vv vx", "vwmulsu": "vv vx"}
WIDEN_MULTIPLY_ADD = {"vwmacc": "vv vx", "vwmaccu": "vv vx", "vwmaccsu": "vv vx", "vwmaccus": "vx"}
FLOAT_BINARY = {
    "vfadd": "vv vf", "vfsub": "vv vf", "vfrsub": "vf", "vfmul": "vv vf", "vfdiv": "vv vf", "vfrdiv": "vf",
    "vfmin": "vv vf", "vfmax": "vv vf", "vfsgnj": "vv vf", "vfsgnjn": "vv vf", "vfsgnjx": "vv vf",
}
FLOAT_FMA = ["vfmacc", "vfnmacc", "vfmsac", "vfnmsac", "vfmadd", "vfnmadd", "vfmsub", "vfnmsub"]
FLOAT_COMPARE = {"vmfeq": "vv vf", "vmfne": "vv vf", "vmflt": "vv vf", "vmfle": "vv vf", "vmfgt": "vf", "vmfge": "vf"}
FLOAT_UNARY = ["vfsqrt.v", "vfclass.v", "vfcvt.xu.f.v", "vfcvt.x.f.v", "vfcvt.f.xu.v", "vfcvt.f.x.v",
               "vfcvt.rtz.xu.f.v", "vfcvt.rtz.x.f.v"]
FLOAT_SPECIAL = {
    32: [0x00000000, 0x80000000, 0x3f800000, 0xbf800000, 0x7f800000, 0xff800000, 0x7fc00000, 0x7f800001,
         0x00000001, 0x807fffff, 0x7f7fffff, 0x4f000000, 0xcf000000, 0x5f800000, 0x3effffff],
    64: [0x0, 0x8000000000000000, 0x3ff0000000000000, 0xbff0000000000000, 0x7ff0000000000000,
         0xfff0000000000000, 0x7ff8000000000000, 0x7ff0000000000001, 0x1, 0x800fffffffffffff,
         0x7fefffffffffffff, 0x43e0000000000000, 0xc3e0000000000000, 0x43f0000000000000, 0x3fdfffffffffffff],
}
FLOAT_EXTRA = {
    32: [0x00800000, 0x80800000, 0x007fffff, 0x3f800001, 0x33800000, 0x34000000, 0x4b800000, 0x7f7ffffe,
         0xff7fffff, 0x7fa00000, 0xffc00000, 0x3fc00000, 0x40490fdb],
    64: [0x0010000000000000, 0x8010000000000000, 0x000fffffffffffff, 0x3ff0000000000001, 0x3ca0000000000000,
         0x3cb0000000000000, 0x4340000000000000, 0x7feffffffffffffe, 0xffefffffffffffff, 0x7ff4000000000000,
         0xfff8000000000000, 0x3ff8000000000000, 0x400921fb54442d18, 0x47efffffe0000000, 0x36a0000000000000],
}
# Kinds that check the multiply, FP and permute units and the access forms,
# with the codes that seed them
EXTENDED_KINDS = {"fpall": 7, "mulall": 8, "permall": 9, "memforms": 10,
                  "memfof": 11, "memmask": 12, "memindexed": 13, "memsegment": 14, "memmasked": 15,
                  "memindexedcorner": 16, "memsegmentcorner": 17, "fred": 18}
# Fault campaign kinds: each checks one access form beside the built ones, so
# that its programs are the same for Spike and for a build with only that form.
CAMPAIGN_FORMS = {"memfof": {"fof"}, "memmask": {"mask"}, "memindexed": {"indexed"}, "memsegment": {"segment"},
                  "memmasked": set()}
# Campaigns that also restart accesses at a nonzero vstart, give indices
# their top bit set and put sparse masks under masked accesses. They are kinds
# of their own so that the listed seeds of the plain campaigns keep their
# programs.
CORNER_CAMPAIGNS = {"memindexedcorner": "memindexed", "memsegmentcorner": "memsegment"}
FLOAT_REDUCTIONS = ["vfredusum", "vfredosum", "vfredmin", "vfredmax"]
WIDENING_REDUCTIONS = ["vfwredusum", "vfwredosum"]
# Sparse v0 patterns, so that whole beats and pages of a masked access are inactive
SPARSE_MASKS = [0x0, 0x1, 0x8000000000000001, 0xff00, 0xffffffff00000000, 0x00000000000000f0,
                0x0101010101010101, 0x7777777777777777]
EXTEND = ["vzext.vf2", "vsext.vf2", "vzext.vf4", "vsext.vf4", "vzext.vf8", "vsext.vf8"]
MASK_LOGIC = ["vmand", "vmnand", "vmandn", "vmxor", "vmor", "vmnor", "vmorn", "vmxnor"]


def group(emul):
    return 1 << emul if emul > 0 else 1


def regs(base, emul):
    return set(range(base, base + group(emul)))


class Generator:
    def __init__(self, seed, vlen, elen):
        self.built_forms_only = False
        self.campaign = None  # kind of a fault campaign, which fixes the forms
        self.forms = set()
        self.rng = random.Random(seed)
        # The corner choices draw from a stream of their own, so a corner
        # campaign is its plain campaign with those choices added.
        self.side_rng = random.Random(seed ^ 0x5eed)
        self.corners = False
        self.seed = seed
        self.vlen = vlen
        self.elen = elen
        self.lines = []
        self.sew = 8
        self.lmul = 0
        self.vl = 0
        self.result_offset = RESULT_OFFSET
        self.unmapped = set()
        self.faults = 0
        self.tables = []
        self.arith_restart = False
        self.multiply = False
        self.permute = False
        self.float = False
        self.chain = False
        self.last_written = None
        self.segment_rate = 0.2
        self.first_only_rate = 0.2
        self.segment_first_only = False
        self.record_vl = False

    def emit(self, text):
        self.lines.append("  " + text)

    def allows(self, form):
        if self.campaign:
            return form in self.forms
        return not self.built_forms_only

    def vlmax(self, sew=None, lmul=None):
        sew = sew or self.sew
        lmul = self.lmul if lmul is None else lmul
        return (self.vlen // sew << lmul) if lmul >= 0 else (self.vlen // sew >> -lmul)

    def pick_reg(self, emul, avoid_v0=False):
        size = group(emul)
        if self.chain and self.last_written is not None and self.rng.random() < 0.3:
            last = self.last_written
            if last % size == 0 and last + size <= 32 and not (avoid_v0 and last == 0):
                return last
        choices = [r for r in range(0, 32, size) if not (avoid_v0 and r == 0)]
        return self.rng.choice(choices)

    def scalar(self, width):
        value = self.rng.choice([0, 1, (1 << width) - 1, 1 << (width - 1), (1 << (width - 1)) - 1,
                                 self.rng.getrandbits(64), self.rng.getrandbits(width)])
        if self.rng.random() < 0.5:
            value |= self.rng.getrandbits(64) & ~((1 << width) - 1)
        self.emit(f"li t1, {value:#x}")
        return "t1"

    # VTYPE
    def legal_lmuls(self, sew):
        return [l for l in LMULS if l >= 0 or sew <= (self.elen >> -l)]

    def vset(self, sew=None, lmul=None):
        widths = [s for s in SEWS if s <= self.elen and (not self.float or s >= 32)]
        self.sew = sew or self.rng.choice(widths)
        self.lmul = self.rng.choice(self.legal_lmuls(self.sew)) if lmul is None else lmul
        vlmax = self.vlmax()
        avl = self.rng.choice([0, 1, vlmax, vlmax + self.rng.randint(1, 40),
                               self.rng.randint(1, vlmax), self.rng.randint(1, vlmax)])
        policy = f"{self.rng.choice(['ta', 'tu'])}, {self.rng.choice(['ma', 'mu'])}"
        if self.rng.random() < 0.15 and avl < 32:
            self.emit(f"vsetivli a2, {avl}, e{self.sew}, {LMUL_NAME[self.lmul]}, {policy}")
        else:
            self.emit(f"li a1, {avl}")
            self.emit(f"vsetvli a2, a1, e{self.sew}, {LMUL_NAME[self.lmul]}, {policy}")
        self.vl = min(avl, vlmax)

    def observe(self, reg, emul):
        if self.chain:
            self.last_written = reg
        count = group(emul)
        if count not in (1, 2, 4, 8) or self.rng.random() < 0.5:
            return
        size = count * self.vlen // 8
        if self.result_offset + size > DATA_BYTES:
            self.result_offset = RESULT_OFFSET
        self.emit(f"li t2, {DATA_BASE + self.result_offset:#x}")
        self.emit(f"vs{count}r.v v{reg}, (t2)")
        self.result_offset += size

    # ARITHMETIC
    def arith(self, simple_only=False):
        choice = self.rng.random() * (0.40 if simple_only else 1.0)
        sew, lmul = self.sew, self.lmul
        wide_ok = sew * 2 <= self.elen and lmul < 3
        masked = self.rng.random() < 0.3
        suffix = ", v0.t" if masked else ""

        if self.float and not simple_only:
            self.float_op(masked, suffix)
            return
        if self.permute and not simple_only and self.rng.random() < 0.6:
            self.permute_op(masked, suffix)
            return
        if self.multiply and not simple_only and self.rng.random() < 0.6:
            self.multiply_op(wide_ok, masked, suffix)
            return

        if choice < 0.40:
            name = self.rng.choice(sorted(SIMPLE))
            form = self.rng.choice(SIMPLE[name].split())
            vd = self.pick_reg(lmul, avoid_v0=masked)
            vs2 = self.pick_reg(lmul)
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {self.operand(form, lmul, sew, name)}{suffix}")
            self.observe(vd, lmul)
        elif choice < 0.52:
            name = self.rng.choice(sorted(COMPARE))
            form = self.rng.choice(COMPARE[name].split())
            for _ in range(50):
                vd = self.rng.randrange(32)
                vs2 = self.pick_reg(lmul)
                vs1 = self.pick_reg(lmul)
                if (vd == vs2 or vd not in regs(vs2, lmul)) and (form != "vv" or vd == vs1 or vd not in regs(vs1, lmul)):
                    break
            else:
                return
            operand = f"v{vs1}" if form == "vv" else self.operand(form, lmul, sew, name)
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}")
            self.observe(vd, 0)
        elif choice < 0.58:
            table = CARRY_OUT if self.rng.random() < 0.5 else CARRY
            name = self.rng.choice(sorted(table))
            form = self.rng.choice(table[name].split())
            mask_dst = table is CARRY_OUT
            for _ in range(50):
                vd = self.rng.randrange(32) if mask_dst else self.pick_reg(lmul, avoid_v0=True)
                vs2 = self.pick_reg(lmul)
                vs1 = self.pick_reg(lmul)
                if not mask_dst:
                    break
                if (vd == vs2 or vd not in regs(vs2, lmul)) and (not form.startswith("vv") or vd == vs1 or vd not in regs(vs1, lmul)):
                    break
            else:
                return
            operand = f"v{vs1}" if form.startswith("vv") else self.operand(form[:2], lmul, sew, name)
            carry = ", v0" if form.endswith("m") else ""
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{carry}")
            self.observe(vd, 0 if mask_dst else lmul)
        elif choice < 0.66 and wide_ok:
            name = self.rng.choice(sorted(WIDEN))
            form = self.rng.choice(WIDEN[name].split())
            wide = lmul + 1
            for _ in range(50):
                vd = self.pick_reg(wide, avoid_v0=masked)
                vs2 = self.pick_reg(wide if form.startswith("w") else lmul)
                vs1 = self.pick_reg(lmul)
                if self.widen_ok(vd, wide, vs2, wide if form.startswith("w") else lmul) and \
                        (not form.endswith("v") or self.widen_ok(vd, wide, vs1, lmul)):
                    break
            else:
                return
            operand = f"v{vs1}" if form.endswith("v") else self.operand("vx", lmul, sew, name)
            mnemonic = name[:-2] if name.endswith(".w") else name
            self.emit(f"{mnemonic}.{form} v{vd}, v{vs2}, {operand}{suffix}")
            self.observe(vd, wide)
        elif choice < 0.74 and wide_ok:
            name = self.rng.choice(sorted(NARROW))
            form = self.rng.choice(NARROW[name].split())
            for _ in range(50):
                vd = self.pick_reg(lmul, avoid_v0=masked)
                vs2 = self.pick_reg(lmul + 1)
                if vd == vs2 or not (regs(vd, lmul) & regs(vs2, lmul + 1)):
                    break
            else:
                return
            operand = self.operand("v" + form[1], lmul, sew, name)
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}")
            self.observe(vd, lmul)
        elif choice < 0.80:
            name = self.rng.choice(EXTEND)
            factor = int(name[-1])
            src = lmul - factor.bit_length() + 1
            if sew // factor < 8 or src < -3:
                return
            for _ in range(50):
                vd = self.pick_reg(lmul, avoid_v0=masked)
                vs2 = self.pick_reg(src)
                if self.widen_ok(vd, lmul, vs2, src):
                    break
            else:
                return
            self.emit(f"{name} v{vd}, v{vs2}{suffix}")
            self.observe(vd, lmul)
        elif choice < 0.86:
            name = self.rng.choice(MASK_LOGIC)
            vd, vs2, vs1 = (self.rng.randrange(32) for _ in range(3))
            self.emit(f"{name}.mm v{vd}, v{vs2}, v{vs1}")
            self.observe(vd, 0)
        elif choice < 0.93:
            form = self.rng.choice(["vvm", "vxm", "vim", "v", "x", "i"])
            vd = self.pick_reg(lmul, avoid_v0=form.endswith("m"))
            vs2 = self.pick_reg(lmul)
            if form.endswith("m"):
                operand = f"v{self.pick_reg(lmul)}" if form == "vvm" else self.operand(form[:2], lmul, sew, "vmerge")
                self.emit(f"vmerge.{form} v{vd}, v{vs2}, {operand}, v0")
            else:
                operand = f"v{self.pick_reg(lmul)}" if form == "v" else self.operand("v" + form, lmul, sew, "vmv")
                self.emit(f"vmv.v.{form} v{vd}, {operand}")
            self.observe(vd, lmul)
        else:
            count = self.rng.choice([1, 2, 4, 8])
            vd = self.rng.randrange(0, 32, count)
            vs2 = self.rng.randrange(0, 32, count)
            self.emit(f"vmv{count}r.v v{vd}, v{vs2}")

    def permute_op(self, masked, suffix):
        lmul, sew = self.lmul, self.sew
        roll = self.rng.random()
        size = group(lmul)

        def disjoint(count, emuls, avoid_v0):
            for _ in range(50):
                picked = [self.pick_reg(e, avoid_v0=(i == 0 and avoid_v0)) for i, e in enumerate(emuls[:count])]
                sets = [regs(r, e) for r, e in zip(picked, emuls)]
                if not (sets[0] & set().union(*sets[1:])) and not (avoid_v0 and 0 in sets[0]):
                    return picked
            return None

        if roll < 0.15:
            form = self.rng.choice(["vv", "vx", "vi", "ei16"])
            if form == "ei16":
                index_emul = 4 - (sew.bit_length() - 1) + lmul
                if index_emul < -3 or index_emul > 3:
                    return
                picked = disjoint(3, [lmul, lmul, index_emul], masked)
                if picked:
                    self.emit(f"vrgatherei16.vv v{picked[0]}, v{picked[1]}, v{picked[2]}{suffix}")
            else:
                picked = disjoint(3 if form == "vv" else 2, [lmul, lmul, lmul], masked)
                if not picked:
                    return
                operand = f"v{picked[2]}" if form == "vv" else self.index_operand(form)
                self.emit(f"vrgather.{form} v{picked[0]}, v{picked[1]}, {operand}{suffix}")
            if picked:
                self.observe(picked[0], lmul)
        elif roll < 0.35:
            name = self.rng.choice(["vslideup", "vslidedown", "vslide1up", "vslide1down"])
            picked = disjoint(2, [lmul, lmul], masked) if "up" in name else \
                [self.pick_reg(lmul, avoid_v0=masked), self.pick_reg(lmul)]
            if not picked:
                return
            if name.startswith("vslide1"):
                operand, form = self.scalar(sew), "vx"
            else:
                form = self.rng.choice(["vx", "vi"])
                operand = self.index_operand(form)
            self.emit(f"{name}.{form} v{picked[0]}, v{picked[1]}, {operand}{suffix}")
            self.observe(picked[0], lmul)
        elif roll < 0.55:
            name = self.rng.choice(["vredsum", "vredand", "vredor", "vredxor", "vredminu", "vredmin",
                                    "vredmaxu", "vredmax", "vwredsumu", "vwredsum"])
            if name.startswith("vw") and (sew * 2 > self.elen):
                return
            vd = self.rng.randrange(32)
            if masked and vd == 0:
                return
            self.emit(f"{name}.vs v{vd}, v{self.pick_reg(lmul)}, v{self.rng.randrange(32)}{suffix}")
            self.observe(vd, 0)
        elif roll < 0.65:
            picked = disjoint(2, [lmul, lmul], False)
            mask = self.rng.randrange(32)
            if not picked or mask in regs(picked[0], lmul):
                return
            self.emit(f"vcompress.vm v{picked[0]}, v{picked[1]}, v{mask}")
            self.observe(picked[0], lmul)
        elif roll < 0.75:
            vd = self.pick_reg(lmul, avoid_v0=masked)
            src = self.rng.randrange(32)
            if src in regs(vd, lmul) or (masked and 0 in regs(vd, lmul)):
                return
            self.emit(f"viota.m v{vd}, v{src}{suffix}")
            self.observe(vd, lmul)
        elif roll < 0.85:
            name = self.rng.choice(["vmsbf", "vmsif", "vmsof"])
            vd, src = self.rng.randrange(32), self.rng.randrange(32)
            if vd == src or (masked and vd == 0):
                return
            self.emit(f"{name}.m v{vd}, v{src}{suffix}")
            self.observe(vd, 0)
        else:
            name = self.rng.choice(["vcpop.m", "vfirst.m", "vmv.x.s", "vmv.s.x", "vid.v"])
            if name == "vmv.s.x":
                self.emit(f"vmv.s.x v{self.rng.randrange(32)}, {self.scalar(sew)}")
            elif name == "vid.v":
                vd = self.pick_reg(lmul, avoid_v0=masked)
                self.emit(f"vid.v v{vd}{suffix}")
            else:
                operand = f"v{self.rng.randrange(32)}"
                tail = suffix if name != "vmv.x.s" else ""
                self.emit(f"{name} a6, {operand}{tail}")
                self.emit(f"li t2, {DATA_BASE + self.rng.randrange(0, DATA_BYTES, 8):#x}")
                self.emit("sd a6, 0(t2)")

    def float_scalar(self):
        width = self.sew
        if self.rng.random() < 0.5:
            value = self.rng.choice(FLOAT_SPECIAL[width])
        else:
            value = self.rng.getrandbits(width)
        self.emit(f"li t1, {value:#x}")
        self.emit(f"fmv.{'w' if width == 32 else 'd'}.x ft0, t1")
        return "ft0"

    def float_op(self, masked, suffix):
        lmul = self.lmul
        roll = self.rng.random()
        if roll < 0.05:
            self.emit(f"csrwi frm, {self.rng.randrange(4)}")
            return
        if roll < 0.07:
            self.emit("csrwi fflags, 0")
            return
        if roll < 0.40:
            name = self.rng.choice(sorted(FLOAT_BINARY))
            form = self.rng.choice(FLOAT_BINARY[name].split())
            vd = self.pick_reg(lmul, avoid_v0=masked)
            vs2 = self.pick_reg(lmul)
            operand = f"v{self.pick_reg(lmul)}" if form == "vv" else self.float_scalar()
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}")
            self.observe(vd, lmul)
        elif roll < 0.60:
            name = self.rng.choice(FLOAT_FMA)
            form = self.rng.choice(["vv", "vf"])
            vd = self.pick_reg(lmul, avoid_v0=masked)
            operand = f"v{self.pick_reg(lmul)}" if form == "vv" else self.float_scalar()
            self.emit(f"{name}.{form} v{vd}, {operand}, v{self.pick_reg(lmul)}{suffix}")
            self.observe(vd, lmul)
        elif roll < 0.72:
            name = self.rng.choice(sorted(FLOAT_COMPARE))
            form = self.rng.choice(FLOAT_COMPARE[name].split())
            for _ in range(50):
                vd = self.rng.randrange(32)
                vs2 = self.pick_reg(lmul)
                vs1 = self.pick_reg(lmul)
                if (vd == vs2 or vd not in regs(vs2, lmul)) and (form != "vv" or vd == vs1 or vd not in regs(vs1, lmul)):
                    break
            else:
                return
            operand = f"v{vs1}" if form == "vv" else self.float_scalar()
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}")
            self.observe(vd, 0)
        elif roll < 0.85:
            name = self.rng.choice(FLOAT_UNARY)
            vd = self.pick_reg(lmul, avoid_v0=masked)
            self.emit(f"{name} v{vd}, v{self.pick_reg(lmul)}{suffix}")
            self.observe(vd, lmul)
        elif roll < 0.92:
            vd = self.pick_reg(lmul, avoid_v0=True)
            if self.rng.random() < 0.5:
                self.emit(f"vfmerge.vfm v{vd}, v{self.pick_reg(lmul)}, {self.float_scalar()}, v0")
            else:
                self.emit(f"vfmv.v.f v{vd}, {self.float_scalar()}")
            self.observe(vd, lmul)
        elif roll < 0.93:
            name = self.rng.choice(["vfredosum", "vfredusum", "vfredmin", "vfredmax"])
            vd = self.rng.randrange(32)
            if masked and vd == 0:
                return
            self.emit(f"{name}.vs v{vd}, v{self.pick_reg(lmul)}, v{self.rng.randrange(32)}{suffix}")
            self.observe(vd, 0)
        elif roll < 0.95:
            name = self.rng.choice(["vfslide1up", "vfslide1down"])
            for _ in range(50):
                vd = self.pick_reg(lmul, avoid_v0=masked)
                vs2 = self.pick_reg(lmul)
                if name == "vfslide1down" or not (regs(vd, lmul) & regs(vs2, lmul)):
                    break
            else:
                return
            self.emit(f"{name}.vf v{vd}, v{vs2}, {self.float_scalar()}{suffix}")
            self.observe(vd, lmul)
        elif roll < 0.97:
            self.emit(f"vfmv.f.s ft1, v{self.rng.randrange(32)}")
            self.emit(f"li t2, {DATA_BASE + self.rng.randrange(0, DATA_BYTES, 8):#x}")
            self.emit("fsd ft1, 0(t2)")
        else:
            self.emit(f"vfmv.s.f v{self.rng.randrange(32)}, {self.float_scalar()}")

    def index_operand(self, form):
        if form == "vi":
            return str(self.rng.randrange(32))
        value = self.rng.choice([0, 1, self.rng.randrange(64), self.rng.randrange(1024), (1 << 64) - 1])
        self.emit(f"li t1, {value:#x}")
        return "t1"

    def multiply_op(self, wide_ok, masked, suffix):
        lmul, sew = self.lmul, self.sew
        roll = self.rng.random()
        if roll < 0.5 or not wide_ok:
            table = MULTIPLY if roll < 0.3 else MULTIPLY_ADD
            name = self.rng.choice(sorted(table))
            form = self.rng.choice(table[name].split())
            vd = self.pick_reg(lmul, avoid_v0=masked)
            vs2 = self.pick_reg(lmul)
            operand = self.operand(form, lmul, sew, name)
            if table is MULTIPLY:
                self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}")
            else:
                self.emit(f"{name}.{form} v{vd}, {operand}, v{vs2}{suffix}")
            self.observe(vd, lmul)
            return
        table = WIDEN_MULTIPLY if roll < 0.75 else WIDEN_MULTIPLY_ADD
        name = self.rng.choice(sorted(table))
        form = self.rng.choice(table[name].split())
        wide = lmul + 1
        for _ in range(50):
            vd = self.pick_reg(wide, avoid_v0=masked)
            vs2 = self.pick_reg(lmul)
            vs1 = self.pick_reg(lmul)
            if self.widen_ok(vd, wide, vs2, lmul) and (form != "vv" or self.widen_ok(vd, wide, vs1, lmul)):
                break
        else:
            return
        operand = f"v{vs1}" if form == "vv" else self.scalar(sew)
        if table is WIDEN_MULTIPLY:
            self.emit(f"{name}.{form} v{vd}, v{vs2}, {operand}{suffix}")
        else:
            self.emit(f"{name}.{form} v{vd}, {operand}, v{vs2}{suffix}")
        self.observe(vd, wide)

    def widen_ok(self, vd, vd_emul, src, src_emul):
        if not (regs(vd, vd_emul) & regs(src, src_emul)):
            return True
        if vd_emul == src_emul:
            return vd == src
        return src_emul >= 0 and src + group(src_emul) == vd + group(vd_emul)

    def operand(self, form, lmul, sew, name):
        if form in ("vv", "wv"):
            return f"v{self.pick_reg(lmul)}"
        if form in ("vx", "wx"):
            return self.scalar(sew)
        if name in UNSIGNED_IMM:
            return str(self.rng.randrange(32))
        return str(self.rng.randrange(-16, 16))

    # MEMORY
    def restart_point(self, vl):
        """Starts the next access at a nonzero vstart, as a restart would."""
        if self.corners and vl > 1 and self.side_rng.random() < 0.1:
            self.emit(f"csrwi vstart, {self.side_rng.randrange(1, min(vl, 32))}")

    def high_indices(self, base, offsets, eew):
        """Moves the base down and the indices up by the same amount, so that
        the indices have their top bit set (or wrap at EEW 64) and the
        addresses stay the same."""
        if eew == 64:
            shift = (1 << 64) - max(offsets) - self.side_rng.randrange(8, 1 << 20, 8)
        else:
            shift = 1 << (eew - 1)
            if max(offsets) >= shift:
                return base, offsets
        mask = (1 << 64) - 1
        return (base - shift) & mask, [(o + shift) & ((1 << eew) - 1) for o in offsets]

    def maybe_fault(self, addresses, store):
        """Unmaps the page of one element so that the access faults there."""
        if not addresses or self.rng.random() > self.fault_rate:
            return
        target = self.rng.choice(addresses)
        page = target & ~(PAGE - 1)
        if DATA_BASE <= page < DATA_BASE + DATA_BYTES:
            self.emit(f"PV_UNMAP {page:#x}")
            self.faults += 1

    def memory(self):
        # A campaign puts about half of its accesses in the form it checks
        focus = bool(self.campaign) and self.rng.random() < 0.5
        choice = self.rng.random()
        sew = self.sew
        store = self.rng.random() < 0.4
        masked = self.rng.random() < 0.3
        eew = self.rng.choice([w for w in SEWS if w <= self.elen])
        if focus:
            if self.campaign == "memmask":
                choice = 0.10 + 0.06 * choice
            elif choice < 0.16:
                choice += 0.16
            if self.campaign == "memfof":
                store = False
            if self.campaign == "memmasked":
                masked = True
                if self.rng.random() < 0.3:
                    self.emit(f"li t1, {self.rng.choice(SPARSE_MASKS):#x}")
                    self.emit("vmv.v.x v0, t1")
        if self.corners and masked and self.side_rng.random() < 0.3:
            self.emit(f"li t1, {self.side_rng.choice(SPARSE_MASKS):#x}")
            self.emit("vmv.v.x v0, t1")
        suffix = ", v0.t" if masked else ""
        eew_bytes = eew // 8
        emul = (eew.bit_length() - sew.bit_length()) + self.lmul
        kind = "l" if not store else "s"

        if choice < 0.10:
            count = self.rng.choice([1, 2, 4, 8])
            size = count * self.vlen // 8
            offset = self.rng.randrange(0, DATA_BYTES - size, eew_bytes)
            if self.campaign and self.fault_rate and self.rng.random() < 0.08:
                # Element r sits at the end of RAM and takes an access fault
                offset = DATA_BYTES - self.rng.randrange(size // eew_bytes) * eew_bytes
                self.faults += 1
            reg = self.rng.randrange(0, 32, count)
            self.emit(f"li a0, {DATA_BASE + offset:#x}")
            self.maybe_fault([DATA_BASE + offset + i for i in range(0, size, eew_bytes)], store)
            if store:
                self.emit(f"vs{count}r.v v{reg}, (a0)")
            else:
                self.emit(f"vl{count}re{eew}.v v{reg}, (a0)")
                self.observe(reg, count.bit_length() - 1)
            return
        if choice < 0.16:
            if not self.allows("mask"):
                return
            size = (self.vl + 7) // 8
            offset = self.rng.randrange(0, DATA_BYTES - size - 1)
            if self.campaign and self.fault_rate and size and self.rng.random() < 0.1:
                offset = DATA_BYTES - self.rng.randrange(size)
                self.faults += 1
            reg = self.rng.randrange(32)
            self.emit(f"li a0, {DATA_BASE + offset:#x}")
            self.maybe_fault([DATA_BASE + offset + i for i in range(size)], store)
            self.emit(f"v{kind}m.v v{reg}, (a0)")
            return

        if emul < -3 or emul > 3:
            return
        nf = 1
        segment_rate = 1.0 if focus and self.campaign == "memsegment" else self.segment_rate
        if self.rng.random() < segment_rate and self.allows("segment"):
            nf = self.rng.randint(2, 8)
            if nf * group(emul) > 8:
                nf = 1
        span = nf * group(emul)
        reg = self.rng.randrange(0, 33 - span, group(emul))
        if masked and reg == 0:
            reg = group(emul) if reg + group(emul) + span <= 32 else None
            if reg is None:
                return
        if reg + span > 32:
            return
        seg = f"seg{nf}" if nf > 1 else ""
        vl = self.vl
        mode = self.rng.random()
        if not self.allows("indexed"):
            mode *= 0.8
        if focus and self.campaign in ("memfof", "memmasked"):
            mode *= 0.45
        elif focus and self.campaign == "memindexed":
            mode = 0.8 + 0.2 * mode

        if mode < 0.45:
            extent = max(1, vl) * nf * eew_bytes
            offset = self.rng.randrange(0, DATA_BYTES - extent, eew_bytes)
            if self.fault_rate and vl and self.rng.random() < 0.08:
                # Runs off the end of RAM, so element k takes an access fault.
                offset = DATA_BYTES - self.rng.randrange(vl) * nf * eew_bytes
                if self.campaign:
                    offset -= self.rng.randrange(nf) * eew_bytes
                    self.faults += 1
            base = DATA_BASE + offset
            self.emit(f"li a0, {base:#x}")
            addresses = [base + i * nf * eew_bytes for i in range(vl)]
            if self.campaign:
                addresses = [base + (i * nf + f) * eew_bytes for i in range(vl) for f in range(nf)]
            self.maybe_fault(addresses, store)
            first_only_rate = 1.0 if focus and self.campaign == "memfof" else self.first_only_rate
            first = "ff" if not store and (nf == 1 or self.segment_first_only) and \
                self.rng.random() < first_only_rate and self.allows("fof") else ""
            if nf > 1:
                self.restart_point(vl)
            self.emit(f"v{kind}{seg}e{eew}{first}.v v{reg}, (a0){suffix}")
            if first:
                self.emit("csrr a4, vl")
                if self.record_vl:
                    self.emit(f"li t2, {DATA_BASE + self.rng.randrange(0, DATA_BYTES, 8):#x}")
                    self.emit("sd a4, 0(t2)")
        elif mode < 0.80:
            stride = self.rng.choice([0, eew_bytes * nf, -eew_bytes * nf,
                                      eew_bytes * self.rng.randint(-40, 40), eew_bytes * self.rng.randint(-400, 400)])
            reach = abs(stride) * max(0, vl - 1) + nf * eew_bytes
            if reach >= DATA_BYTES:
                stride = eew_bytes * nf
                reach = stride * max(0, vl - 1) + nf * eew_bytes
            low = -stride * (vl - 1) if stride < 0 and vl else 0
            offset = self.rng.randrange(low, low + DATA_BYTES - reach + 1, eew_bytes) if reach < DATA_BYTES else 0
            offset -= offset % eew_bytes
            base = DATA_BASE + offset
            if self.campaign and self.fault_rate and vl and self.rng.random() < 0.1:
                # Field f of element k lands on the end of RAM
                stride = abs(stride) or eew_bytes * nf
                k = self.rng.randrange(min(vl, DATA_BYTES // stride))
                f = self.rng.randrange(nf)
                base = max(DATA_BASE, DATA_BASE + DATA_BYTES - k * stride - f * eew_bytes)
                self.faults += 1
            self.emit(f"li a0, {base:#x}")
            self.emit(f"li a3, {stride}")
            addresses = [base + i * stride for i in range(vl)]
            if self.campaign:
                addresses = [base + i * stride + f * eew_bytes for i in range(vl) for f in range(nf)]
            self.maybe_fault(addresses, store)
            if nf > 1:
                self.restart_point(vl)
            self.emit(f"v{kind}s{seg}e{eew}.v v{reg}, (a0), a3{suffix}")
        else:
            # Indexed access: index register loaded from a table of offsets
            data_emul = self.lmul
            data_bytes = sew // 8
            index_emul = emul
            if nf * group(data_emul) > 8:
                return
            reg = self.rng.randrange(0, 33 - nf * group(data_emul), group(data_emul))
            if masked and reg == 0:
                return
            base = DATA_BASE
            if self.campaign:
                # The offsets reach the end of RAM from a base below it, so
                # that an element of any index width can take an access fault.
                reach = min(1 << eew, DATA_BYTES)
                base = DATA_BASE + DATA_BYTES - reach + data_bytes
                top = reach - (nf + 1) * data_bytes
                offsets = [self.rng.randrange(0, top + 1, data_bytes) for _ in range(max(1, vl))]
                if self.rng.random() < 0.3:
                    # Repeated indices on both sides of a page boundary
                    middle = reach // 2 - (reach // 2) % data_bytes
                    pool = [middle + j * data_bytes for j in range(-2, 2)]
                    offsets = [self.rng.choice(pool) for _ in range(max(1, vl))]
                if self.fault_rate and vl and self.rng.random() < 0.1:
                    offsets[self.rng.randrange(vl)] = reach - (self.rng.randrange(nf) + 1) * data_bytes
                    self.faults += 1
            else:
                limit = min(1 << eew, DATA_BYTES - nf * data_bytes)
                offsets = [self.rng.randrange(0, limit, data_bytes) for _ in range(max(1, vl))]
            addresses = [base + o for o in offsets[:vl]]
            if self.campaign:
                addresses = [base + o + f * data_bytes for o in offsets[:vl] for f in range(nf)]
            indices = offsets
            if self.corners and self.campaign == "memindexed" and self.side_rng.random() < 0.25:
                base, indices = self.high_indices(base, offsets, eew)
            label = f"index_table_{len(self.tables)}"
            self.tables.append((label, eew, indices))
            index = self.pick_reg(index_emul)
            data_regs = set(range(reg, reg + nf * group(data_emul)))
            if index in data_regs or (regs(index, index_emul) & data_regs) or (masked and index == 0):
                return
            self.emit(f"la a5, {label}")
            self.emit(f"vle{eew}.v v{index}, (a5)")
            self.emit(f"li a0, {base:#x}")
            self.maybe_fault(addresses, store)
            order = self.rng.choice(["u", "o"])
            self.restart_point(vl)
            self.emit(f"v{kind}{order}x{seg}ei{eew}.v v{reg}, (a0), v{index}{suffix}")
        if not store:
            self.observe(reg, max(emul, 0))

    # EXTENDED KINDS
    def load_table(self, values, eew=None):
        eew = eew or self.sew
        label = f"value_table_{len(self.tables)}"
        self.tables.append((label, eew, values))
        emul = self.lmul + eew.bit_length() - self.sew.bit_length()
        if emul < -3 or emul > 3:
            return None
        reg = self.pick_reg(emul)
        self.emit(f"la a5, {label}")
        self.emit(f"vle{eew}.v v{reg}, (a5)")
        self.observe(reg, max(emul, 0))
        return reg

    def integer_corners(self, width):
        top = (1 << width) - 1
        choices = [0, 1, top, 1 << (width - 1), (1 << (width - 1)) - 1, 2, top - 1]
        return [self.rng.choice(choices) if self.rng.random() < 0.6 else self.rng.getrandbits(width)
                for _ in range(max(1, self.vlmax()))]

    def float_value(self, width):
        roll = self.rng.random()
        if roll < 0.35:
            return self.rng.choice(FLOAT_SPECIAL[width] + FLOAT_EXTRA[width])
        if roll < 0.80:
            # Few significant bits and nearby exponents, so sums and products
            # land on exact ties and exercise every rounding mode
            mantissa = 23 if width == 32 else 52
            bias = 127 if width == 32 else 1023
            exponent = self.rng.choice([bias + self.rng.randint(-6, 6), self.rng.choice([0, 1, 2]),
                                        2 * bias - self.rng.randint(0, 2)])
            fraction = self.rng.getrandbits(6) << (mantissa - 6)
            fraction |= self.rng.choice([0, 1, 3, (1 << mantissa) - 1 - fraction])
            fraction &= (1 << mantissa) - 1
            return (self.rng.getrandbits(1) << (width - 1)) | (exponent << mantissa) | fraction
        return self.rng.getrandbits(width)

    def float_width_ok(self, width):
        return width == 32 or (width == 64 and self.elen == 64)

    def float_vset(self):
        widths = [w for w in (32, 64) if self.float_width_ok(w)]
        sew = 16 if self.rng.random() < 0.12 else self.rng.choice(widths)
        self.vset(sew=sew)

    def widening_pick(self, narrow_sources, wide_source, masked):
        lmul = self.lmul
        wide = lmul + 1
        for _ in range(50):
            vd = self.pick_reg(wide, avoid_v0=masked)
            sources = [self.pick_reg(lmul) for _ in range(narrow_sources)]
            wide_reg = self.pick_reg(wide) if wide_source else None
            if all(self.widen_ok(vd, wide, src, lmul) for src in sources):
                return vd, sources, wide_reg
        return None

    def narrowing_pick(self, masked):
        for _ in range(50):
            vd = self.pick_reg(self.lmul, avoid_v0=masked)
            vs2 = self.pick_reg(self.lmul + 1)
            if vd == vs2 or not (regs(vd, self.lmul) & regs(vs2, self.lmul + 1)):
                return vd, vs2
        return None

    def float_full(self):
        sew, lmul = self.sew, self.lmul
        masked = self.rng.random() < 0.3
        suffix = ", v0.t" if masked else ""
        roll = self.rng.random()
        wide_ok = sew == 32 and self.elen == 64 and lmul < 3

        if roll < 0.10:
            if sew >= 32:
                self.load_table([self.float_value(sew) for _ in range(max(1, self.vlmax()))])
            else:
                self.load_table(self.integer_corners(sew))
        elif roll < 0.14:
            self.emit(f"csrwi frm, {self.rng.randrange(5)}")
        elif roll < 0.17:
            self.emit("csrr a6, fflags")
            self.emit(f"li t2, {DATA_BASE + self.rng.randrange(0, DATA_BYTES, 8):#x}")
            self.emit("sd a6, 0(t2)")
            self.emit("csrwi fflags, 0")
        elif sew == 16:
            # Only the conversions between 16-bit integers and FP32 exist at SEW 16
            if lmul >= 3 or self.rng.random() < 0.3:
                self.arith(simple_only=True)
                return
            if self.rng.random() < 0.5:
                picked = self.widening_pick(1, False, masked)
                if picked:
                    name = self.rng.choice(["vfwcvt.f.xu.v", "vfwcvt.f.x.v"])
                    self.emit(f"{name} v{picked[0]}, v{picked[1][0]}{suffix}")
                    self.observe(picked[0], lmul + 1)
            else:
                picked = self.narrowing_pick(masked)
                if picked:
                    name = self.rng.choice(["vfncvt.xu.f.w", "vfncvt.x.f.w", "vfncvt.rtz.xu.f.w", "vfncvt.rtz.x.f.w"])
                    self.emit(f"{name} v{picked[0]}, v{picked[1]}{suffix}")
                    self.observe(picked[0], lmul)
        elif roll < 0.50:
            self.float_op(masked, suffix)
        elif roll < 0.57:
            name = self.rng.choice(["vfrec7.v", "vfrsqrt7.v", "vfsqrt.v"])
            vd = self.pick_reg(lmul, avoid_v0=masked)
            self.emit(f"{name} v{vd}, v{self.pick_reg(lmul)}{suffix}")
            self.observe(vd, lmul)
        elif roll < 0.60 and sew == 32:
            # An FP32 scalar that is not NaN-boxed reads as the canonical NaN
            self.emit(f"li t1, {self.rng.getrandbits(64) & ~(0xffffffff << 32) | (self.rng.getrandbits(31) << 32):#x}")
            self.emit("fmv.d.x ft0, t1")
            name = self.rng.choice(["vfadd.vf", "vfmul.vf", "vfmin.vf", "vfsgnj.vf", "vfmacc.vf", "vmfeq.vf"])
            if name.startswith("vm"):
                vd = self.rng.randrange(32)
                vs2 = self.pick_reg(lmul)
                if vd != vs2 and vd in regs(vs2, lmul):
                    return
                self.emit(f"{name} v{vd}, v{vs2}, ft0{suffix}")
                self.observe(vd, 0)
            else:
                vd = self.pick_reg(lmul, avoid_v0=masked)
                if name == "vfmacc.vf":
                    self.emit(f"{name} v{vd}, ft0, v{self.pick_reg(lmul)}{suffix}")
                else:
                    self.emit(f"{name} v{vd}, v{self.pick_reg(lmul)}, ft0{suffix}")
                self.observe(vd, lmul)
        elif roll < 0.75 and wide_ok:
            name = self.rng.choice(["vfwadd", "vfwsub", "vfwadd.w", "vfwsub.w", "vfwmul",
                                    "vfwmacc", "vfwnmacc", "vfwmsac", "vfwnmsac"])
            form = self.rng.choice(["vv", "vf"])
            wide_source = name.endswith(".w")
            picked = self.widening_pick(2 if form == "vv" else 1, wide_source, masked)
            if not picked:
                return
            vd, sources, wide_reg = picked
            operand = f"v{sources[-1]}" if form == "vv" else self.float_scalar()
            if wide_source:
                self.emit(f"{name[:-2]}.w{form[1]} v{vd}, v{wide_reg}, {operand}{suffix}")
            elif name in ("vfwadd", "vfwsub", "vfwmul"):
                self.emit(f"{name}.{form} v{vd}, v{sources[0]}, {operand}{suffix}")
            else:
                self.emit(f"{name}.{form} v{vd}, {operand}, v{sources[0]}{suffix}")
            self.observe(vd, lmul + 1)
        elif roll < 0.84 and wide_ok:
            name = self.rng.choice(["vfwcvt.xu.f.v", "vfwcvt.x.f.v", "vfwcvt.f.xu.v", "vfwcvt.f.x.v",
                                    "vfwcvt.f.f.v", "vfwcvt.rtz.xu.f.v", "vfwcvt.rtz.x.f.v"])
            picked = self.widening_pick(1, False, masked)
            if picked:
                self.emit(f"{name} v{picked[0]}, v{picked[1][0]}{suffix}")
                self.observe(picked[0], lmul + 1)
        elif roll < 0.93 and wide_ok:
            name = self.rng.choice(["vfncvt.xu.f.w", "vfncvt.x.f.w", "vfncvt.f.xu.w", "vfncvt.f.x.w",
                                    "vfncvt.f.f.w", "vfncvt.rod.f.f.w", "vfncvt.rtz.xu.f.w", "vfncvt.rtz.x.f.w"])
            picked = self.narrowing_pick(masked)
            if picked:
                self.emit(f"{name} v{picked[0]}, v{picked[1]}{suffix}")
                self.observe(picked[0], lmul)
        elif roll < 0.97 and sew == 32 and self.elen == 64:
            name = self.rng.choice(["vfwredusum", "vfwredosum"])
            vd = self.rng.randrange(32)
            self.emit(f"{name}.vs v{vd}, v{self.pick_reg(lmul)}, v{self.rng.randrange(32)}{suffix}")
            self.observe(vd, 0)
        else:
            self.float_op(masked, suffix)

    def gather_table(self):
        sew, lmul = self.sew, self.lmul
        masked = self.rng.random() < 0.3
        suffix = ", v0.t" if masked else ""
        ei16 = self.rng.random() < 0.4
        index_width = 16 if ei16 else sew
        index_emul = lmul + index_width.bit_length() - sew.bit_length()
        if index_emul < -3 or index_emul > 3:
            return
        vlmax = self.vlmax()
        limit = (1 << index_width) - 1
        values = [min(limit, self.rng.choice([self.rng.randrange(vlmax), self.rng.randrange(vlmax),
                                               vlmax - 1, vlmax, self.rng.randrange(2 * vlmax + 1), limit]))
                  for _ in range(max(1, vlmax))]
        index = self.load_table(values, index_width)
        if index is None:
            return
        for _ in range(50):
            vd = self.pick_reg(lmul, avoid_v0=masked)
            vs2 = self.pick_reg(lmul)
            if not (regs(vd, lmul) & (regs(vs2, lmul) | regs(index, index_emul))):
                break
        else:
            return
        name = "vrgatherei16.vv" if ei16 else "vrgather.vv"
        self.emit(f"{name} v{vd}, v{vs2}, v{index}{suffix}")
        self.observe(vd, lmul)

    def permute_full(self):
        sew, lmul = self.sew, self.lmul
        roll = self.rng.random()
        masked = self.rng.random() < 0.3
        suffix = ", v0.t" if masked else ""
        if roll < 0.08:
            self.load_table(self.integer_corners(sew))
        elif roll < 0.20:
            self.gather_table()
        elif roll < 0.30 and self.float_width_ok(sew):
            name = self.rng.choice(["vfredusum", "vfredosum", "vfredmin", "vfredmax", "vfslide1up", "vfslide1down",
                                    "vfmv.f.s", "vfmv.s.f"] + (["vfwredusum", "vfwredosum"] if sew == 32 and self.elen == 64 else []))
            if name == "vfmv.f.s":
                self.emit(f"vfmv.f.s ft1, v{self.rng.randrange(32)}")
                self.emit(f"li t2, {DATA_BASE + self.rng.randrange(0, DATA_BYTES, 8):#x}")
                self.emit("fsd ft1, 0(t2)")
            elif name == "vfmv.s.f":
                self.emit(f"vfmv.s.f v{self.rng.randrange(32)}, {self.float_scalar()}")
            elif name.startswith("vfslide1"):
                picked = None
                for _ in range(50):
                    vd = self.pick_reg(lmul, avoid_v0=masked)
                    vs2 = self.pick_reg(lmul)
                    if name == "vfslide1down" or not (regs(vd, lmul) & regs(vs2, lmul)):
                        picked = (vd, vs2)
                        break
                if picked:
                    self.emit(f"{name}.vf v{picked[0]}, v{picked[1]}, {self.float_scalar()}{suffix}")
                    self.observe(picked[0], lmul)
            else:
                # A reduction may write v0 under its own mask
                vd = self.rng.randrange(32)
                self.emit(f"{name}.vs v{vd}, v{self.pick_reg(lmul)}, v{self.rng.randrange(32)}{suffix}")
                self.observe(vd, 0)
        elif roll < 0.34:
            name = self.rng.choice(["vredsum", "vredmaxu", "vredmin", "vredxor"])
            self.emit(f"{name}.vs v0, v{self.pick_reg(lmul)}, v{self.rng.randrange(32)}, v0.t")
            self.observe(0, 0)
        elif roll < 0.80:
            self.permute_op(masked, suffix)
        elif roll < 0.92:
            self.memory()
        else:
            self.arith(simple_only=True)

    # FP REDUCTIONS
    def reduction_values(self, width, count):
        """Operands near one scale, so that sums round and cancel, with specials among them."""
        mantissa = 23 if width == 32 else 52
        top = (1 << (11 if width == 64 else 8)) - 1
        scale = self.rng.choice([1, 2, top // 2 + self.rng.randint(-8, 8), top - 2 - self.rng.randint(0, 2)])
        special_rate = self.rng.choice([0.0, 0.05, 0.3])
        values = []
        for _ in range(count):
            if self.rng.random() < special_rate:
                values.append(self.rng.choice(FLOAT_SPECIAL[width] + FLOAT_EXTRA[width]))
            elif self.rng.random() < 0.1:
                # subnormal
                values.append((self.rng.getrandbits(1) << (width - 1)) | self.rng.getrandbits(mantissa))
            else:
                exponent = max(1, min(top - 1, scale + self.rng.randint(-2, 2)))
                fraction = self.rng.choice([self.rng.getrandbits(mantissa), self.rng.getrandbits(3) << (mantissa - 3),
                                            (1 << mantissa) - 1])
                values.append((self.rng.getrandbits(1) << (width - 1)) | (exponent << mantissa) | fraction)
        return values

    def reduction_mask(self):
        roll = self.rng.random()
        if roll < 0.5:
            eew = self.elen
            values = [self.rng.choice(SPARSE_MASKS + [self.rng.getrandbits(64)] * 4) & ((1 << eew) - 1)
                      for _ in range(self.vlen // eew)]
            label = f"value_table_{len(self.tables)}"
            self.tables.append((label, eew, values))
            self.emit(f"la a5, {label}")
            self.emit(f"vsetvli a2, zero, e{eew}, m1, ta, ma")
            self.emit(f"vle{eew}.v v0, (a5)")
            self.restore_vtype()
        else:
            # A compare producer that the reduction chains on
            source = self.pick_reg(self.lmul)
            self.emit(f"{self.rng.choice(['vmflt.vf', 'vmfge.vf', 'vmfeq.vf', 'vmfne.vf'])} v0, v{source}, "
                      f"{self.float_scalar()}")

    def restore_vtype(self):
        self.emit(f"li a1, {self.vl}")
        self.emit(f"vsetvli a2, a1, e{self.sew}, {LMUL_NAME[self.lmul]}, tu, mu")

    def reduction_step(self):
        sew, lmul = self.sew, self.lmul
        widening = sew == 32 and self.elen == 64 and self.rng.random() < 0.3
        name = self.rng.choice(WIDENING_REDUCTIONS if widening else FLOAT_REDUCTIONS)
        masked = self.rng.random() < 0.4
        suffix = ", v0.t" if masked else ""
        if self.rng.random() < 0.3:
            self.emit(f"csrwi frm, {self.rng.randrange(5)}")
        if masked:
            self.reduction_mask()

        # Source group, written by a load or by an FP producer just before
        roll = self.rng.random()
        values = self.reduction_values(sew, max(1, self.vlmax()))
        if roll < 0.5:
            vs2 = self.load_table(values)
        else:
            vs2 = self.pick_reg(lmul, avoid_v0=masked)
            other = self.load_table(values)
            producer = self.rng.choice(["vfadd.vv", "vfmul.vv", "vfsub.vv", "vfmacc.vv", "vfsgnjn.vv"])
            self.emit(f"{producer} v{vs2}, v{other}, v{self.pick_reg(lmul)}")
        if vs2 is None:
            return

        # Start value, often the result of the previous reduction
        start_width = 2 * sew if widening else sew
        vs1 = self.rng.randrange(32)
        if self.last_written is not None and self.rng.random() < 0.4:
            vs1 = self.last_written
        elif self.rng.random() < 0.5 and start_width == sew:
            self.emit(f"vfmv.s.f v{vs1}, {self.float_scalar()}")
        vd = self.rng.randrange(1 if masked else 0, 32)
        self.emit(f"{name}.vs v{vd}, v{vs2}, v{vs1}{suffix}")
        self.last_written = vd

        # Consumers
        roll = self.rng.random()
        if roll < 0.3:
            self.emit(f"vfmv.f.s ft1, v{vd}")
            self.emit(f"li t2, {DATA_BASE + self.rng.randrange(0, DATA_BYTES, 8):#x}")
            self.emit(f"fs{'d' if start_width == 64 else 'w'} ft1, 0(t2)")
        elif roll < 0.5:
            self.emit("csrr a6, fflags")
            self.emit(f"li t2, {DATA_BASE + self.rng.randrange(0, DATA_BYTES, 8):#x}")
            self.emit("sd a6, 0(t2)")
            self.emit("csrwi fflags, 0")
        self.observe(vd, 0)

    def extended_step(self, kind):
        if self.arith_restart and self.vl > 1 and self.rng.random() < 0.03:
            # Whatever vector instruction comes next starts at this vstart
            self.emit(f"csrwi vstart, {self.rng.randrange(min(self.vl, 32))}")
        roll = self.rng.random()
        if roll < 0.08:
            if kind == "fpall":
                self.float_vset()
            elif kind == "fred":
                self.vset(sew=self.rng.choice([w for w in (32, 64) if self.float_width_ok(w)]))
            else:
                self.vset()
        elif roll < 0.10:
            self.emit(f"csrwi vxrm, {self.rng.randrange(4)}")
        elif roll < 0.11:
            self.emit("csrwi vxsat, 0")
        elif kind == "fpall":
            if roll < 0.30:
                self.memory()
            else:
                self.float_full()
        elif kind == "mulall":
            if roll < 0.20:
                self.load_table(self.integer_corners(self.sew))
            elif roll < 0.40:
                self.memory()
            elif roll < 0.50:
                self.arith(simple_only=True)
            else:
                lmul, sew = self.lmul, self.sew
                masked = self.rng.random() < 0.3
                self.multiply_op(sew * 2 <= self.elen and lmul < 3, masked, ", v0.t" if masked else "")
        elif kind == "permall":
            self.permute_full()
        elif kind == "fred":
            if roll < 0.15:
                self.float_full()
            else:
                self.reduction_step()
        else:
            if roll < 0.75:
                self.memory()
            elif roll < 0.85:
                self.load_table(self.integer_corners(self.sew))
            else:
                self.arith(simple_only=True)

    # LONG COMMITTED WORK
    # An LMUL 8 divide, square root or ordered sum commits at once and runs
    # for hundreds of cycles, and a few short instructions behind it fill the
    # window, so the memory instructions that follow wait in the dispatch
    # queue with their faults, bus errors and interrupts.
    def long_work(self):
        sew, lmul = self.sew, self.lmul
        dest, first, second = self.rng.sample([8, 16, 24], 3)
        self.emit("li a1, 4096")
        self.emit("vsetvli a2, a1, e32, m8, ta, ma")
        op = self.rng.choice(["vfdiv", "vfsqrt", "vdivu", "vfredosum"])
        if op == "vfsqrt":
            self.emit(f"vfsqrt.v v{dest}, v{first}")
        elif op == "vfredosum":
            self.emit(f"vfredosum.vs v{dest}, v{first}, v{second}")
        else:
            self.emit(f"{op}.vv v{dest}, v{first}, v{second}")
        self.emit("vsetvli a2, a1, e32, m1, ta, ma")
        for _ in range(self.rng.randrange(8)):
            self.emit(f"vadd.vv v{self.rng.randrange(1, 8)}, v{self.rng.randrange(32)}, v{self.rng.randrange(32)}")
        self.vset(sew, lmul)

    # PROGRAM
    def program(self, kind, count):
        self.fault_rate = 0.25 if kind in ("mem", "mix", "memqueue") or kind in EXTENDED_KINDS else 0.0
        out = [".include \"pv_env.inc\"", f"PV_PROLOGUE {self.rng.getrandbits(63) | 1:#x}", ""]
        self.emit("li a0, DATA_BASE")
        self.emit("csrr a1, vlenb")
        self.emit("slli a1, a1, 3")
        for reg in (0, 8, 16, 24):
            self.emit(f"vl8re8.v v{reg}, (a0)")
            self.emit("add a0, a0, a1")
        self.emit(f"csrwi vxrm, {self.rng.randrange(4)}")
        self.vset()

        for step in range(count):
            if kind in EXTENDED_KINDS:
                self.extended_step(kind)
                if self.faults >= 40:
                    self.fault_rate = 0.0
                continue
            if kind == "memqueue" and self.rng.random() < 0.08:
                self.long_work()
                continue
            roll = self.rng.random()
            if roll < 0.10:
                self.vset()
            elif roll < 0.12:
                self.emit(f"csrwi vxrm, {self.rng.randrange(4)}")
            elif roll < 0.13:
                self.emit("csrwi vxsat, 0")
            elif roll < 0.15 and self.vl > 1 and self.arith_restart:
                # Spike raises illegal instruction for arithmetic with a nonzero
                # vstart, which the specification permits, so only harness
                # programs set it.
                self.emit(f"csrwi vstart, {self.rng.randrange(min(self.vl, 32))}")
                self.arith(simple_only=True)
            elif kind in ("int", "mul", "perm", "fp") or (kind == "mix" and roll < 0.6):
                self.arith()
            else:
                self.memory()
            if self.faults >= 40:
                self.fault_rate = 0.0

        self.emit("PV_PASS")
        out += self.lines
        out += ["", "PV_EPILOGUE", "", "  .data", "  .align 6"]
        for label, eew, offsets in self.tables:
            directive = {8: ".byte", 16: ".half", 32: ".word", 64: ".dword"}[eew]
            out.append(f"{label}:")
            for start in range(0, len(offsets), 8):
                out.append(f"  {directive} " + ", ".join(str(o) for o in offsets[start:start + 8]))
            out.append("  .align 6")
        return "\n".join(out) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--kind", choices=["int", "mem", "mix", "mul", "perm", "fp", "memqueue"] + sorted(EXTENDED_KINDS),
                        required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--vlen", type=int, default=512)
    parser.add_argument("--elen", type=int, default=None)
    parser.add_argument("--arith-restart", action="store_true",
                        help="write vstart before arithmetic (harness only)")
    parser.add_argument("--built-forms", action="store_true",
                        help="no indexed, segment, fault-only-first or mask accesses (harness only); the "
                        "fault campaign kinds fix their own forms")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()
    elen = args.elen or (64 if args.vlen >= 512 else 32)
    codes = {"int": 1, "mem": 2, "mix": 3, "mul": 4, "perm": 5, "fp": 6, "memqueue": 19}
    codes.update(EXTENDED_KINDS)
    generator = Generator(args.seed * 1000003 + codes[args.kind], args.vlen, elen)
    generator.arith_restart = args.arith_restart
    generator.built_forms_only = args.built_forms
    generator.multiply = args.kind in ("mul", "mulall")
    generator.permute = args.kind in ("perm", "permall")
    generator.float = args.kind in ("fp", "fpall", "fred")
    if args.kind in EXTENDED_KINDS:
        generator.chain = True
    if args.kind == "memforms":
        generator.segment_rate = 0.5
        generator.first_only_rate = 0.5
        generator.segment_first_only = True
        generator.record_vl = True
    campaign = CORNER_CAMPAIGNS.get(args.kind, args.kind)
    if campaign in CAMPAIGN_FORMS:
        generator.campaign = campaign
        generator.forms = CAMPAIGN_FORMS[campaign]
        generator.record_vl = True
        generator.corners = args.kind in CORNER_CAMPAIGNS
    text = generator.program(args.kind, args.count)
    with open(args.output, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
