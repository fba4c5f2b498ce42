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

  // Port list only: the body follows (outputs driven inactive).
  assign m_axi_awid_o    = '0;
  assign m_axi_awaddr_o  = '0;
  assign m_axi_awlen_o   = '0;
  assign m_axi_awsize_o  = '0;
  assign m_axi_awburst_o = '0;
  assign m_axi_awlock_o  = '0;
  assign m_axi_awcache_o = '0;
  assign m_axi_awprot_o  = '0;
  assign m_axi_awqos_o   = '0;
  assign m_axi_awvalid_o = '0;
  assign m_axi_wdata_o   = '0;
  assign m_axi_wstrb_o   = '0;
  assign m_axi_wlast_o   = '0;
  assign m_axi_wvalid_o  = '0;
  assign m_axi_bready_o  = '0;
  assign m_axi_arid_o    = '0;
  assign m_axi_araddr_o  = '0;
  assign m_axi_arlen_o   = '0;
  assign m_axi_arsize_o  = '0;
  assign m_axi_arburst_o = '0;
  assign m_axi_arlock_o  = '0;
  assign m_axi_arcache_o = '0;
  assign m_axi_arprot_o  = '0;
  assign m_axi_arqos_o   = '0;
  assign m_axi_arvalid_o = '0;
  assign m_axi_rready_o  = '0;
  assign s_axi_awready_o = '0;
  assign s_axi_wready_o  = '0;
  assign s_axi_bid_o     = '0;
  assign s_axi_bresp_o   = '0;
  assign s_axi_bvalid_o  = '0;
  assign s_axi_arready_o = '0;
  assign s_axi_rid_o     = '0;
  assign s_axi_rdata_o   = '0;
  assign s_axi_rresp_o   = '0;
  assign s_axi_rlast_o   = '0;
  assign s_axi_rvalid_o  = '0;
  assign periph_req_o    = '0;
  assign periph_we_o     = '0;
  assign periph_addr_o   = '0;
  assign periph_be_o     = '0;
  assign periph_wdata_o  = '0;
  assign dbg_pready_o    = '0;
  assign dbg_prdata_o    = '0;
  assign dbg_pslverr_o   = '0;
  assign fault_o         = '0;
  assign safe_state_o    = '0;
  assign reset_req_o     = '0;

  // Inputs not read before the body lands.
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, hart_id_i, boot_addr_i, fetch_enable_i, m_axi_awready_i,
                           m_axi_wready_i, m_axi_bid_i, m_axi_bresp_i, m_axi_bvalid_i,
                           m_axi_arready_i, m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i,
                           m_axi_rlast_i, m_axi_rvalid_i, s_axi_awid_i, s_axi_awaddr_i,
                           s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i, s_axi_awlock_i,
                           s_axi_awcache_i, s_axi_awprot_i, s_axi_awqos_i, s_axi_awvalid_i,
                           s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i, s_axi_wvalid_i,
                           s_axi_bready_i, s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i,
                           s_axi_arsize_i, s_axi_arburst_i, s_axi_arlock_i, s_axi_arcache_i,
                           s_axi_arprot_i, s_axi_arqos_i, s_axi_arvalid_i, s_axi_rready_i,
                           periph_rvalid_i, periph_rdata_i, periph_err_i, irq_i, nmi_i,
                           dbg_pclk_i, dbg_presetn_i, dbg_psel_i, dbg_penable_i, dbg_paddr_i,
                           dbg_pwrite_i, dbg_pwdata_i, dbg_pstrb_i, dbg_pprot_i, wdt_clk_i,
                           wdt_rst_ni};

endmodule : ib_cluster
