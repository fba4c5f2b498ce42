// ib_core_pkg: the payload that the EX, ME and WB stage registers of ib_core carry per slot, the
// forwarding-select encoding, the CSR write rule and the FP fields of a retirement record. Types
// and pure functions only: no logic, no latency.
package ib_core_pkg;

  import ib_pkg::*;

  // One slot of the EX -> ME and ME -> WB stage registers.
  typedef struct packed {
    ib_uop_t     uop;
    logic [31:0] result;   // ALU result, link (FU_BR), divider result, CSR source (FU_CSR)
    logic [31:0] next_pc;  // pc of the next instruction in program order, as resolved in EX
  } ib_pipe_t;

  // The RV32F fields of a retirement record (ib_retire_t), made by ib_core_fp.
  typedef struct packed {
    logic        frd_we;
    logic [4:0]  frd;
    logic [31:0] frd_wdata;
    logic        fp_late;
    logic [3:0]  fp_tag;
    logic [4:0]  fflags;
  } ib_ret_fp_t;

  // A CSR instruction writes unless it is CSRRS or CSRRC (or an immediate form) whose rs1 field
  // (the immediate) is zero.
  function automatic logic ib_csr_writes(ib_csr_op_e csr_op, logic [4:0] rs1);
    return (csr_op == CSR_OP_RW) || (rs1 != 5'd0);
  endfunction

  // One-hot forwarding select of ib_fwd_mux: [0] RF, [1] ME0, [2] ME1, [3] WB0, [4] WB1.
  localparam int unsigned FwdSrcs = 5;

  function automatic logic [FwdSrcs-1:0] ib_fwd_onehot(ib_fwd_sel_e sel);
    unique case (sel)
      FWD_ME0: return 5'b00010;
      FWD_ME1: return 5'b00100;
      FWD_WB0: return 5'b01000;
      FWD_WB1: return 5'b10000;
      default: return 5'b00001;
    endcase
  endfunction

endpackage : ib_core_pkg
