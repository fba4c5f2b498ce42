// ib_pmp_pkg: decoded PMP entry and access types shared by the PMP registers and checkers.
// An entry is decoded at its CSR write (ib_csr_pmp) into the mode, the permissions, the address
// register and the NAPOT/NA4 compare mask, so that a check is one comparator level per entry.
// Each entry also carries the registered Smepmp policy bits of mseccfg (the same in every
// entry), so that a checker needs no port beside the entries.
// Constants and types only: no logic, no latency, no handshakes.
package ib_pmp_pkg;

  // Most entries of any configuration (pmpaddr0..15).
  localparam int unsigned PmpMaxEntries = 16;

  // Address matching mode (pmpcfg.A, Privileged specification encodings).
  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } ib_pmp_mode_e;

  // One entry as the checkers see it.
  typedef struct packed {
    logic         mml;   // mseccfg.MML: L marks M-mode rules, shared-region encodings apply
    logic         mmwp;  // mseccfg.MMWP: M-mode accesses matching no entry are denied
    logic         lock;  // L: locked (MML = 0: applies to M-mode; MML = 1: an M-mode rule)
    ib_pmp_mode_e mode;
    logic         x;
    logic         w;
    logic         r;
    logic [31:0]  addr;  // pmpaddr: address bits 33:2 (TOR upper bound, NA4/NAPOT base)
    logic [31:0]  care;  // NA4/NAPOT: bits of addr compared (TOR, OFF: unused)
  } ib_pmp_entry_t;

  // Permission an access needs.
  typedef enum logic [2:0] {
    PMP_ACC_NONE = 3'd0,  // not checked (FENCE, FENCE.I)
    PMP_ACC_X    = 3'd1,  // instruction fetch
    PMP_ACC_R    = 3'd2,  // load, LR
    PMP_ACC_W    = 3'd3,  // store, SC
    PMP_ACC_RW   = 3'd4,  // AMO: R and W
    PMP_ACC_ANY  = 3'd5   // cache-block operation: R or W
  } ib_pmp_acc_e;

endpackage : ib_pmp_pkg
