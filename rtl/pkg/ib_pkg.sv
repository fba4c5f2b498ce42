// ib_pkg: configuration struct, memory map and the structs passed between Ibadan-CPU units.
// Every unit takes the configuration struct `ib_cfg_t` as parameter `Cfg` and checks the fields
// it uses at elaboration. Unit interfaces pass the request/response structs below, given to the
// units as type parameters. Payload structs are sized for the largest shipped configuration;
// smaller configurations leave the upper bits of history and pointer fields zero.
// Constants and pure functions only: no logic, no latency.
package ib_pkg;

  import ib_isa_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    // AXI ports (instruction master, data master and TCM slave share the data width)
    int unsigned AxiDataWidth;
    int unsigned AxiIdWidth;
    int unsigned AxiMaxReads;         // outstanding reads per master
    // Caches
    int unsigned IcacheBytes;
    int unsigned IcacheWays;
    int unsigned DcacheBytes;
    int unsigned DcacheWays;
    int unsigned CacheLineBytes;
    int unsigned DcacheMshrs;
    // Tightly coupled memories
    int unsigned ItcmBytes;
    int unsigned DtcmBytes;
    // Core
    int unsigned IqEntries;           // instruction queue between realignment buffer and decode
    int unsigned SbEntries;           // store buffer
    int unsigned GshareEntries;
    int unsigned BtbEntries;
    int unsigned BtbWays;
    int unsigned RasEntries;
    int unsigned PmpRegions;
    int unsigned IrqSources;          // interrupt controller sources
    int unsigned HpmCounters;         // hardware performance counters (mhpmcounter3..)
    // Memory map
    logic [31:0] ItcmBase;
    logic [31:0] DtcmBase;
    logic [31:0] LocalBase;           // core-local registers, 64 KiB
    logic [31:0] PeriphBase;          // peripheral port, 512 MiB
    logic [31:0] AxiDevBase;          // AXI device region, 512 MiB, uncached
    logic [31:0] AxiMemBase;          // AXI memory region, 2 GiB, cacheable
    // Trap vectors and identification
    logic [31:0] NmiVector;
    logic [31:0] MtvecReset;
    logic [31:0] MvendorId;
    logic [31:0] MarchId;
    logic [31:0] MimpId;
    // Reset values of programmable limits
    logic [7:0]  TcmStarveReset;      // lost bank cycles before the AXI slave is served
    logic [31:0] AxiTimeoutReset;     // cycles without progress on an outstanding AXI ID
    logic [31:0] PeriphTimeoutReset;
    logic [31:0] RetireWdtReset;      // cycles without retirement while running
    // Instruction trace
    int unsigned TraceBufBytes;       // trace buffer, a power of two, 1 KiB to 64 KiB
    int unsigned TraceFifoEntries;    // encoder input FIFO, a power of two, at least 2
    // Next-release features
    bit          HasFpu;              // single-precision floating point (RV32F)
    int unsigned PmaRegions;          // non-cacheable attribute regions in AXI memory
    int unsigned ExclMonitors;        // AXI slave exclusive monitors, one per AXI ID
    int unsigned L2Bytes;             // cluster L2 capacity (ib_cluster only)
    int unsigned L2Ways;
    int unsigned L2Mshrs;             // L2 misses outstanding toward its AXI master
  } ib_cfg_t;

  localparam ib_cfg_t IbCfgFtl = '{
      AxiDataWidth: 64,
      AxiIdWidth: 4,
      AxiMaxReads: 4,
      IcacheBytes: 32 * 1024,
      IcacheWays: 4,
      DcacheBytes: 32 * 1024,
      DcacheWays: 4,
      CacheLineBytes: 32,
      DcacheMshrs: 2,
      ItcmBytes: 128 * 1024,
      DtcmBytes: 128 * 1024,
      IqEntries: 6,
      SbEntries: 4,
      GshareEntries: 1024,
      BtbEntries: 64,
      BtbWays: 2,
      RasEntries: 4,
      PmpRegions: 16,
      IrqSources: 64,
      HpmCounters: 8,
      ItcmBase: 32'h0000_0000,
      DtcmBase: 32'h1000_0000,
      LocalBase: 32'h2000_0000,
      PeriphBase: 32'h4000_0000,
      AxiDevBase: 32'h6000_0000,
      AxiMemBase: 32'h8000_0000,
      NmiVector: 32'h0000_0080,
      MtvecReset: 32'h0000_0100,
      MvendorId: 32'h0000_0000,
      MarchId: 32'h0000_0000,
      MimpId: 32'h0000_0001,
      TcmStarveReset: 8'd2,
      AxiTimeoutReset: 32'd4096,
      PeriphTimeoutReset: 32'd256,
      RetireWdtReset: 32'd1048576,
      TraceBufBytes: 8 * 1024,
      TraceFifoEntries: 8,
      HasFpu: 1'b1,
      PmaRegions: 4,
      ExclMonitors: 4,
      L2Bytes: 256 * 1024,
      L2Ways: 8,
      L2Mshrs: 8
  };

  localparam ib_cfg_t IbCfgChannel = '{
      AxiDataWidth: 32,
      AxiIdWidth: 4,
      AxiMaxReads: 4,
      IcacheBytes: 4 * 1024,
      IcacheWays: 2,
      DcacheBytes: 4 * 1024,
      DcacheWays: 2,
      CacheLineBytes: 32,
      DcacheMshrs: 1,
      ItcmBytes: 8 * 1024,
      DtcmBytes: 8 * 1024,
      IqEntries: 6,
      SbEntries: 2,
      GshareEntries: 64,
      BtbEntries: 8,
      BtbWays: 2,
      RasEntries: 2,
      PmpRegions: 4,
      IrqSources: 16,
      HpmCounters: 8,
      ItcmBase: 32'h0000_0000,
      DtcmBase: 32'h1000_0000,
      LocalBase: 32'h2000_0000,
      PeriphBase: 32'h4000_0000,
      AxiDevBase: 32'h6000_0000,
      AxiMemBase: 32'h8000_0000,
      NmiVector: 32'h0000_0080,
      MtvecReset: 32'h0000_0100,
      MvendorId: 32'h0000_0000,
      MarchId: 32'h0000_0000,
      MimpId: 32'h0000_0001,
      TcmStarveReset: 8'd2,
      AxiTimeoutReset: 32'd4096,
      PeriphTimeoutReset: 32'd256,
      RetireWdtReset: 32'd1048576,
      TraceBufBytes: 1024,
      TraceFifoEntries: 4,
      HasFpu: 1'b0,
      PmaRegions: 2,
      ExclMonitors: 2,
      L2Bytes: 32 * 1024,
      L2Ways: 4,
      L2Mshrs: 4
  };

  // The build selects the default configuration of ib_top: define IB_CFG_CHANNEL for channel.
`ifdef IB_CFG_CHANNEL
  localparam ib_cfg_t IbCfgDefault = IbCfgChannel;
`else
  localparam ib_cfg_t IbCfgDefault = IbCfgFtl;
`endif

  // ---------------------------------------------------------------------------------------------
  // Fixed widths (the largest shipped configuration)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned IbGhistW = 10;  // global history bits (log2 of the largest gshare)
  localparam int unsigned IbRasPtrW = 3;  // return-stack pointer (entries <= 4)
  localparam int unsigned IbFetchW = 64;  // fetch block
  localparam int unsigned IbDbgTriggers = 4;  // debug triggers (TCTRLn, TADDRn)
  localparam int unsigned IbTcmW = 64;  // TCM bank word
  localparam int unsigned IbTcmBeW = IbTcmW / 8;
  localparam int unsigned IbSyndW = 7;  // SECDED (39,32) check bits and syndrome
  localparam int unsigned IbLocalSizeLog2 = 16;
  localparam int unsigned IbPeriphSizeLog2 = 29;
  localparam int unsigned IbAxiDevSizeLog2 = 29;
  localparam int unsigned IbAxiMemSizeLog2 = 31;

  // ---------------------------------------------------------------------------------------------
  // Memory map
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    REGION_NONE   = 3'd0,  // unmapped: access fault, no bus cycle
    REGION_ITCM   = 3'd1,
    REGION_DTCM   = 3'd2,
    REGION_LOCAL  = 3'd3,  // core-local registers (device)
    REGION_PERIPH = 3'd4,  // peripheral port (device)
    REGION_AXIDEV = 3'd5,  // AXI device, uncached (device)
    REGION_AXIMEM = 3'd6   // AXI memory, cacheable
  } ib_region_e;

  // True when addr lies in [base, base + 2**size_log2); base is aligned to the size.
  function automatic logic ib_in_pow2(logic [31:0] addr, logic [31:0] base, int unsigned size_log2);
    logic [31:0] mask;
    mask = (size_log2 >= 32) ? 32'h0 : ~((32'h1 << size_log2) - 32'h1);
    return (addr & mask) == (base & mask);
  endfunction

  // True when addr lies in a TCM window of size_bytes (a power of two) at base.
  function automatic logic ib_in_tcm(logic [31:0] addr, logic [31:0] base, int unsigned size_bytes);
    return ib_in_pow2(addr, base, $clog2(size_bytes));
  endfunction

  function automatic ib_region_e ib_region(ib_cfg_t cfg, logic [31:0] addr);
    if (ib_in_tcm(addr, cfg.ItcmBase, cfg.ItcmBytes)) return REGION_ITCM;
    if (ib_in_tcm(addr, cfg.DtcmBase, cfg.DtcmBytes)) return REGION_DTCM;
    if (ib_in_pow2(addr, cfg.LocalBase, IbLocalSizeLog2)) return REGION_LOCAL;
    if (ib_in_pow2(addr, cfg.PeriphBase, IbPeriphSizeLog2)) return REGION_PERIPH;
    if (ib_in_pow2(addr, cfg.AxiDevBase, IbAxiDevSizeLog2)) return REGION_AXIDEV;
    if (ib_in_pow2(addr, cfg.AxiMemBase, IbAxiMemSizeLog2)) return REGION_AXIMEM;
    return REGION_NONE;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Micro-operation encodings (decode -> issue -> execute)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    FU_NONE = 4'd0,  // no execution (illegal instruction or fetch fault: exception at commit)
    FU_ALU  = 4'd1,
    FU_BR   = 4'd2,  // conditional branch, JAL, JALR (link result pc + length)
    FU_LSU  = 4'd3,  // load, store, LR/SC, AMO, FENCE, FENCE.I, CBO (FLW and FSW included)
    FU_MUL  = 4'd4,
    FU_DIV  = 4'd5,
    FU_CSR  = 4'd6,
    FU_SYS  = 4'd7,  // ECALL, EBREAK, MRET, MNRET, WFI
    FU_FPU  = 4'd8   // FP-unit operation (RV32F arithmetic, conversions, moves, compares)
  } ib_fu_e;

  typedef enum logic [5:0] {
    ALU_ADD,
    ALU_SUB,
    ALU_SLL,
    ALU_SLT,
    ALU_SLTU,
    ALU_XOR,
    ALU_SRL,
    ALU_SRA,
    ALU_OR,
    ALU_AND,
    ALU_PASS_B,     // LUI (operand b = immediate)
    ALU_SH1ADD,
    ALU_SH2ADD,
    ALU_SH3ADD,     // Zba
    ALU_ANDN,
    ALU_ORN,
    ALU_XNOR,       // Zbb / Zbkb
    ALU_CLZ,
    ALU_CTZ,
    ALU_CPOP,       // Zbb
    ALU_MAX,
    ALU_MAXU,
    ALU_MIN,
    ALU_MINU,       // Zbb
    ALU_SEXTB,
    ALU_SEXTH,
    ALU_ZEXTH,      // Zbb
    ALU_ROL,
    ALU_ROR,
    ALU_ORCB,
    ALU_REV8,       // Zbb / Zbkb
    ALU_BCLR,
    ALU_BEXT,
    ALU_BINV,
    ALU_BSET,       // Zbs
    ALU_PACK,
    ALU_PACKH,
    ALU_BREV8,
    ALU_ZIP,
    ALU_UNZIP,      // Zbkb
    ALU_CZERO_EQZ,
    ALU_CZERO_NEZ   // Zicond
  } ib_alu_op_e;

  typedef enum logic [1:0] {
    OPA_RS1  = 2'd0,
    OPA_PC   = 2'd1,
    OPA_ZERO = 2'd2
  } ib_opa_sel_e;

  typedef enum logic {
    OPB_RS2 = 1'b0,
    OPB_IMM = 1'b1
  } ib_opb_sel_e;

  typedef enum logic [3:0] {
    BR_NONE,
    BR_BEQ,
    BR_BNE,
    BR_BLT,
    BR_BGE,
    BR_BLTU,
    BR_BGEU,
    BR_JAL,
    BR_JALR
  } ib_br_op_e;

  // Control-transfer type, as held in the BTB and reported on resolution
  typedef enum logic [1:0] {
    CF_BRANCH = 2'd0,  // conditional branch
    CF_JUMP   = 2'd1,  // JAL/JALR that is neither call nor return
    CF_CALL   = 2'd2,  // JAL/JALR with rd = x1 or x5
    CF_RET    = 2'd3   // JALR with rs1 = x1 or x5, rd not a link register
  } ib_cf_type_e;

  typedef enum logic [2:0] {
    MD_MUL,
    MD_MULH,
    MD_MULHSU,
    MD_MULHU,
    MD_DIV,
    MD_DIVU,
    MD_REM,
    MD_REMU
  } ib_md_op_e;

  typedef enum logic [3:0] {
    MEM_NONE,
    MEM_LOAD,
    MEM_STORE,
    MEM_LR,
    MEM_SC,
    MEM_AMO,
    MEM_FENCE,
    MEM_FENCE_I,
    MEM_CBO_CLEAN,
    MEM_CBO_FLUSH,
    MEM_CBO_INVAL
  } ib_mem_op_e;

  typedef enum logic [1:0] {
    SIZE_B = 2'd0,
    SIZE_H = 2'd1,
    SIZE_W = 2'd2
  } ib_mem_size_e;

  typedef enum logic [3:0] {
    AMO_SWAP,
    AMO_ADD,
    AMO_XOR,
    AMO_AND,
    AMO_OR,
    AMO_MIN,
    AMO_MAX,
    AMO_MINU,
    AMO_MAXU
  } ib_amo_op_e;

  typedef enum logic [1:0] {
    CSR_OP_NONE = 2'd0,
    CSR_OP_RW   = 2'd1,  // CSRRW, CSRRWI
    CSR_OP_RS   = 2'd2,  // CSRRS, CSRRSI
    CSR_OP_RC   = 2'd3   // CSRRC, CSRRCI
  } ib_csr_op_e;

  typedef enum logic [2:0] {
    SYS_NONE,
    SYS_ECALL,
    SYS_EBREAK,
    SYS_MRET,
    SYS_MNRET,
    SYS_WFI
  } ib_sys_op_e;

  // ---------------------------------------------------------------------------------------------
  // Branch prediction
  // ---------------------------------------------------------------------------------------------
  // Prediction made in F1, carried with the instruction to EX.
  typedef struct packed {
    logic                 pred_taken;   // predicted taken (branch) or redirected (jump)
    logic [31:0]          pred_target;  // predicted target, valid when pred_taken
    logic                 btb_hit;      // the BTB held this instruction
    logic [IbGhistW-1:0]  ghist;        // global history before this instruction's prediction
    logic [IbRasPtrW-1:0] ras_ptr;      // return-stack pointer before this instruction
    logic [30:0]          ras_top;      // return-stack top entry (pc[31:1]) before it
  } ib_bp_info_t;

  // Resolution of a control transfer in EX, registered at the end of EX (FE updates gshare, BTB,
  // and on mispredict restores global history and return stack from the checkpoint).
  typedef struct packed {
    logic [31:0] pc;
    logic        is_rvc;
    ib_cf_type_e cf_type;
    logic        taken;       // actual direction (1 for jumps)
    logic [31:0] target;      // actual target when taken
    logic        mispredict;  // direction or target differed from the prediction
    ib_bp_info_t bp;
  } ib_bp_update_t;

  // Registered redirect of the fetch PC.
  typedef struct packed {logic [31:0] pc;} ib_redirect_t;

  // Direct-JAL redirect from decode (the BTB missed a JAL); RAS push for calls.
  typedef struct packed {
    logic [31:0] pc;        // jump target
    logic        is_call;   // push return address
    logic [31:0] ret_addr;  // pc of the JAL + length
  } ib_de_redirect_t;

  // ---------------------------------------------------------------------------------------------
  // Fetch -> decode: one instruction extracted from the realignment buffer
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] pc;
    logic [31:0] insn;          // raw encoding; compressed ones in [15:0] with [31:16] zero
    logic        is_rvc;
    logic        fetch_err;     // instruction access fault (bus error, uncorrectable ECC, PMP)
    logic        fetch_err_hi;  // the fault lies in the second halfword (mtval = pc + 2)
    ib_bp_info_t bp;
  } ib_finstr_t;

  // ---------------------------------------------------------------------------------------------
  // Decode -> issue: decoded micro-operation
  // ---------------------------------------------------------------------------------------------
  // One bit per debug trigger.
  typedef logic [IbDbgTriggers-1:0] ib_trig_vec_t;

  typedef struct packed {
    logic [31:0] pc;
    logic [31:0] insn;  // original encoding (compressed in [15:0]) for mtval and retire
    logic is_rvc;
    logic rs1_en;
    logic [4:0] rs1;
    logic rs2_en;
    logic [4:0] rs2;
    logic rd_en;  // writes rd; never set for rd = x0
    logic [4:0] rd;
    logic [31:0] imm;  // sign-extended immediate; CSR immediate forms: zero-extended uimm
    ib_fu_e fu;
    ib_alu_op_e alu_op;
    ib_opa_sel_e opa_sel;
    ib_opb_sel_e opb_sel;
    ib_br_op_e br_op;
    ib_cf_type_e cf_type;
    ib_md_op_e md_op;
    ib_mem_op_e mem_op;
    ib_mem_size_e mem_size;
    logic mem_unsigned;  // LBU, LHU
    ib_amo_op_e amo_op;
    ib_csr_op_e csr_op;
    logic csr_imm;  // CSRRWI/CSRRSI/CSRRCI: source is imm, not rs1
    logic [11:0] csr_addr;
    ib_sys_op_e sys_op;
    logic serialize;  // issues alone (CSR, FENCE, FENCE.I, system, AMO, LR/SC)
    logic exc;  // exception found at fetch or decode
    ib_exc_cause_e exc_cause;
    logic [31:0] exc_tval;
    ib_bp_info_t bp;
    ib_trig_vec_t trig_hit;  // debug triggers that fired on it (exc is set with them)
    logic trig_halt;  // their action is a debug halt, not the breakpoint exception
    // RV32F (all zero without HasFpu). The integer operands and destination keep rs1_en,
    // rs2_en and rd_en; the FP ones are marked here, with the same register fields and rs3.
    logic frs1_en;  // rs1 is an FP register (FP-unit operation)
    logic frs2_en;  // rs2 is an FP register (FP-unit operation, FSW data)
    logic frs3_en;  // rs3 is an FP register (FMADD, FMSUB, FNMSUB, FNMADD)
    logic [4:0] rs3;
    logic frd_en;  // writes FP register rd (FLW, FP-unit operation with an FP destination)
    logic [4:0] fpu_op;  // ib_fpu_pkg::ib_fpu_op_e of an FU_FPU uop
    logic [2:0] fpu_rm;  // its rounding mode, DYN resolved from frm at decode
    logic fp_csr;  // CSR instruction on fflags, frm, fcsr or mstatus: issues with no FP op
                   // in flight
  } ib_uop_t;

  // Forwarding source of an operand, chosen in IS and applied at the EX input.
  typedef enum logic [2:0] {
    FWD_RF  = 3'd0,  // register-file value read in IS (write-through from WB included)
    FWD_ME0 = 3'd1,  // result of slot 0 in ME
    FWD_ME1 = 3'd2,  // result of slot 1 in ME
    FWD_WB0 = 3'd3,  // result of slot 0 in WB (load, multiply and CSR results included)
    FWD_WB1 = 3'd4
  } ib_fwd_sel_e;

  // Issue -> execute: one slot of the issued pair.
  typedef struct packed {
    ib_uop_t     uop;
    logic [31:0] rs1_val;
    logic [31:0] rs2_val;
    ib_fwd_sel_e rs1_fwd;
    ib_fwd_sel_e rs2_fwd;
  } ib_issue_t;

  // Destination of an in-flight instruction, exported per stage and slot for the scoreboard.
  typedef struct packed {
    logic       valid;  // the instruction is valid and writes rd
    logic [4:0] rd;
    logic       late;   // result produced in ME or WB (load, multiply, AMO, SC, CSR)
  } ib_dst_t;

  // ---------------------------------------------------------------------------------------------
  // Memory-side interfaces
  // ---------------------------------------------------------------------------------------------
  // Instruction fetch port: 64-bit block. valid/gnt in one cycle; responses in order, at least one
  // cycle after the grant (exactly one for a TCM), never back-pressured.
  typedef struct packed {
    logic [31:0] addr;  // byte address of the 64-bit block (bits [2:0] zero)
    logic        user;  // fetch in U-mode (ARPROT[0] clear when M-mode)
  } ib_imem_req_t;

  // TCM requester port (core data, store drain, AXI slave, scrubber). valid/gnt in one cycle;
  // a granted read answers exactly one cycle later with rsp_valid; writes have no response.
  typedef struct packed {
    logic [31:0]         addr;   // byte address; bits [2:0] select nothing (64-bit word)
    logic                we;
    logic [IbTcmBeW-1:0] be;     // byte enables of the 64-bit word (writes)
    logic [IbTcmW-1:0]   wdata;
    logic                lock;   // keep the bank for this requester after this access (AMO)
    logic                user;   // access in U-mode (effective privilege; AxPROT[0] on AXI)
  } ib_tcm_req_t;

  // Read response of the fetch, TCM and cache ports.
  typedef struct packed {
    logic [IbTcmW-1:0] rdata;   // corrected data
    logic [1:0]        corr;    // per 32-bit half: single-bit error corrected
    logic [1:0]        uncorr;  // per 32-bit half: double-bit error, data unusable
    logic              err;     // bus or access error (non-TCM targets)
  } ib_mem_rsp_t;

  // Device port (core-local registers, peripheral port, AXI device): one access at a time.
  // req valid/ready handshake; rsp_valid any number of cycles later; reads and writes answer.
  typedef struct packed {
    logic [31:0] addr;
    logic        we;
    logic [3:0]  be;
    logic [31:0] wdata;
    logic        user;   // access in U-mode: the core-local registers refuse it
  } ib_dev_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } ib_dev_rsp_t;

  // Write into the TCMs by the AXI slave, for the LR/SC reservation.
  typedef struct packed {
    logic [31:0] addr;  // byte address of the written 64-bit word
  } ib_dma_wr_t;

  // AXI burst types and responses (AXI4 specification encodings)
  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------------------------
  // Error events toward the fault collector
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [3:0] {
    ESRC_ITCM,
    ESRC_DTCM,
    ESRC_ICACHE,
    ESRC_DCACHE,
    ESRC_AXI_I,
    ESRC_AXI_D,
    ESRC_PERIPH,
    ESRC_RETIRE_WDT,
    ESRC_WDT,
    ESRC_CORE,
    ESRC_LOCKSTEP     // lockstep unit of ib_top_ls: compare mismatch or self-test failure
  } ib_err_src_e;

  typedef enum logic [1:0] {
    ECLS_CORRECTED   = 2'd0,
    ECLS_UNCORRECTED = 2'd1,  // reported to software (precise trap or bus error)
    ECLS_FATAL       = 2'd2,  // data lost or state unknown
    ECLS_LATENT      = 2'd3   // detected on a path that was not used (wrong-path fetch)
  } ib_err_class_e;

  typedef enum logic [2:0] {
    EREQ_CORE_A,
    EREQ_CORE_B,
    EREQ_DRAIN,
    EREQ_AXI,
    EREQ_SCRUB
  } ib_err_req_e;

  // What was detected.
  typedef enum logic [2:0] {
    EKIND_ECC_SINGLE,  // SECDED single-bit error (corrected)
    EKIND_ECC_DOUBLE,  // SECDED double-bit error
    EKIND_PARITY,      // tag or data parity error
    EKIND_BUS,         // SLVERR or DECERR response
    EKIND_TIMEOUT,     // response missing past its programmed timeout
    EKIND_WATCHDOG,    // retire or windowed watchdog expiry
    EKIND_INJECTED,    // forced by an error-injection register with no other kind
    EKIND_LOCKSTEP     // the two complexes of a lockstep pair diverged (or its self-test failed)
  } ib_err_kind_e;

  typedef struct packed {
    ib_err_src_e        src;
    ib_err_kind_e       kind;
    ib_err_class_e      cls;
    ib_err_req_e        requester;
    logic [31:0]        addr;
    logic [IbSyndW-1:0] syndrome;
  } ib_err_event_t;

  // Detectors per source that can fire in one cycle, each with its own event port (fault
  // chapter, event ports): a TCM checks two banks of two halves, the I-cache the tags and data of
  // its ways, the D-cache its lookup and the two halves of a write-back copy row; the instruction
  // master reports one bus error (one R beat per cycle) and a timeout per ID in use, the data
  // master one event per requester (MSHRs, uncached path, write-back buffer).
  localparam int unsigned IbErrTcmDets = 4;  // bank * 2 + half
  localparam int unsigned IbErrIcDets = 4;  // way (at most 4 ways)
  localparam int unsigned IbErrDcDets = 3;  // lookup, write-back copy half 0, half 1
  localparam int unsigned IbErrAxiIDets = 5;  // bus error, timeout of ID 0 .. 3
  localparam int unsigned IbErrAxiDDets = 4;  // MSHR 0, MSHR 1, uncached path, write-back

  // Error injection (fault collector registers -> targets). An armed target applies the flip to
  // its next write and answers with a one-cycle done pulse, which disarms it.
  localparam int unsigned IbEccWordW = 32 + IbSyndW;  // SECDED (39,32) word

  typedef struct packed {
    logic                  itcm_arm;       // flip flip_mask on the next ITCM word written
    logic                  dtcm_arm;       // ... DTCM
    logic                  dc_arm;         // ... D-cache data word
    logic [IbEccWordW-1:0] flip_mask;      // bits of the 39-bit word inverted (check bits 38:32)
    logic                  ic_tag_arm;     // force a parity error on the next I-cache tag write
    logic                  dc_tag_arm;     // ... D-cache tag write
    logic                  axi_i_timeout;  // pulse: the next instruction-master transaction
                                           // times out (ib_axi_id_timeout force_i)
    logic                  axi_d_timeout;  // pulse: ... data master
  } ib_inject_t;

  typedef struct packed {
    logic itcm_done;
    logic dtcm_done;
    logic dc_done;
    logic ic_tag_done;
    logic dc_tag_done;
  } ib_inject_ack_t;

  // ---------------------------------------------------------------------------------------------
  // Core-local register block (64 KiB at LocalBase, device region)
  // ---------------------------------------------------------------------------------------------
  // The block is split into 4 KiB pages, one per unit. A page answers in the cycle of the request
  // (combinational read data from registers); the device bridge registers the response.
  localparam int unsigned IbLocalPageLog2 = 12;
  localparam int unsigned IbLocalPages = 16;
  typedef enum logic [3:0] {
    LPAGE_IRQ   = 4'd0,  // interrupt controller
    LPAGE_TIMER = 4'd1,  // machine timer and software interrupt
    LPAGE_FAULT = 4'd2,  // fault collector, timeouts, watchdogs, error injection
    LPAGE_TCM   = 4'd3,  // TCM arbitration and scrubber configuration
    LPAGE_TRACE = 4'd4,  // instruction trace (self-hosted trace)
    LPAGE_MEM   = 4'd5,  // memory attribute regions, exclusive retry limit
    LPAGE_LS    = 4'd15  // lockstep status and self-test (ib_top_ls; no unit in ib_top)
  } ib_local_page_e;

  // Register access inside a page: 32-bit registers, byte enables apply to writes.
  typedef struct packed {
    logic [IbLocalPageLog2-1:0] offset;  // byte offset in the page (bits [1:0] zero)
    logic                       we;
    logic [3:0]                 be;
    logic [31:0]                wdata;
  } ib_reg_req_t;

  typedef struct packed {
    logic [31:0] rdata;
    logic        err;    // unmapped offset or refused access: access fault
  } ib_reg_rsp_t;

  // ---------------------------------------------------------------------------------------------
  // Memory attribute regions (core-local page LPAGE_MEM, ib_mem_attr): non-cacheable blocks of
  // AXI memory, 4 KiB to 2 GiB, naturally aligned
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned IbPmaMax = 4;  // regions of the largest configuration
  localparam int unsigned IbPmaLsb = 12;  // smallest region: 4 KiB
  localparam int unsigned IbPmaW = 32 - IbPmaLsb;  // compared address bits [31:12]

  typedef struct packed {
    logic [IbPmaMax-1:0]             en;    // region enabled (0 for regions not configured)
    logic [IbPmaMax-1:0][IbPmaW-1:0] base;  // address bits [31:12] of the base
    logic [IbPmaMax-1:0][IbPmaW-1:0] mask;  // bits compared: 1 from bit max(SIZE, 12) up
  } ib_pma_t;

  // The address lies in an enabled region (callers ask for AXI memory addresses only); bits
  // [11:0] are below the smallest region.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ib_pma_hit(ib_pma_t pma, logic [31:0] addr);
    logic hit;
    hit = 1'b0;
    for (int unsigned n = 0; n < IbPmaMax; n++) begin
      hit = hit || (pma.en[n] && (((addr[31:IbPmaLsb] ^ pma.base[n]) & pma.mask[n]) == '0));
    end
    return hit;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------------
  // Cache control (CSR mcachectl and micinval, and FENCE.I) from the core to the caches
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [2:0] {
    COP_NONE     = 3'd0,
    COP_IC_INVAL = 3'd1,  // I-cache invalidate-all
    COP_DC_CLEAN = 3'd2,  // D-cache write back every dirty line, keep it valid
    COP_DC_INVAL = 3'd3,  // D-cache invalidate every line, dirty data dropped
    COP_DC_FLUSH = 3'd4   // D-cache write back and invalidate every line
  } ib_cache_op_e;

  // mcachectl fields
  localparam int unsigned MCACHECTL_IC_EN_BIT = 0;  // RW, reset 1: I-cache enabled
  localparam int unsigned MCACHECTL_DC_EN_BIT = 1;  // RW, reset 1: D-cache enabled
  localparam int unsigned MCACHECTL_OP_LSB = 4;  // W: ib_cache_op_e starts a whole-cache op
  localparam int unsigned MCACHECTL_IC_BUSY_BIT = 8;  // RO: I-cache walk running
  localparam int unsigned MCACHECTL_DC_BUSY_BIT = 9;  // RO: D-cache walk running

  // Registered at commit of the CSR write or FENCE.I; pulses last one cycle.
  typedef struct packed {
    logic         ic_en;
    logic         dc_en;
    logic         ic_inval_all;   // pulse: invalidate-all (mcachectl op, FENCE.I)
    logic         ic_inval_line;  // pulse: invalidate the line holding ic_inval_addr (micinval)
    logic [31:0]  ic_inval_addr;
    logic         dc_op_valid;    // pulse: whole D-cache operation dc_op
    ib_cache_op_e dc_op;
  } ib_cache_ctl_t;

  typedef struct packed {
    logic ic_busy;
    logic dc_busy;
  } ib_cache_sts_t;

  // ---------------------------------------------------------------------------------------------
  // Interrupt request to the core
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       meip;    // external interrupt from the interrupt controller
    logic [6:0] ext_id;  // its source number (cause = 16 + ext_id in vectored mode)
    logic       mtip;
    logic       msip;
    logic       nmi;
  } ib_irq_t;

  // ---------------------------------------------------------------------------------------------
  // Retirement interface (per slot, per cycle)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    RET_NONE = 2'd0,
    RET_INSN = 2'd1,  // instruction retired
    RET_EXC  = 2'd2,  // instruction raised a synchronous exception (not retired)
    RET_INTR = 2'd3   // interrupt or NMI taken before the instruction at pc (slot 0 only)
  } ib_ret_kind_e;

  typedef struct packed {
    ib_ret_kind_e kind;
    logic [31:0]  pc;
    logic [31:0]  insn;       // original encoding (compressed in [15:0])
    ib_priv_e     priv;       // privilege the instruction executed in
    logic [31:0]  cause;      // mcause/mncause written (RET_EXC, RET_INTR)
    logic [31:0]  tval;       // mtval written (RET_EXC)
    logic         nmi;        // RET_INTR was an NMI
    logic         rd_we;
    logic [4:0]   rd;
    logic [31:0]  rd_wdata;
    logic         mem_valid;  // a data access was performed
    logic         mem_we;
    logic [31:0]  mem_addr;
    logic [3:0]   mem_be;     // byte lanes of the 32-bit word at mem_addr & ~3
    logic [31:0]  mem_wdata;  // lane-aligned
    logic [31:0]  mem_rdata;  // lane-aligned, as read
    logic [31:0]  next_pc;    // pc of the next instruction (trap vector on RET_EXC/RET_INTR)
    logic         frd_we;     // an FP register is written at retirement (FLW, C.FLW, C.FLWSP)
    logic [4:0]   frd;        // that FP register
    logic [31:0]  frd_wdata;  // its value
    logic         fp_late;    // an FP-unit op: its FP register write and flags come later in
                              // an ib_fp_done_t record with tag fp_tag
    logic [3:0]   fp_tag;     // the FP unit's sequence number of the op (zero-extended)
    logic [4:0]   fflags;     // flags accrued at retirement (FP-unit ops with an integer
                              // destination: FEQ/FLT/FLE, FCLASS, FMV.X.W, FCVT.W[U].S)
  } ib_retire_t;

  // Completion of an FP-unit op with an FP destination after its retirement (one per cycle at
  // most, in the FP unit's completion order; all zero without HasFpu).
  typedef struct packed {
    logic        valid;      // an FP-unit op with an FP destination completed this cycle
    logic [3:0]  tag;        // its fp_tag
    logic [4:0]  frd;        // the FP register written
    logic [31:0] frd_wdata;  // the value written
    logic [4:0]  fflags;     // the flags it accrued into fcsr.fflags
  } ib_fp_done_t;

  // ---------------------------------------------------------------------------------------------
  // Performance events (mhpmevent selector n counts event bit n-1)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic ic_fill_wait;     // bit 14: fetch waits for an I-cache fill or uncached fetch
    logic exc_taken;        // bit 13
    logic intr_taken;       // bit 12
    logic sb_full_stall;    // bit 11
    logic dev_wait;         // bit 10
    logic load_use_stall;   // bit 9
    logic div_busy;         // bit 8
    logic mispredict;       // bit 7
    logic branch_resolved;  // bit 6
    logic issue_stall;      // bit 5: IS held an instruction (scoreboard or back-end)
    logic issue_empty;      // bit 4: nothing to issue (front-end bubble)
    logic dual_issue;       // bit 3
    logic dcache_miss;      // bit 2
    logic icache_miss;      // bit 1
    logic cycle;            // bit 0
  } ib_perf_t;

endpackage : ib_pkg
