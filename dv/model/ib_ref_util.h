// ib_ref_util.h: bit-field functions, immediate decoders and the bit-manipulation functions of the
// reference model, written from the RISC-V Unprivileged specification (RV32I base formats, the
// M, B (Zba, Zbb, Zbs), Zbkb and Zicond chapters).
#ifndef IB_REF_UTIL_H
#define IB_REF_UTIL_H

#include <cstdint>

namespace ibref {

// Bits [hi:lo] of v, right-aligned.
inline uint32_t bits(uint32_t v, unsigned hi, unsigned lo) {
  const unsigned w = hi - lo + 1;
  const uint32_t m = w >= 32 ? 0xffffffffu : ((1u << w) - 1u);
  return (v >> lo) & m;
}
inline uint32_t bit(uint32_t v, unsigned n) { return (v >> n) & 1u; }

// Sign-extends the low `width` bits of v.
inline uint32_t sext(uint32_t v, unsigned width) {
  const uint32_t m = 1u << (width - 1);
  v &= (width >= 32) ? 0xffffffffu : ((1u << width) - 1u);
  return (v ^ m) - m;
}

// Immediates of the 32-bit instruction formats.
inline uint32_t imm_i(uint32_t i) { return sext(i >> 20, 12); }
inline uint32_t imm_s(uint32_t i) { return sext((bits(i, 31, 25) << 5) | bits(i, 11, 7), 12); }
inline uint32_t imm_b(uint32_t i) {
  return sext((bit(i, 31) << 12) | (bit(i, 7) << 11) | (bits(i, 30, 25) << 5) |
                  (bits(i, 11, 8) << 1),
              13);
}
inline uint32_t imm_u(uint32_t i) { return i & 0xfffff000u; }
inline uint32_t imm_j(uint32_t i) {
  return sext((bit(i, 31) << 20) | (bits(i, 19, 12) << 12) | (bit(i, 20) << 11) |
                  (bits(i, 30, 21) << 1),
              21);
}

// Zbb
inline uint32_t clz32(uint32_t v) {
  uint32_t n = 0;
  for (int b = 31; b >= 0 && !((v >> b) & 1u); --b) ++n;
  return n;
}
inline uint32_t ctz32(uint32_t v) {
  uint32_t n = 0;
  for (unsigned b = 0; b < 32 && !((v >> b) & 1u); ++b) ++n;
  return n;
}
inline uint32_t cpop32(uint32_t v) {
  uint32_t n = 0;
  for (unsigned b = 0; b < 32; ++b) n += (v >> b) & 1u;
  return n;
}
inline uint32_t rol32(uint32_t v, uint32_t s) {
  s &= 31;
  return s == 0 ? v : ((v << s) | (v >> (32 - s)));
}
inline uint32_t ror32(uint32_t v, uint32_t s) {
  s &= 31;
  return s == 0 ? v : ((v >> s) | (v << (32 - s)));
}
inline uint32_t orc_b(uint32_t v) {
  uint32_t r = 0;
  for (unsigned b = 0; b < 4; ++b) {
    if ((v >> (8 * b)) & 0xffu) r |= 0xffu << (8 * b);
  }
  return r;
}
inline uint32_t rev8(uint32_t v) {
  return (v >> 24) | ((v >> 8) & 0x0000ff00u) | ((v << 8) & 0x00ff0000u) | (v << 24);
}

// Zbkb
inline uint32_t brev8(uint32_t v) {
  uint32_t r = 0;
  for (unsigned b = 0; b < 4; ++b) {
    for (unsigned k = 0; k < 8; ++k) {
      if ((v >> (8 * b + k)) & 1u) r |= 1u << (8 * b + 7 - k);
    }
  }
  return r;
}
// zip: bit i of the low half goes to bit 2i, bit i of the high half to bit 2i + 1.
inline uint32_t zip32(uint32_t v) {
  uint32_t r = 0;
  for (unsigned i = 0; i < 16; ++i) {
    r |= ((v >> i) & 1u) << (2 * i);
    r |= ((v >> (i + 16)) & 1u) << (2 * i + 1);
  }
  return r;
}
// unzip: the inverse of zip.
inline uint32_t unzip32(uint32_t v) {
  uint32_t r = 0;
  for (unsigned i = 0; i < 16; ++i) {
    r |= ((v >> (2 * i)) & 1u) << i;
    r |= ((v >> (2 * i + 1)) & 1u) << (i + 16);
  }
  return r;
}

// Expands a 16-bit RV32C instruction into its 32-bit equivalent. Returns false for reserved
// encodings and for encodings of extensions the core does not implement (D, Zcb, custom; F
// unless f_ext: C.FLW, C.FSW, C.FLWSP, C.FSWSP expand to FLW and FSW).
// HINT encodings are valid and expand to their base instruction (rd = x0 or a zero shift).
bool rvc_expand(uint32_t c, uint32_t* out, bool f_ext = false);

// 32-bit encoders of the base formats (used by the expander and the unit tests).
inline uint32_t enc_r(uint32_t f7, uint32_t rs2, uint32_t rs1, uint32_t f3, uint32_t rd,
                      uint32_t opc) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
}
inline uint32_t enc_i(uint32_t imm, uint32_t rs1, uint32_t f3, uint32_t rd, uint32_t opc) {
  return ((imm & 0xfffu) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | opc;
}
inline uint32_t enc_s(uint32_t imm, uint32_t rs2, uint32_t rs1, uint32_t f3, uint32_t opc) {
  return (bits(imm, 11, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
         (bits(imm, 4, 0) << 7) | opc;
}
inline uint32_t enc_b(uint32_t imm, uint32_t rs2, uint32_t rs1, uint32_t f3, uint32_t opc) {
  return (bit(imm, 12) << 31) | (bits(imm, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) |
         (f3 << 12) | (bits(imm, 4, 1) << 8) | (bit(imm, 11) << 7) | opc;
}
inline uint32_t enc_u(uint32_t imm, uint32_t rd, uint32_t opc) {
  return (imm & 0xfffff000u) | (rd << 7) | opc;
}
inline uint32_t enc_j(uint32_t imm, uint32_t rd, uint32_t opc) {
  return (bit(imm, 20) << 31) | (bits(imm, 10, 1) << 21) | (bit(imm, 11) << 20) |
         (bits(imm, 19, 12) << 12) | (rd << 7) | opc;
}

// Major opcodes.
constexpr uint32_t kOpLoad = 0x03;
constexpr uint32_t kOpMiscMem = 0x0f;
constexpr uint32_t kOpImm = 0x13;
constexpr uint32_t kOpAuipc = 0x17;
constexpr uint32_t kOpStore = 0x23;
constexpr uint32_t kOpAmo = 0x2f;
constexpr uint32_t kOpOp = 0x33;
constexpr uint32_t kOpLui = 0x37;
constexpr uint32_t kOpBranch = 0x63;
constexpr uint32_t kOpJalr = 0x67;
constexpr uint32_t kOpJal = 0x6f;
constexpr uint32_t kOpSystem = 0x73;
constexpr uint32_t kOpLoadFp = 0x07;
constexpr uint32_t kOpStoreFp = 0x27;
constexpr uint32_t kOpMadd = 0x43;
constexpr uint32_t kOpMsub = 0x47;
constexpr uint32_t kOpNmsub = 0x4b;
constexpr uint32_t kOpNmadd = 0x4f;
constexpr uint32_t kOpFp = 0x53;

}  // namespace ibref

#endif  // IB_REF_UTIL_H
