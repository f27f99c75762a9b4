import random

import softfloatpy as sf

RNE, RTZ, RDN, RUP, RMM = range(5)
ROUNDING = {
    RNE: sf.RoundingMode.NEAR_EVEN,
    RTZ: sf.RoundingMode.MIN_MAG,
    RDN: sf.RoundingMode.MIN,
    RUP: sf.RoundingMode.MAX,
    RMM: sf.RoundingMode.NEAR_MAX_MAG,
}

sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)


class Format:
    def __init__(self, bits, exp_bits):
        self.bits = bits
        self.exp_bits = exp_bits
        self.man_bits = bits - 1 - exp_bits
        self.bias = (1 << (exp_bits - 1)) - 1
        self.mask = (1 << bits) - 1
        self.qnan = ((1 << exp_bits) - 1) << self.man_bits | 1 << (self.man_bits - 1)
        self.one = self.bias << self.man_bits
        self.cls = sf.Float32 if bits == 32 else sf.Float64
        self.sign = 1 << (bits - 1)

    def wrap(self, value):
        return self.cls.from_bytes(value.to_bytes(self.bits // 8, "big"))

    def unwrap(self, value):
        return int.from_bytes(value.to_bytes(), "big")

    def is_nan(self, value):
        return (value & ~self.sign) > (((1 << self.exp_bits) - 1) << self.man_bits)

    def is_snan(self, value):
        return self.is_nan(value) and not (value >> (self.man_bits - 1)) & 1

    def canonical(self, value):
        return self.qnan if self.is_nan(value) else value


F32 = Format(32, 8)
F64 = Format(64, 11)


def run(rm, action):
    sf.set_rounding_mode(ROUNDING[rm])
    sf.set_exception_flags(0)
    result = action()
    return result, sf.get_exception_flags()


def fma(fmt, rm, a, b, c, neg_prod=False, neg_add=False, no_add=False):
    """(+-a*b) + (+-c) rounded once; a plain multiply when no_add."""
    if neg_prod:
        a ^= fmt.sign
    if no_add:
        value, flags = run(rm, lambda: fmt.cls.mul(fmt.wrap(a), fmt.wrap(b)))
    else:
        if neg_add:
            c ^= fmt.sign
        value, flags = run(rm, lambda: fmt.cls.mul_add(fmt.wrap(a), fmt.wrap(b), fmt.wrap(c)))
    return fmt.canonical(fmt.unwrap(value)), flags


def widen(value):
    """FP32 to FP64, exact; a signalling NaN keeps its kind for the operation that follows."""
    if F32.is_nan(value):
        quiet = (value >> 22) & 1
        payload = value & ((1 << 22) - 1)
        return ((value >> 31) << 63) | (0x7FF << 52) | (quiet << 51) | (payload << 29)
    result, _ = run(RNE, lambda: F32.wrap(value).to_f64())
    return F64.unwrap(result)


def minmax(fmt, a, b, take_max):
    flags = 16 if fmt.is_snan(a) or fmt.is_snan(b) else 0
    if fmt.is_nan(a) and fmt.is_nan(b):
        return fmt.qnan, flags
    if fmt.is_nan(a):
        return b, flags
    if fmt.is_nan(b):
        return a, flags
    if (a | b) & ~fmt.sign == 0:
        both = a & b if take_max else a | b
        return both & fmt.sign, flags
    less, _ = run(RNE, lambda: fmt.cls.lt_quiet(fmt.wrap(a), fmt.wrap(b)))
    if take_max:
        return (b if less else a), flags
    return (a if less else b), flags


def sign_inject(fmt, a, b, kind):
    magnitude = a & ~fmt.sign
    if kind == 0:
        sign = b & fmt.sign
    elif kind == 1:
        sign = ~b & fmt.sign
    else:
        sign = (a ^ b) & fmt.sign
    return magnitude | sign, 0


def classify(fmt, a):
    negative = bool(a & fmt.sign)
    exp = (a >> fmt.man_bits) & ((1 << fmt.exp_bits) - 1)
    frac = a & ((1 << fmt.man_bits) - 1)
    if exp == (1 << fmt.exp_bits) - 1:
        if frac == 0:
            return (1 << 0 if negative else 1 << 7), 0
        return (1 << 8 if fmt.is_snan(a) else 1 << 9), 0
    if exp == 0:
        if frac == 0:
            return (1 << 3 if negative else 1 << 4), 0
        return (1 << 2 if negative else 1 << 5), 0
    return (1 << 1 if negative else 1 << 6), 0


def compare(fmt, a, b, kind):
    """kind: eq, ne, lt, le, gt, ge; equality is quiet, ordering signals on any NaN."""
    wa, wb = fmt.wrap(a), fmt.wrap(b)
    if kind == "eq":
        value, flags = run(RNE, lambda: fmt.cls.eq(wa, wb))
    elif kind == "ne":
        value, flags = run(RNE, lambda: fmt.cls.eq(wa, wb))
        value = not value
    elif kind == "lt":
        value, flags = run(RNE, lambda: fmt.cls.lt(wa, wb))
    elif kind == "le":
        value, flags = run(RNE, lambda: fmt.cls.le(wa, wb))
    elif kind == "gt":
        value, flags = run(RNE, lambda: fmt.cls.lt(wb, wa))
    else:
        value, flags = run(RNE, lambda: fmt.cls.le(wb, wa))
    return int(bool(value)), flags


# OPERAND VALUES
def special_value(fmt, rng):
    top = (1 << fmt.exp_bits) - 1
    man = fmt.man_bits
    sign = rng.getrandbits(1) << (fmt.bits - 1)
    pick = rng.randrange(16)
    if pick == 0:
        return sign
    if pick == 1:
        return sign | top << man
    if pick == 2:
        return fmt.qnan | (rng.getrandbits(1) << (fmt.bits - 1)) | rng.getrandbits(man - 1)
    if pick == 3:
        return sign | top << man | max(1, rng.getrandbits(man - 1))
    if pick == 4:
        return sign | 1
    if pick == 5:
        return sign | ((1 << man) - 1)
    if pick == 6:
        return sign | rng.getrandbits(man)
    if pick == 7:
        return sign | 1 << man
    if pick == 8:
        return sign | (top - 1) << man | ((1 << man) - 1)
    if pick == 9:
        return sign | fmt.one
    if pick == 10:
        return sign | (top - 1 - rng.randrange(3)) << man | rng.getrandbits(man)
    if pick == 11:
        return sign | rng.randrange(1, 4) << man | rng.getrandbits(man)
    return sign | rng.randrange(1, top) << man | rng.getrandbits(man)


def sparse_value(fmt, rng, exp_center=None):
    """Few significand bits, so that products and sums land on exact ties."""
    top = (1 << fmt.exp_bits) - 1
    if exp_center is None:
        exp_center = fmt.bias
    exp = min(max(exp_center + rng.randint(-30, 30), 1), top - 1)
    frac = 0
    for _ in range(rng.randrange(4)):
        frac |= 1 << rng.randrange(fmt.man_bits)
    if rng.randrange(3) == 0:
        frac |= 1 << rng.randrange(fmt.man_bits) | 1
    return rng.getrandbits(1) << (fmt.bits - 1) | exp << fmt.man_bits | frac


def value(fmt, rng):
    pick = rng.randrange(10)
    if pick < 3:
        return special_value(fmt, rng)
    if pick < 6:
        return sparse_value(fmt, rng)
    if pick < 7:
        return sparse_value(fmt, rng, rng.choice([1, 20, fmt.bias // 2, (1 << fmt.exp_bits) - 20]))
    return rng.getrandbits(fmt.bits)


def tie_addend(fmt, rng, a, b):
    """An addend that puts a*b+c on a rounding tie or next to one."""
    exact, _ = run(RNE, lambda: fmt.cls.mul(fmt.wrap(a), fmt.wrap(b)))
    base = fmt.unwrap(exact)
    exp = (base >> fmt.man_bits) & ((1 << fmt.exp_bits) - 1)
    shift = rng.choice([fmt.man_bits + 1, fmt.man_bits + 2, fmt.man_bits, fmt.man_bits + 3])
    small = exp - shift
    if small < 1 or exp == (1 << fmt.exp_bits) - 1:
        return value(fmt, rng)
    return rng.getrandbits(1) << (fmt.bits - 1) | small << fmt.man_bits | rng.choice([0, 0, 1, rng.getrandbits(fmt.man_bits)])


def operands(fmt, rng):
    a = value(fmt, rng)
    b = value(fmt, rng)
    pick = rng.randrange(6)
    if pick == 0:
        c = tie_addend(fmt, rng, a, b)
    elif pick == 1:
        product, _ = run(rng.randrange(5), lambda: fmt.cls.mul(fmt.wrap(a), fmt.wrap(b)))
        c = fmt.unwrap(product) ^ fmt.sign
        if rng.randrange(2):
            c ^= rng.getrandbits(3)
    else:
        c = value(fmt, rng)
    return a, b, c


def make_rng(seed):
    return random.Random(seed)
