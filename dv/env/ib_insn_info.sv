// ib_insn_info: the testbench's decode of a retired instruction for coverage: functional-unit
// class, register operands and control-transfer kind, from the RISC-V Unprivileged
// specification (RV32IMAC, Zba, Zbb, Zbs, Zbkb, Zicond, Zicsr, Zifencei, Zicbom, RV32F with
// C.FLW, C.FSW, C.FLWSP, C.FSWSP). Unknown encodings are CL_NONE. FLW and FSW are loads and
// stores; the other F instructions are CL_FP (the FP unit). FP register operands are apart from
// the integer ones (frs*_used, frd_used).
class ib_insn_info;

  typedef enum int {
    CL_NONE  = 0,
    CL_ALU   = 1,
    CL_BR    = 2,   // conditional branch
    CL_JMP   = 3,   // JAL, JALR
    CL_LOAD  = 4,
    CL_STORE = 5,
    CL_MUL   = 6,
    CL_DIV   = 7,
    CL_CSR   = 8,
    CL_SYS   = 9,   // ECALL, EBREAK, MRET, WFI, FENCE, FENCE.I, CBO, AMO, LR, SC
    CL_FP    = 10,  // FP-unit operation (every F instruction but FLW and FSW)
    CL_NUM   = 11
  } cls_e;

  cls_e       cls;
  bit         rvc;
  bit         serial;  // issues alone (CSR, FENCE, FENCE.I, system, AMO, LR, SC)
  bit         backward;  // conditional branch with a negative offset
  bit         rs1_used;
  bit   [4:0] rs1;
  bit         rs2_used;
  bit   [4:0] rs2;
  bit         rd_used;
  bit   [4:0] rd;
  // FP register file operands
  bit         frs1_used;
  bit   [4:0] frs1;
  bit         frs2_used;
  bit   [4:0] frs2;
  bit         frs3_used;
  bit   [4:0] frs3;
  bit         frd_used;
  bit   [4:0] frd;
  bit         fp_int_dst;  // CL_FP with an integer destination (compare, FCLASS, FMV.X.W, FCVT.W)

  static function ib_insn_info decode(bit [31:0] insn);
    ib_insn_info d = new();
    d.rvc = (insn[1:0] != 2'b11);
    if (d.rvc) d.decode16(insn[15:0]);
    else d.decode32(insn);
    return d;
  endfunction

  local function void src(bit [4:0] r1, bit u1, bit [4:0] r2, bit u2);
    rs1      = r1;
    rs1_used = u1 && r1 != 0;
    rs2      = r2;
    rs2_used = u2 && r2 != 0;
  endfunction

  local function void dst(bit [4:0] r);
    rd      = r;
    rd_used = r != 0;
  endfunction

  local function void fsrc(bit [4:0] r1, bit u1, bit [4:0] r2, bit u2, bit [4:0] r3, bit u3);
    frs1      = r1;
    frs1_used = u1;
    frs2      = r2;
    frs2_used = u2;
    frs3      = r3;
    frs3_used = u3;
  endfunction

  local function void fdst(bit [4:0] r);
    frd      = r;
    frd_used = 1'b1;
  endfunction

  // OP-FP (opcode 1010011): operand files by funct7.
  local function void decode_opfp(bit [31:0] i);
    cls = CL_FP;
    case (i[31:25])
      7'h78, 7'h68: begin  // FMV.W.X, FCVT.S.W[U]: integer source
        src(i[19:15], 1, 0, 0);
        fdst(i[11:7]);
      end
      7'h60, 7'h70: begin  // FCVT.W[U].S, FMV.X.W, FCLASS: integer destination
        fsrc(i[19:15], 1, 0, 0, 0, 0);
        dst(i[11:7]);
        fp_int_dst = 1'b1;
      end
      7'h50: begin  // FEQ, FLT, FLE
        fsrc(i[19:15], 1, i[24:20], 1, 0, 0);
        dst(i[11:7]);
        fp_int_dst = 1'b1;
      end
      7'h2c: begin  // FSQRT
        fsrc(i[19:15], 1, 0, 0, 0, 0);
        fdst(i[11:7]);
      end
      default: begin
        fsrc(i[19:15], 1, i[24:20], 1, 0, 0);
        fdst(i[11:7]);
      end
    endcase
  endfunction

  function void decode32(bit [31:0] i);
    bit [6:0] opc = i[6:0];
    bit [2:0] f3 = i[14:12];
    bit [6:0] f7 = i[31:25];
    cls = CL_NONE;
    case (opc)
      7'b0110111, 7'b0010111: begin
        cls = CL_ALU;
        dst(i[11:7]);
      end
      7'b1101111: begin
        cls = CL_JMP;
        dst(i[11:7]);
      end
      7'b1100111: begin
        cls = CL_JMP;
        dst(i[11:7]);
        src(i[19:15], 1, 0, 0);
      end
      7'b1100011: begin
        cls      = CL_BR;
        backward = i[31];
        src(i[19:15], 1, i[24:20], 1);
      end
      7'b0000011: begin
        cls = CL_LOAD;
        dst(i[11:7]);
        src(i[19:15], 1, 0, 0);
      end
      7'b0100011: begin
        cls = CL_STORE;
        src(i[19:15], 1, i[24:20], 1);
      end
      7'b0000111: begin  // FLW
        cls = CL_LOAD;
        src(i[19:15], 1, 0, 0);
        fdst(i[11:7]);
      end
      7'b0100111: begin  // FSW
        cls = CL_STORE;
        src(i[19:15], 1, 0, 0);
        fsrc(0, 0, i[24:20], 1, 0, 0);
      end
      7'b1000011, 7'b1000111, 7'b1001011, 7'b1001111: begin  // FMADD, FMSUB, FNMSUB, FNMADD
        cls = CL_FP;
        fsrc(i[19:15], 1, i[24:20], 1, i[31:27], 1);
        fdst(i[11:7]);
      end
      7'b1010011: decode_opfp(i);
      7'b0010011: begin
        cls = CL_ALU;
        dst(i[11:7]);
        src(i[19:15], 1, 0, 0);
      end
      7'b0110011: begin
        if (f7 == 7'b0000001) cls = (f3[2] ? CL_DIV : CL_MUL);
        else cls = CL_ALU;
        dst(i[11:7]);
        src(i[19:15], 1, i[24:20], 1);
      end
      7'b0101111: begin
        cls    = CL_SYS;
        serial = 1'b1;
        dst(i[11:7]);
        src(i[19:15], 1, i[24:20], i[31:27] != 5'b00010);
      end
      7'b0001111: begin
        // FENCE, FENCE.I issue alone; CBO (funct3 010) is a memory operation
        if (f3 == 3'b010) begin
          cls = CL_STORE;
        end else begin
          cls    = CL_SYS;
          serial = 1'b1;
        end
        src(i[19:15], f3 == 3'b010, 0, 0);
      end
      7'b1110011: begin
        serial = 1'b1;
        if (f3 == 3'b000) begin
          cls = CL_SYS;
        end else begin
          cls = CL_CSR;
          dst(i[11:7]);
          src(i[19:15], !f3[2], 0, 0);
        end
      end
      default:    cls = CL_NONE;
    endcase
  endfunction

  function void decode16(bit [15:0] c);
    bit [4:0] r1p = {2'b01, c[9:7]};
    bit [4:0] r2p = {2'b01, c[4:2]};
    bit [2:0] f3 = c[15:13];
    cls = CL_NONE;
    if (c == 16'h0) return;
    case (c[1:0])
      2'b00: begin
        case (f3)
          3'b000: begin  // c.addi4spn
            cls = CL_ALU;
            dst(r2p);
            src(5'd2, 1, 0, 0);
          end
          3'b010: begin  // c.lw
            cls = CL_LOAD;
            dst(r2p);
            src(r1p, 1, 0, 0);
          end
          3'b110: begin  // c.sw
            cls = CL_STORE;
            src(r1p, 1, r2p, 1);
          end
          3'b011: begin  // c.flw
            cls = CL_LOAD;
            src(r1p, 1, 0, 0);
            fdst(r2p);
          end
          3'b111: begin  // c.fsw
            cls = CL_STORE;
            src(r1p, 1, 0, 0);
            fsrc(0, 0, r2p, 1, 0, 0);
          end
          default: cls = CL_NONE;
        endcase
      end
      2'b01: begin
        case (f3)
          3'b000, 3'b010, 3'b011: begin  // c.addi, c.li, c.lui / c.addi16sp
            cls = CL_ALU;
            dst(c[11:7]);
            src(c[11:7], f3 == 3'b000 || (f3 == 3'b011 && c[11:7] == 5'd2), 0, 0);
          end
          3'b001: begin  // c.jal
            cls = CL_JMP;
            dst(5'd1);
          end
          3'b100: begin
            cls = CL_ALU;
            dst(r1p);
            src(r1p, 1, r2p, c[11:10] == 2'b11);
          end
          3'b101: cls = CL_JMP;  // c.j
          default: begin  // c.beqz, c.bnez
            cls      = CL_BR;
            backward = c[12];
            src(r1p, 1, 0, 0);
          end
        endcase
      end
      default: begin
        case (f3)
          3'b000: begin  // c.slli
            cls = CL_ALU;
            dst(c[11:7]);
            src(c[11:7], 1, 0, 0);
          end
          3'b010: begin  // c.lwsp
            cls = CL_LOAD;
            dst(c[11:7]);
            src(5'd2, 1, 0, 0);
          end
          3'b110: begin  // c.swsp
            cls = CL_STORE;
            src(5'd2, 1, c[6:2], 1);
          end
          3'b011: begin  // c.flwsp
            cls = CL_LOAD;
            src(5'd2, 1, 0, 0);
            fdst(c[11:7]);
          end
          3'b111: begin  // c.fswsp
            cls = CL_STORE;
            src(5'd2, 1, 0, 0);
            fsrc(0, 0, c[6:2], 1, 0, 0);
          end
          3'b100: begin
            if (c[6:2] == 0) begin
              if (c[11:7] == 0) begin
                cls    = CL_SYS;  // c.ebreak
                serial = 1'b1;
              end else begin
                cls = CL_JMP;  // c.jr, c.jalr
                if (c[12]) dst(5'd1);
                src(c[11:7], 1, 0, 0);
              end
            end else begin
              cls = CL_ALU;  // c.mv, c.add
              dst(c[11:7]);
              src(c[11:7], c[12], c[6:2], 1);
            end
          end
          default: cls = CL_NONE;
        endcase
      end
    endcase
  endfunction

endclass : ib_insn_info
