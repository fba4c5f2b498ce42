// ib_decoder: decoder of one instruction (DE stage, instanced once per slot).
// Function: expands a compressed instruction (ib_rvc_expand), decodes RV32IMA, Zba, Zbb, Zbs,
//   Zbkb, Zicond, Zicsr, Zifencei, Zicbom, the machine-mode system instructions and, with
//   Cfg.HasFpu, RV32F (with C.FLW, C.FSW, C.FLWSP, C.FSWSP) into an ib_uop_t with every field
//   driven. Every other encoding raises an illegal-instruction exception (tval = instruction
//   bits), and so does an F instruction while mstatus.FS is Off or with a reserved rounding mode
//   (the rm field, or frm for DYN); a fetch error raises an instruction access fault (tval =
//   pc, or pc + 2 for a fault in the second halfword), with priority over illegal.
// Latency: combinational.
// Handshakes: none (combinational).
module ib_decoder
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_fpu_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Instruction from fetch
    input  ib_finstr_t       fe_instr_i,  // pc, raw encoding, fetch error flags, prediction
    // FP state (registered CSRs; a write of either refetches): mstatus.FS is Off, fcsr.frm
    input  logic             fs_off_i,
    input  logic       [2:0] frm_i,
    // Decoded micro-operation
    output ib_uop_t          uop_o        // decoded uop (exc set for illegal or faulting ones)
);

  // Function fields
  localparam logic [6:0] F7Base = 7'b0000000;
  localparam logic [6:0] F7Alt = 7'b0100000;
  localparam logic [6:0] F7MulDiv = 7'b0000001;
  localparam logic [6:0] F7Shadd = 7'b0010000;
  localparam logic [6:0] F7MinMax = 7'b0000101;
  localparam logic [6:0] F7Rot = 7'b0110000;
  localparam logic [6:0] F7Bclr = 7'b0100100;  // BCLR, BEXT
  localparam logic [6:0] F7Binv = 7'b0110100;  // BINV, REV8 and BREV8 (imm forms)
  localparam logic [6:0] F7Bset = 7'b0010100;  // BSET, ORC.B (imm form)
  localparam logic [6:0] F7Pack = 7'b0000100;  // PACK, PACKH, ZIP, UNZIP
  localparam logic [6:0] F7Czero = 7'b0000111;
  // OP-IMM unary operations: imm[11:0]
  localparam logic [11:0] ImmClz = 12'h600;
  localparam logic [11:0] ImmCtz = 12'h601;
  localparam logic [11:0] ImmCpop = 12'h602;
  localparam logic [11:0] ImmSextB = 12'h604;
  localparam logic [11:0] ImmSextH = 12'h605;
  localparam logic [11:0] ImmZip = 12'h08F;  // ZIP (funct3 001), UNZIP (funct3 101)
  localparam logic [11:0] ImmOrcB = 12'h287;
  localparam logic [11:0] ImmRev8 = 12'h698;
  localparam logic [11:0] ImmBrev8 = 12'h687;
  // MISC-MEM cache-block operations: imm[11:0]
  localparam logic [11:0] ImmCboInval = 12'h000;
  localparam logic [11:0] ImmCboClean = 12'h001;
  localparam logic [11:0] ImmCboFlush = 12'h002;
  // AMO funct5
  localparam logic [4:0] Amo5Lr = 5'b00010;
  localparam logic [4:0] Amo5Sc = 5'b00011;
  localparam logic [4:0] Amo5Swap = 5'b00001;
  localparam logic [4:0] Amo5Add = 5'b00000;
  localparam logic [4:0] Amo5Xor = 5'b00100;
  localparam logic [4:0] Amo5And = 5'b01100;
  localparam logic [4:0] Amo5Or = 5'b01000;
  localparam logic [4:0] Amo5Min = 5'b10000;
  localparam logic [4:0] Amo5Max = 5'b10100;
  localparam logic [4:0] Amo5Minu = 5'b11000;
  localparam logic [4:0] Amo5Maxu = 5'b11100;
  // SYSTEM instructions with funct3 = 000 (whole encodings)
  localparam logic [31:0] InsnEcall = 32'h0000_0073;
  localparam logic [31:0] InsnEbreak = 32'h0010_0073;
  localparam logic [31:0] InsnMret = 32'h3020_0073;
  localparam logic [31:0] InsnMnret = 32'h7020_0073;
  localparam logic [31:0] InsnWfi = 32'h1050_0073;
  localparam logic [4:0] RegZero = 5'd0;
  localparam logic [4:0] RegRa = 5'd1;  // link registers of the return-address-stack hints
  localparam logic [4:0] RegT0 = 5'd5;


  // ---------------------------------------------------------------------------------------------
  // RVC expansion and instruction fields
  // ---------------------------------------------------------------------------------------------
  logic [31:0] rvc_insn;
  logic        rvc_illegal;
  logic [31:0] insn;

  ib_rvc_expand #(
      .Cfg(Cfg)
  ) u_rvc_expand (
      .insn_i   (fe_instr_i.insn[15:0]),
      .insn_o   (rvc_insn),
      .illegal_o(rvc_illegal)
  );

  assign insn = fe_instr_i.is_rvc ? rvc_insn : fe_instr_i.insn;

  logic [ 6:0] opcode;
  logic [ 4:0] rd;
  logic [ 4:0] rs1;
  logic [ 4:0] rs2;
  logic [ 2:0] funct3;
  logic [ 6:0] funct7;
  logic [11:0] imm12;
  assign opcode = insn[6:0];
  assign rd     = insn[11:7];
  assign rs1    = insn[19:15];
  assign rs2    = insn[24:20];
  assign funct3 = insn[14:12];
  assign funct7 = insn[31:25];
  assign imm12  = insn[31:20];

  // Immediates by format
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  logic [31:0] imm_z;  // CSR immediate, zero-extended
  assign imm_i = {{20{insn[31]}}, insn[31:20]};
  assign imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
  assign imm_b = {{19{insn[31]}}, insn[31], insn[7], insn[30:25], insn[11:8], 1'b0};
  assign imm_u = {insn[31:12], 12'h000};
  assign imm_j = {{11{insn[31]}}, insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};
  assign imm_z = {27'd0, insn[19:15]};

  function automatic logic is_link(logic [4:0] r);
    return (r == RegRa) || (r == RegT0);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // ALU operation of OP and OP-IMM (illegal when no operation matches)
  // ---------------------------------------------------------------------------------------------
  ib_alu_op_e op_alu_op;
  logic       op_alu_ok;
  ib_md_op_e  op_md_op;
  logic       op_is_md;
  always_comb begin
    op_alu_op = ALU_ADD;
    op_alu_ok = 1'b1;
    op_md_op  = ib_md_op_e'(funct3);
    op_is_md  = 1'b0;
    unique case (funct7)
      F7Base: begin
        unique case (funct3)
          3'b000:  op_alu_op = ALU_ADD;
          3'b001:  op_alu_op = ALU_SLL;
          3'b010:  op_alu_op = ALU_SLT;
          3'b011:  op_alu_op = ALU_SLTU;
          3'b100:  op_alu_op = ALU_XOR;
          3'b101:  op_alu_op = ALU_SRL;
          3'b110:  op_alu_op = ALU_OR;
          default: op_alu_op = ALU_AND;
        endcase
      end
      F7Alt: begin
        unique case (funct3)
          3'b000:  op_alu_op = ALU_SUB;
          3'b101:  op_alu_op = ALU_SRA;
          3'b111:  op_alu_op = ALU_ANDN;
          3'b110:  op_alu_op = ALU_ORN;
          3'b100:  op_alu_op = ALU_XNOR;
          default: op_alu_ok = 1'b0;
        endcase
      end
      F7MulDiv: op_is_md = 1'b1;
      F7Shadd: begin
        unique case (funct3)
          3'b010:  op_alu_op = ALU_SH1ADD;
          3'b100:  op_alu_op = ALU_SH2ADD;
          3'b110:  op_alu_op = ALU_SH3ADD;
          default: op_alu_ok = 1'b0;
        endcase
      end
      F7MinMax: begin
        unique case (funct3)
          3'b100:  op_alu_op = ALU_MIN;
          3'b101:  op_alu_op = ALU_MINU;
          3'b110:  op_alu_op = ALU_MAX;
          3'b111:  op_alu_op = ALU_MAXU;
          default: op_alu_ok = 1'b0;  // Zbc carry-less multiply: not implemented
        endcase
      end
      F7Rot: begin
        unique case (funct3)
          3'b001:  op_alu_op = ALU_ROL;
          3'b101:  op_alu_op = ALU_ROR;
          default: op_alu_ok = 1'b0;
        endcase
      end
      F7Bclr: begin
        unique case (funct3)
          3'b001:  op_alu_op = ALU_BCLR;
          3'b101:  op_alu_op = ALU_BEXT;
          default: op_alu_ok = 1'b0;
        endcase
      end
      F7Binv: begin
        op_alu_op = ALU_BINV;
        op_alu_ok = (funct3 == 3'b001);
      end
      F7Bset: begin
        op_alu_op = ALU_BSET;
        op_alu_ok = (funct3 == 3'b001);
      end
      F7Pack: begin
        unique case (funct3)
          3'b100:  op_alu_op = (rs2 == RegZero) ? ALU_ZEXTH : ALU_PACK;
          3'b111:  op_alu_op = ALU_PACKH;
          default: op_alu_ok = 1'b0;
        endcase
      end
      F7Czero: begin
        unique case (funct3)
          3'b101:  op_alu_op = ALU_CZERO_EQZ;
          3'b111:  op_alu_op = ALU_CZERO_NEZ;
          default: op_alu_ok = 1'b0;
        endcase
      end
      default:  op_alu_ok = 1'b0;
    endcase
  end

  ib_alu_op_e opimm_alu_op;
  logic       opimm_alu_ok;
  logic       opimm_unary;  // no shift amount: CLZ, CTZ, CPOP, SEXT, ZIP, ORC.B, REV8, ...
  always_comb begin
    opimm_alu_op = ALU_ADD;
    opimm_alu_ok = 1'b1;
    opimm_unary  = 1'b0;
    unique case (funct3)
      3'b000: opimm_alu_op = ALU_ADD;
      3'b010: opimm_alu_op = ALU_SLT;
      3'b011: opimm_alu_op = ALU_SLTU;
      3'b100: opimm_alu_op = ALU_XOR;
      3'b110: opimm_alu_op = ALU_OR;
      3'b111: opimm_alu_op = ALU_AND;
      3'b001: begin
        unique case (funct7)
          F7Base: opimm_alu_op = ALU_SLL;
          F7Bset: opimm_alu_op = ALU_BSET;
          F7Bclr: opimm_alu_op = ALU_BCLR;
          F7Binv: opimm_alu_op = ALU_BINV;
          default: begin
            opimm_unary = 1'b1;
            unique case (imm12)
              ImmClz:   opimm_alu_op = ALU_CLZ;
              ImmCtz:   opimm_alu_op = ALU_CTZ;
              ImmCpop:  opimm_alu_op = ALU_CPOP;
              ImmSextB: opimm_alu_op = ALU_SEXTB;
              ImmSextH: opimm_alu_op = ALU_SEXTH;
              ImmZip:   opimm_alu_op = ALU_ZIP;
              default:  opimm_alu_ok = 1'b0;
            endcase
          end
        endcase
      end
      default: begin  // 3'b101
        unique case (funct7)
          F7Base: opimm_alu_op = ALU_SRL;
          F7Alt:  opimm_alu_op = ALU_SRA;
          F7Rot:  opimm_alu_op = ALU_ROR;
          F7Bclr: opimm_alu_op = ALU_BEXT;
          default: begin
            opimm_unary = 1'b1;
            unique case (imm12)
              ImmOrcB:  opimm_alu_op = ALU_ORCB;
              ImmRev8:  opimm_alu_op = ALU_REV8;
              ImmBrev8: opimm_alu_op = ALU_BREV8;
              ImmZip:   opimm_alu_op = ALU_UNZIP;
              default:  opimm_alu_ok = 1'b0;
            endcase
          end
        endcase
      end
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // AMO operation
  // ---------------------------------------------------------------------------------------------
  ib_mem_op_e amo_mem_op;
  ib_amo_op_e amo_op;
  logic       amo_ok;
  always_comb begin
    amo_mem_op = MEM_AMO;
    amo_op     = AMO_SWAP;
    amo_ok     = (funct3 == 3'b010);
    unique case (insn[31:27])
      Amo5Lr: begin
        amo_mem_op = MEM_LR;
        amo_ok     = amo_ok && (rs2 == RegZero);
      end
      Amo5Sc:   amo_mem_op = MEM_SC;
      Amo5Swap: amo_op = AMO_SWAP;
      Amo5Add:  amo_op = AMO_ADD;
      Amo5Xor:  amo_op = AMO_XOR;
      Amo5And:  amo_op = AMO_AND;
      Amo5Or:   amo_op = AMO_OR;
      Amo5Min:  amo_op = AMO_MIN;
      Amo5Max:  amo_op = AMO_MAX;
      Amo5Minu: amo_op = AMO_MINU;
      Amo5Maxu: amo_op = AMO_MAXU;
      default:  amo_ok = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // RV32F: the FMA group and OP-FP (ib_decoder_fp; legal only with HasFpu)
  // ---------------------------------------------------------------------------------------------
  logic             f_ok;  // a legal FP-unit encoding
  ib_fpu_op_e       f_op;
  logic       [2:0] f_rm;  // rounding mode, DYN resolved
  logic             f_rm_bad;  // reserved rounding mode of an operation that rounds
  logic             f_frs1;  // FP sources and destination
  logic             f_frs2;
  logic             f_frs3;
  logic             f_frd;
  logic             f_rs1;  // integer source (FMV.W.X, FCVT.S.W[U]) and destination
  logic             f_rd;

  ib_decoder_fp #(
      .Cfg(Cfg)
  ) u_decoder_fp (
      .insn_i  (insn),
      .frm_i   (frm_i),
      .ok_o    (f_ok),
      .op_o    (f_op),
      .rm_o    (f_rm),
      .rm_bad_o(f_rm_bad),
      .frs1_o  (f_frs1),
      .frs2_o  (f_frs2),
      .frs3_o  (f_frs3),
      .frd_o   (f_frd),
      .rs1_o   (f_rs1),
      .rd_o    (f_rd)
  );

  // ---------------------------------------------------------------------------------------------
  // Main decode
  // ---------------------------------------------------------------------------------------------
  ib_uop_t dec;
  logic    legal;
  logic    uses_rd;
  logic    is_fp;  // an F instruction: illegal while FS is Off
  logic    fp_bad;  // an F instruction with a reserved rounding mode

  always_comb begin
    dec           = '0;
    dec.alu_op    = ALU_ADD;
    dec.opa_sel   = OPA_RS1;
    dec.opb_sel   = OPB_RS2;
    dec.br_op     = BR_NONE;
    dec.cf_type   = CF_BRANCH;
    dec.md_op     = MD_MUL;
    dec.mem_op    = MEM_NONE;
    dec.mem_size  = SIZE_W;
    dec.amo_op    = AMO_SWAP;
    dec.csr_op    = CSR_OP_NONE;
    dec.sys_op    = SYS_NONE;
    dec.fu        = FU_ALU;
    dec.exc_cause = EXC_ILLEGAL_INSN;
    dec.rs1       = rs1;
    dec.rs2       = rs2;
    dec.rd        = rd;
    dec.csr_addr  = imm12;
    legal         = 1'b0;
    uses_rd       = 1'b0;
    is_fp         = 1'b0;
    fp_bad        = 1'b0;

    unique case (opcode)
      OPC_LUI: begin
        legal       = 1'b1;
        uses_rd     = 1'b1;
        dec.alu_op  = ALU_PASS_B;
        dec.opa_sel = OPA_ZERO;
        dec.opb_sel = OPB_IMM;
        dec.imm     = imm_u;
      end
      OPC_AUIPC: begin
        legal       = 1'b1;
        uses_rd     = 1'b1;
        dec.opa_sel = OPA_PC;
        dec.opb_sel = OPB_IMM;
        dec.imm     = imm_u;
      end
      OPC_JAL: begin
        legal       = 1'b1;
        uses_rd     = 1'b1;
        dec.fu      = FU_BR;
        dec.br_op   = BR_JAL;
        dec.cf_type = is_link(rd) ? CF_CALL : CF_JUMP;
        dec.opa_sel = OPA_PC;
        dec.opb_sel = OPB_IMM;
        dec.imm     = imm_j;
      end
      OPC_JALR: begin
        legal       = (funct3 == 3'b000);
        uses_rd     = 1'b1;
        dec.rs1_en  = 1'b1;
        dec.fu      = FU_BR;
        dec.br_op   = BR_JALR;
        dec.cf_type = is_link(rd) ? CF_CALL : (is_link(rs1) ? CF_RET : CF_JUMP);
        dec.opb_sel = OPB_IMM;
        dec.imm     = imm_i;
      end
      OPC_BRANCH: begin
        legal       = (funct3 != 3'b010) && (funct3 != 3'b011);
        dec.rs1_en  = 1'b1;
        dec.rs2_en  = 1'b1;
        dec.fu      = FU_BR;
        dec.opa_sel = OPA_PC;
        dec.opb_sel = OPB_IMM;
        dec.imm     = imm_b;
        unique case (funct3)
          3'b000:  dec.br_op = BR_BEQ;
          3'b001:  dec.br_op = BR_BNE;
          3'b100:  dec.br_op = BR_BLT;
          3'b101:  dec.br_op = BR_BGE;
          3'b110:  dec.br_op = BR_BLTU;
          default: dec.br_op = BR_BGEU;
        endcase
      end
      OPC_LOAD: begin
        legal            = (funct3 != 3'b011) && (funct3 != 3'b110) && (funct3 != 3'b111);
        uses_rd          = 1'b1;
        dec.rs1_en       = 1'b1;
        dec.fu           = FU_LSU;
        dec.mem_op       = MEM_LOAD;
        dec.mem_size     = ib_mem_size_e'(funct3[1:0]);
        dec.mem_unsigned = funct3[2];
        dec.opb_sel      = OPB_IMM;
        dec.imm          = imm_i;
      end
      OPC_STORE: begin
        legal        = (funct3[2] == 1'b0) && (funct3[1:0] != 2'b11);
        dec.rs1_en   = 1'b1;
        dec.rs2_en   = 1'b1;
        dec.fu       = FU_LSU;
        dec.mem_op   = MEM_STORE;
        dec.mem_size = ib_mem_size_e'(funct3[1:0]);
        dec.opb_sel  = OPB_IMM;
        dec.imm      = imm_s;
      end
      OPC_OP_IMM: begin
        legal       = opimm_alu_ok;
        uses_rd     = 1'b1;
        dec.rs1_en  = 1'b1;
        dec.alu_op  = opimm_alu_op;
        dec.opb_sel = OPB_IMM;
        dec.imm     = opimm_unary ? 32'd0 : imm_i;
      end
      OPC_OP: begin
        legal      = op_alu_ok;
        uses_rd    = 1'b1;
        dec.rs1_en = 1'b1;
        dec.rs2_en = (op_alu_op != ALU_ZEXTH);
        dec.alu_op = op_alu_op;
        if (op_is_md) begin
          dec.fu    = funct3[2] ? FU_DIV : FU_MUL;
          dec.md_op = op_md_op;
        end
      end
      OPC_AMO: begin
        legal         = amo_ok;
        uses_rd       = 1'b1;
        dec.rs1_en    = 1'b1;
        dec.rs2_en    = (amo_mem_op != MEM_LR);
        dec.fu        = FU_LSU;
        dec.mem_op    = amo_mem_op;
        dec.amo_op    = amo_op;
        dec.opb_sel   = OPB_IMM;
        dec.serialize = 1'b1;
      end
      OPC_MISC_MEM: begin
        dec.fu      = FU_LSU;
        dec.opb_sel = OPB_IMM;
        unique case (funct3)
          3'b000: begin
            legal         = 1'b1;
            dec.mem_op    = MEM_FENCE;
            dec.serialize = 1'b1;
          end
          3'b001: begin
            legal         = 1'b1;
            dec.mem_op    = MEM_FENCE_I;
            dec.serialize = 1'b1;
          end
          3'b010: begin
            legal      = (rd == RegZero);
            dec.rs1_en = 1'b1;
            unique case (imm12)
              ImmCboInval: dec.mem_op = MEM_CBO_INVAL;
              ImmCboClean: dec.mem_op = MEM_CBO_CLEAN;
              ImmCboFlush: dec.mem_op = MEM_CBO_FLUSH;
              default:     legal = 1'b0;  // CBO.ZERO (Zicboz) and reserved
            endcase
          end
          default: legal = 1'b0;
        endcase
      end
      OPC_SYSTEM: begin
        dec.serialize = 1'b1;
        if (funct3 == 3'b000) begin
          dec.fu = FU_SYS;
          legal  = 1'b1;
          unique case (insn)
            InsnEcall:  dec.sys_op = SYS_ECALL;
            InsnEbreak: dec.sys_op = SYS_EBREAK;
            InsnMret:   dec.sys_op = SYS_MRET;
            InsnMnret:  dec.sys_op = SYS_MNRET;
            InsnWfi:    dec.sys_op = SYS_WFI;
            default:    legal = 1'b0;
          endcase
        end else begin
          legal       = (funct3 != 3'b100);
          uses_rd     = 1'b1;
          dec.fu      = FU_CSR;
          dec.csr_imm = funct3[2];
          dec.rs1_en  = !funct3[2];
          dec.imm     = funct3[2] ? imm_z : 32'd0;
          unique case (funct3[1:0])
            2'b01:   dec.csr_op = CSR_OP_RW;
            2'b10:   dec.csr_op = CSR_OP_RS;
            default: dec.csr_op = CSR_OP_RC;
          endcase
        end
      end
      OPC_LOAD_FP: begin  // FLW
        legal        = Cfg.HasFpu && (funct3 == 3'b010);
        is_fp        = 1'b1;
        dec.rs1_en   = 1'b1;
        dec.frd_en   = 1'b1;
        dec.fu       = FU_LSU;
        dec.mem_op   = MEM_LOAD;
        dec.mem_size = SIZE_W;
        dec.opb_sel  = OPB_IMM;
        dec.imm      = imm_i;
      end
      OPC_STORE_FP: begin  // FSW: the data is FP register rs2
        legal        = Cfg.HasFpu && (funct3 == 3'b010);
        is_fp        = 1'b1;
        dec.rs1_en   = 1'b1;
        dec.frs2_en  = 1'b1;
        dec.fu       = FU_LSU;
        dec.mem_op   = MEM_STORE;
        dec.mem_size = SIZE_W;
        dec.opb_sel  = OPB_IMM;
        dec.imm      = imm_s;
      end
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD, OPC_OP_FP: begin
        legal       = f_ok;
        is_fp       = 1'b1;
        fp_bad      = f_rm_bad;
        uses_rd     = f_rd;
        dec.fu      = FU_FPU;
        dec.fpu_op  = f_op;
        dec.fpu_rm  = f_rm;
        dec.rs1_en  = f_rs1;
        dec.frs1_en = f_frs1;
        dec.frs2_en = f_frs2;
        dec.frs3_en = f_frs3;
        dec.frd_en  = f_frd;
        dec.rs3     = f_frs3 ? insn[31:27] : RegZero;
      end
      default: legal = 1'b0;
    endcase

    dec.rd_en = uses_rd && (rd != RegZero);
    // CSR instructions on the FP CSRs and mstatus (FS) wait for the FP unit to drain.
    dec.fp_csr = Cfg.HasFpu && (dec.fu == FU_CSR)
              && ((imm12 == CSR_FFLAGS) || (imm12 == CSR_FRM) || (imm12 == CSR_FCSR)
                  || (imm12 == CSR_MSTATUS));
  end

  // ---------------------------------------------------------------------------------------------
  // Exceptions and output
  // ---------------------------------------------------------------------------------------------
  logic illegal;
  // A legal RVC expansion is always a legal 32-bit instruction (asserted below); the 32-bit
  // check is applied to it as well, so an expansion fault cannot escape as a legal uop.
  assign illegal = !legal || (fe_instr_i.is_rvc && rvc_illegal) || (is_fp && (fs_off_i || fp_bad));

  logic [31:0] orig_insn;  // compressed instructions: the 16-bit original, zero-extended
  assign orig_insn = fe_instr_i.is_rvc ? {16'h0000, fe_instr_i.insn[15:0]} : fe_instr_i.insn;

  always_comb begin
    uop_o        = dec;
    uop_o.pc     = fe_instr_i.pc;
    uop_o.insn   = orig_insn;
    uop_o.is_rvc = fe_instr_i.is_rvc;
    uop_o.bp     = fe_instr_i.bp;
    if (fe_instr_i.fetch_err || illegal) begin
      uop_o.exc       = 1'b1;
      uop_o.fu        = FU_NONE;
      uop_o.rs1_en    = 1'b0;
      uop_o.rs2_en    = 1'b0;
      uop_o.rd_en     = 1'b0;
      uop_o.br_op     = BR_NONE;
      uop_o.mem_op    = MEM_NONE;
      uop_o.csr_op    = CSR_OP_NONE;
      uop_o.sys_op    = SYS_NONE;
      uop_o.serialize = 1'b0;
      uop_o.frs1_en   = 1'b0;
      uop_o.frs2_en   = 1'b0;
      uop_o.frs3_en   = 1'b0;
      uop_o.frd_en    = 1'b0;
      uop_o.fp_csr    = 1'b0;
      uop_o.fpu_op    = '0;
      uop_o.fpu_rm    = '0;
      uop_o.rs3       = RegZero;
      if (fe_instr_i.fetch_err) begin
        uop_o.exc_cause = EXC_INSN_ACCESS;
        uop_o.exc_tval  = fe_instr_i.pc + (fe_instr_i.fetch_err_hi ? 32'd2 : 32'd0);
      end else begin
        uop_o.exc_cause = EXC_ILLEGAL_INSN;
        uop_o.exc_tval  = orig_insn;
      end
    end
  end

`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(fe_instr_i)) begin
      a_rvc_expands_legal :
      assert final (!fe_instr_i.is_rvc || rvc_illegal || legal)
      else $error("ib_decoder: RVC %h expanded to illegal %h", fe_instr_i.insn[15:0], rvc_insn);
      a_rd_en_not_x0 :
      assert final (!uop_o.rd_en || (uop_o.rd != RegZero))
      else $error("ib_decoder: rd_en set for x0");
      a_exc_no_fu :
      assert final (uop_o.exc == (uop_o.fu == FU_NONE))
      else $error("ib_decoder: exc and FU_NONE disagree");
    end
  end
`endif

endmodule : ib_decoder
