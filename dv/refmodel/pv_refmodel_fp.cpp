#include <algorithm>
#include <cmath>
#include <vector>

#include "pv_refmodel.h"

namespace pv {

namespace {

typedef unsigned __int128 u128;

constexpr unsigned FLAG_NX = 1, FLAG_UF = 2, FLAG_OF = 4, FLAG_DZ = 8, FLAG_NV = 16;
enum Rounding : unsigned { RNE = 0, RTZ = 1, RDN = 2, RUP = 3, RMM = 4, ROD = 5 };

inline unsigned bits(uint32_t insn, unsigned hi, unsigned lo) { return (insn >> lo) & ((1u << (hi - lo + 1)) - 1); }
inline uint64_t width_mask(unsigned width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

inline int leading_bit(u128 value) {
  const uint64_t high = uint64_t(value >> 64);
  if (high) return 127 - __builtin_clzll(high);
  return 63 - __builtin_clzll(uint64_t(value));
}

// FORMATS
struct Format {
  unsigned width;
  unsigned exponent_bits;
  unsigned mantissa;

  int bias() const { return (1 << (exponent_bits - 1)) - 1; }
  int emin() const { return 1 - bias(); }
  uint64_t sign() const { return 1ull << (width - 1); }
  uint64_t exponent_field() const { return ((1ull << exponent_bits) - 1) << mantissa; }
  uint64_t fraction_mask() const { return (1ull << mantissa) - 1; }
  uint64_t quiet() const { return 1ull << (mantissa - 1); }
  uint64_t canonical() const { return exponent_field() | quiet(); }
  uint64_t infinity(bool negative) const { return exponent_field() | (negative ? sign() : 0); }
  uint64_t largest(bool negative) const { return (exponent_field() - (1ull << mantissa)) | fraction_mask() | (negative ? sign() : 0); }
  uint64_t zero(bool negative) const { return negative ? sign() : 0; }
};

constexpr Format FP32{32, 8, 23};
constexpr Format FP64{64, 11, 52};

inline const Format &format_of(unsigned width) { return width == 64 ? FP64 : FP32; }

// Value is sig * 2^exp for finite numbers; sig carries the hidden bit.
struct Value {
  enum Kind { ZERO, FINITE, INFINITE, NAN_VALUE } kind;
  bool negative;
  bool signaling;
  uint64_t sig;
  int exp;
};

Value unpack(const Format &f, uint64_t raw) {
  Value v{Value::ZERO, (raw & f.sign()) != 0, false, 0, 0};
  const uint64_t exponent = (raw & f.exponent_field()) >> f.mantissa;
  const uint64_t fraction = raw & f.fraction_mask();
  if (exponent == (1ull << f.exponent_bits) - 1) {
    v.kind = fraction ? Value::NAN_VALUE : Value::INFINITE;
    v.signaling = fraction && !(fraction & f.quiet());
    return v;
  }
  if (exponent == 0 && fraction == 0) return v;
  v.kind = Value::FINITE;
  v.sig = exponent ? (fraction | (1ull << f.mantissa)) : fraction;
  v.exp = int(std::max<uint64_t>(exponent, 1)) - f.bias() - int(f.mantissa);
  return v;
}

// ROUNDING
// Every result is formed exactly in integers and rounded once, here, so that
// no host rounding mode is involved.

// Drops the low shift bits of sig, with sticky standing for nonzero bits
// below sig, and rounds the rest under mode.
u128 shift_round(u128 sig, int shift, bool sticky, bool negative, unsigned mode, bool &inexact) {
  u128 kept;
  bool half;
  bool rest;
  if (shift <= 0) {
    kept = sig << -shift;
    half = false;
    rest = sticky;
  } else if (shift > 128) {
    kept = 0;
    half = false;
    rest = sig != 0 || sticky;
  } else {
    kept = shift == 128 ? 0 : sig >> shift;
    half = (sig >> (shift - 1)) & 1;
    rest = sticky || (shift >= 2 && (sig & ((u128(1) << (shift - 1)) - 1)) != 0);
  }
  inexact = half || rest;
  bool up = false;
  switch (mode) {
    case RNE: up = half && (rest || (kept & 1)); break;
    case RDN: up = inexact && negative; break;
    case RUP: up = inexact && !negative; break;
    case RMM: up = half; break;
    case ROD:
      if (inexact) kept |= 1;
      break;
    default: break;
  }
  return kept + (up ? 1 : 0);
}

uint64_t round_pack(const Format &f, bool negative, u128 sig, int exp, bool sticky, unsigned mode, unsigned &flags) {
  if (sig == 0) {
    if (!sticky) return f.zero(negative);
    // Only a sticky remainder: place it far below the smallest subnormal
    sig = 1;
    exp -= 400;
    sticky = false;
  }
  const int m = int(f.mantissa);
  const int lead = exp + leading_bit(sig);
  const int base = std::max(lead, f.emin());
  bool inexact = false;
  const u128 kept = shift_round(sig, base - m - exp, sticky, negative, mode, inexact);
  const int64_t biased = int64_t(base - f.emin()) + int64_t(kept >> m);

  if (biased >= (int64_t(1) << f.exponent_bits) - 1) {
    flags |= FLAG_OF | FLAG_NX;
    const bool to_infinity = mode == RNE || mode == RMM || (mode == RDN && negative) || (mode == RUP && !negative);
    return to_infinity ? f.infinity(negative) : f.largest(negative);
  }

  // Tininess is judged after rounding, as if the exponent were unbounded
  if (inexact) {
    flags |= FLAG_NX;
    if (lead < f.emin()) {
      bool unused = false;
      const u128 unbounded = shift_round(sig, lead - m - exp, sticky, negative, mode, unused);
      const int rounded_lead = lead + ((unbounded >> (m + 1)) ? 1 : 0);
      if (rounded_lead < f.emin()) flags |= FLAG_UF;
    }
  }
  const uint64_t magnitude = (uint64_t(base - f.emin()) << m) + uint64_t(kept);
  return magnitude | (negative ? f.sign() : 0);
}

// ARITHMETIC
// Exact sum of two signed values, with sticky set for bits shifted out.
struct Exact {
  bool negative;
  u128 sig;
  int exp;
};

Exact exact_sum(Exact x, Exact y, bool &sticky) {
  sticky = false;
  if (x.sig == 0) return y;
  if (y.sig == 0) return x;
  auto normalize = [](Exact &v) {
    const int shift = 126 - leading_bit(v.sig);
    v.sig <<= shift;
    v.exp -= shift;
  };
  normalize(x);
  normalize(y);
  if (y.exp > x.exp || (y.exp == x.exp && y.sig > x.sig)) std::swap(x, y);

  const int distance = x.exp - y.exp;
  u128 small = 0;
  if (distance >= 128) {
    sticky = true;
  } else {
    small = y.sig >> distance;
    sticky = distance > 0 && (y.sig & ((u128(1) << distance) - 1)) != 0;
  }
  // Both significands are below 2^127, so the sum fits in 128 bits
  Exact result{x.negative, 0, x.exp};
  if (x.negative == y.negative)
    result.sig = x.sig + small;
  else
    result.sig = x.sig - small - (sticky ? 1 : 0);
  return result;
}

uint64_t add(const Format &f, uint64_t a, uint64_t b, unsigned mode, unsigned &flags) {
  const Value x = unpack(f, a);
  const Value y = unpack(f, b);
  if (x.kind == Value::NAN_VALUE || y.kind == Value::NAN_VALUE) {
    if (x.signaling || y.signaling) flags |= FLAG_NV;
    return f.canonical();
  }
  if (x.kind == Value::INFINITE && y.kind == Value::INFINITE && x.negative != y.negative) {
    flags |= FLAG_NV;
    return f.canonical();
  }
  if (x.kind == Value::INFINITE) return f.infinity(x.negative);
  if (y.kind == Value::INFINITE) return f.infinity(y.negative);
  if (x.kind == Value::ZERO && y.kind == Value::ZERO)
    return f.zero(x.negative == y.negative ? x.negative : mode == RDN);
  bool sticky = false;
  const Exact sum = exact_sum({x.negative, x.sig, x.exp}, {y.negative, y.sig, y.exp}, sticky);
  if (sum.sig == 0 && !sticky) return f.zero(mode == RDN);
  return round_pack(f, sum.negative, sum.sig, sum.exp, sticky, mode, flags);
}

uint64_t multiply(const Format &f, uint64_t a, uint64_t b, unsigned mode, unsigned &flags) {
  const Value x = unpack(f, a);
  const Value y = unpack(f, b);
  const bool negative = x.negative != y.negative;
  if (x.kind == Value::NAN_VALUE || y.kind == Value::NAN_VALUE) {
    if (x.signaling || y.signaling) flags |= FLAG_NV;
    return f.canonical();
  }
  if ((x.kind == Value::INFINITE && y.kind == Value::ZERO) || (x.kind == Value::ZERO && y.kind == Value::INFINITE)) {
    flags |= FLAG_NV;
    return f.canonical();
  }
  if (x.kind == Value::INFINITE || y.kind == Value::INFINITE) return f.infinity(negative);
  if (x.kind == Value::ZERO || y.kind == Value::ZERO) return f.zero(negative);
  return round_pack(f, negative, u128(x.sig) * y.sig, x.exp + y.exp, false, mode, flags);
}

// a * b + c, rounded once.
uint64_t fused(const Format &f, uint64_t a, uint64_t b, uint64_t c, unsigned mode, unsigned &flags) {
  const Value x = unpack(f, a);
  const Value y = unpack(f, b);
  const Value z = unpack(f, c);
  const bool zero_times_infinity = (x.kind == Value::INFINITE && y.kind == Value::ZERO) ||
                                   (x.kind == Value::ZERO && y.kind == Value::INFINITE);
  if (x.kind == Value::NAN_VALUE || y.kind == Value::NAN_VALUE || z.kind == Value::NAN_VALUE) {
    if (x.signaling || y.signaling || z.signaling || zero_times_infinity) flags |= FLAG_NV;
    return f.canonical();
  }
  if (zero_times_infinity) {
    flags |= FLAG_NV;
    return f.canonical();
  }
  const bool product_negative = x.negative != y.negative;
  const bool product_infinite = x.kind == Value::INFINITE || y.kind == Value::INFINITE;
  if (product_infinite && z.kind == Value::INFINITE && product_negative != z.negative) {
    flags |= FLAG_NV;
    return f.canonical();
  }
  if (product_infinite) return f.infinity(product_negative);
  if (z.kind == Value::INFINITE) return f.infinity(z.negative);

  const bool product_zero = x.kind == Value::ZERO || y.kind == Value::ZERO;
  if (product_zero && z.kind == Value::ZERO)
    return f.zero(product_negative == z.negative ? z.negative : mode == RDN);
  if (product_zero) return c;
  const Exact product{product_negative, u128(x.sig) * y.sig, x.exp + y.exp};
  if (z.kind == Value::ZERO) return round_pack(f, product.negative, product.sig, product.exp, false, mode, flags);
  bool sticky = false;
  const Exact sum = exact_sum(product, {z.negative, z.sig, z.exp}, sticky);
  if (sum.sig == 0 && !sticky) return f.zero(mode == RDN);
  return round_pack(f, sum.negative, sum.sig, sum.exp, sticky, mode, flags);
}

uint64_t divide(const Format &f, uint64_t a, uint64_t b, unsigned mode, unsigned &flags) {
  const Value x = unpack(f, a);
  const Value y = unpack(f, b);
  const bool negative = x.negative != y.negative;
  if (x.kind == Value::NAN_VALUE || y.kind == Value::NAN_VALUE) {
    if (x.signaling || y.signaling) flags |= FLAG_NV;
    return f.canonical();
  }
  if ((x.kind == Value::INFINITE && y.kind == Value::INFINITE) || (x.kind == Value::ZERO && y.kind == Value::ZERO)) {
    flags |= FLAG_NV;
    return f.canonical();
  }
  if (x.kind == Value::INFINITE) return f.infinity(negative);
  if (y.kind == Value::INFINITE || x.kind == Value::ZERO) return f.zero(negative);
  if (y.kind == Value::ZERO) {
    flags |= FLAG_DZ;
    return f.infinity(negative);
  }
  const int shift = 125 - leading_bit(x.sig);
  const u128 dividend = u128(x.sig) << shift;
  const u128 quotient = dividend / y.sig;
  const bool sticky = dividend % y.sig != 0;
  return round_pack(f, negative, quotient, x.exp - shift - y.exp, sticky, mode, flags);
}

u128 integer_sqrt(u128 value, bool &exact) {
  u128 root = 0;
  u128 remainder = 0;
  for (int pair = 63; pair >= 0; --pair) {
    remainder = (remainder << 2) | ((value >> (2 * pair)) & 3);
    const u128 trial = (root << 2) | 1;
    root <<= 1;
    if (remainder >= trial) {
      remainder -= trial;
      root |= 1;
    }
  }
  exact = remainder == 0;
  return root;
}

uint64_t square_root(const Format &f, uint64_t a, unsigned mode, unsigned &flags) {
  const Value x = unpack(f, a);
  if (x.kind == Value::NAN_VALUE) {
    if (x.signaling) flags |= FLAG_NV;
    return f.canonical();
  }
  if (x.kind == Value::ZERO) return a;
  if (x.negative) {
    flags |= FLAG_NV;
    return f.canonical();
  }
  if (x.kind == Value::INFINITE) return a;
  int shift = 124 - leading_bit(x.sig);
  if ((x.exp - shift) & 1) ++shift;
  bool exact = false;
  const u128 root = integer_sqrt(u128(x.sig) << shift, exact);
  return round_pack(f, false, root, (x.exp - shift) / 2, !exact, mode, flags);
}

// CONVERSIONS
uint64_t from_integer(const Format &f, uint64_t value, bool is_signed, unsigned width, unsigned mode, unsigned &flags) {
  const bool negative = is_signed && ((value >> (width - 1)) & 1);
  uint64_t magnitude = value & width_mask(width);
  if (negative) magnitude = (0 - magnitude) & width_mask(width);
  if (magnitude == 0) return 0;
  return round_pack(f, negative, magnitude, 0, false, mode, flags);
}

uint64_t to_integer(const Format &f, uint64_t a, bool is_signed, unsigned width, unsigned mode, unsigned &flags) {
  const Value x = unpack(f, a);
  const u128 signed_max = (u128(1) << (width - 1)) - 1;
  const u128 unsigned_max = (u128(1) << width) - 1;
  const uint64_t largest = uint64_t(is_signed ? signed_max : unsigned_max);
  const uint64_t smallest = is_signed ? (uint64_t(1) << (width - 1)) : 0;
  if (x.kind == Value::NAN_VALUE) {
    flags |= FLAG_NV;
    return largest;
  }
  if (x.kind == Value::INFINITE) {
    flags |= FLAG_NV;
    return x.negative ? smallest : largest;
  }
  if (x.kind == Value::ZERO) return 0;

  u128 magnitude;
  bool inexact = false;
  if (x.exp >= 0) {
    if (x.exp > 64) {
      flags |= FLAG_NV;
      return x.negative ? smallest : largest;
    }
    magnitude = u128(x.sig) << x.exp;
  } else {
    magnitude = shift_round(x.sig, -x.exp, false, x.negative, mode, inexact);
  }

  if (is_signed) {
    if ((!x.negative && magnitude > signed_max) || (x.negative && magnitude > signed_max + 1)) {
      flags |= FLAG_NV;
      return x.negative ? smallest : largest;
    }
  } else if ((x.negative && magnitude != 0) || magnitude > unsigned_max) {
    flags |= FLAG_NV;
    return x.negative ? 0 : largest;
  }
  if (inexact) flags |= FLAG_NX;
  const uint64_t result = uint64_t(magnitude);
  return (x.negative ? 0 - result : result) & width_mask(width);
}

uint64_t convert(const Format &from, const Format &to, uint64_t a, unsigned mode, unsigned &flags) {
  const Value x = unpack(from, a);
  switch (x.kind) {
    case Value::NAN_VALUE:
      if (x.signaling) flags |= FLAG_NV;
      return to.canonical();
    case Value::INFINITE: return to.infinity(x.negative);
    case Value::ZERO: return to.zero(x.negative);
    default: return round_pack(to, x.negative, x.sig, x.exp, false, mode, flags);
  }
}

// ESTIMATES
// Seven-bit tables of the RISC-V V specification (vfrsqrt7 and vfrec7),
// rebuilt from their rule: the estimate at the middle of each input interval,
// rounded to nearest. Only these constants use the host FPU.
struct EstimateTables {
  uint8_t reciprocal[128];
  uint8_t root[128];
  EstimateTables() {
    for (unsigned index = 0; index < 128; ++index) {
      const double estimate = 2.0 / (1.0 + (index + 0.5) / 128.0);
      reciprocal[index] = uint8_t(std::min(127.0, std::nearbyint((estimate - 1.0) * 128.0)));
    }
    // Index bit 6 is the exponent LSB; an even biased exponent puts the input in [2,4)
    for (unsigned index = 0; index < 128; ++index) {
      const double input = (1.0 + ((index & 63) + 0.5) / 64.0) * ((index >> 6) ? 1.0 : 2.0);
      double estimate = 1.0 / std::sqrt(input);
      while (estimate < 1.0) estimate *= 2.0;
      root[index] = uint8_t(std::min(127.0, std::nearbyint((estimate - 1.0) * 128.0)));
    }
  }
};

const EstimateTables &tables() {
  static const EstimateTables instance;
  return instance;
}

// Input exponent and significand with subnormals normalized, the exponent
// going to zero or below.
void normalize_estimate(const Format &f, uint64_t a, int64_t &exponent, uint64_t &fraction) {
  exponent = int64_t((a & f.exponent_field()) >> f.mantissa);
  fraction = a & f.fraction_mask();
  if (exponent == 0) {
    while (!(fraction & (1ull << f.mantissa))) {
      fraction <<= 1;
      --exponent;
    }
    ++exponent;
    fraction &= f.fraction_mask();
  }
}

uint64_t reciprocal_root_estimate(const Format &f, uint64_t a, unsigned &flags) {
  const Value x = unpack(f, a);
  if (x.kind == Value::NAN_VALUE) {
    if (x.signaling) flags |= FLAG_NV;
    return f.canonical();
  }
  if (x.kind == Value::ZERO) {
    flags |= FLAG_DZ;
    return f.infinity(x.negative);
  }
  if (x.negative) {
    flags |= FLAG_NV;
    return f.canonical();
  }
  if (x.kind == Value::INFINITE) return 0;
  int64_t exponent = 0;
  uint64_t fraction = 0;
  normalize_estimate(f, a, exponent, fraction);
  const unsigned index = unsigned((exponent & 1) << 6) | unsigned(fraction >> (f.mantissa - 6));
  const int64_t out_exponent = (3 * int64_t(f.bias()) - 1 - exponent) / 2;
  return (uint64_t(out_exponent) << f.mantissa) | (uint64_t(tables().root[index]) << (f.mantissa - 7));
}

uint64_t reciprocal_estimate(const Format &f, uint64_t a, unsigned mode, unsigned &flags) {
  const Value x = unpack(f, a);
  if (x.kind == Value::NAN_VALUE) {
    if (x.signaling) flags |= FLAG_NV;
    return f.canonical();
  }
  if (x.kind == Value::ZERO) {
    flags |= FLAG_DZ;
    return f.infinity(x.negative);
  }
  if (x.kind == Value::INFINITE) return f.zero(x.negative);
  int64_t exponent = 0;
  uint64_t fraction = 0;
  normalize_estimate(f, a, exponent, fraction);
  if (exponent < -1) {
    flags |= FLAG_OF | FLAG_NX;
    const bool to_infinity = mode == RNE || mode == RMM || (mode == RDN && x.negative) || (mode == RUP && !x.negative);
    return to_infinity ? f.infinity(x.negative) : f.largest(x.negative);
  }
  const unsigned index = unsigned(fraction >> (f.mantissa - 7));
  int64_t out_exponent = 2 * int64_t(f.bias()) - 1 - exponent;
  uint64_t out_fraction = uint64_t(tables().reciprocal[index]) << (f.mantissa - 7);
  if (out_exponent <= 0) {
    out_fraction = (out_fraction | (1ull << f.mantissa)) >> (1 - out_exponent);
    out_exponent = 0;
  }
  return (uint64_t(out_exponent) << f.mantissa) | out_fraction | (x.negative ? f.sign() : 0);
}

// ENCODING OPERATIONS
unsigned classify(const Format &f, uint64_t a) {
  const Value x = unpack(f, a);
  const bool subnormal = x.kind == Value::FINITE && !(a & f.exponent_field());
  switch (x.kind) {
    case Value::INFINITE: return x.negative ? 1u << 0 : 1u << 7;
    case Value::NAN_VALUE: return x.signaling ? 1u << 8 : 1u << 9;
    case Value::ZERO: return x.negative ? 1u << 3 : 1u << 4;
    default:
      if (subnormal) return x.negative ? 1u << 2 : 1u << 5;
      return x.negative ? 1u << 1 : 1u << 6;
  }
}

// Total order key of a non-NaN encoding, with both zeros equal.
inline int64_t order_key(const Format &f, uint64_t a) {
  const int64_t magnitude = int64_t(a & ~f.sign() & width_mask(f.width));
  return (a & f.sign()) ? -magnitude : magnitude;
}

inline bool is_nan(const Format &f, uint64_t a) { return unpack(f, a).kind == Value::NAN_VALUE; }
inline bool is_signaling(const Format &f, uint64_t a) { return unpack(f, a).signaling; }

// RISC-V minimumNumber and maximumNumber, with -0 below +0.
uint64_t min_max(const Format &f, uint64_t a, uint64_t b, bool max, unsigned &flags) {
  if (is_signaling(f, a) || is_signaling(f, b)) flags |= FLAG_NV;
  const bool a_nan = is_nan(f, a);
  const bool b_nan = is_nan(f, b);
  if (a_nan && b_nan) return f.canonical();
  if (a_nan) return b;
  if (b_nan) return a;
  const int64_t x = order_key(f, a);
  const int64_t y = order_key(f, b);
  if (x == y) {
    const bool a_negative = a & f.sign();
    return (a_negative == max) ? b : a;
  }
  return ((x < y) != max) ? a : b;
}

enum ReduceOp : unsigned { REDUCE_SUM = 0, REDUCE_MIN = 1, REDUCE_MAX = 2 };

// FP32 to FP64 exactly. A NaN keeps its sign, payload and kind, so a
// signalling NaN raises NV only where it is added.
uint64_t widen_keeping_kind(uint64_t a) {
  const Value x = unpack(FP32, a);
  const uint64_t sign = uint64_t(x.negative) << 63;
  switch (x.kind) {
    case Value::NAN_VALUE: return sign | FP64.exponent_field() | (uint64_t(a & FP32.fraction_mask()) << 29);
    case Value::INFINITE: return FP64.infinity(x.negative);
    case Value::ZERO: return FP64.zero(x.negative);
    default: {
      unsigned flags = 0;
      return round_pack(FP64, x.negative, x.sig, x.exp, false, RNE, flags);
    }
  }
}

bool compare(const Format &f, unsigned f6, uint64_t a, uint64_t b, unsigned &flags) {
  const bool quiet_compare = f6 == 0x18 || f6 == 0x1c;
  const bool any_nan = is_nan(f, a) || is_nan(f, b);
  if (is_signaling(f, a) || is_signaling(f, b) || (!quiet_compare && any_nan)) flags |= FLAG_NV;
  const int64_t p = order_key(f, a);
  const int64_t q = order_key(f, b);
  switch (f6) {
    case 0x18: return !any_nan && p == q;
    case 0x1c: return any_nan || p != q;
    case 0x19: return !any_nan && p <= q;
    case 0x1b: return !any_nan && p < q;
    case 0x1d: return !any_nan && p > q;
    case 0x1f: return !any_nan && p >= q;
    default: return false;
  }
}

inline uint64_t negate(const Format &f, uint64_t a) { return a ^ f.sign(); }

// Single-width arithmetic of one element: a is vs2, b is vs1 or the scalar,
// d the old destination.
uint64_t arithmetic(const Format &f, unsigned f6, uint64_t a, uint64_t b, uint64_t d, unsigned mode, unsigned &flags) {
  switch (f6) {
    case 0x00: return add(f, a, b, mode, flags);
    case 0x02: return add(f, a, negate(f, b), mode, flags);
    case 0x27: return add(f, b, negate(f, a), mode, flags);
    case 0x24: return multiply(f, a, b, mode, flags);
    case 0x20: return divide(f, a, b, mode, flags);
    case 0x21: return divide(f, b, a, mode, flags);
    case 0x04: return min_max(f, a, b, false, flags);
    case 0x06: return min_max(f, a, b, true, flags);
    case 0x08: return (a & ~f.sign()) | (b & f.sign());
    case 0x09: return (a & ~f.sign()) | (~b & f.sign());
    case 0x0a: return a ^ (b & f.sign());
    case 0x2c: return fused(f, b, a, d, mode, flags);
    case 0x2d: return fused(f, negate(f, b), a, negate(f, d), mode, flags);
    case 0x2e: return fused(f, b, a, negate(f, d), mode, flags);
    case 0x2f: return fused(f, negate(f, b), a, d, mode, flags);
    case 0x28: return fused(f, b, d, a, mode, flags);
    case 0x29: return fused(f, negate(f, b), d, negate(f, a), mode, flags);
    case 0x2a: return fused(f, b, d, negate(f, a), mode, flags);
    case 0x2b: return fused(f, negate(f, b), d, a, mode, flags);
    default: return 0;
  }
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
  if (ops.frm > 4) return illegal(insn);
  const unsigned width = unsigned(sew());
  const int lmul = lmul_log2();
  auto fp_width = [&](unsigned w) { return w == 32 || (w == 64 && config.elen == 64); };
  auto group_of = [](int emul) { return emul > 0 ? 1u << emul : 1u; };
  auto aligned_to = [&](unsigned reg, int emul) { return reg % group_of(emul) == 0; };
  auto overlapping = [&](unsigned a, int a_emul, unsigned b, int b_emul) {
    return a < b + group_of(b_emul) && b < a + group_of(a_emul);
  };
  // A narrower source may overlap a wider destination only in its highest part.
  auto narrow_source_ok = [&](unsigned dst, int dst_emul, unsigned src, int src_emul) {
    if (!overlapping(dst, dst_emul, src, src_emul)) return true;
    if (src_emul < 0) return false;
    return src + group_of(src_emul) == dst + group_of(dst_emul);
  };
  const unsigned mode = ops.frm;
  const uint64_t end = std::min(vl, limit);
  auto active = [&](uint64_t i) { return vm || mask_bit(0, i); };
  auto finish = [&](unsigned flags, bool is_fp) {
    out.fflags = flags;
    out.is_fp = is_fp;
    out.stopped = limit < vl && vstart < vl;
    vstart = out.stopped ? std::max(vstart, limit) : 0;
    return out;
  };

  // NaN-boxed scalar operand of the given width
  auto scalar_of = [&](unsigned w) -> uint64_t {
    if (w == 64) return ops.rs1;
    return (ops.rs1 >> 32) == 0xffffffffull ? (ops.rs1 & 0xffffffffull) : FP32.canonical();
  };

  // WIDENING ARITHMETIC AND REDUCTIONS
  if (f6 >= 0x30) {
    const bool reduction = !scalar && (f6 == 0x31 || f6 == 0x33);
    bool valid = false;
    switch (f6) {
      case 0x30: case 0x32: case 0x34: case 0x36: case 0x38:
      case 0x3c: case 0x3d: case 0x3e: case 0x3f:
        valid = true;
        break;
      case 0x31: case 0x33: valid = !scalar && config.has_perm; break;
      default: break;
    }
    if (!valid || !fp_width(width) || !fp_width(2 * width)) return illegal(insn);
    const Format &narrow = format_of(width);
    const Format &wide = format_of(2 * width);
    unsigned flags = 0;

    if (reduction) {
      if (vstart != 0) return illegal(insn);
      if (!aligned_to(vs2, lmul)) return illegal(insn);
      if (vl == 0) return finish(0, true);
      const bool in_tree = f6 == 0x31 && !config.float_sum_in_order;
      std::vector<uint64_t> leaves;
      std::vector<bool> present;
      for (uint64_t i = 0; i < vl; ++i) {
        const uint64_t value = element(vs2, i, width);
        present.push_back(active(i));
        if (!active(i)) leaves.push_back(0);
        else if (in_tree) leaves.push_back(widen_keeping_kind(value));
        else leaves.push_back(convert(narrow, wide, value, mode, flags));
      }
      const uint64_t start = element(vs1, 0, 2 * width);
      uint64_t result;
      if (f6 == 0x33) {
        result = start;
        for (uint64_t i = 0; i < vl; ++i)
          if (present[i]) result = add(wide, result, leaves[i], mode, flags);
      } else if (in_tree) {
        result = tree_reduce(wide.width, width, REDUCE_SUM, start, leaves, present, mode, flags);
      } else {
        result = in_order_sum(wide.width, start, leaves, present, mode, flags);
      }
      set_element(vd, 0, 2 * width, result);
      vstart = 0;
      out.fflags = flags;
      out.is_fp = true;
      return out;
    }

    if (lmul >= 3) return illegal(insn);
    const int wide_emul = lmul + 1;
    const bool wide_source = f6 == 0x34 || f6 == 0x36;
    if (!aligned_to(vd, wide_emul) || !aligned_to(vs2, wide_source ? wide_emul : lmul)) return illegal(insn);
    if (!scalar && !aligned_to(vs1, lmul)) return illegal(insn);
    if (!vm && vd == 0) return illegal(insn);
    if (!wide_source && !narrow_source_ok(vd, wide_emul, vs2, lmul)) return illegal(insn);
    if (!scalar && !narrow_source_ok(vd, wide_emul, vs1, lmul)) return illegal(insn);

    for (uint64_t i = vstart; i < end; ++i) {
      if (!active(i)) continue;
      const uint64_t a = wide_source ? element(vs2, i, 2 * width)
                                     : convert(narrow, wide, element(vs2, i, width), mode, flags);
      const uint64_t b = convert(narrow, wide, scalar ? scalar_of(width) : element(vs1, i, width), mode, flags);
      const uint64_t d = element(vd, i, 2 * width);
      unsigned op = 0;
      switch (f6) {
        case 0x30: case 0x34: op = 0x00; break;
        case 0x32: case 0x36: op = 0x02; break;
        case 0x38: op = 0x24; break;
        default: op = f6 - 0x10; break;
      }
      set_element(vd, i, 2 * width, arithmetic(wide, op, a, b, d, mode, flags));
    }
    return finish(flags, true);
  }

  // CONVERSIONS
  if (f6 == 0x12 && !scalar) {
    const unsigned code = vs1;
    const bool widen = code >= 0x08 && code < 0x10;
    const bool narrow = code >= 0x10 && code < 0x18;
    const unsigned op = code & 7;
    bool valid = false;
    unsigned source_width = width;
    unsigned result_width = width;
    bool float_source = false;
    bool float_result = false;
    if (widen) {
      result_width = 2 * width;
      if (op <= 1 || op >= 6) float_source = true;
      else if (op <= 3) float_result = true;
      else float_source = float_result = true;
      valid = op != 5;
    } else if (narrow) {
      source_width = 2 * width;
      if (op <= 1 || op >= 6) float_source = true;
      else if (op <= 3) float_result = true;
      else float_source = float_result = true;
      valid = true;
    } else {
      if (op <= 1 || op >= 6) float_source = true;
      else float_result = true;
      valid = op != 4 && op != 5;
    }
    if (!valid) return illegal(insn);
    if (source_width > config.elen || result_width > config.elen) return illegal(insn);
    if (float_source && !fp_width(source_width)) return illegal(insn);
    if (float_result && !fp_width(result_width)) return illegal(insn);
    if ((widen || narrow) && lmul >= 3) return illegal(insn);
    const int source_emul = narrow ? lmul + 1 : lmul;
    const int result_emul = widen ? lmul + 1 : lmul;
    if (!aligned_to(vd, result_emul) || !aligned_to(vs2, source_emul)) return illegal(insn);
    if (!vm && vd == 0) return illegal(insn);
    if (widen && !narrow_source_ok(vd, result_emul, vs2, source_emul)) return illegal(insn);
    if (narrow && vd != vs2 && overlapping(vd, result_emul, vs2, source_emul)) return illegal(insn);

    const bool to_zero = op == 6 || op == 7;
    const bool is_signed = op & 1;
    unsigned flags = 0;
    for (uint64_t i = vstart; i < end; ++i) {
      if (!active(i)) continue;
      const uint64_t a = element(vs2, i, source_width);
      uint64_t result = 0;
      if (float_source && float_result) {
        const unsigned rounding = (narrow && op == 5) ? unsigned(ROD) : mode;
        result = convert(format_of(source_width), format_of(result_width), a, rounding, flags);
      } else if (float_source) {
        result = to_integer(format_of(source_width), a, is_signed, result_width, to_zero ? unsigned(RTZ) : mode, flags);
      } else {
        result = from_integer(format_of(result_width), a, is_signed, source_width, mode, flags);
      }
      set_element(vd, i, result_width, result);
    }
    return finish(flags, true);
  }

  // Every other operation works on SEW-wide floats
  if (!fp_width(width)) return illegal(insn);
  const Format &fmt = format_of(width);
  const uint64_t scalar_bits = scalar_of(width);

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
    case 0x13: valid = !scalar && (vs1 == 0x00 || vs1 == 0x04 || vs1 == 0x05 || vs1 == 0x10); break;
    case 0x17: valid = scalar && (!vm || vs2 == 0); break;
    case 0x10: valid = config.has_perm && ((!scalar && vs1 == 0 && vm) || (scalar && vs2 == 0 && vm)); break;
    case 0x0e: case 0x0f: valid = scalar && config.has_perm; break;
    case 0x01: case 0x03: case 0x05: case 0x07: valid = !scalar && config.has_perm; break;
    default: break;
  }
  if (!valid) return illegal(insn);

  // REDUCTIONS
  if (!scalar && (f6 == 0x01 || f6 == 0x03 || f6 == 0x05 || f6 == 0x07)) {
    if (vstart != 0) return illegal(insn);
    if (!aligned_to(vs2, lmul)) return illegal(insn);
    if (vl == 0) return finish(0, true);
    uint64_t acc = element(vs1, 0, width);
    unsigned flags = 0;
    std::vector<uint64_t> leaves;
    std::vector<bool> present;
    for (uint64_t i = 0; i < vl; ++i) {
      present.push_back(active(i));
      leaves.push_back(element(vs2, i, width));
    }
    if (f6 == 0x03) {
      for (uint64_t i = 0; i < vl; ++i)
        if (present[i]) acc = add(fmt, acc, leaves[i], mode, flags);
    } else if (f6 == 0x01 && config.float_sum_in_order) {
      acc = in_order_sum(width, acc, leaves, present, mode, flags);
    } else {
      const unsigned op = f6 == 0x01 ? REDUCE_SUM : f6 == 0x05 ? REDUCE_MIN : REDUCE_MAX;
      acc = tree_reduce(width, width, op, acc, leaves, present, mode, flags);
    }
    set_element(vd, 0, width, acc);
    vstart = 0;
    out.fflags = flags;
    out.is_fp = true;
    return out;
  }

  // SLIDES BY ONE
  if (f6 == 0x0e || f6 == 0x0f) {
    if (!aligned_to(vd, lmul) || !aligned_to(vs2, lmul) || (!vm && vd == 0)) return illegal(insn);
    const bool up = f6 == 0x0e;
    if (up && overlapping(vd, lmul, vs2, lmul)) return illegal(insn);
    const std::vector<uint8_t> source = vreg;
    auto source_element = [&](uint64_t index) {
      uint64_t value = 0;
      for (unsigned b = 0; b < width / 8; ++b) value |= uint64_t(source[vs2 * vlenb + index * width / 8 + b]) << (8 * b);
      return value;
    };
    for (uint64_t i = vstart; i < end; ++i) {
      if (!active(i)) continue;
      if (up)
        set_element(vd, i, width, i == 0 ? scalar_bits : source_element(i - 1));
      else
        set_element(vd, i, width, i + 1 == vl ? scalar_bits : source_element(i + 1));
    }
    return finish(0, false);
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
  const bool unary = f6 == 0x13;
  if (!mask_dst && !aligned_to(vd, lmul)) return illegal(insn);
  if (!aligned_to(vs2, lmul) || (!scalar && !unary && !aligned_to(vs1, lmul))) return illegal(insn);
  if (!mask_dst && !vm && vd == 0) return illegal(insn);
  if (mask_dst) {
    auto overlaps = [&](unsigned src) { return vd != src && overlapping(vd, 0, src, lmul); };
    if (overlaps(vs2) || (!scalar && overlaps(vs1))) return illegal(insn);
  }

  unsigned flags = 0;
  for (uint64_t i = vstart; i < end; ++i) {
    if (f6 == 0x17) {
      set_element(vd, i, width, active(i) ? scalar_bits : element(vs2, i, width));
      continue;
    }
    if (!active(i)) continue;
    const uint64_t a = element(vs2, i, width);
    if (mask_dst) {
      const uint64_t b = scalar ? scalar_bits : element(vs1, i, width);
      set_mask_bit(vd, i, compare(fmt, f6, a, b, flags));
      continue;
    }
    uint64_t result = 0;
    if (unary) {
      switch (vs1) {
        case 0x00: result = square_root(fmt, a, mode, flags); break;
        case 0x04: result = reciprocal_root_estimate(fmt, a, flags); break;
        case 0x05: result = reciprocal_estimate(fmt, a, mode, flags); break;
        default: result = classify(fmt, a); break;
      }
    } else {
      const uint64_t b = scalar ? scalar_bits : element(vs1, i, width);
      result = arithmetic(fmt, f6, a, b, element(vd, i, width), mode, flags);
    }
    set_element(vd, i, width, result);
  }
  return finish(flags, true);
}

// Unordered reductions in the order of the permute unit. Every lane has one
// adder stream per element slot (one per lane when widening), each stream
// folds its entries into four partial values by entry number mod 4, and the
// partials, streams and lanes are then combined in a fixed pairwise tree.
// Combining with an absent value performs no operation, so it raises no flag.
uint64_t RefModel::tree_reduce(unsigned width, unsigned source_width, unsigned op, uint64_t start,
                               const std::vector<uint64_t> &leaves, const std::vector<bool> &present, unsigned mode,
                               unsigned &flags) const {
  struct Partial {
    uint64_t value = 0;
    bool here = false;
  };
  const Format &f = format_of(width);
  auto combine = [&](const Partial &a, const Partial &b) {
    if (!a.here) return b;
    if (!b.here) return a;
    const uint64_t value =
        op == REDUCE_SUM ? add(f, a.value, b.value, mode, flags) : min_max(f, a.value, b.value, op == REDUCE_MAX, flags);
    return Partial{value, true};
  };
  auto pairwise = [&](std::vector<Partial> level) {
    while (level.size() > 1) {
      std::vector<Partial> next;
      for (size_t i = 0; i < level.size(); i += 2) next.push_back(combine(level[i], level[i + 1]));
      level.swap(next);
    }
    return level[0];
  };

  // Streams
  const unsigned lanes = config.lanes;
  const unsigned slots = config.elen / source_width;
  const bool widening = width != source_width;
  const unsigned streams = widening ? 1 : slots;
  std::vector<std::vector<Partial>> partials(lanes * streams, std::vector<Partial>(4));
  for (size_t i = 0; i < leaves.size(); ++i) {
    if (!present[i]) continue;
    const size_t group = i / (lanes * slots);
    const unsigned lane = unsigned(i % (lanes * slots)) / slots;
    const unsigned slot = unsigned(i % slots);
    const size_t entry = widening ? slots * group + slot : group;
    Partial &partial = partials[lane * streams + (widening ? 0 : slot)][entry % 4];
    partial = combine(partial, Partial{leaves[i], true});
  }

  // Combine tree
  std::vector<Partial> lane_results;
  for (unsigned lane = 0; lane < lanes; ++lane) {
    std::vector<Partial> stream_results;
    for (unsigned stream = 0; stream < streams; ++stream) stream_results.push_back(pairwise(partials[lane * streams + stream]));
    lane_results.push_back(pairwise(stream_results));
  }
  const Partial total = pairwise(lane_results);
  if (!total.here) return start;
  return combine(Partial{start, true}, total).value;
}

// The same sum in element order, as Spike forms it. With no active element
// Spike adds the identity to the scalar, so a NaN scalar comes out canonical
// and a signaling one raises NV.
uint64_t RefModel::in_order_sum(unsigned width, uint64_t start, const std::vector<uint64_t> &leaves,
                                const std::vector<bool> &present, unsigned mode, unsigned &flags) const {
  const Format &f = format_of(width);
  if (std::find(present.begin(), present.end(), true) == present.end()) {
    const Value scalar = unpack(f, start);
    if (scalar.kind != Value::NAN_VALUE) return start;
    if (scalar.signaling) flags |= FLAG_NV;
    return f.canonical();
  }
  uint64_t result = start;
  for (size_t i = 0; i < leaves.size(); ++i)
    if (present[i]) result = add(f, result, leaves[i], mode, flags);
  return result;
}

}  // namespace pv
