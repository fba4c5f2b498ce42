// ib_cluster: two-core cluster of Ibadan-CPU with a shared, coherent L2 (doc/cluster.rst).
// Function: two core complexes (ib_complex in its cluster variant: coherent L1 ports instead of
//   the AXI masters, machine timer from the cluster), each behind its own shell (ib_shell:
//   synchronizers, debug APB domain, windowed watchdog), hart IDs hart_id_i and hart_id_i + 1;
//   per core a join (ib_cluster_join) of its D-side and I-side L1 onto one coherent port of the
//   shared L2 (ib_l2), whose AXI4 master is the cluster's memory port; the cluster register
//   block (ib_cluster_regs: shared mtime, mtimecmp and MSIP per core, halt groups, L2 control,
//   injection and event counters) and the cluster fault collector (ib_fault) for the L2's
//   errors, reached by both cores at the core-local page LPAGE_LS; the debug APB port split
//   over the two shells by dbg_paddr_i[12].
// Clocks: clk_i (core, the whole cluster), dbg_pclk_i (debug APB), wdt_clk_i (watchdogs); each
//   with its own active-low asynchronous reset, released synchronously inside.
// Handshakes: AXI4 valid/ready on every channel; APB4 psel/penable/pready; peripheral ports: a
//   one-cycle request (periph_req_o[c]), a response (periph_rvalid_i[c]) one or more cycles
//   later.
`include "ib_axi_typedef.svh"
`include "ib_coh_typedef.svh"

module ib_cluster
  import ib_pkg::*;
  import ib_dbg_pkg::*;
  import ib_l2_pkg::*;
  import ib_fault_pkg::ib_wdt_cfg_t;
  import ib_fault_pkg::ib_wdt_exp_t;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    localparam int unsigned NC    = 2,                    // cores
    localparam int unsigned AxiDw = Cfg.AxiDataWidth,
    localparam int unsigned AxiIw = Cfg.AxiIdWidth,       // TCM slave ports
    localparam int unsigned AxiSw = AxiDw / 8,
    localparam int unsigned MIw   = ib_l2_pkg::L2AxiIdW,  // L2 AXI master (8)
    localparam int unsigned IrqN  = Cfg.IrqSources
) (
    // Core clock and reset (the whole cluster)
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Static configuration: core c is hart hart_id_i + c
    input  logic [     31:0]            hart_id_i,
    input  logic [   NC-1:0][     31:0] boot_addr_i,
    input  logic [   NC-1:0]            fetch_enable_i,
    // AXI4 master of the L2 (memory, AXI device and uncached accesses of both cores)
    output logic [  MIw-1:0]            m_axi_awid_o,
    output logic [     31:0]            m_axi_awaddr_o,
    output logic [      7:0]            m_axi_awlen_o,
    output logic [      2:0]            m_axi_awsize_o,
    output logic [      1:0]            m_axi_awburst_o,
    output logic                        m_axi_awlock_o,
    output logic [      3:0]            m_axi_awcache_o,
    output logic [      2:0]            m_axi_awprot_o,
    output logic [      3:0]            m_axi_awqos_o,
    output logic                        m_axi_awvalid_o,
    input  logic                        m_axi_awready_i,
    output logic [AxiDw-1:0]            m_axi_wdata_o,
    output logic [AxiSw-1:0]            m_axi_wstrb_o,
    output logic                        m_axi_wlast_o,
    output logic                        m_axi_wvalid_o,
    input  logic                        m_axi_wready_i,
    input  logic [  MIw-1:0]            m_axi_bid_i,
    input  logic [      1:0]            m_axi_bresp_i,
    input  logic                        m_axi_bvalid_i,
    output logic                        m_axi_bready_o,
    output logic [  MIw-1:0]            m_axi_arid_o,
    output logic [     31:0]            m_axi_araddr_o,
    output logic [      7:0]            m_axi_arlen_o,
    output logic [      2:0]            m_axi_arsize_o,
    output logic [      1:0]            m_axi_arburst_o,
    output logic                        m_axi_arlock_o,
    output logic [      3:0]            m_axi_arcache_o,
    output logic [      2:0]            m_axi_arprot_o,
    output logic [      3:0]            m_axi_arqos_o,
    output logic                        m_axi_arvalid_o,
    input  logic                        m_axi_arready_i,
    input  logic [  MIw-1:0]            m_axi_rid_i,
    input  logic [AxiDw-1:0]            m_axi_rdata_i,
    input  logic [      1:0]            m_axi_rresp_i,
    input  logic                        m_axi_rlast_i,
    input  logic                        m_axi_rvalid_i,
    output logic                        m_axi_rready_o,
    // AXI4 slave into the ITCM and DTCM of core c (index c)
    input  logic [   NC-1:0][AxiIw-1:0] s_axi_awid_i,
    input  logic [   NC-1:0][     31:0] s_axi_awaddr_i,
    input  logic [   NC-1:0][      7:0] s_axi_awlen_i,
    input  logic [   NC-1:0][      2:0] s_axi_awsize_i,
    input  logic [   NC-1:0][      1:0] s_axi_awburst_i,
    input  logic [   NC-1:0]            s_axi_awlock_i,
    input  logic [   NC-1:0][      3:0] s_axi_awcache_i,
    input  logic [   NC-1:0][      2:0] s_axi_awprot_i,
    input  logic [   NC-1:0][      3:0] s_axi_awqos_i,
    input  logic [   NC-1:0]            s_axi_awvalid_i,
    output logic [   NC-1:0]            s_axi_awready_o,
    input  logic [   NC-1:0][AxiDw-1:0] s_axi_wdata_i,
    input  logic [   NC-1:0][AxiSw-1:0] s_axi_wstrb_i,
    input  logic [   NC-1:0]            s_axi_wlast_i,
    input  logic [   NC-1:0]            s_axi_wvalid_i,
    output logic [   NC-1:0]            s_axi_wready_o,
    output logic [   NC-1:0][AxiIw-1:0] s_axi_bid_o,
    output logic [   NC-1:0][      1:0] s_axi_bresp_o,
    output logic [   NC-1:0]            s_axi_bvalid_o,
    input  logic [   NC-1:0]            s_axi_bready_i,
    input  logic [   NC-1:0][AxiIw-1:0] s_axi_arid_i,
    input  logic [   NC-1:0][     31:0] s_axi_araddr_i,
    input  logic [   NC-1:0][      7:0] s_axi_arlen_i,
    input  logic [   NC-1:0][      2:0] s_axi_arsize_i,
    input  logic [   NC-1:0][      1:0] s_axi_arburst_i,
    input  logic [   NC-1:0]            s_axi_arlock_i,
    input  logic [   NC-1:0][      3:0] s_axi_arcache_i,
    input  logic [   NC-1:0][      2:0] s_axi_arprot_i,
    input  logic [   NC-1:0][      3:0] s_axi_arqos_i,
    input  logic [   NC-1:0]            s_axi_arvalid_i,
    output logic [   NC-1:0]            s_axi_arready_o,
    output logic [   NC-1:0][AxiIw-1:0] s_axi_rid_o,
    output logic [   NC-1:0][AxiDw-1:0] s_axi_rdata_o,
    output logic [   NC-1:0][      1:0] s_axi_rresp_o,
    output logic [   NC-1:0]            s_axi_rlast_o,
    output logic [   NC-1:0]            s_axi_rvalid_o,
    input  logic [   NC-1:0]            s_axi_rready_i,
    // Peripheral port of core c (32-bit, single cycle request, non-posted)
    output logic [   NC-1:0]            periph_req_o,
    output logic [   NC-1:0]            periph_we_o,
    output logic [   NC-1:0][     31:0] periph_addr_o,
    output logic [   NC-1:0][      3:0] periph_be_o,
    output logic [   NC-1:0][     31:0] periph_wdata_o,
    input  logic [   NC-1:0]            periph_rvalid_i,
    input  logic [   NC-1:0][     31:0] periph_rdata_i,
    input  logic [   NC-1:0]            periph_err_i,
    // Interrupts of core c's interrupt controller and its non-maskable interrupt
    input  logic [   NC-1:0][ IrqN-1:0] irq_i,
    input  logic [   NC-1:0]            nmi_i,
    // APB4 debug port (own clock and reset): dbg_paddr_i[12] selects the core
    input  logic                        dbg_pclk_i,
    input  logic                        dbg_presetn_i,
    input  logic                        dbg_psel_i,
    input  logic                        dbg_penable_i,
    input  logic [     12:0]            dbg_paddr_i,
    input  logic                        dbg_pwrite_i,
    input  logic [     31:0]            dbg_pwdata_i,
    input  logic [      3:0]            dbg_pstrb_i,
    input  logic [      2:0]            dbg_pprot_i,
    output logic                        dbg_pready_o,
    output logic [     31:0]            dbg_prdata_o,
    output logic                        dbg_pslverr_o,
    // Watchdog clock and reset (the windowed watchdogs of both cores)
    input  logic                        wdt_clk_i,
    input  logic                        wdt_rst_ni,
    // Fault outputs: those of both cores' fault collectors and of the cluster's, joined
    output logic                        fault_o,
    output logic                        safe_state_o,
    output logic                        reset_req_o
);

  // ---------------------------------------------------------------------------------------------
  // Types: the L2's AXI4 master, the coherent channels of the L1s (requester IDs AxiIw) and of
  // the L2's ports (requester IDs L2ReqIdW: bit 4 names the I-side)
  // ---------------------------------------------------------------------------------------------
  `IB_AXI_TYPEDEF_AX(m_ax_t, MIw)
  `IB_AXI_TYPEDEF_W(m_w_t, AxiDw)
  `IB_AXI_TYPEDEF_B(m_b_t, MIw)
  `IB_AXI_TYPEDEF_R(m_r_t, MIw, AxiDw)
  `IB_COH_TYPEDEF_REQ(l1_req_t, AxiIw)
  `IB_COH_TYPEDEF_RSP(l1_rsp_t, AxiIw, AxiDw)
  `IB_COH_TYPEDEF_ACK(l1_ack_t, AxiIw)
  `IB_COH_TYPEDEF_REQ(l2_req_t, L2ReqIdW)
  `IB_COH_TYPEDEF_RSP(l2_rsp_t, L2ReqIdW, AxiDw)
  `IB_COH_TYPEDEF_ACK(l2_ack_t, L2ReqIdW)
  `IB_COH_TYPEDEF_WDAT(coh_wdat_t, AxiDw)
  `IB_COH_TYPEDEF_SNP(coh_snp_t, L2SnpIdW)
  `IB_COH_TYPEDEF_SRSP(coh_srsp_t, L2SnpIdW, AxiDw)

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks
  // ---------------------------------------------------------------------------------------------
  if (NC != ib_cluster_pkg::ClCores || NC != L2Cores) begin : g_chk_nc
    $error("ib_cluster: two cores");
  end
  if (AxiIw + 1 != L2ReqIdW) begin : g_chk_id
    $error("ib_cluster: the L2's requester IDs are the L1's AXI ID and one bit");
  end

  // ---------------------------------------------------------------------------------------------
  // Resets of the cluster's own units: the core reset (L2, register block, collector) and the
  // debug reset (halt groups), released synchronously to clk_i
  // ---------------------------------------------------------------------------------------------
  logic rst_cl_n;
  logic rst_cl_dbg_n;

  ib_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(1'b0),
      .rst_no     (rst_cl_n)
  );

  ib_rst_sync u_rst_sync_dbg (
      .clk_i      (clk_i),
      .rst_ni     (dbg_presetn_i),
      .test_mode_i(1'b0),
      .rst_no     (rst_cl_dbg_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Nets between the cores and the cluster
  // ---------------------------------------------------------------------------------------------
  // Debug APB of each shell
  logic        [NC-1:0]       sh_psel;
  logic        [NC-1:0]       sh_pready;
  logic        [NC-1:0][31:0] sh_prdata;
  logic        [NC-1:0]       sh_pslverr;
  // Coherent channels of the L1s
  logic        [NC-1:0]       ic_req_valid;
  l1_req_t     [NC-1:0]       ic_req;
  logic        [NC-1:0]       ic_req_ready;
  logic        [NC-1:0]       ic_rsp_valid;
  l1_rsp_t     [NC-1:0]       ic_rsp;
  logic        [NC-1:0]       ic_rsp_ready;
  logic        [NC-1:0]       dc_req_valid;
  l1_req_t     [NC-1:0]       dc_req;
  logic        [NC-1:0]       dc_req_ready;
  logic        [NC-1:0]       dc_rsp_valid;
  l1_rsp_t     [NC-1:0]       dc_rsp;
  logic        [NC-1:0]       dc_rsp_ready;
  logic        [NC-1:0]       dc_ack_valid;
  l1_ack_t     [NC-1:0]       dc_ack;
  logic        [NC-1:0]       dc_ack_ready;
  // Coherent ports of the L2
  logic        [NC-1:0]       req_valid;
  l2_req_t     [NC-1:0]       req;
  logic        [NC-1:0]       req_ready;
  logic        [NC-1:0]       wdat_valid;
  coh_wdat_t   [NC-1:0]       wdat;
  logic        [NC-1:0]       wdat_ready;
  logic        [NC-1:0]       rsp_valid;
  l2_rsp_t     [NC-1:0]       rsp;
  logic        [NC-1:0]       rsp_ready;
  logic        [NC-1:0]       snp_valid;
  coh_snp_t    [NC-1:0]       snp;
  logic        [NC-1:0]       snp_ready;
  logic        [NC-1:0]       srsp_valid;
  coh_srsp_t   [NC-1:0]       srsp;
  logic        [NC-1:0]       srsp_ready;
  logic        [NC-1:0]       ack_valid;
  l2_ack_t     [NC-1:0]       ack;
  logic        [NC-1:0]       ack_ready;
  // Cluster page of each core, its answers from the register block and the collector
  logic        [NC-1:0]       page_valid;
  ib_reg_req_t [NC-1:0]       page_req;
  ib_reg_rsp_t [NC-1:0]       page_rsp;
  logic        [NC-1:0]       regs_valid;
  ib_reg_rsp_t [NC-1:0]       regs_rsp;
  // Timer, software interrupts, halt groups, NMI of the cluster collector
  logic        [  63:0]       mtime;
  logic        [NC-1:0]       mtip;
  logic        [NC-1:0]       msip;
  logic        [NC-1:0]       halted;
  logic        [NC-1:0]       halt_req;
  logic        [NC-1:0]       nmi_ack;
  logic                       cl_nmi;
  logic                       nmi_core;
  // Fault outputs of the cores' collectors and of the cluster's, the cluster collector's answer
  ib_reg_rsp_t                fault_rsp;
  logic                       cl_fault;
  logic                       cl_safe;
  logic                       cl_reset_req;
  logic        [NC-1:0]       core_fault;
  logic        [NC-1:0]       core_safe;
  logic        [NC-1:0]       core_reset_req;

  // Debug APB split: dbg_paddr_i[12] selects the shell (stable for the whole transfer).
  logic                       dbg_core;

  assign dbg_core      = dbg_paddr_i[12];
  assign dbg_pready_o  = sh_pready[dbg_core];
  assign dbg_prdata_o  = sh_prdata[dbg_core];
  assign dbg_pslverr_o = sh_pslverr[dbg_core];

  // ---------------------------------------------------------------------------------------------
  // Cores: shell, complex (cluster variant), join of the two L1s onto the L2 port
  // ---------------------------------------------------------------------------------------------
  for (genvar c = 0; c < NC; c++) begin : g_core
    logic                     rst_core_n;
    logic                     rst_dbg_core_n;
    logic                     fetch_enable_sync;
    logic                     nmi_sync;
    logic          [IrqN-1:0] irq_sync;
    logic                     dbg_req_valid;
    ib_dbg_req_t              dbg_req;
    logic                     dbg_req_ready;
    logic                     dbg_rsp_valid;
    ib_dbg_rsp_t              dbg_rsp;
    logic                     dbg_rsp_ready;
    logic                     dbg_core_up;
    ib_wdt_cfg_t              wdt_cfg;
    logic                     wdt_cfg_write;
    logic                     wdt_kick;
    logic                     wdt_cfg_busy;
    logic                     wdt_kick_busy;
    logic                     wdt_err_valid;
    ib_err_event_t            wdt_err;
    ib_wdt_exp_t              wdt_exp;
    logic                     nmi_in;

    assign sh_psel[c] = dbg_psel_i && (dbg_core == 1'(c));

    ib_shell #(
        .Cfg(Cfg)
    ) u_shell (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .fetch_enable_i     (fetch_enable_i[c]),
        .irq_i              (irq_i[c]),
        .nmi_i              (nmi_i[c]),
        .dbg_pclk_i         (dbg_pclk_i),
        .dbg_presetn_i      (dbg_presetn_i),
        .dbg_psel_i         (sh_psel[c]),
        .dbg_penable_i      (dbg_penable_i),
        .dbg_paddr_i        (dbg_paddr_i[11:0]),
        .dbg_pwrite_i       (dbg_pwrite_i),
        .dbg_pwdata_i       (dbg_pwdata_i),
        .dbg_pstrb_i        (dbg_pstrb_i),
        .dbg_pprot_i        (dbg_pprot_i),
        .dbg_pready_o       (sh_pready[c]),
        .dbg_prdata_o       (sh_prdata[c]),
        .dbg_pslverr_o      (sh_pslverr[c]),
        .wdt_clk_i          (wdt_clk_i),
        .wdt_rst_ni         (wdt_rst_ni),
        .rst_core_no        (rst_core_n),
        .rst_dbg_core_no    (rst_dbg_core_n),
        .fetch_enable_sync_o(fetch_enable_sync),
        .irq_sync_o         (irq_sync),
        .nmi_sync_o         (nmi_sync),
        .dbg_req_valid_o    (dbg_req_valid),
        .dbg_req_o          (dbg_req),
        .dbg_req_ready_i    (dbg_req_ready),
        .dbg_rsp_valid_i    (dbg_rsp_valid),
        .dbg_rsp_i          (dbg_rsp),
        .dbg_rsp_ready_o    (dbg_rsp_ready),
        .dbg_core_up_i      (dbg_core_up),
        .wdt_cfg_i          (wdt_cfg),
        .wdt_cfg_write_i    (wdt_cfg_write),
        .wdt_kick_i         (wdt_kick),
        .wdt_cfg_busy_o     (wdt_cfg_busy),
        .wdt_kick_busy_o    (wdt_kick_busy),
        .wdt_err_valid_o    (wdt_err_valid),
        .wdt_err_o          (wdt_err),
        .wdt_exp_o          (wdt_exp)
    );

    // The core's NMI: its synchronized input, or the cluster collector's request when CLNMI
    // names the core (a core-domain level, held until the handler clears its cause).
    assign nmi_in = nmi_sync || (cl_nmi && (nmi_core == 1'(c)));

    /* verilator lint_off PINCONNECTEMPTY */
    ib_complex #(
        .Cfg       (Cfg),
        .InCluster (1'b1),
        .coh_req_t (l1_req_t),
        .coh_wdat_t(coh_wdat_t),
        .coh_rsp_t (l1_rsp_t),
        .coh_snp_t (coh_snp_t),
        .coh_srsp_t(coh_srsp_t),
        .coh_ack_t (l1_ack_t)
    ) u_complex (
        .clk_i              (clk_i),
        .rst_core_ni        (rst_core_n),
        .rst_dbg_core_ni    (rst_dbg_core_n),
        .hart_id_i          (hart_id_i + 32'(c)),
        .boot_addr_i        (boot_addr_i[c]),
        .fetch_enable_sync_i(fetch_enable_sync),
        // The AXI4 masters of the single-core variant: not used
        .m_axi_i_arid_o     (),
        .m_axi_i_araddr_o   (),
        .m_axi_i_arlen_o    (),
        .m_axi_i_arsize_o   (),
        .m_axi_i_arburst_o  (),
        .m_axi_i_arlock_o   (),
        .m_axi_i_arcache_o  (),
        .m_axi_i_arprot_o   (),
        .m_axi_i_arqos_o    (),
        .m_axi_i_arvalid_o  (),
        .m_axi_i_arready_i  (1'b0),
        .m_axi_i_rid_i      ('0),
        .m_axi_i_rdata_i    ('0),
        .m_axi_i_rresp_i    ('0),
        .m_axi_i_rlast_i    (1'b0),
        .m_axi_i_rvalid_i   (1'b0),
        .m_axi_i_rready_o   (),
        .m_axi_d_awid_o     (),
        .m_axi_d_awaddr_o   (),
        .m_axi_d_awlen_o    (),
        .m_axi_d_awsize_o   (),
        .m_axi_d_awburst_o  (),
        .m_axi_d_awlock_o   (),
        .m_axi_d_awcache_o  (),
        .m_axi_d_awprot_o   (),
        .m_axi_d_awqos_o    (),
        .m_axi_d_awvalid_o  (),
        .m_axi_d_awready_i  (1'b0),
        .m_axi_d_wdata_o    (),
        .m_axi_d_wstrb_o    (),
        .m_axi_d_wlast_o    (),
        .m_axi_d_wvalid_o   (),
        .m_axi_d_wready_i   (1'b0),
        .m_axi_d_bid_i      ('0),
        .m_axi_d_bresp_i    ('0),
        .m_axi_d_bvalid_i   (1'b0),
        .m_axi_d_bready_o   (),
        .m_axi_d_arid_o     (),
        .m_axi_d_araddr_o   (),
        .m_axi_d_arlen_o    (),
        .m_axi_d_arsize_o   (),
        .m_axi_d_arburst_o  (),
        .m_axi_d_arlock_o   (),
        .m_axi_d_arcache_o  (),
        .m_axi_d_arprot_o   (),
        .m_axi_d_arqos_o    (),
        .m_axi_d_arvalid_o  (),
        .m_axi_d_arready_i  (1'b0),
        .m_axi_d_rid_i      ('0),
        .m_axi_d_rdata_i    ('0),
        .m_axi_d_rresp_i    ('0),
        .m_axi_d_rlast_i    (1'b0),
        .m_axi_d_rvalid_i   (1'b0),
        .m_axi_d_rready_o   (),
        // Coherent L1 ports
        .ic_coh_req_valid_o (ic_req_valid[c]),
        .ic_coh_req_o       (ic_req[c]),
        .ic_coh_req_ready_i (ic_req_ready[c]),
        .ic_coh_rsp_valid_i (ic_rsp_valid[c]),
        .ic_coh_rsp_i       (ic_rsp[c]),
        .ic_coh_rsp_ready_o (ic_rsp_ready[c]),
        .dc_coh_req_valid_o (dc_req_valid[c]),
        .dc_coh_req_o       (dc_req[c]),
        .dc_coh_req_ready_i (dc_req_ready[c]),
        .dc_coh_wdat_valid_o(wdat_valid[c]),
        .dc_coh_wdat_o      (wdat[c]),
        .dc_coh_wdat_ready_i(wdat_ready[c]),
        .dc_coh_rsp_valid_i (dc_rsp_valid[c]),
        .dc_coh_rsp_i       (dc_rsp[c]),
        .dc_coh_rsp_ready_o (dc_rsp_ready[c]),
        .dc_coh_snp_valid_i (snp_valid[c]),
        .dc_coh_snp_i       (snp[c]),
        .dc_coh_snp_ready_o (snp_ready[c]),
        .dc_coh_srsp_valid_o(srsp_valid[c]),
        .dc_coh_srsp_o      (srsp[c]),
        .dc_coh_srsp_ready_i(srsp_ready[c]),
        .dc_coh_ack_valid_o (dc_ack_valid[c]),
        .dc_coh_ack_o       (dc_ack[c]),
        .dc_coh_ack_ready_i (dc_ack_ready[c]),
        // AXI4 slave into the core's TCMs
        .s_axi_awid_i       (s_axi_awid_i[c]),
        .s_axi_awaddr_i     (s_axi_awaddr_i[c]),
        .s_axi_awlen_i      (s_axi_awlen_i[c]),
        .s_axi_awsize_i     (s_axi_awsize_i[c]),
        .s_axi_awburst_i    (s_axi_awburst_i[c]),
        .s_axi_awlock_i     (s_axi_awlock_i[c]),
        .s_axi_awcache_i    (s_axi_awcache_i[c]),
        .s_axi_awprot_i     (s_axi_awprot_i[c]),
        .s_axi_awqos_i      (s_axi_awqos_i[c]),
        .s_axi_awvalid_i    (s_axi_awvalid_i[c]),
        .s_axi_awready_o    (s_axi_awready_o[c]),
        .s_axi_wdata_i      (s_axi_wdata_i[c]),
        .s_axi_wstrb_i      (s_axi_wstrb_i[c]),
        .s_axi_wlast_i      (s_axi_wlast_i[c]),
        .s_axi_wvalid_i     (s_axi_wvalid_i[c]),
        .s_axi_wready_o     (s_axi_wready_o[c]),
        .s_axi_bid_o        (s_axi_bid_o[c]),
        .s_axi_bresp_o      (s_axi_bresp_o[c]),
        .s_axi_bvalid_o     (s_axi_bvalid_o[c]),
        .s_axi_bready_i     (s_axi_bready_i[c]),
        .s_axi_arid_i       (s_axi_arid_i[c]),
        .s_axi_araddr_i     (s_axi_araddr_i[c]),
        .s_axi_arlen_i      (s_axi_arlen_i[c]),
        .s_axi_arsize_i     (s_axi_arsize_i[c]),
        .s_axi_arburst_i    (s_axi_arburst_i[c]),
        .s_axi_arlock_i     (s_axi_arlock_i[c]),
        .s_axi_arcache_i    (s_axi_arcache_i[c]),
        .s_axi_arprot_i     (s_axi_arprot_i[c]),
        .s_axi_arqos_i      (s_axi_arqos_i[c]),
        .s_axi_arvalid_i    (s_axi_arvalid_i[c]),
        .s_axi_arready_o    (s_axi_arready_o[c]),
        .s_axi_rid_o        (s_axi_rid_o[c]),
        .s_axi_rdata_o      (s_axi_rdata_o[c]),
        .s_axi_rresp_o      (s_axi_rresp_o[c]),
        .s_axi_rlast_o      (s_axi_rlast_o[c]),
        .s_axi_rvalid_o     (s_axi_rvalid_o[c]),
        .s_axi_rready_i     (s_axi_rready_i[c]),
        // Peripheral port
        .periph_req_o       (periph_req_o[c]),
        .periph_we_o        (periph_we_o[c]),
        .periph_addr_o      (periph_addr_o[c]),
        .periph_be_o        (periph_be_o[c]),
        .periph_wdata_o     (periph_wdata_o[c]),
        .periph_rvalid_i    (periph_rvalid_i[c]),
        .periph_rdata_i     (periph_rdata_i[c]),
        .periph_err_i       (periph_err_i[c]),
        // Interrupts, debug, watchdog
        .irq_sync_i         (irq_sync),
        .nmi_sync_i         (nmi_in),
        .dbg_req_valid_i    (dbg_req_valid),
        .dbg_req_i          (dbg_req),
        .dbg_req_ready_o    (dbg_req_ready),
        .dbg_rsp_valid_o    (dbg_rsp_valid),
        .dbg_rsp_o          (dbg_rsp),
        .dbg_rsp_ready_i    (dbg_rsp_ready),
        .dbg_core_up_o      (dbg_core_up),
        .wdt_cfg_o          (wdt_cfg),
        .wdt_cfg_write_o    (wdt_cfg_write),
        .wdt_kick_o         (wdt_kick),
        .wdt_cfg_busy_i     (wdt_cfg_busy),
        .wdt_kick_busy_i    (wdt_kick_busy),
        .wdt_err_valid_i    (wdt_err_valid),
        .wdt_err_i          (wdt_err),
        .wdt_exp_i          (wdt_exp),
        // Cluster timer and halt group
        .cl_mtime_i         (mtime),
        .cl_mtip_i          (mtip[c]),
        .cl_msip_i          (msip[c]),
        .cl_halt_req_i      (halt_req[c]),
        .cl_halted_o        (halted[c]),
        .fault_o            (core_fault[c]),
        .safe_state_o       (core_safe[c]),
        .reset_req_o        (core_reset_req[c]),
        // The lockstep page is the cluster page; no lockstep unit, no compare taps
        .ls_page_present_i  (1'b1),
        .ls_page_valid_o    (page_valid[c]),
        .ls_page_req_o      (page_req[c]),
        .ls_page_rsp_i      (page_rsp[c]),
        .ls_err_valid_i     (1'b0),
        .ls_err_i           ('0),
        .retire_o           (),
        .fp_done_o          (),
        .irq_ack_o          (),
        .irq_ack_id_o       (),
        .irq_ack_cause_o    (),
        .nmi_ack_o          (nmi_ack[c]),
        .exc_ack_o          (),
        .mret_o             ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    ib_cluster_join #(
        .Cfg     (Cfg),
        .l1_req_t(l1_req_t),
        .l1_rsp_t(l1_rsp_t),
        .l1_ack_t(l1_ack_t),
        .l2_req_t(l2_req_t),
        .l2_rsp_t(l2_rsp_t),
        .l2_ack_t(l2_ack_t)
    ) u_join (
        .clk_i         (clk_i),
        .rst_ni        (rst_cl_n),
        .dc_req_valid_i(dc_req_valid[c]),
        .dc_req_i      (dc_req[c]),
        .dc_req_ready_o(dc_req_ready[c]),
        .dc_rsp_valid_o(dc_rsp_valid[c]),
        .dc_rsp_o      (dc_rsp[c]),
        .dc_rsp_ready_i(dc_rsp_ready[c]),
        .dc_ack_valid_i(dc_ack_valid[c]),
        .dc_ack_i      (dc_ack[c]),
        .dc_ack_ready_o(dc_ack_ready[c]),
        .ic_req_valid_i(ic_req_valid[c]),
        .ic_req_i      (ic_req[c]),
        .ic_req_ready_o(ic_req_ready[c]),
        .ic_rsp_valid_o(ic_rsp_valid[c]),
        .ic_rsp_o      (ic_rsp[c]),
        .ic_rsp_ready_i(ic_rsp_ready[c]),
        .req_valid_o   (req_valid[c]),
        .req_o         (req[c]),
        .req_ready_i   (req_ready[c]),
        .rsp_valid_i   (rsp_valid[c]),
        .rsp_i         (rsp[c]),
        .rsp_ready_o   (rsp_ready[c]),
        .ack_valid_o   (ack_valid[c]),
        .ack_o         (ack[c]),
        .ack_ready_i   (ack_ready[c])
    );

    // Cluster page: offset bit 11 selects the collector, which answers only the core that takes
    // its NMI (it has one access port); the register block answers both.
    logic to_fault;

    assign to_fault      = page_req[c].offset[ib_cluster_pkg::ClFaultBit];
    assign regs_valid[c] = page_valid[c] && !to_fault;

    always_comb begin
      page_rsp[c] = regs_rsp[c];
      if (to_fault) begin
        page_rsp[c]     = fault_rsp;
        page_rsp[c].err = fault_rsp.err || (nmi_core != 1'(c));
      end
    end
  end

  assign fault_o      = (|core_fault) || cl_fault;
  assign safe_state_o = (|core_safe) || cl_safe;
  assign reset_req_o  = (|core_reset_req) || cl_reset_req;

  // ---------------------------------------------------------------------------------------------
  // Shared L2
  // ---------------------------------------------------------------------------------------------
  m_ax_t                          m_aw;
  m_w_t                           m_w;
  m_b_t                           m_b;
  m_ax_t                          m_ar;
  m_r_t                           m_r;
  logic                           l2_en;
  logic                           l2_op_valid;
  logic                           l2_op_ready;
  l2_op_e                         l2_op;
  logic                           l2_op_all;
  logic           [         31:0] l2_op_addr;
  logic                           l2_busy;
  logic           [         31:0] l2_timeout_limit;
  l2_inject_t                     l2_inj;
  l2_inject_ack_t                 l2_inj_ack;
  logic           [L2ErrDets-1:0] l2_err_valid;
  ib_err_event_t  [L2ErrDets-1:0] l2_err;
  l2_perf_t                       l2_perf;

  ib_l2 #(
      .Cfg        (Cfg),
      .ErrSrcArray(ESRC_ICACHE),
      .ErrSrcAxi  (ESRC_AXI_D),
      .coh_req_t  (l2_req_t),
      .coh_wdat_t (coh_wdat_t),
      .coh_rsp_t  (l2_rsp_t),
      .coh_snp_t  (coh_snp_t),
      .coh_srsp_t (coh_srsp_t),
      .coh_ack_t  (l2_ack_t),
      .aw_chan_t  (m_ax_t),
      .w_chan_t   (m_w_t),
      .b_chan_t   (m_b_t),
      .ar_chan_t  (m_ax_t),
      .r_chan_t   (m_r_t)
  ) u_l2 (
      .clk_i          (clk_i),
      .rst_ni         (rst_cl_n),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .wdat_valid_i   (wdat_valid),
      .wdat_i         (wdat),
      .wdat_ready_o   (wdat_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready),
      .snp_valid_o    (snp_valid),
      .snp_o          (snp),
      .snp_ready_i    (snp_ready),
      .srsp_valid_i   (srsp_valid),
      .srsp_i         (srsp),
      .srsp_ready_o   (srsp_ready),
      .ack_valid_i    (ack_valid),
      .ack_i          (ack),
      .ack_ready_o    (ack_ready),
      .aw_valid_o     (m_axi_awvalid_o),
      .aw_o           (m_aw),
      .aw_ready_i     (m_axi_awready_i),
      .w_valid_o      (m_axi_wvalid_o),
      .w_o            (m_w),
      .w_ready_i      (m_axi_wready_i),
      .b_valid_i      (m_axi_bvalid_i),
      .b_i            (m_b),
      .b_ready_o      (m_axi_bready_o),
      .ar_valid_o     (m_axi_arvalid_o),
      .ar_o           (m_ar),
      .ar_ready_i     (m_axi_arready_i),
      .r_valid_i      (m_axi_rvalid_i),
      .r_i            (m_r),
      .r_ready_o      (m_axi_rready_o),
      .ctl_en_i       (l2_en),
      .ctl_op_valid_i (l2_op_valid),
      .ctl_op_ready_o (l2_op_ready),
      .ctl_op_i       (l2_op),
      .ctl_op_all_i   (l2_op_all),
      .ctl_op_addr_i  (l2_op_addr),
      .ctl_busy_o     (l2_busy),
      .timeout_limit_i(l2_timeout_limit),
      .inj_i          (l2_inj),
      .inj_ack_o      (l2_inj_ack),
      .err_valid_o    (l2_err_valid),
      .err_o          (l2_err),
      .perf_o         (l2_perf)
  );

  // AXI4 pins of the L2's master.
  assign m_axi_awid_o    = m_aw.id;
  assign m_axi_awaddr_o  = m_aw.addr;
  assign m_axi_awlen_o   = m_aw.len;
  assign m_axi_awsize_o  = m_aw.size;
  assign m_axi_awburst_o = m_aw.burst;
  assign m_axi_awlock_o  = m_aw.lock;
  assign m_axi_awcache_o = m_aw.cache;
  assign m_axi_awprot_o  = m_aw.prot;
  assign m_axi_awqos_o   = m_aw.qos;
  assign m_axi_wdata_o   = m_w.data;
  assign m_axi_wstrb_o   = m_w.strb;
  assign m_axi_wlast_o   = m_w.last;
  assign m_axi_arid_o    = m_ar.id;
  assign m_axi_araddr_o  = m_ar.addr;
  assign m_axi_arlen_o   = m_ar.len;
  assign m_axi_arsize_o  = m_ar.size;
  assign m_axi_arburst_o = m_ar.burst;
  assign m_axi_arlock_o  = m_ar.lock;
  assign m_axi_arcache_o = m_ar.cache;
  assign m_axi_arprot_o  = m_ar.prot;
  assign m_axi_arqos_o   = m_ar.qos;

  always_comb begin
    m_b.id   = m_axi_bid_i;
    m_b.resp = m_axi_bresp_i;
    m_r.id   = m_axi_rid_i;
    m_r.data = m_axi_rdata_i;
    m_r.resp = m_axi_rresp_i;
    m_r.last = m_axi_rlast_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Cluster register block
  // ---------------------------------------------------------------------------------------------
  ib_cluster_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_cl_n),
      .rst_dbg_ni   (rst_cl_dbg_n),
      .reg_valid_i  (regs_valid),
      .reg_req_i    (page_req),
      .reg_rsp_o    (regs_rsp),
      .mtime_o      (mtime),
      .mtip_o       (mtip),
      .msip_o       (msip),
      .halted_i     (halted),
      .halt_req_o   (halt_req),
      .l2_en_o      (l2_en),
      .l2_op_valid_o(l2_op_valid),
      .l2_op_ready_i(l2_op_ready),
      .l2_op_o      (l2_op),
      .l2_op_all_o  (l2_op_all),
      .l2_op_addr_o (l2_op_addr),
      .l2_busy_i    (l2_busy),
      .l2_inj_o     (l2_inj),
      .l2_inj_ack_i (l2_inj_ack),
      .l2_perf_i    (l2_perf),
      .nmi_core_o   (nmi_core)
  );

  // ---------------------------------------------------------------------------------------------
  // Cluster fault collector: the L2's error events on the ports of the sources named in
  // doc/cluster.rst; the AXI timeout limit of the L2; its NMI to the core CLNMI names
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FpIc = ib_fault_pkg::FltPortIcache;
  localparam int unsigned FpAxiD = ib_fault_pkg::FltPortAxiD;
  localparam int unsigned FltPorts = ib_fault_pkg::FltPorts;

  logic          [FltPorts-1:0] flt_err_valid;
  ib_err_event_t [FltPorts-1:0] flt_err;
  logic                         fault_valid;
  ib_reg_req_t                  fault_req;

  always_comb begin
    flt_err_valid            = '0;
    flt_err                  = '0;
    flt_err_valid[FpIc+:4]   = l2_err_valid[L2ErrTag0+:4];
    flt_err[FpIc+:4]         = l2_err[L2ErrTag0+:4];
    flt_err_valid[FpAxiD+:4] = l2_err_valid[L2ErrAxiRd+:4];
    flt_err[FpAxiD+:4]       = l2_err[L2ErrAxiRd+:4];
  end

  // The access of the core that takes the NMI, offset bit 11 cleared.
  always_comb begin
    fault_valid = page_valid[nmi_core] && page_req[nmi_core].offset[ib_cluster_pkg::ClFaultBit];
    fault_req = page_req[nmi_core];
    fault_req.offset[ib_cluster_pkg::ClFaultBit] = 1'b0;
  end

  ib_inject_t         flt_inject;
  ib_wdt_cfg_t        flt_wdt_cfg;
  logic               flt_wdt_cfg_write;
  logic               flt_wdt_kick;
  logic        [31:0] flt_periph_timeout;

  ib_fault #(
      .Cfg(Cfg)
  ) u_fault (
      .clk_i                 (clk_i),
      .rst_ni                (rst_cl_n),
      .err_valid_i           (flt_err_valid),
      .err_i                 (flt_err),
      .retire_valid_i        (2'b00),
      .retire_pc_i           ('0),
      .fetch_enable_i        (1'b0),
      .halted_i              (1'b0),
      .wfi_i                 (1'b0),
      .nmi_ack_i             (nmi_ack[nmi_core]),
      .wdt_cfg_o             (flt_wdt_cfg),
      .wdt_cfg_write_o       (flt_wdt_cfg_write),
      .wdt_kick_o            (flt_wdt_kick),
      .wdt_cfg_busy_i        (1'b0),
      .wdt_kick_busy_i       (1'b0),
      .wdt_err_valid_i       (1'b0),
      .wdt_err_i             ('0),
      .wdt_exp_i             ('0),
      .reg_valid_i           (fault_valid),
      .reg_req_i             (fault_req),
      .reg_rsp_o             (fault_rsp),
      .axi_timeout_limit_o   (l2_timeout_limit),
      .periph_timeout_limit_o(flt_periph_timeout),
      .inject_o              (flt_inject),
      .inject_ack_i          ('0),
      .nmi_o                 (cl_nmi),
      .fault_o               (cl_fault),
      .safe_state_o          (cl_safe),
      .reset_req_o           (cl_reset_req)
  );

  // The collector's outputs with no target in the cluster: windowed watchdog (no counter),
  // peripheral timeout (no peripheral port), injection (the L2's is in the register block).
  logic unused_fault;
  assign unused_fault = ^{flt_wdt_cfg, flt_wdt_cfg_write, flt_wdt_kick, flt_periph_timeout,
                          flt_inject};

endmodule : ib_cluster
