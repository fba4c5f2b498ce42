// ib_ls_if: the split-lock testbench's view of ib_top_ls (IB_TB_LS build): fault-injection
// requests of a test to ib_ls_inject, the observations of ib_ls_inject (first divergent output of
// the two complexes, ls_err_o, safe state, status, the lockstep event at the fault collector)
// and the lockstep status. In the ib_top build present is 0 and nothing is driven.
interface ib_ls_if (
    input logic clk
);

  bit                        present;  // the DUT is ib_top_ls
  int unsigned               delay;  // LsDelay of the DUT
  // Injection request of a test: a pulse of req; target kind, complex, selector and bit
  bit                        inj_req;
  int unsigned               inj_target;  // index into ib_ls_inject's target list, or RamTarget
  int unsigned               inj_cplx;  // 0 or 1
  int unsigned               inj_sel;  // bit index (flops) or word offset (RAM)
  bit                        inj_done;  // the fault has been applied (set by ib_ls_inject)
  longint unsigned           inj_cycle;  // cycle of the injection
  string                     inj_name;  // what was hit
  // Observations since the last clear (set by ib_ls_inject; clear by the test)
  bit                        obs_clear;
  bit                        div_seen;  // the complexes' outputs diverged (testbench comparison)
  longint unsigned           div_cycle;  // cycle of the checker-side divergent output
  logic               [ 7:0] div_groups;  // groups that diverged in that cycle (testbench grouping)
  bit                        err_seen;  // ls_err_o rose
  longint unsigned           err_cycle;
  logic               [ 7:0] err_groups;  // LS_STATUS.ERR_GROUPS when ls_err_o rose
  bit                        safe_seen;  // p0_safe_state_o was high with ls_err_o
  bit                        ev_seen;  // complex 0's fault collector took an ESRC_LOCKSTEP event
  bit                        nmi_seen;  // and its NMI request rose after it
  logic               [15:0] ev_syndrome;  // the event's address field: groups [7:0], self-test [8]
  // Split mode (set from +LS_SPLIT at time 0, static): the debug port's complex select, and
  // complex 1's retirement port and core reset (port set 1's other ports: ib_tb_vifs p1)
  bit                        split;
  logic                      dbg_sel1;  // dbg_paddr_i[12]: APB accesses go to complex 1
  ib_pkg::ib_retire_t [ 1:0] ret1;
  logic                      rst1_n;  // complex 1's core reset
  logic                      lock;  // LS_STATUS.LOCK
  // Status of the lockstep unit
  logic                      ls_err;
  logic                      st_done;
  logic                      st_fail;
  logic               [ 7:0] st_seen;

endinterface : ib_ls_if
