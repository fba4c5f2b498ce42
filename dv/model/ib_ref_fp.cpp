// ib_ref_fp.cpp: RV32F arithmetic in integer arithmetic (see ib_ref_fp.h for the sources).
// A finite nonzero value is held as an integer significand m and the weight 2^e of its last
// bit (value = m * 2^e); every result is formed exactly (or exactly up to a sticky bit ORed into
// the last bit of a significand of at least 40 bits) and rounded once by round_pack.
#include "ib_ref_fp.h"

namespace ibfp {

namespace {

using u128 = unsigned __int128;

// The last rounding of the last operation was a tie (guard bit set, nothing below it): for
// the bench's coverage only, no effect on results.
bool g_tie = false;

constexpr uint32_t kSign = 0x80000000u;
constexpr uint32_t kInf = 0x7f800000u;
constexpr uint32_t kMaxFinite = 0x7f7fffffu;

bool is_nan(uint32_t x) { return (x & 0x7fffffffu) > kInf; }
bool is_snan(uint32_t x) { return is_nan(x) && !(x & 0x00400000u); }
bool is_inf(uint32_t x) { return (x & 0x7fffffffu) == kInf; }
bool is_zero(uint32_t x) { return (x & 0x7fffffffu) == 0; }
bool sign_of(uint32_t x) { return (x >> 31) != 0; }

int bitlen64(uint64_t v) {
  int n = 0;
  while (v) {
    ++n;
    v >>= 1;
  }
  return n;
}

int bitlen128(u128 v) {
  int n = 0;
  while (v) {
    ++n;
    v >>= 1;
  }
  return n;
}

// Finite nonzero x as m * 2^e, m with its leading one at bit 23 (subnormals normalized).
void unpack(uint32_t x, uint64_t* m, int* e) {
  const uint32_t ef = (x >> 23) & 0xffu;
  const uint32_t f = x & 0x7fffffu;
  if (ef == 0) {
    uint64_t mm = f;
    int ee = -149;
    while (!(mm & 0x800000u)) {
      mm <<= 1;
      --ee;
    }
    *m = mm;
    *e = ee;
  } else {
    *m = f | 0x800000u;
    *e = static_cast<int>(ef) - 150;
  }
}

// Rounding increment of IEEE 754-2008 4.3 for the kept part, guard and sticky bits.
bool round_inc(unsigned rm, bool sign, bool lsb, bool g, bool s) {
  switch (rm) {
    case kRne:
      return g && (s || lsb);
    case kRtz:
      return false;
    case kRdn:
      return (g || s) && sign;
    case kRup:
      return (g || s) && !sign;
    default:  // kRmm
      return g;
  }
}

// sig shifted right by k (k >= 1) and rounded; *inexact when bits were lost.
uint64_t shr_round(uint64_t sig, int k, bool sign, unsigned rm, bool* inexact) {
  uint64_t kept;
  bool g;
  bool s;
  if (k < 64) {
    kept = sig >> k;
    g = ((sig >> (k - 1)) & 1u) != 0;
    s = (sig & ((uint64_t{1} << (k - 1)) - 1u)) != 0;
  } else if (k == 64) {
    kept = 0;
    g = (sig >> 63) != 0;
    s = (sig << 1) != 0;
  } else {
    kept = 0;
    g = false;
    s = sig != 0;
  }
  *inexact = g || s;
  g_tie = g && !s;
  return kept + (round_inc(rm, sign, (kept & 1u) != 0, g, s) ? 1u : 0u);
}

uint32_t overflow_result(unsigned rm, bool sign) {
  bool to_inf;
  switch (rm) {
    case kRne:
    case kRmm:
      to_inf = true;
      break;
    case kRup:
      to_inf = !sign;
      break;
    case kRdn:
      to_inf = sign;
      break;
    default:
      to_inf = false;
  }
  return (sign ? kSign : 0u) | (to_inf ? kInf : kMaxFinite);
}

// The nonzero value (-1)^sign * sig * 2^exp rounded to single precision. A sticky bit may be
// ORed into bit 0 of sig when sig has at least 27 significant bits.
uint32_t round_pack(bool sign, int exp, uint64_t sig, unsigned rm, uint32_t* fl) {
  const int lz = 64 - bitlen64(sig);
  sig <<= lz;
  exp -= lz;
  const int e_lead = exp + 63;  // weight of the leading bit (bit 63)
  // Rounding to 24 bits with unbounded exponent: overflow and tininess (after rounding).
  bool nx24 = false;
  const uint64_t r24 = shr_round(sig, 40, sign, rm, &nx24);
  const int e_round = e_lead + ((r24 >> 24) ? 1 : 0);
  const uint32_t s = sign ? kSign : 0u;
  if (e_round > 127) {
    *fl |= kOf | kNx;
    return overflow_result(rm, sign);
  }
  if (e_lead >= -126) {
    if (nx24) *fl |= kNx;
    // r24 carries the hidden bit (or 2^24 after a carry) into the exponent field.
    return s | ((static_cast<uint32_t>(e_lead + 126) << 23) + static_cast<uint32_t>(r24));
  }
  const bool tiny = e_round < -126;
  bool nx = false;
  const uint64_t r = shr_round(sig, -86 - e_lead, sign, rm, &nx);  // last bit weight 2^-149
  if (nx) {
    *fl |= kNx;
    if (tiny) *fl |= kUf;
  }
  return s | static_cast<uint32_t>(r);  // 2^23 is the least normal number
}

// 128-bit frame placement: m * 2^e at frame base (weight of bit 0), low bits jammed.
u128 place(uint64_t m, int e, int base) {
  const int sh = e - base;
  if (sh >= 0) return static_cast<u128>(m) << sh;
  const int r = -sh;
  if (r >= 128) return 1;
  const u128 v = static_cast<u128>(m);
  const u128 lost = v & ((static_cast<u128>(1) << r) - 1u);
  return (v >> r) | (lost != 0 ? 1u : 0u);
}

// (-1)^sp * a * b + (-1)^sc * c (or the product alone) rounded once.
FpResult fma_core(uint32_t a, uint32_t b, uint32_t c, bool neg_p, bool neg_c, bool has_c,
                  unsigned rm) {
  FpResult r;
  const bool snan = is_snan(a) || is_snan(b) || (has_c && is_snan(c));
  if ((is_inf(a) && is_zero(b)) || (is_zero(a) && is_inf(b))) {
    r.value = kCanonNan;
    r.flags = kNv;
    return r;
  }
  if (is_nan(a) || is_nan(b) || (has_c && is_nan(c))) {
    r.value = kCanonNan;
    r.flags = snan ? kNv : 0u;
    return r;
  }
  const bool sp = sign_of(a) ^ sign_of(b) ^ neg_p;
  const bool sc = sign_of(c) ^ neg_c;
  const bool p_inf = is_inf(a) || is_inf(b);
  if (p_inf) {
    if (has_c && is_inf(c) && sc != sp) {
      r.value = kCanonNan;
      r.flags = kNv;
      return r;
    }
    r.value = (sp ? kSign : 0u) | kInf;
    return r;
  }
  if (has_c && is_inf(c)) {
    r.value = (sc ? kSign : 0u) | kInf;
    return r;
  }
  const bool p_zero = is_zero(a) || is_zero(b);
  if (p_zero) {
    if (!has_c) {
      r.value = sp ? kSign : 0u;
    } else if (is_zero(c)) {
      // IEEE 754-2008 6.3: x + x keeps the sign; opposite signs give +0, -0 in RDN.
      const bool zs = (sp == sc) ? sp : (rm == kRdn);
      r.value = zs ? kSign : 0u;
    } else {
      r.value = (sc ? kSign : 0u) | (c & 0x7fffffffu);  // exact
    }
    return r;
  }
  uint64_t ma, mb;
  int ea, eb;
  unpack(a, &ma, &ea);
  unpack(b, &mb, &eb);
  const uint64_t mp = ma * mb;
  const int ep = ea + eb;
  if (!has_c || is_zero(c)) {
    r.value = round_pack(sp, ep, mp, rm, &r.flags);
    return r;
  }
  uint64_t mc;
  int ec;
  unpack(c, &mc, &ec);
  const int top_p = ep + bitlen64(mp) - 1;
  const int top_c = ec + 23;
  const int base = (top_p > top_c ? top_p : top_c) - 120;
  const u128 x = place(mp, ep, base);
  const u128 y = place(mc, ec, base);
  u128 sum;
  bool sign;
  if (sp == sc) {
    sum = x + y;
    sign = sp;
  } else if (x >= y) {
    sum = x - y;
    sign = sp;
  } else {
    sum = y - x;
    sign = sc;
  }
  if (sum == 0) {  // exact cancellation (no bit was jammed: the smaller lies near the larger)
    r.value = (rm == kRdn) ? kSign : 0u;
    return r;
  }
  const int n = bitlen128(sum);
  uint64_t sig;
  int exp = base;
  if (n > 64) {
    const int sh = n - 64;
    const u128 lost = sum & ((static_cast<u128>(1) << sh) - 1u);
    sig = static_cast<uint64_t>(sum >> sh) | (lost != 0 ? 1u : 0u);
    exp += sh;
  } else {
    sig = static_cast<uint64_t>(sum);
  }
  r.value = round_pack(sign, exp, sig, rm, &r.flags);
  return r;
}

FpResult fdiv(uint32_t a, uint32_t b, unsigned rm) {
  FpResult r;
  const bool s = sign_of(a) ^ sign_of(b);
  const uint32_t sb = s ? kSign : 0u;
  if (is_nan(a) || is_nan(b)) {
    r.value = kCanonNan;
    r.flags = (is_snan(a) || is_snan(b)) ? kNv : 0u;
    return r;
  }
  if ((is_inf(a) && is_inf(b)) || (is_zero(a) && is_zero(b))) {
    r.value = kCanonNan;
    r.flags = kNv;
    return r;
  }
  if (is_inf(a)) {
    r.value = sb | kInf;
    return r;
  }
  if (is_inf(b) || is_zero(a)) {
    r.value = sb;
    return r;
  }
  if (is_zero(b)) {
    r.value = sb | kInf;
    r.flags = kDz;
    return r;
  }
  uint64_t ma, mb;
  int ea, eb;
  unpack(a, &ma, &ea);
  unpack(b, &mb, &eb);
  const uint64_t num = ma << 40;
  const uint64_t q = num / mb;
  const uint64_t rem = num % mb;
  r.value = round_pack(s, ea - eb - 40, q | (rem != 0 ? 1u : 0u), rm, &r.flags);
  return r;
}

u128 isqrt128(u128 v) {
  u128 res = 0;
  u128 bit = static_cast<u128>(1) << 126;
  while (bit > v) bit >>= 2;
  while (bit != 0) {
    if (v >= res + bit) {
      v -= res + bit;
      res = (res >> 1) + bit;
    } else {
      res >>= 1;
    }
    bit >>= 2;
  }
  return res;
}

FpResult fsqrt(uint32_t a, unsigned rm) {
  FpResult r;
  if (is_nan(a)) {
    r.value = kCanonNan;
    r.flags = is_snan(a) ? kNv : 0u;
    return r;
  }
  if (is_zero(a)) {
    r.value = a;  // sqrt(-0) = -0
    return r;
  }
  if (sign_of(a)) {
    r.value = kCanonNan;
    r.flags = kNv;
    return r;
  }
  if (is_inf(a)) {
    r.value = a;
    return r;
  }
  uint64_t m;
  int e;
  unpack(a, &m, &e);
  if (e & 1) {
    m <<= 1;
    e -= 1;
  }
  const u128 big = static_cast<u128>(m) << 100;
  const u128 root = isqrt128(big);
  const bool exact = root * root == big;
  const uint64_t sig = static_cast<uint64_t>(root) | (exact ? 0u : 1u);
  r.value = round_pack(false, (e - 100) / 2, sig, rm, &r.flags);
  return r;
}

FpResult fcvt_to_int(uint32_t a, unsigned rm, bool uns) {
  FpResult r;
  r.dst_int = true;
  const bool s = sign_of(a);
  const uint32_t pos_sat = uns ? 0xffffffffu : 0x7fffffffu;
  const uint32_t neg_sat = uns ? 0u : 0x80000000u;
  if (is_nan(a)) {
    r.value = pos_sat;
    r.flags = kNv;
    return r;
  }
  if (is_inf(a)) {
    r.value = s ? neg_sat : pos_sat;
    r.flags = kNv;
    return r;
  }
  if (is_zero(a)) return r;
  uint64_t m;
  int e;
  unpack(a, &m, &e);
  uint64_t mag;
  bool nx = false;
  bool out = false;
  if (e >= 0) {
    if (e > 39) {
      out = true;
      mag = 0;
    } else {
      mag = m << e;
    }
  } else {
    mag = shr_round(m, -e, s, rm, &nx);
  }
  if (!out) {
    if (uns) {
      out = s ? (mag != 0) : (mag > 0xffffffffull);
    } else {
      out = s ? (mag > 0x80000000ull) : (mag > 0x7fffffffull);
    }
  }
  if (out) {
    r.value = s ? neg_sat : pos_sat;
    r.flags = kNv;
    g_tie = false;
    return r;
  }
  const uint32_t m32 = static_cast<uint32_t>(mag);
  r.value = s ? (0u - m32) : m32;
  r.flags = nx ? kNx : 0u;
  return r;
}

FpResult fcvt_from_int(uint32_t a, unsigned rm, bool uns) {
  FpResult r;
  const bool s = !uns && sign_of(a);
  const uint32_t mag = s ? (0u - a) : a;
  if (mag == 0) return r;
  r.value = round_pack(s, 0, mag, rm, &r.flags);
  return r;
}

// Total order key of non-NaN values with -0 below +0.
uint32_t order_key(uint32_t x) { return sign_of(x) ? ~x : (x | kSign); }

FpResult fminmax(uint32_t a, uint32_t b, bool max) {
  FpResult r;
  r.flags = (is_snan(a) || is_snan(b)) ? kNv : 0u;
  if (is_nan(a) && is_nan(b)) {
    r.value = kCanonNan;
  } else if (is_nan(a)) {
    r.value = b;
  } else if (is_nan(b)) {
    r.value = a;
  } else {
    const bool a_lt = order_key(a) < order_key(b);
    r.value = (a_lt != max) ? a : b;
    if (a == b) r.value = a;
  }
  return r;
}

FpResult fcmp(unsigned op, uint32_t a, uint32_t b) {
  FpResult r;
  r.dst_int = true;
  if (is_nan(a) || is_nan(b)) {
    const bool nv = (op == kFeq) ? (is_snan(a) || is_snan(b)) : true;
    r.flags = nv ? kNv : 0u;
    return r;
  }
  const bool both_zero = is_zero(a) && is_zero(b);
  const bool eq = (a == b) || both_zero;
  const bool lt = !both_zero && order_key(a) < order_key(b);
  if (op == kFeq) r.value = eq;
  if (op == kFlt) r.value = lt;
  if (op == kFle) r.value = lt || eq;
  return r;
}

}  // namespace

unsigned fp_class_bit(uint32_t x) {
  const bool s = sign_of(x);
  const uint32_t ef = (x >> 23) & 0xffu;
  if (is_nan(x)) return is_snan(x) ? 8u : 9u;
  if (is_inf(x)) return s ? 0u : 7u;
  if (is_zero(x)) return s ? 3u : 4u;
  if (ef == 0) return s ? 2u : 5u;
  return s ? 1u : 6u;
}

FpResult fp_exec(unsigned op, unsigned rm, uint32_t a, uint32_t b, uint32_t c) {
  constexpr uint32_t kOne = 0x3f800000u;
  FpResult r;
  g_tie = false;
  switch (op) {
    case kFmadd:
      return fma_core(a, b, c, false, false, true, rm);
    case kFmsub:
      return fma_core(a, b, c, false, true, true, rm);
    case kFnmsub:
      return fma_core(a, b, c, true, false, true, rm);
    case kFnmadd:
      return fma_core(a, b, c, true, true, true, rm);
    case kFadd:
      return fma_core(a, kOne, b, false, false, true, rm);
    case kFsub:
      return fma_core(a, kOne, b, false, true, true, rm);
    case kFmul:
      return fma_core(a, b, 0u, false, false, false, rm);
    case kFdiv:
      return fdiv(a, b, rm);
    case kFsqrt:
      return fsqrt(a, rm);
    case kFsgnj:
      r.value = (a & 0x7fffffffu) | (b & kSign);
      return r;
    case kFsgnjn:
      r.value = (a & 0x7fffffffu) | (~b & kSign);
      return r;
    case kFsgnjx:
      r.value = a ^ (b & kSign);
      return r;
    case kFmin:
      return fminmax(a, b, false);
    case kFmax:
      return fminmax(a, b, true);
    case kFeq:
    case kFlt:
    case kFle:
      return fcmp(op, a, b);
    case kFclass:
      r.value = 1u << fp_class_bit(a);
      r.dst_int = true;
      return r;
    case kFmvXW:
      r.value = a;
      r.dst_int = true;
      return r;
    case kFmvWX:
      r.value = a;
      return r;
    case kFcvtWS:
      return fcvt_to_int(a, rm, false);
    case kFcvtWuS:
      return fcvt_to_int(a, rm, true);
    case kFcvtSW:
      return fcvt_from_int(a, rm, false);
    case kFcvtSWu:
      return fcvt_from_int(a, rm, true);
    default:
      r.value = 0;
      r.flags = 0xffffffffu;  // not an operation
      return r;
  }
}

bool fp_last_tie() { return g_tie; }

const char* fp_op_name(unsigned op) {
  static const char* const kNames[kNumOps] = {
      "FMADD",   "FMSUB",   "FNMSUB",  "FNMADD", "FADD",     "FSUB",      "FMUL",      "FDIV",
      "FSQRT",   "FSGNJ",   "FSGNJN",  "FSGNJX", "FMIN",     "FMAX",      "FEQ",       "FLT",
      "FLE",     "FCLASS",  "FMV.X.W", "FMV.W.X", "FCVT.W.S", "FCVT.WU.S", "FCVT.S.W", "FCVT.S.WU"};
  return op < kNumOps ? kNames[op] : "?";
}

}  // namespace ibfp

// DPI-C entry of the FP unit bench (ib_ref_fp_dpi_pkg.sv): result, flags and destination kind.
extern "C" unsigned int ib_ref_fp_exec(unsigned int op, unsigned int rm, unsigned int a,
                                       unsigned int b, unsigned int c, unsigned int* flags,
                                       unsigned int* dst_int) {
  const ibfp::FpResult r = ibfp::fp_exec(op, rm, a, b, c);
  *flags = r.flags;
  *dst_int = r.dst_int ? 1u : 0u;
  return r.value;
}

// DPI-C: 1 when the delivered result of the last ib_ref_fp_exec was rounded from a tie.
extern "C" unsigned int ib_ref_fp_last_tie() { return ibfp::fp_last_tie() ? 1u : 0u; }
