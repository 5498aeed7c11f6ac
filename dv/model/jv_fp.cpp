#include "jv_model.h"

namespace jv {
namespace {

constexpr unsigned kFlagNx = 1u << 0;
constexpr unsigned kFlagUf = 1u << 1;
constexpr unsigned kFlagOf = 1u << 2;
constexpr unsigned kFlagNv = 1u << 4;

constexpr unsigned kRmRne = 0;
constexpr unsigned kRmRtz = 1;
constexpr unsigned kRmRdn = 2;
constexpr unsigned kRmRup = 3;
constexpr unsigned kRmRmm = 4;

constexpr int kExpBias = 127;
constexpr int kExpMin = -126;
constexpr int kExpFieldMax = 255;
constexpr int kFp32Precision = 24;
constexpr int kBf16Precision = 8;

constexpr uint32_t kFp32Nan = 0x7FC00000u;
constexpr uint16_t kBf16Nan = 0x7FC0u;

// significands are aligned with their top bit here, leaving room for a carry
constexpr int kAlignTop = 61;

struct Unpacked {
  bool sign;
  bool zero;
  bool inf;
  bool nan;
  bool snan;
  uint64_t sig;
  int exp;
};

Unpacked unpack32(uint32_t x) {
  Unpacked u{};
  unsigned field = (x >> 23) & 0xFFu;
  uint32_t fraction = x & 0x7FFFFFu;
  u.sign = (x >> 31) != 0;
  if (field == 0xFFu) {
    u.inf = fraction == 0;
    u.nan = fraction != 0;
    u.snan = u.nan && !(fraction & 0x400000u);
  } else if (field == 0) {
    u.zero = fraction == 0;
    u.sig = fraction;
    u.exp = kExpMin - (kFp32Precision - 1);
  } else {
    u.sig = fraction | 0x800000u;
    u.exp = static_cast<int>(field) - kExpBias - (kFp32Precision - 1);
  }
  return u;
}

int top_bit(uint64_t x) {
  int n = 63;
  while (!((x >> n) & 1u)) --n;
  return n;
}

uint64_t shift_right_jam(uint64_t x, int n) {
  if (n <= 0) return x;
  if (n >= 64) return x != 0;
  return (x >> n) | ((x & ((uint64_t{1} << n) - 1)) != 0 ? 1u : 0u);
}

// round the magnitude sig * 2^exp to a count of quanta of 2^quantum_exp
uint64_t round_to_quantum(bool sign, uint64_t sig, int exp, int quantum_exp, unsigned rm,
                          bool* inexact) {
  int shift = quantum_exp - exp;
  if (shift <= 0) {
    *inexact = false;
    return sig << -shift;
  }

  uint64_t kept = 0;
  bool round_bit = false;
  bool sticky = false;
  if (shift > 64) {
    sticky = sig != 0;
  } else if (shift == 64) {
    round_bit = (sig >> 63) != 0;
    sticky = (sig & ~(uint64_t{1} << 63)) != 0;
  } else {
    kept = sig >> shift;
    round_bit = ((sig >> (shift - 1)) & 1u) != 0;
    sticky = (sig & ((uint64_t{1} << (shift - 1)) - 1)) != 0;
  }
  *inexact = round_bit || sticky;

  bool up = false;
  switch (rm) {
    case kRmRne: up = round_bit && (sticky || (kept & 1u)); break;
    case kRmRtz: up = false; break;
    case kRmRdn: up = sign && *inexact; break;
    case kRmRup: up = !sign && *inexact; break;
    case kRmRmm: up = round_bit; break;
    default: up = false; break;
  }
  return kept + (up ? 1u : 0u);
}

// Round sign * sig * 2^exp (sig nonzero) into a format with the fp32 exponent range and the given
// precision, and return its bit pattern with precision - 1 fraction bits.
uint32_t round_pack(bool sign, uint64_t sig, int exp, unsigned rm, int precision, unsigned* flags) {
  const int magnitude_exp = top_bit(sig) + exp;
  const uint64_t normal_count = uint64_t{1} << (precision - 1);
  const uint64_t carry_count = uint64_t{1} << precision;
  const int fraction_bits = precision - 1;
  const uint32_t sign_bit = (sign ? 1u : 0u) << (fraction_bits + 8);
  bool inexact = false;

  // tininess after rounding, as if the exponent range were unbounded
  bool tiny = magnitude_exp < kExpMin;
  if (magnitude_exp == kExpMin - 1) {
    bool unbounded_inexact = false;
    uint64_t unbounded = round_to_quantum(sign, sig, exp, magnitude_exp - fraction_bits, rm,
                                          &unbounded_inexact);
    tiny = unbounded < carry_count;
  }

  int quantum_exp = (magnitude_exp < kExpMin ? kExpMin : magnitude_exp) - fraction_bits;
  uint64_t count = round_to_quantum(sign, sig, exp, quantum_exp, rm, &inexact);
  if (count == carry_count) {
    count >>= 1;
    ++quantum_exp;
  }

  unsigned result_flags = 0;
  if (inexact) result_flags |= kFlagNx;
  if (tiny && inexact) result_flags |= kFlagUf;

  uint32_t field = 0;
  uint32_t fraction = static_cast<uint32_t>(count);
  if (count >= normal_count) {
    field = static_cast<uint32_t>(quantum_exp + fraction_bits + kExpBias);
    fraction = static_cast<uint32_t>(count - normal_count);
  }

  if (count >= normal_count && quantum_exp + fraction_bits + kExpBias >= kExpFieldMax) {
    bool to_infinity = rm == kRmRne || rm == kRmRmm || (rm == kRmRup && !sign) ||
                       (rm == kRmRdn && sign);
    *flags = kFlagOf | kFlagNx;
    if (to_infinity) return sign_bit | (static_cast<uint32_t>(kExpFieldMax) << fraction_bits);
    return sign_bit | (static_cast<uint32_t>(kExpFieldMax - 1) << fraction_bits) |
           static_cast<uint32_t>(normal_count - 1);
  }

  *flags = result_flags;
  return sign_bit | (field << fraction_bits) | fraction;
}

uint32_t zero32(bool sign) { return sign ? 0x80000000u : 0u; }

}  // namespace

uint32_t fma32(uint32_t a, uint32_t b, uint32_t c, unsigned rm, unsigned* flags) {
  unsigned scratch = 0;
  if (!flags) flags = &scratch;
  *flags = 0;
  const Unpacked ua = unpack32(a);
  const Unpacked ub = unpack32(b);
  const Unpacked uc = unpack32(c);
  const bool product_sign = ua.sign != ub.sign;

  // nan and invalid cases
  const bool inf_times_zero = (ua.inf && ub.zero) || (ua.zero && ub.inf);
  if (ua.snan || ub.snan || uc.snan || inf_times_zero) *flags = kFlagNv;
  if (ua.nan || ub.nan || uc.nan || inf_times_zero) return kFp32Nan;

  // infinities
  if (ua.inf || ub.inf) {
    if (uc.inf && uc.sign != product_sign) {
      *flags = kFlagNv;
      return kFp32Nan;
    }
    return zero32(product_sign) | 0x7F800000u;
  }
  if (uc.inf) return c;

  // zero product
  if (ua.zero || ub.zero) {
    if (!uc.zero) return c;
    if (uc.sign == product_sign) return zero32(product_sign);
    return zero32(rm == kRmRdn);
  }

  uint64_t product_sig = ua.sig * ub.sig;
  int product_exp = ua.exp + ub.exp;
  if (uc.zero) return round_pack(product_sign, product_sig, product_exp, rm, kFp32Precision, flags);

  // exact sum of the aligned product and addend
  int product_shift = kAlignTop - top_bit(product_sig);
  product_sig <<= product_shift;
  product_exp -= product_shift;
  uint64_t addend_sig = uc.sig;
  int addend_exp = uc.exp;
  int addend_shift = kAlignTop - top_bit(addend_sig);
  addend_sig <<= addend_shift;
  addend_exp -= addend_shift;

  bool big_sign = product_sign;
  uint64_t big_sig = product_sig;
  int big_exp = product_exp;
  bool small_sign = uc.sign;
  uint64_t small_sig = addend_sig;
  int small_exp = addend_exp;
  if (addend_exp > product_exp) {
    big_sign = uc.sign;
    big_sig = addend_sig;
    big_exp = addend_exp;
    small_sign = product_sign;
    small_sig = product_sig;
    small_exp = product_exp;
  }
  // the lowest bit collects what falls off, which keeps the rounding exact well above it
  small_sig = shift_right_jam(small_sig, big_exp - small_exp);

  bool sum_sign = big_sign;
  uint64_t sum_sig = 0;
  if (big_sign == small_sign) {
    sum_sig = big_sig + small_sig;
  } else if (big_sig >= small_sig) {
    sum_sig = big_sig - small_sig;
  } else {
    sum_sig = small_sig - big_sig;
    sum_sign = small_sign;
  }
  if (sum_sig == 0) return zero32(rm == kRmRdn);
  return round_pack(sum_sign, sum_sig, big_exp, rm, kFp32Precision, flags);
}

uint16_t narrow_bf16(uint32_t x, unsigned rm, unsigned* flags) {
  unsigned scratch = 0;
  if (!flags) flags = &scratch;
  *flags = 0;
  const Unpacked u = unpack32(x);
  if (u.nan) {
    if (u.snan) *flags = kFlagNv;
    return kBf16Nan;
  }
  if (u.inf || u.zero) return static_cast<uint16_t>(x >> 16);
  return static_cast<uint16_t>(round_pack(u.sign, u.sig, u.exp, rm, kBf16Precision, flags));
}

uint32_t widen_bf16(uint16_t x, unsigned* flags) {
  unsigned scratch = 0;
  if (!flags) flags = &scratch;
  *flags = 0;
  const Unpacked u = unpack32(static_cast<uint32_t>(x) << 16);
  if (u.nan) {
    if (u.snan) *flags = kFlagNv;
    return kFp32Nan;
  }
  return static_cast<uint32_t>(x) << 16;
}

}  // namespace jv
