// ib_insn_enc: RISC-V machine-code encoder (RV32IMAC, Zba, Zbb, Zbs, Zbkb, Zicond, Zicsr,
// Zifencei, RV32F) written from the RISC-V Unprivileged specification's base formats (R, R4, I,
// S, B, U, J) and the RVC formats. Immediates are taken as signed byte offsets or values; the
// caller keeps them in range (checked here).
class ib_insn_enc;

  // Major opcodes
  localparam bit [6:0] OpLoad = 7'b0000011;
  localparam bit [6:0] OpMiscMem = 7'b0001111;
  localparam bit [6:0] OpImm = 7'b0010011;
  localparam bit [6:0] OpAuipc = 7'b0010111;
  localparam bit [6:0] OpStore = 7'b0100011;
  localparam bit [6:0] OpOp = 7'b0110011;
  localparam bit [6:0] OpLui = 7'b0110111;
  localparam bit [6:0] OpBranch = 7'b1100011;
  localparam bit [6:0] OpJalr = 7'b1100111;
  localparam bit [6:0] OpJal = 7'b1101111;
  localparam bit [6:0] OpSystem = 7'b1110011;
  localparam bit [6:0] OpLoadFp = 7'b0000111;
  localparam bit [6:0] OpStoreFp = 7'b0100111;
  localparam bit [6:0] OpFp = 7'b1010011;
  localparam bit [6:0] OpMadd = 7'b1000011;  // FMSUB, FNMSUB, FNMADD: + 4, + 8, + 12

  static function void range_check(int value, int lo, int hi, string what);
    if (value < lo || value > hi)
      $fatal(1, "ib_insn_enc: %s %0d outside [%0d, %0d]", what, value, lo, hi);
  endfunction

  // Base formats
  static function bit [31:0] r_type(bit [6:0] f7, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                    bit [4:0] rd, bit [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] i_type(int imm, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd,
                                    bit [6:0] opc);
    bit [11:0] i = 12'(imm);
    range_check(imm, -2048, 2047, "I immediate");
    return {i, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] s_type(int imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3);
    bit [11:0] i = 12'(imm);
    range_check(imm, -2048, 2047, "S immediate");
    return {i[11:5], rs2, rs1, f3, i[4:0], OpStore};
  endfunction

  static function bit [31:0] b_type(int off, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3);
    bit [12:0] o = 13'(off);
    range_check(off, -4096, 4094, "branch offset");
    if (off % 2 != 0) $fatal(1, "ib_insn_enc: odd branch offset %0d", off);
    return {o[12], o[10:5], rs2, rs1, f3, o[4:1], o[11], OpBranch};
  endfunction

  static function bit [31:0] u_type(bit [19:0] imm20, bit [4:0] rd, bit [6:0] opc);
    return {imm20, rd, opc};
  endfunction

  static function bit [31:0] j_type(int off, bit [4:0] rd);
    bit [20:0] o = 21'(off);
    range_check(off, -1048576, 1048574, "jump offset");
    if (off % 2 != 0) $fatal(1, "ib_insn_enc: odd jump offset %0d", off);
    return {o[20], o[10:1], o[11], o[19:12], rd, OpJal};
  endfunction

  // Named instructions used by the generator
  static function bit [31:0] addi(bit [4:0] rd, bit [4:0] rs1, int imm);
    return i_type(imm, rs1, 3'b000, rd, OpImm);
  endfunction

  static function bit [31:0] lui(bit [4:0] rd, bit [19:0] imm20);
    return u_type(imm20, rd, OpLui);
  endfunction

  static function bit [31:0] auipc(bit [4:0] rd, bit [19:0] imm20);
    return u_type(imm20, rd, OpAuipc);
  endfunction

  static function bit [31:0] jal(bit [4:0] rd, int off);
    return j_type(off, rd);
  endfunction

  static function bit [31:0] jalr(bit [4:0] rd, bit [4:0] rs1, int imm);
    return i_type(imm, rs1, 3'b000, rd, OpJalr);
  endfunction

  static function bit [31:0] branch(bit [2:0] f3, bit [4:0] rs1, bit [4:0] rs2, int off);
    return b_type(off, rs2, rs1, f3);
  endfunction

  static function bit [31:0] load(bit [2:0] f3, bit [4:0] rd, bit [4:0] rs1, int imm);
    return i_type(imm, rs1, f3, rd, OpLoad);
  endfunction

  static function bit [31:0] store(bit [2:0] f3, bit [4:0] rs2, bit [4:0] rs1, int imm);
    return s_type(imm, rs2, rs1, f3);
  endfunction

  static function bit [31:0] op(bit [6:0] f7, bit [2:0] f3, bit [4:0] rd, bit [4:0] rs1,
                                bit [4:0] rs2);
    return r_type(f7, rs2, rs1, f3, rd, OpOp);
  endfunction

  // OP-IMM with a full 12-bit function immediate (shifts by shamt, Zbb/Zbkb unary forms).
  static function bit [31:0] op_imm_f(bit [11:0] f12, bit [2:0] f3, bit [4:0] rd, bit [4:0] rs1);
    return {f12, rs1, f3, rd, OpImm};
  endfunction

  static function bit [31:0] csr(bit [2:0] f3, bit [4:0] rd, bit [11:0] addr, bit [4:0] rs1);
    return {addr, rs1, f3, rd, OpSystem};
  endfunction

  static function bit [31:0] li_hi(bit [4:0] rd, bit [31:0] value);
    // lui part of a two-instruction constant load (addi adds the sign-extended low 12 bits)
    return lui(rd, 20'((value + 32'h800) >> 12));
  endfunction

  static function bit [31:0] li_lo(bit [4:0] rd, bit [31:0] value);
    return addi(rd, rd, int'($signed(value[11:0])));
  endfunction

  static function bit [31:0] ecall();
    return 32'h0000_0073;
  endfunction

  static function bit [31:0] ebreak();
    return 32'h0010_0073;
  endfunction

  static function bit [31:0] mret();
    return 32'h3020_0073;
  endfunction

  static function bit [31:0] fence();
    return 32'h0ff0_000f;
  endfunction

  static function bit [31:0] fence_i();
    return 32'h0000_100f;
  endfunction

  static function bit [31:0] mnret();
    return 32'h7020_0073;
  endfunction

  static function bit [31:0] wfi();
    return 32'h1050_0073;
  endfunction

  // AMO of width W (funct3 010), aq = rl = 0: funct5 2 LR.W (rs2 = x0), 3 SC.W, 1 AMOSWAP,
  // 0 AMOADD, 4 AMOXOR, 12 AMOAND, 8 AMOOR, 16 AMOMIN, 20 AMOMAX, 24 AMOMINU, 28 AMOMAXU.
  static function bit [31:0] amo(bit [4:0] f5, bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2);
    return {f5, 2'b00, rs2, rs1, 3'b010, rd, 7'b0101111};
  endfunction

  // Zicbom: op 0 cbo.inval, 1 cbo.clean, 2 cbo.flush on the block at rs1.
  static function bit [31:0] cbo(bit [1:0] op, bit [4:0] rs1);
    return {10'b0, op, rs1, 3'b010, 5'b0, 7'b0001111};
  endfunction

  // RVC (quadrant in [1:0]); rdp/rs1p/rs2p are x8..x15
  static function bit [15:0] c_addi(bit [4:0] rd, int imm);
    bit [5:0] i = 6'(imm);
    range_check(imm, -32, 31, "c.addi immediate");
    return {3'b000, i[5], rd, i[4:0], 2'b01};
  endfunction

  static function bit [15:0] c_li(bit [4:0] rd, int imm);
    bit [5:0] i = 6'(imm);
    range_check(imm, -32, 31, "c.li immediate");
    return {3'b010, i[5], rd, i[4:0], 2'b01};
  endfunction

  static function bit [15:0] c_mv(bit [4:0] rd, bit [4:0] rs2);
    return {4'b1000, rd, rs2, 2'b10};
  endfunction

  static function bit [15:0] c_add(bit [4:0] rd, bit [4:0] rs2);
    return {4'b1001, rd, rs2, 2'b10};
  endfunction

  static function bit [15:0] c_slli(bit [4:0] rd, int shamt);
    bit [5:0] s = 6'(shamt);
    range_check(shamt, 1, 31, "c.slli shift");
    return {3'b000, 1'b0, rd, s[4:0], 2'b10};
  endfunction

  // c.srli (f2 00), c.srai (01), c.andi (10, immediate)
  static function bit [15:0] c_shift_andi(bit [1:0] f2, bit [4:0] rdp, int imm);
    bit [5:0] i = 6'(imm);
    return {3'b100, i[5], f2, rdp[2:0], i[4:0], 2'b01};
  endfunction

  // c.sub (00), c.xor (01), c.or (10), c.and (11)
  static function bit [15:0] c_alu(bit [1:0] f2, bit [4:0] rdp, bit [4:0] rs2p);
    return {3'b100, 1'b0, 2'b11, rdp[2:0], f2, rs2p[2:0], 2'b01};
  endfunction

  static function bit [15:0] c_lw(bit [4:0] rdp, bit [4:0] rs1p, int uimm);
    bit [6:0] u = 7'(uimm);
    range_check(uimm, 0, 124, "c.lw offset");
    return {3'b010, u[5:3], rs1p[2:0], u[2], u[6], rdp[2:0], 2'b00};
  endfunction

  static function bit [15:0] c_sw(bit [4:0] rs2p, bit [4:0] rs1p, int uimm);
    bit [6:0] u = 7'(uimm);
    range_check(uimm, 0, 124, "c.sw offset");
    return {3'b110, u[5:3], rs1p[2:0], u[2], u[6], rs2p[2:0], 2'b00};
  endfunction

  static function bit [15:0] c_j(int off);
    bit [11:0] o = 12'(off);
    range_check(off, -2048, 2046, "c.j offset");
    return {3'b101, o[11], o[4], o[9:8], o[10], o[6], o[7], o[3:1], o[5], 2'b01};
  endfunction

  // c.beqz (f3 110) and c.bnez (111)
  static function bit [15:0] c_bz(bit ne, bit [4:0] rs1p, int off);
    bit [8:0] o = 9'(off);
    range_check(off, -256, 254, "c.beqz offset");
    return {2'b11, ne, o[8], o[4:3], rs1p[2:0], o[7:6], o[2:1], o[5], 2'b01};
  endfunction

  static function bit [15:0] c_ebreak();
    return 16'h9002;
  endfunction

  static function bit [15:0] c_nop();
    return 16'h0001;
  endfunction

  // RV32F: OP-FP with funct7 and rm (or funct3), the R4 fused ops (k 0 FMADD .. 3 FNMADD, fmt
  // S), FLW and FSW, C.FLW and C.FSW (x8..x15, f8..f15).
  static function bit [31:0] fp_op(bit [6:0] f7, bit [2:0] rm, bit [4:0] rd, bit [4:0] rs1,
                                   bit [4:0] rs2);
    return r_type(f7, rs2, rs1, rm, rd, OpFp);
  endfunction

  static function bit [31:0] fp_r4(int unsigned k, bit [2:0] rm, bit [4:0] rd, bit [4:0] rs1,
                                   bit [4:0] rs2, bit [4:0] rs3);
    return {rs3, 2'b00, rs2, rs1, rm, rd, 7'(OpMadd + 4 * k)};
  endfunction

  static function bit [31:0] flw(bit [4:0] rd, bit [4:0] rs1, int imm);
    return i_type(imm, rs1, 3'b010, rd, OpLoadFp);
  endfunction

  static function bit [31:0] fsw(bit [4:0] rs2, bit [4:0] rs1, int imm);
    bit [31:0] w = s_type(imm, rs2, rs1, 3'b010);
    return {w[31:7], OpStoreFp};
  endfunction

  static function bit [15:0] c_flw(bit [4:0] rdp, bit [4:0] rs1p, int uimm);
    bit [15:0] h = c_lw(rdp, rs1p, uimm);
    return {3'b011, h[12:0]};
  endfunction

  static function bit [15:0] c_fsw(bit [4:0] rs2p, bit [4:0] rs1p, int uimm);
    bit [15:0] h = c_sw(rs2p, rs1p, uimm);
    return {3'b111, h[12:0]};
  endfunction

endclass : ib_insn_enc
