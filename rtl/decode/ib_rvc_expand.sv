// ib_rvc_expand: expansion of one RV32C instruction into its 32-bit equivalent.
// Function: insn_o is the 32-bit instruction that performs the same operation as the
//   compressed instruction insn_i; illegal_o flags every reserved encoding, every encoding of
//   an extension that is not implemented (D, RV64-only, Zcb; F without Cfg.HasFpu) and the
//   all-zero instruction. HINT encodings are legal and expand like the instruction they
//   resemble. With HasFpu, C.FLW, C.FSW, C.FLWSP and C.FSWSP expand to FLW and FSW.
// Latency: combinational.
// Handshakes: none (combinational). A leaf function of ib_decoder.
module ib_rvc_expand
  import ib_isa_pkg::*;
#(
    parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgDefault
) (
    // Compressed instruction in
    input  logic [15:0] insn_i,    // instruction bits [15:0] (bits [1:0] != 2'b11)
    // Expanded instruction out
    output logic [31:0] insn_o,    // 32-bit equivalent (don't care when illegal_o)
    output logic        illegal_o  // reserved or not-implemented encoding
);

  // Field positions of the compressed formats
  localparam logic [1:0] QuadC0 = 2'b00;
  localparam logic [1:0] QuadC1 = 2'b01;
  localparam logic [1:0] QuadC2 = 2'b10;

  // 32-bit function fields used in the expansions
  localparam logic [2:0] F3Add = 3'b000;
  localparam logic [2:0] F3Sll = 3'b001;
  localparam logic [2:0] F3Word = 3'b010;
  localparam logic [2:0] F3Xor = 3'b100;
  localparam logic [2:0] F3Srl = 3'b101;
  localparam logic [2:0] F3Or = 3'b110;
  localparam logic [2:0] F3And = 3'b111;
  localparam logic [2:0] F3Beq = 3'b000;
  localparam logic [2:0] F3Bne = 3'b001;
  localparam logic [6:0] F7Zero = 7'b0000000;
  localparam logic [6:0] F7Alt = 7'b0100000;
  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;
  localparam logic [4:0] RegSp = 5'd2;
  localparam logic [31:0] InsnEbreak = 32'h0010_0073;

  logic [ 1:0] quad;
  logic [ 2:0] funct3;
  logic [ 4:0] rd_full;  // rd / rs1 field [11:7]
  logic [ 4:0] rs2_full;  // rs2 field [6:2]
  logic [ 4:0] rd_p;  // rd' / rs2' field [4:2] + x8
  logic [ 4:0] rs1_p;  // rs1' / rd' field [9:7] + x8
  logic [ 5:0] imm6;  // CI-format immediate {[12], [6:2]}

  // Immediates of the compressed formats, already scaled
  logic [11:0] imm_ci;  // C.ADDI, C.LI, C.ANDI (sign-extended)
  logic [11:0] uimm_addi4spn;  // nzuimm[9:2]
  logic [11:0] uimm_lw;  // C.LW, C.SW: uimm[6:2]
  logic [11:0] uimm_lwsp;  // C.LWSP: uimm[7:2]
  logic [11:0] uimm_swsp;  // C.SWSP: uimm[7:2]
  logic [11:0] imm_addi16sp;  // nzimm[9:4] sign-extended
  logic [19:0] imm_lui;  // nzimm[17:12] sign-extended to 20 bits
  logic [20:1] imm_j;  // C.J, C.JAL offset[11:1] sign-extended to 21 bits (bit 0 is zero)
  logic [12:1] imm_b;  // C.BEQZ, C.BNEZ offset[8:1] sign-extended to 13 bits (bit 0 is zero)

  assign quad = insn_i[1:0];
  assign funct3 = insn_i[15:13];
  assign rd_full = insn_i[11:7];
  assign rs2_full = insn_i[6:2];
  assign rd_p = {2'b01, insn_i[4:2]};
  assign rs1_p = {2'b01, insn_i[9:7]};
  assign imm6 = {insn_i[12], insn_i[6:2]};

  assign imm_ci = {{6{imm6[5]}}, imm6};
  assign uimm_addi4spn = {2'b00, insn_i[10:7], insn_i[12:11], insn_i[5], insn_i[6], 2'b00};
  assign uimm_lw = {5'b00000, insn_i[5], insn_i[12:10], insn_i[6], 2'b00};
  assign uimm_lwsp = {4'b0000, insn_i[3:2], insn_i[12], insn_i[6:4], 2'b00};
  assign uimm_swsp = {4'b0000, insn_i[8:7], insn_i[12:9], 2'b00};
  assign imm_addi16sp = {{3{insn_i[12]}}, insn_i[4:3], insn_i[5], insn_i[2], insn_i[6], 4'b0000};
  assign imm_lui = {{14{insn_i[12]}}, insn_i[12], insn_i[6:2]};
  assign imm_j = {
    {10{insn_i[12]}},
    insn_i[8],
    insn_i[10:9],
    insn_i[6],
    insn_i[7],
    insn_i[2],
    insn_i[11],
    insn_i[5:3]
  };
  assign imm_b = {{5{insn_i[12]}}, insn_i[6:5], insn_i[2], insn_i[11:10], insn_i[4:3]};

  // 32-bit instruction builders
  function automatic logic [31:0] enc_i(logic [11:0] f_imm, logic [4:0] f_rs1, logic [2:0] f_f3,
                                        logic [4:0] f_rd, ib_opcode_e f_opc);
    return {f_imm, f_rs1, f_f3, f_rd, f_opc};
  endfunction

  function automatic logic [31:0] enc_r(logic [6:0] f_f7, logic [4:0] f_rs2, logic [4:0] f_rs1,
                                        logic [2:0] f_f3, logic [4:0] f_rd, ib_opcode_e f_opc);
    return {f_f7, f_rs2, f_rs1, f_f3, f_rd, f_opc};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] f_imm, logic [4:0] f_rs2, logic [4:0] f_rs1,
                                        logic [2:0] f_f3, ib_opcode_e f_opc);
    return {f_imm[11:5], f_rs2, f_rs1, f_f3, f_imm[4:0], f_opc};
  endfunction

  function automatic logic [31:0] enc_b(logic [12:1] f_imm, logic [4:0] f_rs2, logic [4:0] f_rs1,
                                        logic [2:0] f_f3);
    return {f_imm[12], f_imm[10:5], f_rs2, f_rs1, f_f3, f_imm[4:1], f_imm[11], OPC_BRANCH};
  endfunction

  function automatic logic [31:0] enc_j(logic [20:1] f_imm, logic [4:0] f_rd);
    return {f_imm[20], f_imm[10:1], f_imm[11], f_imm[19:12], f_rd, OPC_JAL};
  endfunction

  // Quadrant 0: stack-pointer-based add and word loads/stores with compressed registers
  logic [31:0] c0_insn;
  logic        c0_illegal;
  always_comb begin
    c0_insn    = '0;
    c0_illegal = 1'b0;
    unique case (funct3)
      3'b000: begin  // C.ADDI4SPN
        c0_insn    = enc_i(uimm_addi4spn, RegSp, F3Add, rd_p, OPC_OP_IMM);
        c0_illegal = (uimm_addi4spn == '0);
      end
      3'b010:  c0_insn = enc_i(uimm_lw, rs1_p, F3Word, rd_p, OPC_LOAD);  // C.LW
      3'b110:  c0_insn = enc_s(uimm_lw, rd_p, rs1_p, F3Word, OPC_STORE);  // C.SW
      3'b011: begin  // C.FLW
        c0_insn    = enc_i(uimm_lw, rs1_p, F3Word, rd_p, OPC_LOAD_FP);
        c0_illegal = !Cfg.HasFpu;
      end
      3'b111: begin  // C.FSW
        c0_insn    = enc_s(uimm_lw, rd_p, rs1_p, F3Word, OPC_STORE_FP);
        c0_illegal = !Cfg.HasFpu;
      end
      default: c0_illegal = 1'b1;  // C.FLD, reserved, C.FSD
    endcase
  end

  // Quadrant 1, funct3 = 100: shifts, ANDI and register-register arithmetic
  logic [31:0] c1_arith_insn;
  logic        c1_arith_illegal;
  always_comb begin
    c1_arith_insn    = '0;
    c1_arith_illegal = 1'b0;
    unique case (insn_i[11:10])
      2'b00: begin  // C.SRLI
        c1_arith_insn    = enc_r(F7Zero, imm6[4:0], rs1_p, F3Srl, rs1_p, OPC_OP_IMM);
        c1_arith_illegal = imm6[5];
      end
      2'b01: begin  // C.SRAI
        c1_arith_insn    = enc_r(F7Alt, imm6[4:0], rs1_p, F3Srl, rs1_p, OPC_OP_IMM);
        c1_arith_illegal = imm6[5];
      end
      2'b10: c1_arith_insn = enc_i(imm_ci, rs1_p, F3And, rs1_p, OPC_OP_IMM);  // C.ANDI
      default: begin
        c1_arith_illegal = insn_i[12];  // C.SUBW, C.ADDW (RV64) and reserved
        unique case (insn_i[6:5])
          2'b00:   c1_arith_insn = enc_r(F7Alt, rd_p, rs1_p, F3Add, rs1_p, OPC_OP);  // C.SUB
          2'b01:   c1_arith_insn = enc_r(F7Zero, rd_p, rs1_p, F3Xor, rs1_p, OPC_OP);  // C.XOR
          2'b10:   c1_arith_insn = enc_r(F7Zero, rd_p, rs1_p, F3Or, rs1_p, OPC_OP);  // C.OR
          default: c1_arith_insn = enc_r(F7Zero, rd_p, rs1_p, F3And, rs1_p, OPC_OP);  // C.AND
        endcase
      end
    endcase
  end

  // Quadrant 1: immediates, jumps and branches
  logic [31:0] c1_insn;
  logic        c1_illegal;
  always_comb begin
    c1_insn    = '0;
    c1_illegal = 1'b0;
    unique case (funct3)
      3'b000:  c1_insn = enc_i(imm_ci, rd_full, F3Add, rd_full, OPC_OP_IMM);  // C.NOP, C.ADDI
      3'b001:  c1_insn = enc_j(imm_j, RegRa);  // C.JAL
      3'b010:  c1_insn = enc_i(imm_ci, RegZero, F3Add, rd_full, OPC_OP_IMM);  // C.LI
      3'b011: begin
        if (rd_full == RegSp) begin  // C.ADDI16SP
          c1_insn = enc_i(imm_addi16sp, RegSp, F3Add, RegSp, OPC_OP_IMM);
        end else begin  // C.LUI
          c1_insn = {imm_lui, rd_full, OPC_LUI};
        end
        c1_illegal = (imm6 == '0);
      end
      3'b100: begin
        c1_insn    = c1_arith_insn;
        c1_illegal = c1_arith_illegal;
      end
      3'b101:  c1_insn = enc_j(imm_j, RegZero);  // C.J
      3'b110:  c1_insn = enc_b(imm_b, RegZero, rs1_p, F3Beq);  // C.BEQZ
      default: c1_insn = enc_b(imm_b, RegZero, rs1_p, F3Bne);  // C.BNEZ
    endcase
  end

  // Quadrant 2, funct3 = 100: jumps through a register, moves, adds and EBREAK
  logic [31:0] c2_jr_insn;
  logic        c2_jr_illegal;
  always_comb begin
    c2_jr_insn    = '0;
    c2_jr_illegal = 1'b0;
    if (!insn_i[12]) begin
      if (rs2_full == RegZero) begin  // C.JR
        c2_jr_insn    = enc_i(12'h000, rd_full, F3Add, RegZero, OPC_JALR);
        c2_jr_illegal = (rd_full == RegZero);
      end else begin  // C.MV
        c2_jr_insn = enc_r(F7Zero, rs2_full, RegZero, F3Add, rd_full, OPC_OP);
      end
    end else begin
      if (rs2_full != RegZero) begin  // C.ADD
        c2_jr_insn = enc_r(F7Zero, rs2_full, rd_full, F3Add, rd_full, OPC_OP);
      end else if (rd_full == RegZero) begin  // C.EBREAK
        c2_jr_insn = InsnEbreak;
      end else begin  // C.JALR
        c2_jr_insn = enc_i(12'h000, rd_full, F3Add, RegRa, OPC_JALR);
      end
    end
  end

  // Quadrant 2: stack-pointer-based loads/stores, SLLI and the funct3 = 100 group
  logic [31:0] c2_insn;
  logic        c2_illegal;
  always_comb begin
    c2_insn    = '0;
    c2_illegal = 1'b0;
    unique case (funct3)
      3'b000: begin  // C.SLLI
        c2_insn    = enc_r(F7Zero, imm6[4:0], rd_full, F3Sll, rd_full, OPC_OP_IMM);
        c2_illegal = imm6[5];
      end
      3'b010: begin  // C.LWSP
        c2_insn    = enc_i(uimm_lwsp, RegSp, F3Word, rd_full, OPC_LOAD);
        c2_illegal = (rd_full == RegZero);
      end
      3'b100: begin
        c2_insn    = c2_jr_insn;
        c2_illegal = c2_jr_illegal;
      end
      3'b110:  c2_insn = enc_s(uimm_swsp, rs2_full, RegSp, F3Word, OPC_STORE);  // C.SWSP
      3'b011: begin  // C.FLWSP (any FP destination, f0 included)
        c2_insn    = enc_i(uimm_lwsp, RegSp, F3Word, rd_full, OPC_LOAD_FP);
        c2_illegal = !Cfg.HasFpu;
      end
      3'b111: begin  // C.FSWSP
        c2_insn    = enc_s(uimm_swsp, rs2_full, RegSp, F3Word, OPC_STORE_FP);
        c2_illegal = !Cfg.HasFpu;
      end
      default: c2_illegal = 1'b1;  // C.FLDSP, C.FSDSP
    endcase
  end

  always_comb begin
    unique case (quad)
      QuadC0: begin
        insn_o    = c0_insn;
        illegal_o = c0_illegal;
      end
      QuadC1: begin
        insn_o    = c1_insn;
        illegal_o = c1_illegal;
      end
      QuadC2: begin
        insn_o    = c2_insn;
        illegal_o = c2_illegal;
      end
      default: begin  // not a compressed instruction
        insn_o    = '0;
        illegal_o = 1'b1;
      end
    endcase
  end

`ifndef SYNTHESIS
  // A legal expansion is always a 32-bit encoding.
  always_comb begin
    if (!$isunknown(insn_i) && !illegal_o) begin
      a_expand_32bit :
      assert final (insn_o[1:0] == 2'b11)
      else $error("ib_rvc_expand: expansion %h of %h is not a 32-bit encoding", insn_o, insn_i);
    end
  end
`endif

endmodule : ib_rvc_expand
