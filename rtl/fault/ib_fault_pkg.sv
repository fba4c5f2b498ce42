// ib_fault_pkg: register page, field positions, action and cause encodings, log record and
// watchdog crossing types of the fault collector (ib_fault).
// Constants and types only: no logic, no latency.
package ib_fault_pkg;

  import ib_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FltSrcs = 11;  // ib_err_src_e values, ESRC_ITCM .. ESRC_LOCKSTEP
  localparam int unsigned FltClasses = 4;  // ib_err_class_e values
  localparam int unsigned FltLogDepth = 8;  // records in the log queue
  localparam int unsigned FltLogCntW = $clog2(FltLogDepth + 1);
  localparam int unsigned FltCntW = 16;  // per-class and drop counters, saturating
  localparam int unsigned FltCauseW = 7;  // NMI_CAUSE and FAULT_CAUSE bits
  localparam int unsigned FltInjArmW = 5;  // armed injection targets

  // Event ports: one per detector, grouped by source (ib_err_src_e order); the collector's
  // inputs, log slots and actions are indexed by port. ESRC_CORE has no port.
  localparam int unsigned FltPortItcm = 0;
  localparam int unsigned FltPortDtcm = FltPortItcm + IbErrTcmDets;
  localparam int unsigned FltPortIcache = FltPortDtcm + IbErrTcmDets;
  localparam int unsigned FltPortDcache = FltPortIcache + IbErrIcDets;
  localparam int unsigned FltPortAxiI = FltPortDcache + IbErrDcDets;
  localparam int unsigned FltPortAxiD = FltPortAxiI + IbErrAxiIDets;
  localparam int unsigned FltPortPeriph = FltPortAxiD + IbErrAxiDDets;
  localparam int unsigned FltPortRwdt = FltPortPeriph + 1;
  localparam int unsigned FltPortWdt = FltPortRwdt + 1;
  localparam int unsigned FltPortLs = FltPortWdt + 1;  // lockstep unit of ib_top_ls
  localparam int unsigned FltPorts = FltPortLs + 1;

  // Source of the events of port p.
  function automatic ib_err_src_e flt_port_src(int unsigned p);
    if (p < FltPortDtcm) return ESRC_ITCM;
    if (p < FltPortIcache) return ESRC_DTCM;
    if (p < FltPortDcache) return ESRC_ICACHE;
    if (p < FltPortAxiI) return ESRC_DCACHE;
    if (p < FltPortAxiD) return ESRC_AXI_I;
    if (p < FltPortPeriph) return ESRC_AXI_D;
    if (p == FltPortPeriph) return ESRC_PERIPH;
    if (p == FltPortRwdt) return ESRC_RETIRE_WDT;
    if (p == FltPortWdt) return ESRC_WDT;
    return ESRC_LOCKSTEP;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Register offsets in the page LPAGE_FAULT
  // ---------------------------------------------------------------------------------------------
  localparam logic [IbLocalPageLog2-1:0] FLT_CTRL = 12'h000;
  localparam logic [IbLocalPageLog2-1:0] FLT_STATUS = 12'h004;
  localparam logic [IbLocalPageLog2-1:0] FLT_NMI_CAUSE = 12'h008;
  localparam logic [IbLocalPageLog2-1:0] FLT_FAULT_CAUSE = 12'h00C;
  localparam logic [IbLocalPageLog2-1:0] FLT_ACT_CORRECTED = 12'h010;
  localparam logic [IbLocalPageLog2-1:0] FLT_ACT_UNCORRECTED = 12'h014;
  localparam logic [IbLocalPageLog2-1:0] FLT_ACT_FATAL = 12'h018;
  localparam logic [IbLocalPageLog2-1:0] FLT_ACT_LATENT = 12'h01C;
  localparam logic [IbLocalPageLog2-1:0] FLT_ACT_TIMEOUT = 12'h020;
  localparam logic [IbLocalPageLog2-1:0] FLT_NMI_TAKEN = 12'h024;
  localparam logic [IbLocalPageLog2-1:0] FLT_CNT_CORRECTED = 12'h030;
  localparam logic [IbLocalPageLog2-1:0] FLT_CNT_UNCORRECTED = 12'h034;
  localparam logic [IbLocalPageLog2-1:0] FLT_CNT_FATAL = 12'h038;
  localparam logic [IbLocalPageLog2-1:0] FLT_CNT_LATENT = 12'h03C;
  localparam logic [IbLocalPageLog2-1:0] FLT_CNT_DROP = 12'h040;
  localparam logic [IbLocalPageLog2-1:0] FLT_LOG_INFO = 12'h050;
  localparam logic [IbLocalPageLog2-1:0] FLT_LOG_ADDR = 12'h054;
  localparam logic [IbLocalPageLog2-1:0] FLT_LOG_TIME = 12'h058;
  localparam logic [IbLocalPageLog2-1:0] FLT_LOG_POP = 12'h05C;
  localparam logic [IbLocalPageLog2-1:0] FLT_TIME = 12'h060;
  localparam logic [IbLocalPageLog2-1:0] FLT_AXI_TIMEOUT = 12'h070;
  localparam logic [IbLocalPageLog2-1:0] FLT_PERIPH_TIMEOUT = 12'h074;
  localparam logic [IbLocalPageLog2-1:0] FLT_RWDT_CTRL = 12'h080;
  localparam logic [IbLocalPageLog2-1:0] FLT_RWDT_LIMIT = 12'h084;
  localparam logic [IbLocalPageLog2-1:0] FLT_WDT_CTRL = 12'h090;
  localparam logic [IbLocalPageLog2-1:0] FLT_WDT_OPEN = 12'h094;
  localparam logic [IbLocalPageLog2-1:0] FLT_WDT_LIMIT = 12'h098;
  localparam logic [IbLocalPageLog2-1:0] FLT_WDT_KICK = 12'h09C;
  localparam logic [IbLocalPageLog2-1:0] FLT_WDT_STATUS = 12'h0A0;
  localparam logic [IbLocalPageLog2-1:0] FLT_INJ_CTRL = 12'h0B0;
  localparam logic [IbLocalPageLog2-1:0] FLT_INJ_MASK_LO = 12'h0B4;
  localparam logic [IbLocalPageLog2-1:0] FLT_INJ_MASK_HI = 12'h0B8;

  // ---------------------------------------------------------------------------------------------
  // Fields
  // ---------------------------------------------------------------------------------------------
  // CTRL
  localparam int unsigned FLT_CTRL_LOCK_BIT = 0;
  // STATUS
  localparam int unsigned FLT_STATUS_LOG_VALID_BIT = 0;
  localparam int unsigned FLT_STATUS_OVERFLOW_BIT = 1;  // W1C
  localparam int unsigned FLT_STATUS_LOCK_VIOL_BIT = 2;  // W1C
  localparam int unsigned FLT_STATUS_SAFE_BIT = 3;
  localparam int unsigned FLT_STATUS_FAULT_BIT = 4;
  localparam int unsigned FLT_STATUS_RESET_REQ_BIT = 5;
  localparam int unsigned FLT_STATUS_LOG_COUNT_LSB = 8;  // 4 bits
  // NMI_CAUSE, FAULT_CAUSE: bits 0..3 are the classes (ib_err_class_e), then:
  localparam int unsigned FLT_CAUSE_TIMEOUT_BIT = 4;
  localparam int unsigned FLT_CAUSE_RWDT_BIT = 5;
  localparam int unsigned FLT_CAUSE_WDT_BIT = 6;
  // ACT_*: action bits
  localparam int unsigned FLT_ACT_NMI_BIT = 0;
  localparam int unsigned FLT_ACT_FAULT_BIT = 1;
  localparam int unsigned FLT_ACT_SAFE_BIT = 2;
  localparam int unsigned FLT_ACT_RESET_BIT = 3;
  // LOG_INFO
  localparam int unsigned FLT_INFO_SRC_LSB = 0;  // 4 bits
  localparam int unsigned FLT_INFO_KIND_LSB = 4;  // 3 bits
  localparam int unsigned FLT_INFO_CLS_LSB = 8;  // 2 bits
  localparam int unsigned FLT_INFO_REQ_LSB = 12;  // 3 bits
  localparam int unsigned FLT_INFO_SYND_LSB = 16;  // 7 bits
  localparam int unsigned FLT_INFO_VALID_BIT = 31;
  // RWDT_CTRL
  localparam int unsigned FLT_RWDT_EN_BIT = 0;
  localparam int unsigned FLT_RWDT_SAFE_BIT = 1;
  localparam int unsigned FLT_RWDT_RESET_BIT = 2;
  // WDT_CTRL
  localparam int unsigned FLT_WDT_EN_BIT = 0;
  localparam int unsigned FLT_WDT_LOCK_BIT = 1;
  localparam int unsigned FLT_WDT_CFG_BUSY_BIT = 2;
  // WDT_STATUS
  localparam int unsigned FLT_WDTS_NUM_LSB = 0;  // 2 bits
  localparam int unsigned FLT_WDTS_EARLY_BIT = 2;
  localparam int unsigned FLT_WDTS_KICK_BUSY_BIT = 3;
  // INJ_CTRL
  localparam int unsigned FLT_INJ_ITCM_BIT = 0;
  localparam int unsigned FLT_INJ_DTCM_BIT = 1;
  localparam int unsigned FLT_INJ_DC_BIT = 2;
  localparam int unsigned FLT_INJ_IC_TAG_BIT = 3;
  localparam int unsigned FLT_INJ_DC_TAG_BIT = 4;
  localparam int unsigned FLT_INJ_AXI_I_TIMEOUT_BIT = 8;
  localparam int unsigned FLT_INJ_AXI_D_TIMEOUT_BIT = 9;

  // Reset values
  localparam logic [3:0] FltActFatalReset = 4'b0011;  // NMI and fault output
  localparam logic [3:0] FltActTimeoutReset = 4'b0001;  // NMI
  localparam logic [31:0] FltWdtLimitReset = 32'h00FF_FFFF;
  localparam logic [31:0] WdtKickKey = 32'h0000_5A5A;

  // ---------------------------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------------------------
  // Action of an event class or kind.
  typedef struct packed {
    logic reset;  // reset request (sticky)
    logic safe;   // safe state (sticky)
    logic fault;  // FAULT_CAUSE bit, fault output
    logic nmi;    // NMI_CAUSE bit, NMI request
  } ib_fault_act_t;

  // One log record.
  typedef struct packed {
    ib_err_event_t ev;
    logic [31:0]   stamp;  // TIME in the event's input cycle
  } ib_fault_rec_t;

  // Windowed-watchdog configuration, copied to the watchdog clock domain.
  typedef struct packed {
    logic        en;
    logic [31:0] open;   // wdt_clk cycles after a service before a kick is in the window
    logic [31:0] limit;  // wdt_clk cycles after a service at which the window closes (>= 1)
  } ib_wdt_cfg_t;

  // Windowed-watchdog expiry report, from the watchdog clock domain.
  typedef struct packed {
    logic [1:0] num;    // expiry number: 1 or 2
    logic       early;  // serviced too early (else too late)
  } ib_wdt_exp_t;

endpackage : ib_fault_pkg
