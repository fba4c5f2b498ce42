// ib_dbg_abs_pkg: definitions of the abstract commands of the run-control debug unit: the
// ABSCMD, ABSDATA0, ABSADDR and ABSSTATUS offsets and fields, the error codes, the debug-only
// CSRs of the command sequences, and the command and answer between the register block
// (ib_dbg_abs_regs) and the command engine in the core (ib_dbg_abs).
package ib_dbg_abs_pkg;

  // Register offsets in the 4 KiB APB window (word offsets: PADDR[11:2])
  localparam int unsigned AbsOffW = 10;
  localparam logic [AbsOffW-1:0] DbgOffAbsCmd = 10'h004;  // 0x010 ABSCMD
  localparam logic [AbsOffW-1:0] DbgOffAbsData0 = 10'h005;  // 0x014 ABSDATA0
  localparam logic [AbsOffW-1:0] DbgOffAbsAddr = 10'h006;  // 0x018 ABSADDR
  localparam logic [AbsOffW-1:0] DbgOffAbsStatus = 10'h007;  // 0x01C ABSSTATUS

  // ABSCMD fields
  localparam int unsigned AbsCmdTypeLsb = 28;
  localparam int unsigned AbsCmdRsvdLsb = 20;  // bits 27:20 reserved
  localparam int unsigned AbsCmdRsvdW = 8;
  localparam int unsigned AbsCmdPostInc = 19;
  localparam int unsigned AbsCmdSizeLsb = 17;
  localparam int unsigned AbsCmdWrite = 16;
  localparam int unsigned AbsCmdRegnoLsb = 0;
  localparam int unsigned AbsCmdRegnoW = 16;

  // ABSCMD.TYPE
  localparam logic [3:0] AbsTypeReg = 4'd0;
  localparam logic [3:0] AbsTypeMem = 4'd1;

  // ABSCMD.SIZE: 0 byte, 1 halfword, 2 word (the load and store funct3 size field)
  localparam logic [1:0] AbsSizeWord = 2'd2;

  // ABSCMD.REGNO ranges: CSRs 0x0000-0x0FFF, GPRs 0x1000-0x101F, FP registers 0x1020-0x103F
  // (with HasFpu)
  localparam logic [15:0] AbsRegnoGprBase = 16'h1000;
  localparam logic [15:0] AbsRegnoFprBase = 16'h1020;
  localparam logic [11:0] CsrDpc = 12'h7B1;

  // ABSSTATUS fields
  localparam int unsigned AbsStsBusy = 0;
  localparam int unsigned AbsStsErrLsb = 8;

  // ABSSTATUS.ERR codes
  typedef enum logic [2:0] {
    ABS_ERR_NONE    = 3'd0,
    ABS_ERR_RUNNING = 3'd1,  // command while the core is not halted
    ABS_ERR_BUSY    = 3'd2,  // access while a command is running
    ABS_ERR_EXC     = 3'd3,  // exception (misaligned, unmapped, PMP, CSR refused)
    ABS_ERR_BUS     = 3'd4,  // bus error
    ABS_ERR_UNSUPP  = 3'd5   // unsupported command
  } ib_abs_err_e;

  // Command kinds run by the engine (each a fixed instruction sequence)
  typedef enum logic [2:0] {
    ABS_GPR_RD,
    ABS_GPR_WR,
    ABS_CSR_RD,
    ABS_CSR_WR,
    ABS_MEM_RD,
    ABS_MEM_WR,
    ABS_FPR_RD,
    ABS_FPR_WR
  } ib_abs_kind_e;

  // Debug-only CSRs, legal in debug mode only (the command sequences use them; an abstract
  // command to them is refused with ERR 3)
  localparam logic [11:0] CsrDbgData = 12'h7B2;  // ABSDATA0 in, read result out (dscratch0)
  localparam logic [11:0] CsrDbgSave1 = 12'h7B3;  // saved x1
  localparam logic [11:0] CsrDbgAddr = 12'h7B4;  // ABSADDR (read-only: writes are ignored)
  localparam logic [11:0] CsrDbgSave2 = 12'h7B5;  // saved x2
  localparam logic [7:0] CsrDbgPage = 8'h7B;  // CSR[11:4] of the debug CSR block

  // Command from the register block to the engine. start is a one-cycle pulse; the other
  // fields are registers of the block, stable while the command runs.
  typedef struct packed {
    logic         start;
    ib_abs_kind_e kind;
    logic [11:0]  regno;  // CSR number, or the GPR or FP register number in bits 4:0
    logic [1:0]   size;   // memory access size (ABSCMD.SIZE)
    logic [31:0]  data;   // ABSDATA0
    logic [31:0]  addr;   // ABSADDR
  } ib_abs_cmd_t;

  // Answer of the engine: done is a one-cycle pulse with the outcome.
  typedef struct packed {
    logic        done;
    ib_abs_err_e err;    // ABS_ERR_NONE, ABS_ERR_EXC or ABS_ERR_BUS
    logic [31:0] rdata;  // the value a read returns
  } ib_abs_rsp_t;

endpackage : ib_dbg_abs_pkg
