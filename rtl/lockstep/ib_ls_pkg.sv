// ib_ls_pkg: split-lock definitions: compare groups, the lockstep status page and its fields.
package ib_ls_pkg;

  // Compare groups of the lockstep unit, one comparator and one status bit each.
  localparam int unsigned LsGroups = 8;
  typedef enum logic [2:0] {
    LSG_AXI_I  = 3'd0,  // AXI4 instruction master: AR under ARVALID, RREADY
    LSG_AXI_D  = 3'd1,  // AXI4 data master: AW, W, AR under their valids, BREADY, RREADY
    LSG_AXI_S  = 3'd2,  // AXI4 slave: the readies, B and R under their valids
    LSG_PERIPH = 3'd3,  // peripheral port request, lockstep page request
    LSG_DEBUG  = 3'd4,  // debug register crossing: request ready, response, core-up flag
    LSG_IRQ    = 3'd5,  // interrupt, NMI and exception acknowledges, MRET
    LSG_FAULT  = 3'd6,  // fault, safe state, reset request, windowed watchdog configuration
    LSG_RETIRE = 3'd7   // retirement port, each slot under its kind
  } ib_ls_group_e;

  // Lockstep page (ib_pkg::LPAGE_LS of the core-local block): word offsets in the page.
  localparam logic [11:0] LS_STATUS = 12'h000;  // RO
  localparam logic [11:0] LS_CTRL = 12'h004;  // WO: bit 0 starts a comparator self-test
  localparam logic [11:0] LS_INFO = 12'h008;  // RO: LsDelay, number of groups

  // LS_STATUS fields
  localparam int unsigned LsStLock = 0;  // lock mode (sampled at reset)
  localparam int unsigned LsStErr = 1;  // ls_err_o (sticky until reset)
  localparam int unsigned LsStBusy = 2;  // a self-test runs
  localparam int unsigned LsStDone = 3;  // a self-test has completed since reset
  localparam int unsigned LsStFail = 4;  // a self-test failed (sticky; raises ERR)
  localparam int unsigned LsStErrGrp = 8;  // [15:8] groups that mismatched (sticky)
  localparam int unsigned LsStSeenGrp = 16;  // [23:16] groups that flagged the last self-test

  // Address field of the fatal event (it has no address): the mismatching groups in [7:0], a
  // self-test failure in bit 8. The syndrome is 0.
  localparam int unsigned LsEvStFail = 8;

endpackage : ib_ls_pkg
