// ib_dbg_pkg: definitions of the run-control debug unit: APB register offsets and fields, halt
// causes, and the request and response carried across the debug / core clock crossing.
package ib_dbg_pkg;

  // Register offsets in the 4 KiB APB window (word offsets: PADDR[11:2])
  localparam int unsigned DbgOffW = 10;
  localparam logic [DbgOffW-1:0] DbgOffDctrl = 10'h000;  // 0x000 DCTRL
  localparam logic [DbgOffW-1:0] DbgOffDstatus = 10'h001;  // 0x004 DSTATUS
  localparam logic [DbgOffW-1:0] DbgOffDpc = 10'h002;  // 0x008 DPC
  localparam logic [DbgOffW-1:0] DbgOffDid = 10'h003;  // 0x00C DID

  // Trace registers: word offsets 0x040-0x04F (bytes 0x100-0x13C), answered by the trace unit
  localparam int unsigned DbgTrcOffW = 4;
  localparam logic [DbgOffW-1:0] DbgOffTrcBase = 10'h040;

  localparam logic [31:0] DbgIdValue = 32'h4942_0001;

  // DCTRL bits
  localparam int unsigned DctrlHaltReq = 0;
  localparam int unsigned DctrlResumeReq = 1;
  localparam int unsigned DctrlStep = 2;
  localparam int unsigned DctrlStepIe = 3;
  localparam int unsigned DctrlHaltReset = 4;
  localparam int unsigned DctrlAckHaveReset = 5;
  localparam int unsigned DctrlStopCount = 6;
  localparam int unsigned DctrlEbreakM = 8;
  localparam int unsigned DctrlEbreakU = 9;

  // DSTATUS bits and fields
  localparam int unsigned DstatusHalted = 0;
  localparam int unsigned DstatusRunning = 1;
  localparam int unsigned DstatusHaveReset = 2;
  localparam int unsigned DstatusResumeAck = 3;
  localparam int unsigned DstatusCauseLsb = 8;
  localparam int unsigned DstatusPrvLsb = 12;

  // Why the core halted (DSTATUS.CAUSE)
  typedef enum logic [2:0] {
    DBG_CAUSE_NONE      = 3'd0,
    DBG_CAUSE_EBREAK    = 3'd1,
    DBG_CAUSE_TRIGGER   = 3'd2,
    DBG_CAUSE_HALTREQ   = 3'd3,
    DBG_CAUSE_STEP      = 3'd4,
    DBG_CAUSE_RESETHALT = 3'd5
  } ib_dbg_cause_e;

  // Register access from the APB slave to the register block
  typedef struct packed {
    logic               write;
    logic [DbgOffW-1:0] offset;  // word offset
    logic [3:0]         strb;
    logic [31:0]        wdata;
  } ib_dbg_req_t;

  // Its answer
  typedef struct packed {
    logic [31:0] rdata;
    logic        err;
  } ib_dbg_rsp_t;

  // Run control from the register block to the core (levels, core clock)
  typedef struct packed {
    logic          halt_req;    // halt request (pending until the core is halted)
    ib_dbg_cause_e halt_cause;  // DBG_CAUSE_HALTREQ or DBG_CAUSE_RESETHALT
    logic          resume_req;  // resume request (pending until the core is running)
    logic          step;        // a resume executes one instruction
    logic          step_ie;     // interrupts allowed while stepping
    logic          stop_count;  // counters stop while halted
    logic          ebreak_m;    // EBREAK enters debug mode in M-mode
    logic          ebreak_u;    // in U-mode
    logic          dpc_we;      // write DPC (one cycle, only while halted)
    logic [31:0]   dpc_wdata;
  } ib_dbg_ctrl_t;

  // Debug-mode state of the core
  typedef struct packed {
    logic          halted;
    logic          resumed;  // one-cycle pulse: a resume was taken
    ib_dbg_cause_e cause;
    logic [1:0]    prv;      // privilege at the halt
    logic [31:0]   dpc;
  } ib_dbg_sts_t;

endpackage : ib_dbg_pkg
