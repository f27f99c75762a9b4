"""Reference vfrec7 and vfrsqrt7 written from the RISC-V V specification, sections 13.9 and 13.10.

The tables below are the ones printed in the specification, entered here by hand. The RTL table
is computed by dv/gen/pv_rec7_table.py from the minimum-error rule instead, and this model never
imports that script, so the testbench compares two separate derivations.
"""

# Seven output fraction bits, indexed by the seven input fraction bits after the leading one
RECIPROCAL = [
    127, 125, 123, 121, 119, 117, 116, 114, 112, 110, 109, 107, 105, 104, 102, 100,
    99, 97, 96, 94, 93, 91, 90, 88, 87, 85, 84, 83, 81, 80, 79, 77,
    76, 75, 74, 72, 71, 70, 69, 68, 66, 65, 64, 63, 62, 61, 60, 59,
    58, 57, 56, 55, 54, 53, 52, 51, 50, 49, 48, 47, 46, 45, 44, 43,
    42, 41, 40, 40, 39, 38, 37, 36, 35, 35, 34, 33, 32, 31, 31, 30,
    29, 28, 28, 27, 26, 25, 25, 24, 23, 23, 22, 21, 21, 20, 19, 19,
    18, 17, 17, 16, 15, 15, 14, 14, 13, 12, 12, 11, 11, 10, 9, 9,
    8, 8, 7, 7, 6, 5, 5, 4, 4, 3, 3, 2, 2, 1, 1, 0,
]

# Indexed by the exponent's low bit and the six input fraction bits after the leading one
RECIPROCAL_ROOT = [
    52, 51, 50, 48, 47, 46, 44, 43, 42, 41, 40, 39, 38, 36, 35, 34,
    33, 32, 31, 30, 30, 29, 28, 27, 26, 25, 24, 23, 23, 22, 21, 20,
    19, 19, 18, 17, 16, 16, 15, 14, 14, 13, 12, 12, 11, 10, 10, 9,
    9, 8, 7, 7, 6, 6, 5, 4, 4, 3, 3, 2, 2, 1, 1, 0,
    127, 125, 123, 121, 119, 118, 116, 114, 113, 111, 109, 108, 106, 105, 103, 102,
    100, 99, 97, 96, 95, 93, 92, 91, 90, 88, 87, 86, 85, 84, 83, 82,
    80, 79, 78, 77, 76, 75, 74, 73, 72, 71, 70, 70, 69, 68, 67, 66,
    65, 64, 63, 63, 62, 61, 60, 59, 59, 58, 57, 56, 56, 55, 54, 53,
]

NV, DZ, OF, NX = 0x10, 0x08, 0x04, 0x01
RNE, RTZ, RDN, RUP, RMM = range(5)


def _fields(bits, exp_w, frac_w):
    return bits >> (exp_w + frac_w) & 1, bits >> frac_w & ((1 << exp_w) - 1), bits & ((1 << frac_w) - 1)


def _canonical_nan(exp_w, frac_w):
    return ((1 << exp_w) - 1) << frac_w | 1 << (frac_w - 1)


def _normalize(exp, frac, frac_w):
    """Normalized exponent and fraction as the specification defines them for subnormals."""
    if exp != 0:
        return exp, frac
    zeros = frac_w - frac.bit_length()
    norm_exp = -zeros
    norm_frac = (frac << (1 - norm_exp)) & ((1 << frac_w) - 1)
    return norm_exp, norm_frac


def rec7(bits, exp_w, frac_w, rm):
    sign, exp, frac = _fields(bits, exp_w, frac_w)
    bias = (1 << (exp_w - 1)) - 1
    exp_all = (1 << exp_w) - 1
    sign_bit = sign << (exp_w + frac_w)
    if exp == exp_all and frac:
        snan = not frac >> (frac_w - 1)
        return _canonical_nan(exp_w, frac_w), NV if snan else 0
    if exp == exp_all:
        return sign_bit, 0
    if exp == 0 and frac == 0:
        return sign_bit | exp_all << frac_w, DZ
    norm_exp, norm_frac = _normalize(exp, frac, frac_w)
    out_exp = 2 * bias - 1 - norm_exp
    if out_exp > 2 * bias:
        toward_zero = rm == RTZ or (rm == RDN and not sign) or (rm == RUP and sign)
        if toward_zero:
            return sign_bit | (exp_all - 1) << frac_w | ((1 << frac_w) - 1), OF | NX
        return sign_bit | exp_all << frac_w, OF | NX
    out_frac = RECIPROCAL[norm_frac >> (frac_w - 7)] << (frac_w - 7)
    if out_exp in (0, -1):
        out_frac = (1 << frac_w | out_frac) >> (1 - out_exp)
        out_exp = 0
    return sign_bit | out_exp << frac_w | out_frac, 0


def rsqrt7(bits, exp_w, frac_w):
    sign, exp, frac = _fields(bits, exp_w, frac_w)
    bias = (1 << (exp_w - 1)) - 1
    exp_all = (1 << exp_w) - 1
    sign_bit = sign << (exp_w + frac_w)
    if exp == exp_all and frac:
        snan = not frac >> (frac_w - 1)
        return _canonical_nan(exp_w, frac_w), NV if snan else 0
    if exp == 0 and frac == 0:
        return sign_bit | exp_all << frac_w, DZ
    if sign:
        return _canonical_nan(exp_w, frac_w), NV
    if exp == exp_all:
        return 0, 0
    norm_exp, norm_frac = _normalize(exp, frac, frac_w)
    index = (norm_exp & 1) << 6 | norm_frac >> (frac_w - 6)
    out_exp = (3 * bias - 1 - norm_exp) // 2
    return out_exp << frac_w | RECIPROCAL_ROOT[index] << (frac_w - 7), 0


def _self_check():
    # worked examples given in the specification text
    assert rsqrt7(0x00718ABC, 8, 23) == (0x5F080000, 0)
    assert rsqrt7(0x7F765432, 8, 23) == (0x1F820000, 0)
    assert rec7(0x00718ABC, 8, 23, RNE) == (0x7E900000, 0)
    assert rec7(0x7F765432, 8, 23, RNE) == (0x00214000, 0)


_self_check()
