// ib_cl_if: the cluster bench's view of ib_cluster beside its AXI master: resets, static inputs
// and fetch enables driven by the test, both cores' retirement ports (observed inside the
// cluster, paths in ib_cl_paths.svh), the fault outputs and the bench's own error flags; the
// interrupt pins driven by the test, and the observation points of the extended tests (each
// core's interrupt request as its pipeline sees it, its halted state, the snoop handshakes, the
// valids of the cluster's outputs).
interface ib_cl_if (
    input logic clk  // core clock
);
  longint unsigned cycle;  // rising edges of clk since time zero

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic                      rst_n;  // core reset of the cluster
  logic                      dbg_rst_n;  // debug reset
  logic                      wdt_rst_n;  // watchdog reset
  logic               [31:0] hart_id;
  logic               [31:0] boot_addr                                                [2];
  logic               [ 1:0] fetch_enable;
  // Retirement ports of core 0 and core 1 (slot 0, slot 1)
  ib_pkg::ib_retire_t        ret0                                                     [2];
  ib_pkg::ib_retire_t        ret1                                                     [2];
  // Fault outputs of the cluster
  logic                      fault;
  logic                      safe_state;
  logic                      reset_req;
  // Bench checks: an AXI master ID above 15 (the cluster's IDs are 0 to 13, sticky),
  // peripheral requests (the programs make none), assertions on
  logic                      id_hi_seen;
  logic                      asserts_on;  // assertions on (from the first clock edge)
  int unsigned               periph_reqs;
  // Interrupt pins of core c (bits past Cfg.IrqSources unused) and NMI, driven by the test
  logic               [63:0] irq                                                      [2];
  logic               [ 1:0] nmi;
  // Observed: the interrupt request at each core's pipeline (MEIP with its source, MTIP, MSIP,
  // NMI), each core's debug-mode state, the snoop handshakes of the L2 to each core
  ib_pkg::ib_irq_t           core_irq                                                 [2];
  logic               [ 1:0] halted;
  logic               [ 1:0] snp_hs;
  // The debug port's core select (dbg_paddr_i[12]) for the APB master of the test
  logic                      dbg_core;
  // Observed: the valids of the L2's AXI master and of each core's TCM slave port and the
  // peripheral requests (low in reset: the AXI specification's reset rule, the peripheral
  // port's timing)
  logic                      m_awvalid;
  logic                      m_wvalid;
  logic                      m_arvalid;
  logic               [ 1:0] s_bvalid;
  logic               [ 1:0] s_rvalid;
  logic               [ 1:0] periph_req;
endinterface : ib_cl_if
