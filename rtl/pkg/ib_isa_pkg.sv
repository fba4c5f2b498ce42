// ib_isa_pkg: RISC-V encodings used across Ibadan-CPU.
// Opcodes, function fields, CSR addresses, exception and interrupt cause codes and
// privilege levels, as fixed by the RISC-V Unprivileged and Privileged specifications.
// Constants only: no logic, no latency.
package ib_isa_pkg;

  localparam int unsigned XLEN = 32;

  // ---------------------------------------------------------------------------------------------
  // Major opcodes (instruction bits [6:0])
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [6:0] {
    OPC_LOAD     = 7'b0000011,
    OPC_MISC_MEM = 7'b0001111,
    OPC_OP_IMM   = 7'b0010011,
    OPC_AUIPC    = 7'b0010111,
    OPC_STORE    = 7'b0100011,
    OPC_AMO      = 7'b0101111,
    OPC_OP       = 7'b0110011,
    OPC_LUI      = 7'b0110111,
    OPC_BRANCH   = 7'b1100011,
    OPC_JALR     = 7'b1100111,
    OPC_JAL      = 7'b1101111,
    OPC_SYSTEM   = 7'b1110011,
    // RV32F
    OPC_LOAD_FP  = 7'b0000111,
    OPC_STORE_FP = 7'b0100111,
    OPC_MADD     = 7'b1000011,
    OPC_MSUB     = 7'b1000111,
    OPC_NMSUB    = 7'b1001011,
    OPC_NMADD    = 7'b1001111,
    OPC_OP_FP    = 7'b1010011
  } ib_opcode_e;

  // ---------------------------------------------------------------------------------------------
  // Privilege levels
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PRIV_U = 2'b00,
    PRIV_M = 2'b11
  } ib_priv_e;

  // ---------------------------------------------------------------------------------------------
  // Synchronous exception causes (mcause with interrupt bit clear)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [4:0] {
    EXC_INSN_MISALIGNED  = 5'd0,
    EXC_INSN_ACCESS      = 5'd1,
    EXC_ILLEGAL_INSN     = 5'd2,
    EXC_BREAKPOINT       = 5'd3,
    EXC_LOAD_MISALIGNED  = 5'd4,
    EXC_LOAD_ACCESS      = 5'd5,
    EXC_STORE_MISALIGNED = 5'd6,
    EXC_STORE_ACCESS     = 5'd7,
    EXC_ECALL_U          = 5'd8,
    EXC_ECALL_M          = 5'd11
  } ib_exc_cause_e;

  // Interrupt causes (mcause with interrupt bit set); external sources of the interrupt
  // controller use cause 16 + source number.
  localparam logic [4:0] IRQ_M_SOFT = 5'd3;
  localparam logic [4:0] IRQ_M_TIMER = 5'd7;
  localparam logic [4:0] IRQ_M_EXT = 5'd11;
  localparam int unsigned IRQ_LOCAL_BASE = 16;

  // ---------------------------------------------------------------------------------------------
  // CSR addresses
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [11:0] {
    CSR_CYCLE          = 12'hC00,
    CSR_TIME           = 12'hC01,
    CSR_INSTRET        = 12'hC02,
    CSR_HPMCOUNTER3    = 12'hC03,
    CSR_HPMCOUNTER10   = 12'hC0A,
    CSR_CYCLEH         = 12'hC80,
    CSR_TIMEH          = 12'hC81,
    CSR_INSTRETH       = 12'hC82,
    CSR_HPMCOUNTER3H   = 12'hC83,
    CSR_HPMCOUNTER10H  = 12'hC8A,
    CSR_MVENDORID      = 12'hF11,
    CSR_MARCHID        = 12'hF12,
    CSR_MIMPID         = 12'hF13,
    CSR_MHARTID        = 12'hF14,
    CSR_MCONFIGPTR     = 12'hF15,
    CSR_MSTATUS        = 12'h300,
    CSR_MISA           = 12'h301,
    CSR_MIE            = 12'h304,
    CSR_MTVEC          = 12'h305,
    CSR_MCOUNTEREN     = 12'h306,
    CSR_MENVCFG        = 12'h30A,
    CSR_MSTATUSH       = 12'h310,
    CSR_MENVCFGH       = 12'h31A,
    CSR_MCOUNTINHIBIT  = 12'h320,
    CSR_MHPMEVENT3     = 12'h323,
    CSR_MHPMEVENT10    = 12'h32A,
    CSR_MSCRATCH       = 12'h340,
    CSR_MEPC           = 12'h341,
    CSR_MCAUSE         = 12'h342,
    CSR_MTVAL          = 12'h343,
    CSR_MIP            = 12'h344,
    CSR_PMPCFG0        = 12'h3A0,
    CSR_PMPADDR0       = 12'h3B0,
    CSR_MNSCRATCH      = 12'h740,
    CSR_MNEPC          = 12'h741,
    CSR_MNCAUSE        = 12'h742,
    CSR_MNSTATUS       = 12'h744,
    CSR_MCYCLE         = 12'hB00,
    CSR_MINSTRET       = 12'hB02,
    CSR_MHPMCOUNTER3   = 12'hB03,
    CSR_MHPMCOUNTER10  = 12'hB0A,
    CSR_MCYCLEH        = 12'hB80,
    CSR_MINSTRETH      = 12'hB82,
    CSR_MHPMCOUNTER3H  = 12'hB83,
    CSR_MHPMCOUNTER10H = 12'hB8A,
    // Custom machine-mode CSRs (0x7C0-0x7FF: custom read/write, machine level)
    CSR_MCACHECTL      = 12'h7C0,  // cache enables and whole-cache operations
    CSR_MICINVAL       = 12'h7C1,  // I-cache line invalidate by address
    // RV32F floating-point CSRs (user level)
    CSR_FFLAGS         = 12'h001,
    CSR_FRM            = 12'h002,
    CSR_FCSR           = 12'h003
  } ib_csr_addr_e;

  // mstatus fields used by the core (RV32, M and U mode only)
  localparam int unsigned MSTATUS_MIE_BIT = 3;
  localparam int unsigned MSTATUS_MPIE_BIT = 7;
  localparam int unsigned MSTATUS_MPP_LSB = 11;
  localparam int unsigned MSTATUS_MPRV_BIT = 17;
  localparam int unsigned MSTATUS_TW_BIT = 21;
  localparam int unsigned MSTATUS_FS_LSB = 13;  // FP state: Off, Initial, Clean, Dirty
  localparam int unsigned MSTATUS_SD_BIT = 31;  // FS is Dirty (read-only)

  // mstatus.FS values
  localparam logic [1:0] FS_OFF = 2'b00;
  localparam logic [1:0] FS_INITIAL = 2'b01;
  localparam logic [1:0] FS_CLEAN = 2'b10;
  localparam logic [1:0] FS_DIRTY = 2'b11;

  // fcsr fields: fflags in bits 4:0, frm in bits 7:5
  localparam int unsigned FCSR_FRM_LSB = 5;

  // mip / mie bit positions
  localparam int unsigned MIP_MSIP_BIT = 3;
  localparam int unsigned MIP_MTIP_BIT = 7;
  localparam int unsigned MIP_MEIP_BIT = 11;

  // mtvec modes
  localparam logic [1:0] MTVEC_DIRECT = 2'b00;
  localparam logic [1:0] MTVEC_VECTORED = 2'b01;

  // misa: MXL = 1 (32-bit), extensions A, C, I, M, U; F (bit MISA_F_BIT) with HasFpu
  localparam logic [31:0] MISA_VALUE = (32'd1 << 30) | (32'd1 << 0) | (32'd1 << 2)
                                     | (32'd1 << 8) | (32'd1 << 12) | (32'd1 << 20);
  localparam int unsigned MISA_F_BIT = 5;

endpackage : ib_isa_pkg
