#include <algorithm>
#include <cfenv>
#include <cmath>
#include <cstring>
#include <limits>
#include <type_traits>

#include "pv_refmodel.h"

// Host IEEE arithmetic under the dynamic rounding mode, with results and
// flags mapped to RISC-V rules (canonical NaN, min/max, saturating
// conversions). RMM has no host equivalent and is not modelled.

namespace pv {

namespace {

constexpr unsigned FLAG_NX = 1, FLAG_UF = 2, FLAG_OF = 4, FLAG_DZ = 8, FLAG_NV = 16;

inline unsigned bits(uint32_t insn, unsigned hi, unsigned lo) { return (insn >> lo) & ((1u << (hi - lo + 1)) - 1); }

unsigned host_flags() {
  unsigned flags = 0;
  if (std::fetestexcept(FE_INEXACT)) flags |= FLAG_NX;
  if (std::fetestexcept(FE_UNDERFLOW)) flags |= FLAG_UF;
  if (std::fetestexcept(FE_OVERFLOW)) flags |= FLAG_OF;
  if (std::fetestexcept(FE_DIVBYZERO)) flags |= FLAG_DZ;
  if (std::fetestexcept(FE_INVALID)) flags |= FLAG_NV;
  return flags;
}

// One element width of IEEE format, FP32 or FP64.
template <class F, class U>
struct Format {
  static constexpr unsigned width = sizeof(U) * 8;
  static constexpr unsigned mantissa = width == 32 ? 23 : 52;
  static constexpr U sign = U(1) << (width - 1);
  static constexpr U quiet = U(1) << (mantissa - 1);
  static constexpr U canonical = width == 32 ? U(0x7fc00000u) : U(0x7ff8000000000000ull);
  static constexpr U exponent_mask = (width == 32 ? U(0xff) : U(0x7ff)) << mantissa;

  static F value(U raw) {
    F f;
    std::memcpy(&f, &raw, sizeof f);
    return f;
  }
  static U raw(F f) {
    U u;
    std::memcpy(&u, &f, sizeof u);
    return u;
  }
  static bool is_nan(U raw) { return (raw & exponent_mask) == exponent_mask && (raw & (quiet * 2 - 1)); }
  static bool is_snan(U raw) { return is_nan(raw) && !(raw & quiet); }
  static U result(F f) { return std::isnan(f) ? canonical : raw(f); }

  static unsigned classify(U raw) {
    const bool negative = raw & sign;
    const U exponent = raw & exponent_mask;
    const U fraction = raw & (quiet * 2 - 1);
    if (exponent == exponent_mask) {
      if (!fraction) return negative ? 1u << 0 : 1u << 7;
      return (raw & quiet) ? 1u << 9 : 1u << 8;
    }
    if (!exponent) {
      if (!fraction) return negative ? 1u << 3 : 1u << 4;
      return negative ? 1u << 2 : 1u << 5;
    }
    return negative ? 1u << 1 : 1u << 6;
  }

  // RISC-V minimumNumber and maximumNumber, with -0 below +0.
  static U min_max(U a, U b, bool max, unsigned &flags) {
    if (is_snan(a) || is_snan(b)) flags |= FLAG_NV;
    if (is_nan(a) && is_nan(b)) return canonical;
    if (is_nan(a)) return b;
    if (is_nan(b)) return a;
    const F x = value(a), y = value(b);
    if (x == y) {
      const bool a_negative = a & sign;
      return (a_negative == max) ? b : a;
    }
    return ((x < y) != max) ? a : b;
  }

  // Float to integer of the same width, saturating, under the given mode.
  static U to_int(U a, bool is_signed, int mode, unsigned &flags) {
    const F x = value(a);
    using S = typename std::make_signed<U>::type;
    const U max_value = is_signed ? U(std::numeric_limits<S>::max()) : std::numeric_limits<U>::max();
    const U min_value = is_signed ? U(std::numeric_limits<S>::min()) : 0;
    if (std::isnan(x)) {
      flags |= FLAG_NV;
      return max_value;
    }
    std::fesetround(mode);
    const F rounded = std::nearbyint(x);
    std::fesetround(FE_TONEAREST);
    const long double limit_high = is_signed ? std::ldexp(1.0L, width - 1) : std::ldexp(1.0L, width);
    const long double limit_low = is_signed ? -std::ldexp(1.0L, width - 1) : 0.0L;
    if ((long double)rounded >= limit_high) {
      flags |= FLAG_NV;
      return max_value;
    }
    if ((long double)rounded < limit_low) {
      flags |= FLAG_NV;
      return min_value;
    }
    if (rounded != x) flags |= FLAG_NX;
    if (is_signed) return U(S((long double)rounded));
    return U((long double)rounded);
  }
};

int host_mode(unsigned frm) {
  switch (frm) {
    case 1: return FE_TOWARDZERO;
    case 2: return FE_DOWNWARD;
    case 3: return FE_UPWARD;
    default: return FE_TONEAREST;
  }
}

template <class F, class U>
U float_op(unsigned f6, unsigned vs1_field, U a, U b, U d, unsigned frm, unsigned &flags,
           bool &mask_result, bool &is_mask) {
  using Fmt = Format<F, U>;
  const volatile F x = Fmt::value(a);  // vs2
  const volatile F y = Fmt::value(b);  // vs1 or f[rs1]
  const volatile F z = Fmt::value(d);  // old vd
  is_mask = false;
  U result = 0;

  std::feclearexcept(FE_ALL_EXCEPT);
  std::fesetround(host_mode(frm));
  switch (f6) {
    case 0x00: result = Fmt::result(x + y); break;
    case 0x02: result = Fmt::result(x - y); break;
    case 0x27: result = Fmt::result(y - x); break;
    case 0x24: result = Fmt::result(x * y); break;
    case 0x20: result = Fmt::result(x / y); break;
    case 0x21: result = Fmt::result(y / x); break;
    case 0x2c: result = Fmt::result(std::fma(F(y), F(x), F(z))); break;
    case 0x2d: result = Fmt::result(std::fma(-F(y), F(x), -F(z))); break;
    case 0x2e: result = Fmt::result(std::fma(F(y), F(x), -F(z))); break;
    case 0x2f: result = Fmt::result(std::fma(-F(y), F(x), F(z))); break;
    case 0x28: result = Fmt::result(std::fma(F(y), F(z), F(x))); break;
    case 0x29: result = Fmt::result(std::fma(-F(y), F(z), -F(x))); break;
    case 0x2a: result = Fmt::result(std::fma(F(y), F(z), -F(x))); break;
    case 0x2b: result = Fmt::result(std::fma(-F(y), F(z), F(x))); break;
    case 0x13:
      if (vs1_field == 0x00) result = Fmt::result(std::sqrt(F(x)));
      break;
    case 0x12: {
      std::fesetround(FE_TONEAREST);
      unsigned conversion_flags = 0;
      switch (vs1_field) {
        case 0x00: result = Fmt::to_int(a, false, host_mode(frm), conversion_flags); break;
        case 0x01: result = Fmt::to_int(a, true, host_mode(frm), conversion_flags); break;
        case 0x06: result = Fmt::to_int(a, false, FE_TOWARDZERO, conversion_flags); break;
        case 0x07: result = Fmt::to_int(a, true, FE_TOWARDZERO, conversion_flags); break;
        case 0x02:
          std::fesetround(host_mode(frm));
          result = Fmt::raw(F(a));
          break;
        case 0x03: {
          std::fesetround(host_mode(frm));
          using S = typename std::make_signed<U>::type;
          result = Fmt::raw(F(S(a)));
          break;
        }
      }
      std::fesetround(FE_TONEAREST);
      flags = conversion_flags | host_flags();
      return result;
    }
  }
  flags = host_flags();
  std::fesetround(FE_TONEAREST);

  // Operations done on the encodings
  switch (f6) {
    case 0x04: flags = 0; result = Fmt::min_max(a, b, false, flags); break;
    case 0x06: flags = 0; result = Fmt::min_max(a, b, true, flags); break;
    case 0x08: flags = 0; result = (a & ~Fmt::sign) | (b & Fmt::sign); break;
    case 0x09: flags = 0; result = (a & ~Fmt::sign) | (~b & Fmt::sign); break;
    case 0x0a: flags = 0; result = a ^ (b & Fmt::sign); break;
    case 0x13:
      if (vs1_field == 0x10) {
        flags = 0;
        result = Fmt::classify(a);
      }
      break;
    case 0x18: case 0x19: case 0x1b: case 0x1c: case 0x1d: case 0x1f: {
      is_mask = true;
      flags = 0;
      const bool quiet_compare = f6 == 0x18 || f6 == 0x1c;
      const bool any_nan = Fmt::is_nan(a) || Fmt::is_nan(b);
      if (Fmt::is_snan(a) || Fmt::is_snan(b) || (!quiet_compare && any_nan)) flags |= FLAG_NV;
      const F p = Fmt::value(a), q = Fmt::value(b);
      switch (f6) {
        case 0x18: mask_result = !any_nan && p == q; break;
        case 0x1c: mask_result = any_nan || p != q; break;
        case 0x19: mask_result = !any_nan && p <= q; break;
        case 0x1b: mask_result = !any_nan && p < q; break;
        case 0x1d: mask_result = !any_nan && p > q; break;
        case 0x1f: mask_result = !any_nan && p >= q; break;
      }
      break;
    }
  }
  return result;
}

}  // namespace

// FLOATING POINT
Outcome RefModel::exec_float(uint32_t insn, const Operands &ops, uint64_t limit) {
  const unsigned f3 = bits(insn, 14, 12);
  const unsigned f6 = bits(insn, 31, 26);
  const bool vm = bits(insn, 25, 25);
  const unsigned vd = bits(insn, 11, 7);
  const unsigned vs1 = bits(insn, 19, 15);
  const unsigned vs2 = bits(insn, 24, 20);
  const bool scalar = f3 == 5;
  Outcome out;
  out.is_vector = true;

  if (!config.has_fp || vill()) return illegal(insn);
  const unsigned width = unsigned(sew());
  if (width != 32 && !(width == 64 && config.elen == 64)) return illegal(insn);
  if (ops.frm > 4) return illegal(insn);
  const int lmul = lmul_log2();
  const unsigned group = lmul > 0 ? 1u << lmul : 1u;
  auto aligned_group = [&](unsigned reg) { return reg % group == 0; };

  // Supported encodings
  bool valid = false;
  bool mask_dst = false;
  switch (f6) {
    case 0x00: case 0x02: case 0x24: case 0x20: case 0x04: case 0x06:
    case 0x08: case 0x09: case 0x0a:
    case 0x28: case 0x29: case 0x2a: case 0x2b: case 0x2c: case 0x2d: case 0x2e: case 0x2f:
      valid = true;
      break;
    case 0x27: case 0x21: valid = scalar; break;
    case 0x18: case 0x19: case 0x1b: case 0x1c: mask_dst = true; valid = true; break;
    case 0x1d: case 0x1f: mask_dst = true; valid = scalar; break;
    case 0x13: valid = !scalar && (vs1 == 0x00 || vs1 == 0x10); break;
    case 0x12: valid = !scalar && (vs1 <= 0x03 || vs1 == 0x06 || vs1 == 0x07); break;
    case 0x17: valid = scalar && (!vm || vs2 == 0); break;
    case 0x10: valid = (!scalar && vs1 == 0 && vm) || (scalar && vs2 == 0 && vm); break;
    case 0x0e: case 0x0f: valid = scalar && config.has_perm; break;
    case 0x01: case 0x03: case 0x05: case 0x07: valid = !scalar; break;
    default: break;
  }
  if (!valid) return illegal(insn);

  // NaN-boxed scalar operand
  uint64_t scalar_bits = ops.rs1;
  if (width == 32) scalar_bits = (ops.rs1 >> 32) == 0xffffffffull ? (ops.rs1 & 0xffffffffull) : 0x7fc00000ull;

  // REDUCTIONS
  // The unordered sum is taken in element order, as the ordered one is.
  if (!scalar && (f6 == 0x01 || f6 == 0x03 || f6 == 0x05 || f6 == 0x07)) {
    if (vstart != 0) return illegal(insn);
    if (!aligned_group(vs2)) return illegal(insn);
    if (vl == 0) return out;
    uint64_t acc = element(vs1, 0, width);
    unsigned flags = 0;
    for (uint64_t i = 0; i < vl; ++i) {
      if (!vm && !mask_bit(0, i)) continue;
      const uint64_t value = element(vs2, i, width);
      const unsigned op = f6 == 0x05 ? 0x04 : f6 == 0x07 ? 0x06 : 0x00;
      unsigned element_flags = 0;
      bool bit = false, is_mask = false;
      if (width == 32)
        acc = float_op<float, uint32_t>(op, 0, uint32_t(acc), uint32_t(value), 0, ops.frm, element_flags, bit,
                                        is_mask);
      else
        acc = float_op<double, uint64_t>(op, 0, acc, value, 0, ops.frm, element_flags, bit, is_mask);
      flags |= element_flags;
    }
    set_element(vd, 0, width, acc);
    out.fflags = flags;
    out.is_fp = true;
    return out;
  }

  // SLIDES BY ONE
  if (f6 == 0x0e || f6 == 0x0f) {
    if (!aligned_group(vd) || !aligned_group(vs2) || (!vm && vd == 0)) return illegal(insn);
    const bool up = f6 == 0x0e;
    if (up && vd < vs2 + group && vs2 < vd + group) return illegal(insn);
    const std::vector<uint8_t> source = vreg;
    auto source_element = [&](uint64_t index) {
      uint64_t value = 0;
      for (unsigned b = 0; b < width / 8; ++b) value |= uint64_t(source[vs2 * vlenb + index * width / 8 + b]) << (8 * b);
      return value;
    };
    const uint64_t end = std::min(vl, limit);
    for (uint64_t i = vstart; i < end; ++i) {
      if (!vm && !mask_bit(0, i)) continue;
      if (up)
        set_element(vd, i, width, i == 0 ? scalar_bits : source_element(i - 1));
      else
        set_element(vd, i, width, i + 1 == vl ? scalar_bits : source_element(i + 1));
    }
    out.stopped = limit < vl && vstart < vl;
    vstart = out.stopped ? std::max(vstart, limit) : 0;
    return out;
  }

  // SCALAR MOVES
  if (f6 == 0x10) {
    if (!scalar) {
      const uint64_t value = element(vs2, 0, width);
      out.has_scalar = true;
      out.scalar = width == 32 ? (0xffffffff00000000ull | value) : value;
    } else if (vstart < vl) {
      set_element(vd, 0, width, scalar_bits);
    }
    vstart = 0;
    return out;
  }

  // Register groups
  if (!mask_dst && !aligned_group(vd)) return illegal(insn);
  const bool unary = f6 == 0x12 || f6 == 0x13;
  if (!aligned_group(vs2) || (!scalar && !unary && !aligned_group(vs1))) return illegal(insn);
  if (!mask_dst && !vm && vd == 0) return illegal(insn);
  if (f6 == 0x17 && vd == 0 && !vm) return illegal(insn);
  if (mask_dst) {
    auto overlaps = [&](unsigned src) { return vd != src && vd >= src && vd < src + group; };
    if (overlaps(vs2) || (!scalar && !unary && overlaps(vs1))) return illegal(insn);
  }

  const uint64_t end = std::min(vl, limit);
  unsigned flags = 0;
  for (uint64_t i = vstart; i < end; ++i) {
    const bool enabled = vm || mask_bit(0, i);
    if (f6 == 0x17) {
      set_element(vd, i, width, enabled ? scalar_bits : element(vs2, i, width));
      continue;
    }
    if (!enabled) continue;
    const uint64_t a = element(vs2, i, width);
    const uint64_t b = scalar ? scalar_bits : element(vs1, i, width);
    const uint64_t d = mask_dst ? 0 : element(vd, i, width);
    unsigned element_flags = 0;
    bool bit = false;
    bool is_mask = false;
    uint64_t result;
    if (width == 32)
      result = float_op<float, uint32_t>(f6, vs1, uint32_t(a), uint32_t(b), uint32_t(d), ops.frm, element_flags,
                                         bit, is_mask);
    else
      result = float_op<double, uint64_t>(f6, vs1, a, b, d, ops.frm, element_flags, bit, is_mask);
    flags |= element_flags;
    if (is_mask)
      set_mask_bit(vd, i, bit);
    else
      set_element(vd, i, width, result);
  }
  out.fflags = flags;
  out.is_fp = true;
  out.stopped = limit < vl && vstart < vl;
  vstart = out.stopped ? std::max(vstart, limit) : 0;
  return out;
}

}  // namespace pv
