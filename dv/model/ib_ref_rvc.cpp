// ib_ref_rvc.cpp: RV32C expansion, from the compressed-instruction chapter of the RISC-V
// Unprivileged specification (RVC instruction set listings for RV32).
#include "ib_ref_util.h"

namespace ibref {

namespace {

// Registers x8..x15 of the 3-bit fields rd', rs1', rs2'.
inline uint32_t creg(uint32_t f) { return 8u + (f & 7u); }

// CI-format 6-bit signed immediate: imm[5] = c[12], imm[4:0] = c[6:2].
inline uint32_t ci_imm6(uint32_t c) { return sext((bit(c, 12) << 5) | bits(c, 6, 2), 6); }

// CJ-format offset[11|4|9:8|10|6|7|3:1|5] = c[12|11|10:9|8|7|6|5:3|2].
inline uint32_t cj_imm(uint32_t c) {
  const uint32_t v = (bit(c, 12) << 11) | (bit(c, 11) << 4) | (bits(c, 10, 9) << 8) |
                     (bit(c, 8) << 10) | (bit(c, 7) << 6) | (bit(c, 6) << 7) |
                     (bits(c, 5, 3) << 1) | (bit(c, 2) << 5);
  return sext(v, 12);
}

// CB-format branch offset[8|4:3] = c[12|11:10], offset[7:6|2:1|5] = c[6:5|4:3|2].
inline uint32_t cb_imm(uint32_t c) {
  const uint32_t v = (bit(c, 12) << 8) | (bits(c, 11, 10) << 3) | (bits(c, 6, 5) << 6) |
                     (bits(c, 4, 3) << 1) | (bit(c, 2) << 5);
  return sext(v, 9);
}

// CL/CS-format word offset: uimm[5:3] = c[12:10], uimm[2] = c[6], uimm[6] = c[5].
inline uint32_t clw_imm(uint32_t c) {
  return (bits(c, 12, 10) << 3) | (bit(c, 6) << 2) | (bit(c, 5) << 6);
}

bool quadrant0(uint32_t c, uint32_t* out, bool f_ext) {
  const uint32_t f3 = bits(c, 15, 13);
  const uint32_t rdp = creg(bits(c, 4, 2));
  const uint32_t rs1p = creg(bits(c, 9, 7));
  switch (f3) {
    case 0: {  // C.ADDI4SPN: nzuimm[5:4|9:6|2|3] = c[12:11|10:7|6|5]
      const uint32_t imm = (bits(c, 12, 11) << 4) | (bits(c, 10, 7) << 6) | (bit(c, 6) << 2) |
                           (bit(c, 5) << 3);
      if (imm == 0) return false;  // reserved (includes the all-zero instruction)
      *out = enc_i(imm, 2, 0, rdp, kOpImm);
      return true;
    }
    case 2:  // C.LW
      *out = enc_i(clw_imm(c), rs1p, 2, rdp, kOpLoad);
      return true;
    case 6:  // C.SW
      *out = enc_s(clw_imm(c), rdp, rs1p, 2, kOpStore);
      return true;
    case 3:  // C.FLW (RV32): FLW rd', offset(rs1')
      if (!f_ext) return false;
      *out = enc_i(clw_imm(c), rs1p, 2, rdp, kOpLoadFp);
      return true;
    case 7:  // C.FSW (RV32): FSW rs2', offset(rs1')
      if (!f_ext) return false;
      *out = enc_s(clw_imm(c), rdp, rs1p, 2, kOpStoreFp);
      return true;
    default:  // C.FLD, reserved (100), C.FSD
      return false;
  }
}

bool quadrant1(uint32_t c, uint32_t* out) {
  const uint32_t f3 = bits(c, 15, 13);
  const uint32_t rd = bits(c, 11, 7);
  const uint32_t rdp = creg(bits(c, 9, 7));
  const uint32_t rs2p = creg(bits(c, 4, 2));
  switch (f3) {
    case 0:  // C.ADDI, C.NOP; rd = x0 or imm = 0 are HINTs
      *out = enc_i(ci_imm6(c), rd, 0, rd, kOpImm);
      return true;
    case 1:  // C.JAL (RV32)
      *out = enc_j(cj_imm(c), 1, kOpJal);
      return true;
    case 2:  // C.LI; rd = x0 is a HINT
      *out = enc_i(ci_imm6(c), 0, 0, rd, kOpImm);
      return true;
    case 3: {
      if (rd == 2) {  // C.ADDI16SP: nzimm[9] = c[12], nzimm[4|6|8:7|5] = c[6|5|4:3|2]
        const uint32_t v = (bit(c, 12) << 9) | (bit(c, 6) << 4) | (bit(c, 5) << 6) |
                           (bits(c, 4, 3) << 7) | (bit(c, 2) << 5);
        if (v == 0) return false;  // reserved
        *out = enc_i(sext(v, 10), 2, 0, 2, kOpImm);
        return true;
      }
      // C.LUI: nzimm[17] = c[12], nzimm[16:12] = c[6:2]; rd = x0 is a HINT
      const uint32_t v = (bit(c, 12) << 5) | bits(c, 6, 2);
      if (v == 0) return false;  // reserved
      *out = enc_u(sext(v, 6) << 12, rd, kOpLui);
      return true;
    }
    case 4: {
      const uint32_t f2 = bits(c, 11, 10);
      if (f2 == 0 || f2 == 1) {  // C.SRLI, C.SRAI; shamt[5] = 1 is not RV32C, shamt 0 a HINT
        if (bit(c, 12)) return false;
        const uint32_t shamt = bits(c, 6, 2);
        *out = enc_i((f2 == 1 ? 0x400u : 0u) | shamt, rdp, 5, rdp, kOpImm);
        return true;
      }
      if (f2 == 2) {  // C.ANDI
        *out = enc_i(ci_imm6(c), rdp, 7, rdp, kOpImm);
        return true;
      }
      if (bit(c, 12)) return false;  // C.SUBW / C.ADDW (RV64) and Zcb: not here
      switch (bits(c, 6, 5)) {
        case 0:  // C.SUB
          *out = enc_r(0x20, rs2p, rdp, 0, rdp, kOpOp);
          return true;
        case 1:  // C.XOR
          *out = enc_r(0x00, rs2p, rdp, 4, rdp, kOpOp);
          return true;
        case 2:  // C.OR
          *out = enc_r(0x00, rs2p, rdp, 6, rdp, kOpOp);
          return true;
        default:  // C.AND
          *out = enc_r(0x00, rs2p, rdp, 7, rdp, kOpOp);
          return true;
      }
    }
    case 5:  // C.J
      *out = enc_j(cj_imm(c), 0, kOpJal);
      return true;
    case 6:  // C.BEQZ
      *out = enc_b(cb_imm(c), 0, rdp, 0, kOpBranch);
      return true;
    default:  // C.BNEZ
      *out = enc_b(cb_imm(c), 0, rdp, 1, kOpBranch);
      return true;
  }
}

bool quadrant2(uint32_t c, uint32_t* out, bool f_ext) {
  const uint32_t f3 = bits(c, 15, 13);
  const uint32_t rd = bits(c, 11, 7);
  const uint32_t rs2 = bits(c, 6, 2);
  switch (f3) {
    case 0:  // C.SLLI; shamt[5] = 1 is not RV32C, rd = x0 or shamt 0 are HINTs
      if (bit(c, 12)) return false;
      *out = enc_i(rs2, rd, 1, rd, kOpImm);
      return true;
    case 2: {  // C.LWSP: uimm[5] = c[12], uimm[4:2|7:6] = c[6:4|3:2]; rd = x0 reserved
      if (rd == 0) return false;
      const uint32_t imm = (bit(c, 12) << 5) | (bits(c, 6, 4) << 2) | (bits(c, 3, 2) << 6);
      *out = enc_i(imm, 2, 2, rd, kOpLoad);
      return true;
    }
    case 4:
      if (!bit(c, 12)) {
        if (rs2 == 0) {  // C.JR; rs1 = x0 reserved
          if (rd == 0) return false;
          *out = enc_i(0, rd, 0, 0, kOpJalr);
          return true;
        }
        *out = enc_r(0, rs2, 0, 0, rd, kOpOp);  // C.MV; rd = x0 is a HINT
        return true;
      }
      if (rs2 == 0) {
        if (rd == 0) {  // C.EBREAK
          *out = 0x00100073u;
          return true;
        }
        *out = enc_i(0, rd, 0, 1, kOpJalr);  // C.JALR
        return true;
      }
      *out = enc_r(0, rs2, rd, 0, rd, kOpOp);  // C.ADD; rd = x0 is a HINT
      return true;
    case 6: {  // C.SWSP: uimm[5:2|7:6] = c[12:9|8:7]
      const uint32_t imm = (bits(c, 12, 9) << 2) | (bits(c, 8, 7) << 6);
      *out = enc_s(imm, rs2, 2, 2, kOpStore);
      return true;
    }
    case 3: {  // C.FLWSP (RV32): the C.LWSP offset; any rd (f0 included)
      if (!f_ext) return false;
      const uint32_t imm = (bit(c, 12) << 5) | (bits(c, 6, 4) << 2) | (bits(c, 3, 2) << 6);
      *out = enc_i(imm, 2, 2, rd, kOpLoadFp);
      return true;
    }
    case 7: {  // C.FSWSP (RV32): the C.SWSP offset
      if (!f_ext) return false;
      const uint32_t imm = (bits(c, 12, 9) << 2) | (bits(c, 8, 7) << 6);
      *out = enc_s(imm, rs2, 2, 2, kOpStoreFp);
      return true;
    }
    default:  // C.FLDSP, C.FSDSP
      return false;
  }
}

}  // namespace

bool rvc_expand(uint32_t c, uint32_t* out, bool f_ext) {
  c &= 0xffffu;
  switch (c & 3u) {
    case 0:
      return quadrant0(c, out, f_ext);
    case 1:
      return quadrant1(c, out);
    case 2:
      return quadrant2(c, out, f_ext);
    default:
      return false;  // not a compressed instruction
  }
}

}  // namespace ibref
