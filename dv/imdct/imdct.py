#!/usr/bin/env python3
"""36-point IMDCT of the MP3 hybrid filter bank: float64 model, vector test
programs and the accuracy measure.

The transform, windows and overlap-add follow "Evaluation of Precision
Necessary for MP3 Decoder IMDCT Processing", sections 4.1 to 4.3
(equations 2 to 9). The accuracy measure is the RMS error of its section 3
(equation 1), with amplitudes in -1 to +1, and the limit is the "Fully
Compliant" figure of its Table 1.
"""

import argparse
import math
import struct
import sys

import numpy as np

RMS_LIMIT = 8.810e-06

SUBBANDS = 32
LINES = 18
GRANULES = 4
CHUNK = 16  # subbands per vector register at SEW 32, VLEN 512
CHUNKS = SUBBANDS // CHUNK
HEADROOM = 4  # Q31 guard bits taken by vssra on every input

NORMAL, START, SHORT, STOP = 0, 1, 2, 3

# Signature layout of the test environment: data region at +0x2000
SIG_DATA = 0x2000
GRANULE_BYTES = SUBBANDS * LINES * 4


# FLOAT64 MODEL

def long_cos(i, k):
    return math.cos(math.pi / 72.0 * (2 * i + 1 + 18) * (2 * k + 1))


def short_cos(i, k):
    return math.cos(math.pi / 24.0 * (2 * i + 1 + 6) * (2 * k + 1))


def sin36(i):
    return math.sin(math.pi / 36.0 * (i + 0.5))


def sin12(i):
    return math.sin(math.pi / 12.0 * (i + 0.5))


def window(block, i):
    """Long-block window of equations 4 to 6."""
    if block == NORMAL:
        return sin36(i)
    if block == START:
        if i < 18:
            return sin36(i)
        if i < 24:
            return 1.0
        if i < 30:
            return sin12(i - 18)
        return 0.0
    if block == STOP:
        if i < 6:
            return 0.0
        if i < 12:
            return sin12(i - 6)
        if i < 18:
            return 1.0
        return sin36(i)
    raise ValueError(block)


def subband_z(spectrum, block):
    """Windowed 36 outputs of one subband (equations 2 to 8)."""
    z = np.zeros(36)
    if block != SHORT:
        for i in range(36):
            x = sum(spectrum[k] * long_cos(i, k) for k in range(18))
            z[i] = x * window(block, i)
        return z
    y = np.zeros((3, 12))
    for j in range(3):
        for i in range(12):
            x = sum(spectrum[3 * k + j] * short_cos(i, k) for k in range(6))
            y[j, i] = x * sin12(i)
    for i in range(36):
        if 6 <= i < 12:
            z[i] = y[0, i - 6]
        elif 12 <= i < 18:
            z[i] = y[0, i - 6] + y[1, i - 12]
        elif 18 <= i < 24:
            z[i] = y[2, i - 18] + y[1, i - 12]
        elif 24 <= i < 30:
            z[i] = y[2, i - 18]
    return z


def model(spectra, blocks):
    """Output of every granule after overlap-add and the sign inversion of equation 9."""
    granules = spectra.shape[0]
    out = np.zeros((granules, SUBBANDS, LINES))
    previous = np.zeros((SUBBANDS, 36))
    for g in range(granules):
        for sb in range(SUBBANDS):
            z = subband_z(spectra[g, sb], blocks[g, sb])
            result = previous[sb, 18:] + z[:18]
            for i in range(LINES):
                if i % 2 == 1 and sb % 2 == 1:
                    result[i] = -result[i]
            out[g, sb] = result
            previous[sb] = z
    return out


def rms_error(reference, decoded):
    reference = np.asarray(reference, dtype=np.float64).ravel()
    decoded = np.asarray(decoded, dtype=np.float64).ravel()
    return float(np.sqrt(np.mean((reference - decoded) ** 2)))


# TEST INPUT

def make_input(seed):
    """Spectra and block types, scaled so that the largest output is 0.95."""
    rng = np.random.default_rng(seed)
    spectra = rng.uniform(-1.0, 1.0, size=(GRANULES, SUBBANDS, LINES))
    blocks = rng.integers(0, 4, size=(GRANULES, SUBBANDS))
    # Every block type in every granule and in each half of the subbands
    for g in range(GRANULES):
        for chunk in range(CHUNKS):
            for block in range(4):
                blocks[g, chunk * CHUNK + (g + block * 3) % CHUNK] = block
    # The transform is linear, so one scale factor sets the output range
    spectra *= 0.95 / np.max(np.abs(model(spectra, blocks)))
    return spectra, blocks


# SYMMETRIES USED BY THE PROGRAM
# Long: MID[i] = -MID[17-i] and MID[18+i] = MID[35-i], so rows 9 to 26 suffice.
# Short: x[i] = -x[5-i] and x[6+i] = x[11-i], so rows 3 to 8 suffice.

def long_source(i):
    """(sign, row) with MID[i] = sign * MID[row] and row in 9..26."""
    if i < 9:
        return -1.0, 17 - i
    if i < 27:
        return 1.0, i
    return 1.0, 53 - i


def short_source(i):
    """(sign, row) with x[i] = sign * x[row] and row in 3..8."""
    if i < 3:
        return -1.0, 5 - i
    if i < 9:
        return 1.0, i
    return 1.0, 17 - i


def check_symmetries():
    for k in range(18):
        for i in range(36):
            sign, row = long_source(i)
            assert abs(long_cos(i, k) - sign * long_cos(row, k)) < 1e-12, (i, k)
    for k in range(6):
        for i in range(12):
            sign, row = short_source(i)
            assert abs(short_cos(i, k) - sign * short_cos(row, k)) < 1e-12, (i, k)


# PROGRAM

class Program:
    """Emits the vector program for one number format (fp32 or q31)."""

    def __init__(self, fmt, spectra, blocks):
        self.fmt = fmt
        self.q31 = fmt == "q31"
        self.spectra = spectra
        self.blocks = blocks
        self.lines = []

    def emit(self, text=""):
        self.lines.append(("  " + text) if text and not text.endswith(":") and not text.startswith("#") else text)

    # scalar coefficient load into ft0 or t3, and the matching multiply-add
    def coefficient(self, base, offset):
        if self.q31:
            self.emit(f"lw t3, {offset}({base})")
            return "t3"
        self.emit(f"flw ft0, {offset}({base})")
        return "ft0"

    def macc(self, acc, scalar, source, masked=False):
        mask = ", v0.t" if masked else ""
        if self.q31:
            self.emit(f"vsmul.vx v1, {source}, {scalar}{mask}")
            self.emit(f"vsadd.vv {acc}, {acc}, v1{mask}")
        else:
            self.emit(f"vfmacc.vf {acc}, {scalar}, {source}{mask}")

    def load_mask(self, slot):
        self.emit("vsetivli zero, 2, e8, m1, ta, mu")
        self.emit(f"addi t4, a6, {slot * 2}")
        self.emit("vle8.v v0, (t4)")
        self.emit(f"vsetivli zero, {CHUNK}, e32, m1, ta, mu")

    def load_spectrum(self, line):
        """Spectral line `line` of the chunk's subbands, 72 bytes apart, into v1 or v12."""
        self.emit(f"addi t2, a0, {4 * line}")
        if self.q31:
            # v1 holds the products, so the Q31 input goes to v12
            self.emit("vlse32.v v12, (t2), t1")
            self.emit(f"vssra.vi v12, v12, {HEADROOM}")
            return "v12"
        self.emit("vlse32.v v1, (t2), t1")
        return "v1"

    def long_rows(self, table):
        """MID rows of one pass into v2..v10 from the cosine table at `table`."""
        for r in range(9):
            self.emit(f"vmv.v.i v{2 + r}, 0")
        for k in range(18):
            source = self.load_spectrum(k)
            for r in range(9):
                scalar = self.coefficient(table, 36 * k + 4 * r)
                self.macc(f"v{2 + r}", scalar, source)

    def short_rows(self, rows):
        """Short IDCT rows 3..8 of the windows listed in `rows` [(j, row), ...] into v2.."""
        for n in range(len(rows)):
            self.emit(f"vmv.v.i v{2 + n}, 0")
        for j in sorted({j for j, _ in rows}):
            for k in range(6):
                source = self.load_spectrum(3 * k + j)
                for n, (jj, row) in enumerate(rows):
                    if jj != j:
                        continue
                    scalar = self.coefficient("a3", 24 * k + 4 * (row - 3))
                    self.macc(f"v{2 + n}", scalar, source)

    def negate(self, register, masked=False):
        mask = ", v0.t" if masked else ""
        if self.q31:
            self.emit(f"vrsub.vi {register}, {register}, 0{mask}")
        else:
            self.emit(f"vfsgnjn.vv {register}, {register}, {register}{mask}")

    def first_half(self):
        """Outputs 0..17: previous overlap plus this granule's z[0..17]."""
        self.emit("# LONG ROWS 9 TO 17")
        self.long_rows("a1")

        # rows 0..8 come from rows 17..9 through a pair swap and a negation
        def with_rows(callback):
            for i in range(9, 18):
                callback(i, f"v{2 + i - 9}")
            for pair in range(4):
                self.emit("vsetvli zero, t5, e32, m2, ta, mu")
                self.emit(f"vrgatherei16.vv v12, v{2 + 2 * pair}, v11")
                self.negate("v12")
                self.emit(f"vsetivli zero, {CHUNK}, e32, m1, ta, mu")
                callback(7 - 2 * pair, "v12")
                callback(8 - 2 * pair, "v13")
            self.emit("vmv.v.v v12, v10")
            self.negate("v12")
            callback(0, "v12")

        self.emit("# NORMAL AND START WINDOWS")
        self.load_mask(0)
        with_rows(lambda i, reg: self.macc(f"v{14 + i}", self.coefficient("a4", 4 * i), reg, True))

        self.emit("# STOP WINDOW")
        self.load_mask(1)
        with_rows(lambda i, reg: None if i < 6 else
                  self.macc(f"v{14 + i}", self.coefficient("a4", 4 * (36 + i)), reg, True))

        self.emit("# SHORT WINDOWS 0 AND 1")
        rows = [(0, r) for r in range(3, 9)] + [(1, r) for r in range(3, 6)]
        self.short_rows(rows)
        self.load_mask(2)
        for i in range(6, 18):
            sign, row = short_source(i - 6)
            self.macc(f"v{14 + i}", self.coefficient("a4", 4 * (72 + i - 6) + (0 if sign > 0 else 4 * 12)),
                      f"v{2 + rows.index((0, row))}", True)
            if i >= 12:
                sign, row = short_source(i - 12)
                self.macc(f"v{14 + i}",
                          self.coefficient("a4", 4 * (72 + i - 12) + (0 if sign > 0 else 4 * 12)),
                          f"v{2 + rows.index((1, row))}", True)

        self.emit("# SIGN INVERSION AND STORE")
        self.load_mask(5)
        for i in range(1, 18, 2):
            self.negate(f"v{14 + i}", True)
        for i in range(18):
            source = f"v{14 + i}"
            if self.q31:
                self.emit(f"vmv.v.v v1, {source}")
                for _ in range(HEADROOM):
                    self.emit("vsadd.vv v1, v1, v1")
                source = "v1"
            self.emit(f"addi t2, a5, {4 * i}")
            self.emit(f"vsse32.v {source}, (t2), t1")

    def second_half(self):
        """New overlap: z[18..35] of this granule into v14..v31."""
        for i in range(18):
            self.emit(f"vmv.v.i v{14 + i}, 0")
        self.emit("# LONG ROWS 18 TO 26")
        self.long_rows("a2")

        def row_register(i):
            _, row = long_source(i)
            return f"v{2 + row - 18}"

        self.emit("# NORMAL AND STOP WINDOWS")
        self.load_mask(3)
        for i in range(18, 36):
            self.macc(f"v{14 + i - 18}", self.coefficient("a4", 4 * i), row_register(i), True)

        self.emit("# START WINDOW")
        self.load_mask(4)
        for i in range(18, 30):
            self.macc(f"v{14 + i - 18}", self.coefficient("a4", 4 * (36 + i)), row_register(i), True)

        self.emit("# SHORT WINDOWS 1 AND 2")
        rows = [(1, r) for r in range(6, 9)] + [(2, r) for r in range(3, 9)]
        self.short_rows(rows)
        self.load_mask(2)
        for i in range(18, 30):
            sign, row = short_source(i - 18)
            self.macc(f"v{14 + i - 18}",
                      self.coefficient("a4", 4 * (72 + i - 18) + (0 if sign > 0 else 4 * 12)),
                      f"v{2 + rows.index((2, row))}", True)
            if i < 24:
                sign, row = short_source(i - 12)
                self.macc(f"v{14 + i - 18}",
                          self.coefficient("a4", 4 * (72 + i - 12) + (0 if sign > 0 else 4 * 12)),
                          f"v{2 + rows.index((1, row))}", True)

    # DATA TABLES
    def word(self, value):
        if self.q31:
            scaled = int(round(value * 2 ** 31))
            scaled = max(-(2 ** 31), min(2 ** 31 - 1, scaled))
            return scaled & 0xFFFFFFFF
        return struct.unpack("<I", struct.pack("<f", value))[0]

    def table(self, label, values):
        self.emit(".balign 64")
        self.emit(f"{label}:")
        for start in range(0, len(values), 6):
            chunk = ", ".join(f"0x{self.word(v):08x}" for v in values[start:start + 6])
            self.emit(f".word {chunk}")

    def data(self):
        self.emit(".data")
        # cosine rows by pass, coefficient k major
        self.table("imdct_cos_a", [long_cos(9 + r, k) for k in range(18) for r in range(9)])
        self.table("imdct_cos_b", [long_cos(18 + r, k) for k in range(18) for r in range(9)])
        self.table("imdct_cos_short", [short_cos(3 + r, k) for k in range(6) for r in range(6)])
        # windows: 0..35 normal, 36..71 stop then start, 72..83 short, 84..95 short negated
        other = [window(STOP, i) if i < 18 else window(START, i) for i in range(36)]
        short = [sin12(i) for i in range(12)] + [-sin12(i) for i in range(12)]
        self.table("imdct_window", [sin36(i) for i in range(36)] + other + short)
        self.table("imdct_input", list(self.spectra.ravel()))
        # masks per chunk and granule: NS, STOP, SHORT, NSTOP, START, ODD
        self.emit(".balign 16")
        self.emit("imdct_masks:")
        for chunk in range(CHUNKS):
            for g in range(GRANULES):
                kinds = self.blocks[g, chunk * CHUNK:(chunk + 1) * CHUNK]
                sets = [{NORMAL, START}, {STOP}, {SHORT}, {NORMAL, STOP}, {START}]
                masks = [sum(1 << e for e in range(CHUNK) if kinds[e] in s) for s in sets]
                masks.append(sum(1 << e for e in range(CHUNK) if (chunk * CHUNK + e) % 2 == 1))
                masks += [0, 0]
                self.emit(".half " + ", ".join(f"0x{m:04x}" for m in masks))
        self.emit(".balign 64")
        self.emit("imdct_swap:")
        swap = [(e + CHUNK) % (2 * CHUNK) for e in range(2 * CHUNK)]
        self.emit(".half " + ", ".join(str(v) for v in swap))

    def text(self, seed):
        self.emit(f"# Generated by dv/imdct/imdct.py --format {self.fmt} --seed {seed}; do not edit.")
        self.emit(f"# {GRANULES} granules of {SUBBANDS} subbands, {CHUNK} subbands per register, overlap kept in v14 to v31.")
        self.emit('.include "pv_env.inc"')
        self.emit("PV_PROLOGUE 0x1D3C7")
        if self.q31:
            self.emit("csrwi vxrm, 0")
        self.emit("la a1, imdct_cos_a")
        self.emit("la a2, imdct_cos_b")
        self.emit("la a3, imdct_cos_short")
        self.emit("la a4, imdct_window")
        self.emit("la a6, imdct_masks")
        self.emit(f"li t1, {LINES * 4}")
        self.emit(f"li t5, {2 * CHUNK}")
        self.emit("vsetvli zero, t5, e16, m1, ta, mu")
        self.emit("la t2, imdct_swap")
        self.emit("vle16.v v11, (t2)")
        self.emit("li s0, 0")
        self.emit("imdct_chunk:")
        self.emit(f"vsetivli zero, {CHUNK}, e32, m1, ta, mu")
        for i in range(18):
            self.emit(f"vmv.v.i v{14 + i}, 0")
        self.emit(f"li t2, {CHUNK * LINES * 4}")
        self.emit("mul t2, t2, s0")
        self.emit("la a0, imdct_input")
        self.emit("add a0, a0, t2")
        self.emit("la a5, data_base")
        self.emit("add a5, a5, t2")
        self.emit(f"li s1, {GRANULES}")
        self.emit("imdct_granule:")
        self.first_half()
        self.second_half()
        self.emit(f"li t2, {GRANULE_BYTES}")
        self.emit("add a0, a0, t2")
        self.emit("add a5, a5, t2")
        self.emit("addi a6, a6, 16")
        self.emit("addi s1, s1, -1")
        self.emit("bnez s1, imdct_granule")
        self.emit("addi s0, s0, 1")
        self.emit(f"li t2, {CHUNKS}")
        self.emit("bltu s0, t2, imdct_chunk")
        self.emit("# no trap may have been taken")
        self.emit("la t0, pv_dump + DUMP_CSR")
        self.emit("ld t1, 48(t0)")
        self.emit("beqz t1, 1f")
        self.emit("PV_FAIL 3")
        self.emit("1:")
        self.emit("PV_PASS")
        self.emit("PV_EPILOGUE")
        self.data()
        return "\n".join(self.lines) + "\n"


# SIGNATURE READING

def read_output(signature, fmt):
    words = []
    with open(signature) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if len(text) != 16:
                raise ValueError(f"{signature}:{number}: unparsed signature line {text!r}")
            words.append(int(text, 16))
    count = GRANULES * SUBBANDS * LINES
    first = SIG_DATA // 8
    if len(words) < first + count // 2:
        raise ValueError(f"{signature}: {len(words)} words, too short for the output")
    values = []
    for word in words[first:first + count // 2]:
        for half in (word & 0xFFFFFFFF, word >> 32):
            if fmt == "q31":
                values.append((half - (1 << 32) if half & 0x80000000 else half) / 2 ** 31)
            else:
                values.append(struct.unpack("<f", struct.pack("<I", half))[0])
    return np.array(values).reshape(GRANULES, SUBBANDS, LINES)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--format", choices=["fp32", "q31"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--write", help="write the program to this file")
    parser.add_argument("--check", nargs="+", metavar="SIGNATURE", help="signatures to hold to the RMS limit")
    args = parser.parse_args()

    check_symmetries()
    spectra, blocks = make_input(args.seed)
    if args.write:
        with open(args.write, "w") as handle:
            handle.write(Program(args.format, spectra, blocks).text(args.seed))
    status = 0
    if args.check:
        reference = model(spectra, blocks)
        if np.max(np.abs(reference)) > 1.0:
            print("imdct: reference output outside -1 to +1")
            return 1
        for signature in args.check:
            try:
                error = rms_error(reference, read_output(signature, args.format))
            except (OSError, ValueError) as problem:
                print(f"FAIL {signature}: {problem}")
                status = 1
                continue
            verdict = "PASS" if error <= RMS_LIMIT else "FAIL"
            if verdict == "FAIL":
                status = 1
            print(f"{verdict} {args.format} {signature}: RMS error {error:.3e} (limit {RMS_LIMIT:.3e})")
    return status


if __name__ == "__main__":
    sys.exit(main())
