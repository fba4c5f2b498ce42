// ib_cluster_pkg: constants of the two-core cluster (doc/cluster.rst): the number of cores, the
// cluster page's split between the register block and the cluster fault collector, the register
// offsets and field positions of the cluster register block (ib_cluster_regs).
// Constants only: no logic, no latency, no handshakes.
package ib_cluster_pkg;

  import ib_pkg::*;

  localparam int unsigned ClCores = 2;

  // The cluster page is the core-local page LPAGE_LS of each core; offset bit 11 selects the
  // cluster fault collector (ib_fault at offset - 0x800), else the register block.
  localparam int unsigned ClFaultBit = 11;

  // Register offsets (bytes in the page)
  localparam logic [IbLocalPageLog2-1:0] CL_INFO = 12'h000;
  localparam logic [IbLocalPageLog2-1:0] CL_CORE = 12'h004;
  localparam logic [IbLocalPageLog2-1:0] CL_MTIME = 12'h010;
  localparam logic [IbLocalPageLog2-1:0] CL_MTIMEH = 12'h014;
  localparam logic [IbLocalPageLog2-1:0] CL_PRESCALE = 12'h018;
  localparam logic [IbLocalPageLog2-1:0] CL_MTIMECMP0 = 12'h020;  // core c: + 8 * c
  localparam logic [IbLocalPageLog2-1:0] CL_MSIP0 = 12'h030;  // core c: + 4 * c
  localparam logic [IbLocalPageLog2-1:0] CL_HALTGRP = 12'h040;
  localparam logic [IbLocalPageLog2-1:0] CL_HALTSTS = 12'h044;
  localparam logic [IbLocalPageLog2-1:0] CL_L2CTRL = 12'h080;
  localparam logic [IbLocalPageLog2-1:0] CL_L2OP = 12'h084;
  localparam logic [IbLocalPageLog2-1:0] CL_L2OPADDR = 12'h088;
  localparam logic [IbLocalPageLog2-1:0] CL_L2STS = 12'h08C;
  localparam logic [IbLocalPageLog2-1:0] CL_L2INJ = 12'h090;
  localparam logic [IbLocalPageLog2-1:0] CL_L2INJMASK = 12'h094;
  localparam logic [IbLocalPageLog2-1:0] CL_L2INJMASKH = 12'h098;
  localparam logic [IbLocalPageLog2-1:0] CL_CLNMI = 12'h0A0;
  localparam logic [IbLocalPageLog2-1:0] CL_L2CNTCTL = 12'h0C0;
  localparam logic [IbLocalPageLog2-1:0] CL_L2CNT0 = 12'h0D0;  // counter n: + 4 * n

  // Field positions
  localparam int unsigned ClPrescaleW = 16;  // PRESCALE[15:0]
  localparam int unsigned ClHaltStsPendLsb = 8;  // HALTSTS[9:8]: group halt request pending
  localparam int unsigned ClL2OpAllBit = 4;  // L2OP[4]: ALL
  localparam int unsigned ClL2StsBusyBit = 0;
  localparam int unsigned ClL2StsDropBit = 1;
  localparam int unsigned ClInjDataBit = 0;  // L2INJ bits
  localparam int unsigned ClInjTagBit = 1;
  localparam int unsigned ClInjAxiBit = 2;
  localparam int unsigned ClCntEnBit = 0;  // L2CNTCTL bits
  localparam int unsigned ClCntClrBit = 1;

  // L2 event counters, in register order (L2CNT0 + 4 * n)
  typedef enum logic [3:0] {
    CLCNT_LOOKUP = 4'd0,
    CLCNT_HIT    = 4'd1,
    CLCNT_MISS   = 4'd2,
    CLCNT_SNOOP  = 4'd3,
    CLCNT_BINV   = 4'd4,
    CLCNT_VICTWB = 4'd5,
    CLCNT_ECCFIX = 4'd6,
    CLCNT_AXIRD  = 4'd7,
    CLCNT_AXIWR  = 4'd8
  } ib_cl_cnt_e;
  localparam int unsigned ClCounters = 9;
  localparam int unsigned ClCntIncW = 2;  // at most two pulses per cycle (a bit per bank)

endpackage : ib_cluster_pkg
