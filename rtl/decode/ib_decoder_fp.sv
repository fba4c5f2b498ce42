// ib_decoder_fp: decode of the RV32F computational instructions (the FMA group and OP-FP) for
//   ib_decoder.
// Function: for an instruction with a major opcode of the FMA group or OP-FP, the FP-unit
//   operation, whether the encoding is legal (only with Cfg.HasFpu: fmt S, the funct7, funct3
//   and rs2 values of RV32F), its rounding mode (the rm field, or frm for DYN) and whether that
//   mode is reserved for an operation that rounds, and which operands and destination are FP or
//   integer registers. The outputs are meaningful only for those opcodes (ib_decoder selects).
// Latency: combinational.
// Handshakes: none (combinational).
module ib_decoder_fp
  import ib_pkg::*;
  import ib_isa_pkg::*;
  import ib_fpu_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    /* verilator lint_off UNUSEDSIGNAL */
    // rd, rs1 and rs3 are the decoder's: only the function fields are read here.
    input  logic       [31:0] insn_i,    // 32-bit instruction (compressed ones expanded)
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [ 2:0] frm_i,     // fcsr.frm (DYN)
    output logic              ok_o,      // a legal FP-unit encoding (HasFpu)
    output ib_fpu_op_e        op_o,      // the operation
    output logic       [ 2:0] rm_o,      // rounding mode, DYN resolved
    output logic              rm_bad_o,  // it rounds and the mode is reserved
    output logic              frs1_o,    // rs1 is an FP register
    output logic              frs2_o,    // rs2 is an FP register
    output logic              frs3_o,    // rs3 is an FP register
    output logic              frd_o,     // rd is an FP register
    output logic              rs1_o,     // rs1 is an integer register
    output logic              rd_o       // rd is an integer register
);

  // RV32F fields
  localparam logic [1:0] FmtS = 2'b00;  // single precision (insn_i[26:25] of the FMA group)
  localparam logic [2:0] RmDyn = 3'b111;  // dynamic rounding: frm
  localparam logic [6:0] F7FAdd = 7'b0000000;
  localparam logic [6:0] F7FSub = 7'b0000100;
  localparam logic [6:0] F7FMul = 7'b0001000;
  localparam logic [6:0] F7FDiv = 7'b0001100;
  localparam logic [6:0] F7FSqrt = 7'b0101100;
  localparam logic [6:0] F7FSgnj = 7'b0010000;
  localparam logic [6:0] F7FMinMax = 7'b0010100;
  localparam logic [6:0] F7FCvtWS = 7'b1100000;  // FCVT.W.S, FCVT.WU.S
  localparam logic [6:0] F7FMvXW = 7'b1110000;  // FMV.X.W, FCLASS.S
  localparam logic [6:0] F7FCmp = 7'b1010000;
  localparam logic [6:0] F7FCvtSW = 7'b1101000;  // FCVT.S.W, FCVT.S.WU
  localparam logic [6:0] F7FMvWX = 7'b1111000;
  localparam logic [4:0] RegZero = 5'd0;

  logic [6:0] opcode;
  logic [4:0] rs2;
  logic [2:0] funct3;
  logic [6:0] funct7;
  assign opcode = insn_i[6:0];
  assign rs2    = insn_i[24:20];
  assign funct3 = insn_i[14:12];
  assign funct7 = insn_i[31:25];

  logic       f_ok;
  logic       f_rounds;  // funct3 is a rounding mode
  ib_fpu_op_e f_op;
  logic       f_frs1;
  logic       f_frs2;
  logic       f_frs3;
  logic       f_frd;
  logic       f_rs1;
  logic       f_rd;
  always_comb begin
    f_ok     = Cfg.HasFpu;
    f_rounds = 1'b0;
    f_op     = FPU_FADD;
    f_frs1   = 1'b1;
    f_frs2   = 1'b0;
    f_frs3   = 1'b0;
    f_frd    = 1'b1;
    f_rs1    = 1'b0;
    f_rd     = 1'b0;
    if (opcode != OPC_OP_FP) begin
      // FMADD, FMSUB, FNMSUB, FNMADD (fmt S only)
      f_ok     = f_ok && (insn_i[26:25] == FmtS);
      f_rounds = 1'b1;
      f_frs2   = 1'b1;
      f_frs3   = 1'b1;
      unique case (opcode)
        OPC_MADD:  f_op = FPU_FMADD;
        OPC_MSUB:  f_op = FPU_FMSUB;
        OPC_NMSUB: f_op = FPU_FNMSUB;
        default:   f_op = FPU_FNMADD;
      endcase
    end else begin
      unique case (funct7)
        F7FAdd, F7FSub, F7FMul, F7FDiv: begin
          f_rounds = 1'b1;
          f_frs2   = 1'b1;
          unique case (funct7)
            F7FAdd:  f_op = FPU_FADD;
            F7FSub:  f_op = FPU_FSUB;
            F7FMul:  f_op = FPU_FMUL;
            default: f_op = FPU_FDIV;
          endcase
        end
        F7FSqrt: begin
          f_rounds = 1'b1;
          f_op     = FPU_FSQRT;
          f_ok     = f_ok && (rs2 == RegZero);
        end
        F7FSgnj: begin
          f_frs2 = 1'b1;
          unique case (funct3)
            3'b000:  f_op = FPU_FSGNJ;
            3'b001:  f_op = FPU_FSGNJN;
            3'b010:  f_op = FPU_FSGNJX;
            default: f_ok = 1'b0;
          endcase
        end
        F7FMinMax: begin
          f_frs2 = 1'b1;
          f_op   = funct3[0] ? FPU_FMAX : FPU_FMIN;
          f_ok   = f_ok && (funct3[2:1] == 2'b00);
        end
        F7FCvtWS: begin
          f_rounds = 1'b1;
          f_frd    = 1'b0;
          f_rd     = 1'b1;
          f_op     = rs2[0] ? FPU_FCVT_WU_S : FPU_FCVT_W_S;
          f_ok     = f_ok && (rs2[4:1] == 4'd0);
        end
        F7FMvXW: begin
          f_frd = 1'b0;
          f_rd  = 1'b1;
          f_op  = funct3[0] ? FPU_FCLASS : FPU_FMV_X_W;
          f_ok  = f_ok && (rs2 == RegZero) && (funct3[2:1] == 2'b00);
        end
        F7FCmp: begin
          f_frs2 = 1'b1;
          f_frd  = 1'b0;
          f_rd   = 1'b1;
          unique case (funct3)
            3'b010:  f_op = FPU_FEQ;
            3'b001:  f_op = FPU_FLT;
            3'b000:  f_op = FPU_FLE;
            default: f_ok = 1'b0;
          endcase
        end
        F7FCvtSW: begin
          f_rounds = 1'b1;
          f_frs1   = 1'b0;
          f_rs1    = 1'b1;
          f_op     = rs2[0] ? FPU_FCVT_S_WU : FPU_FCVT_S_W;
          f_ok     = f_ok && (rs2[4:1] == 4'd0);
        end
        F7FMvWX: begin
          f_frs1 = 1'b0;
          f_rs1  = 1'b1;
          f_op   = FPU_FMV_W_X;
          f_ok   = f_ok && (rs2 == RegZero) && (funct3 == 3'b000);
        end
        default: f_ok = 1'b0;
      endcase
    end
  end

  // Rounding mode: the rm field, frm for DYN; reserved (101, 110, or DYN with frm 101 to 111)
  // is illegal for the operations that round.
  logic [2:0] f_rm;
  assign f_rm     = (funct3 == RmDyn) ? frm_i : funct3;

  assign ok_o     = f_ok;
  assign op_o     = f_op;
  assign rm_o     = f_rm;
  assign rm_bad_o = f_rounds && (f_rm > FPU_RMM);
  assign frs1_o   = f_frs1;
  assign frs2_o   = f_frs2;
  assign frs3_o   = f_frs3;
  assign frd_o    = f_frd;
  assign rs1_o    = f_rs1;
  assign rd_o     = f_rd;

endmodule : ib_decoder_fp
