// ib_tb_ls_wrap: the lockstep pair ib_top_ls behind the port list of ib_top, for the testbench
// top ib_tb built with IB_TB_LS: port set 0 carries ib_top's ports, port set 1 the same ports
// with the prefix p1_, its AXI4 masters, peripheral port and interrupts as the testbench's
// interfaces (its watchdog clock is port set 0's); dbg_paddr_i[12] is dbg_sel1_i. Lock
// selects the mode (1: lock) unless ls_split_i is set (split mode, static from time 0). In split
// mode port set 1's inputs reach ib_top_ls; in lock mode they are idle (0, its resets port set
// 0's), which ib_top_ls ignores there, and its outputs are ib_top_ls's (0 in lock mode).
module ib_tb_ls_wrap
  import ib_pkg::*;
#(
    parameter  ib_cfg_t     Cfg   = IbCfgDefault,
    parameter  bit          Lock  = 1'b1,
    localparam int unsigned AxiDw = Cfg.AxiDataWidth,
    localparam int unsigned AxiIw = Cfg.AxiIdWidth,
    localparam int unsigned AxiSw = AxiDw / 8,
    localparam int unsigned IrqN  = Cfg.IrqSources
) (
    // Core clock and reset
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Static configuration
    input  logic        [     31:0] hart_id_i,
    input  logic        [     31:0] boot_addr_i,
    input  logic                    fetch_enable_i,
    // AXI4 instruction master (read only)
    output logic        [AxiIw-1:0] m_axi_i_arid_o,
    output logic        [     31:0] m_axi_i_araddr_o,
    output logic        [      7:0] m_axi_i_arlen_o,
    output logic        [      2:0] m_axi_i_arsize_o,
    output logic        [      1:0] m_axi_i_arburst_o,
    output logic                    m_axi_i_arlock_o,
    output logic        [      3:0] m_axi_i_arcache_o,
    output logic        [      2:0] m_axi_i_arprot_o,
    output logic        [      3:0] m_axi_i_arqos_o,
    output logic                    m_axi_i_arvalid_o,
    input  logic                    m_axi_i_arready_i,
    input  logic        [AxiIw-1:0] m_axi_i_rid_i,
    input  logic        [AxiDw-1:0] m_axi_i_rdata_i,
    input  logic        [      1:0] m_axi_i_rresp_i,
    input  logic                    m_axi_i_rlast_i,
    input  logic                    m_axi_i_rvalid_i,
    output logic                    m_axi_i_rready_o,
    // AXI4 data master
    output logic        [AxiIw-1:0] m_axi_d_awid_o,
    output logic        [     31:0] m_axi_d_awaddr_o,
    output logic        [      7:0] m_axi_d_awlen_o,
    output logic        [      2:0] m_axi_d_awsize_o,
    output logic        [      1:0] m_axi_d_awburst_o,
    output logic                    m_axi_d_awlock_o,
    output logic        [      3:0] m_axi_d_awcache_o,
    output logic        [      2:0] m_axi_d_awprot_o,
    output logic        [      3:0] m_axi_d_awqos_o,
    output logic                    m_axi_d_awvalid_o,
    input  logic                    m_axi_d_awready_i,
    output logic        [AxiDw-1:0] m_axi_d_wdata_o,
    output logic        [AxiSw-1:0] m_axi_d_wstrb_o,
    output logic                    m_axi_d_wlast_o,
    output logic                    m_axi_d_wvalid_o,
    input  logic                    m_axi_d_wready_i,
    input  logic        [AxiIw-1:0] m_axi_d_bid_i,
    input  logic        [      1:0] m_axi_d_bresp_i,
    input  logic                    m_axi_d_bvalid_i,
    output logic                    m_axi_d_bready_o,
    output logic        [AxiIw-1:0] m_axi_d_arid_o,
    output logic        [     31:0] m_axi_d_araddr_o,
    output logic        [      7:0] m_axi_d_arlen_o,
    output logic        [      2:0] m_axi_d_arsize_o,
    output logic        [      1:0] m_axi_d_arburst_o,
    output logic                    m_axi_d_arlock_o,
    output logic        [      3:0] m_axi_d_arcache_o,
    output logic        [      2:0] m_axi_d_arprot_o,
    output logic        [      3:0] m_axi_d_arqos_o,
    output logic                    m_axi_d_arvalid_o,
    input  logic                    m_axi_d_arready_i,
    input  logic        [AxiIw-1:0] m_axi_d_rid_i,
    input  logic        [AxiDw-1:0] m_axi_d_rdata_i,
    input  logic        [      1:0] m_axi_d_rresp_i,
    input  logic                    m_axi_d_rlast_i,
    input  logic                    m_axi_d_rvalid_i,
    output logic                    m_axi_d_rready_o,
    // AXI4 slave into ITCM and DTCM
    input  logic        [AxiIw-1:0] s_axi_awid_i,
    input  logic        [     31:0] s_axi_awaddr_i,
    input  logic        [      7:0] s_axi_awlen_i,
    input  logic        [      2:0] s_axi_awsize_i,
    input  logic        [      1:0] s_axi_awburst_i,
    input  logic                    s_axi_awlock_i,
    input  logic        [      3:0] s_axi_awcache_i,
    input  logic        [      2:0] s_axi_awprot_i,
    input  logic        [      3:0] s_axi_awqos_i,
    input  logic                    s_axi_awvalid_i,
    output logic                    s_axi_awready_o,
    input  logic        [AxiDw-1:0] s_axi_wdata_i,
    input  logic        [AxiSw-1:0] s_axi_wstrb_i,
    input  logic                    s_axi_wlast_i,
    input  logic                    s_axi_wvalid_i,
    output logic                    s_axi_wready_o,
    output logic        [AxiIw-1:0] s_axi_bid_o,
    output logic        [      1:0] s_axi_bresp_o,
    output logic                    s_axi_bvalid_o,
    input  logic                    s_axi_bready_i,
    input  logic        [AxiIw-1:0] s_axi_arid_i,
    input  logic        [     31:0] s_axi_araddr_i,
    input  logic        [      7:0] s_axi_arlen_i,
    input  logic        [      2:0] s_axi_arsize_i,
    input  logic        [      1:0] s_axi_arburst_i,
    input  logic                    s_axi_arlock_i,
    input  logic        [      3:0] s_axi_arcache_i,
    input  logic        [      2:0] s_axi_arprot_i,
    input  logic        [      3:0] s_axi_arqos_i,
    input  logic                    s_axi_arvalid_i,
    output logic                    s_axi_arready_o,
    output logic        [AxiIw-1:0] s_axi_rid_o,
    output logic        [AxiDw-1:0] s_axi_rdata_o,
    output logic        [      1:0] s_axi_rresp_o,
    output logic                    s_axi_rlast_o,
    output logic                    s_axi_rvalid_o,
    input  logic                    s_axi_rready_i,
    // Peripheral port (32-bit, single cycle request, non-posted)
    output logic                    periph_req_o,
    output logic                    periph_we_o,
    output logic        [     31:0] periph_addr_o,
    output logic        [      3:0] periph_be_o,
    output logic        [     31:0] periph_wdata_o,
    input  logic                    periph_rvalid_i,
    input  logic        [     31:0] periph_rdata_i,
    input  logic                    periph_err_i,
    // Interrupts (level or rising edge per source, as programmed) and non-maskable interrupt
    input  logic        [ IrqN-1:0] irq_i,
    input  logic                    nmi_i,
    // APB4 debug port (own clock and reset)
    input  logic                    dbg_pclk_i,
    input  logic                    dbg_presetn_i,
    input  logic                    dbg_psel_i,
    input  logic                    dbg_penable_i,
    input  logic        [     11:0] dbg_paddr_i,
    input  logic                    dbg_pwrite_i,
    input  logic        [     31:0] dbg_pwdata_i,
    input  logic        [      3:0] dbg_pstrb_i,
    input  logic        [      2:0] dbg_pprot_i,
    output logic                    dbg_pready_o,
    output logic        [     31:0] dbg_prdata_o,
    output logic                    dbg_pslverr_o,
    // Watchdog clock and reset
    input  logic                    wdt_clk_i,
    input  logic                    wdt_rst_ni,
    // Split-lock controls of the testbench: split mode, the debug port's complex select
    // (dbg_paddr_i[12])
    input  logic                    ls_split_i,
    input  logic                    dbg_sel1_i,
    // Port set 1 (as ib_top's ports; the watchdog clock is port set 0's), used in split mode
    input  logic                    p1_rst_ni,
    input  logic                    p1_fetch_enable_i,
    input  logic                    p1_wdt_rst_ni,
    input  logic        [     31:0] p1_boot_addr_i,
           ib_axi_if                p1_axi_i,            // AXI4 instruction master (read only)
           ib_axi_if                p1_axi_d,            // AXI4 data master
           ib_periph_if             p1_periph,           // peripheral port
           ib_irq_if                p1_irq,              // irq_i and nmi_i
    input  logic        [AxiIw-1:0] p1_s_axi_awid_i,
    input  logic        [     31:0] p1_s_axi_awaddr_i,
    input  logic        [      7:0] p1_s_axi_awlen_i,
    input  logic        [      2:0] p1_s_axi_awsize_i,
    input  logic        [      1:0] p1_s_axi_awburst_i,
    input  logic                    p1_s_axi_awlock_i,
    input  logic        [      3:0] p1_s_axi_awcache_i,
    input  logic        [      2:0] p1_s_axi_awprot_i,
    input  logic        [      3:0] p1_s_axi_awqos_i,
    input  logic                    p1_s_axi_awvalid_i,
    output logic                    p1_s_axi_awready_o,
    input  logic        [AxiDw-1:0] p1_s_axi_wdata_i,
    input  logic        [AxiSw-1:0] p1_s_axi_wstrb_i,
    input  logic                    p1_s_axi_wlast_i,
    input  logic                    p1_s_axi_wvalid_i,
    output logic                    p1_s_axi_wready_o,
    output logic        [AxiIw-1:0] p1_s_axi_bid_o,
    output logic        [      1:0] p1_s_axi_bresp_o,
    output logic                    p1_s_axi_bvalid_o,
    input  logic                    p1_s_axi_bready_i,
    input  logic        [AxiIw-1:0] p1_s_axi_arid_i,
    input  logic        [     31:0] p1_s_axi_araddr_i,
    input  logic        [      7:0] p1_s_axi_arlen_i,
    input  logic        [      2:0] p1_s_axi_arsize_i,
    input  logic        [      1:0] p1_s_axi_arburst_i,
    input  logic                    p1_s_axi_arlock_i,
    input  logic        [      3:0] p1_s_axi_arcache_i,
    input  logic        [      2:0] p1_s_axi_arprot_i,
    input  logic        [      3:0] p1_s_axi_arqos_i,
    input  logic                    p1_s_axi_arvalid_i,
    output logic                    p1_s_axi_arready_o,
    output logic        [AxiIw-1:0] p1_s_axi_rid_o,
    output logic        [AxiDw-1:0] p1_s_axi_rdata_o,
    output logic        [      1:0] p1_s_axi_rresp_o,
    output logic                    p1_s_axi_rlast_o,
    output logic                    p1_s_axi_rvalid_o,
    input  logic                    p1_s_axi_rready_i,
    output logic                    p1_fault_o,
    output logic                    p1_safe_state_o,
    output logic                    p1_reset_req_o,
    // Fault outputs
    output logic                    fault_o,
    output logic                    safe_state_o,
    output logic                    reset_req_o
);


  // Port set 1's AXI4 masters, peripheral port and interrupts on the testbench's interfaces
  // (widths of the largest configuration).
  logic [ IrqN-1:0] p1_irq_i;
  logic             p1_nmi_i;
  logic [AxiIw-1:0] p1_m_axi_i_arid_o;
  logic [     31:0] p1_m_axi_i_araddr_o;
  logic [      7:0] p1_m_axi_i_arlen_o;
  logic [      2:0] p1_m_axi_i_arsize_o;
  logic [      1:0] p1_m_axi_i_arburst_o;
  logic             p1_m_axi_i_arlock_o;
  logic [      3:0] p1_m_axi_i_arcache_o;
  logic [      2:0] p1_m_axi_i_arprot_o;
  logic [      3:0] p1_m_axi_i_arqos_o;
  logic             p1_m_axi_i_arvalid_o;
  logic             p1_m_axi_i_arready_i;
  logic [AxiIw-1:0] p1_m_axi_i_rid_i;
  logic [AxiDw-1:0] p1_m_axi_i_rdata_i;
  logic [      1:0] p1_m_axi_i_rresp_i;
  logic             p1_m_axi_i_rlast_i;
  logic             p1_m_axi_i_rvalid_i;
  logic             p1_m_axi_i_rready_o;
  logic [AxiIw-1:0] p1_m_axi_d_awid_o;
  logic [     31:0] p1_m_axi_d_awaddr_o;
  logic [      7:0] p1_m_axi_d_awlen_o;
  logic [      2:0] p1_m_axi_d_awsize_o;
  logic [      1:0] p1_m_axi_d_awburst_o;
  logic             p1_m_axi_d_awlock_o;
  logic [      3:0] p1_m_axi_d_awcache_o;
  logic [      2:0] p1_m_axi_d_awprot_o;
  logic [      3:0] p1_m_axi_d_awqos_o;
  logic             p1_m_axi_d_awvalid_o;
  logic             p1_m_axi_d_awready_i;
  logic [AxiDw-1:0] p1_m_axi_d_wdata_o;
  logic [AxiSw-1:0] p1_m_axi_d_wstrb_o;
  logic             p1_m_axi_d_wlast_o;
  logic             p1_m_axi_d_wvalid_o;
  logic             p1_m_axi_d_wready_i;
  logic [AxiIw-1:0] p1_m_axi_d_bid_i;
  logic [      1:0] p1_m_axi_d_bresp_i;
  logic             p1_m_axi_d_bvalid_i;
  logic             p1_m_axi_d_bready_o;
  logic [AxiIw-1:0] p1_m_axi_d_arid_o;
  logic [     31:0] p1_m_axi_d_araddr_o;
  logic [      7:0] p1_m_axi_d_arlen_o;
  logic [      2:0] p1_m_axi_d_arsize_o;
  logic [      1:0] p1_m_axi_d_arburst_o;
  logic             p1_m_axi_d_arlock_o;
  logic [      3:0] p1_m_axi_d_arcache_o;
  logic [      2:0] p1_m_axi_d_arprot_o;
  logic [      3:0] p1_m_axi_d_arqos_o;
  logic             p1_m_axi_d_arvalid_o;
  logic             p1_m_axi_d_arready_i;
  logic [AxiIw-1:0] p1_m_axi_d_rid_i;
  logic [AxiDw-1:0] p1_m_axi_d_rdata_i;
  logic [      1:0] p1_m_axi_d_rresp_i;
  logic             p1_m_axi_d_rlast_i;
  logic             p1_m_axi_d_rvalid_i;
  logic             p1_m_axi_d_rready_o;
  logic             p1_periph_req_o;
  logic             p1_periph_we_o;
  logic [     31:0] p1_periph_addr_o;
  logic [      3:0] p1_periph_be_o;
  logic [     31:0] p1_periph_wdata_o;
  logic             p1_periph_rvalid_i;
  logic [     31:0] p1_periph_rdata_i;
  logic             p1_periph_err_i;
  assign p1_irq_i             = (IrqN)'(p1_irq.irq);
  assign p1_nmi_i             = p1_irq.nmi;
  assign p1_axi_i.arid        = p1_m_axi_i_arid_o;
  assign p1_axi_i.araddr      = p1_m_axi_i_araddr_o;
  assign p1_axi_i.arlen       = p1_m_axi_i_arlen_o;
  assign p1_axi_i.arsize      = p1_m_axi_i_arsize_o;
  assign p1_axi_i.arburst     = p1_m_axi_i_arburst_o;
  assign p1_axi_i.arlock      = p1_m_axi_i_arlock_o;
  assign p1_axi_i.arcache     = p1_m_axi_i_arcache_o;
  assign p1_axi_i.arprot      = p1_m_axi_i_arprot_o;
  assign p1_axi_i.arqos       = p1_m_axi_i_arqos_o;
  assign p1_axi_i.arvalid     = p1_m_axi_i_arvalid_o;
  assign p1_m_axi_i_arready_i = p1_axi_i.arready;
  assign p1_m_axi_i_rid_i     = (AxiIw)'(p1_axi_i.rid);
  assign p1_m_axi_i_rdata_i   = (AxiDw)'(p1_axi_i.rdata);
  assign p1_m_axi_i_rresp_i   = 2'(p1_axi_i.rresp);
  assign p1_m_axi_i_rlast_i   = p1_axi_i.rlast;
  assign p1_m_axi_i_rvalid_i  = p1_axi_i.rvalid;
  assign p1_axi_i.rready      = p1_m_axi_i_rready_o;
  assign p1_axi_d.awid        = p1_m_axi_d_awid_o;
  assign p1_axi_d.awaddr      = p1_m_axi_d_awaddr_o;
  assign p1_axi_d.awlen       = p1_m_axi_d_awlen_o;
  assign p1_axi_d.awsize      = p1_m_axi_d_awsize_o;
  assign p1_axi_d.awburst     = p1_m_axi_d_awburst_o;
  assign p1_axi_d.awlock      = p1_m_axi_d_awlock_o;
  assign p1_axi_d.awcache     = p1_m_axi_d_awcache_o;
  assign p1_axi_d.awprot      = p1_m_axi_d_awprot_o;
  assign p1_axi_d.awqos       = p1_m_axi_d_awqos_o;
  assign p1_axi_d.awvalid     = p1_m_axi_d_awvalid_o;
  assign p1_m_axi_d_awready_i = p1_axi_d.awready;
  assign p1_axi_d.wdata       = p1_m_axi_d_wdata_o;
  assign p1_axi_d.wstrb       = p1_m_axi_d_wstrb_o;
  assign p1_axi_d.wlast       = p1_m_axi_d_wlast_o;
  assign p1_axi_d.wvalid      = p1_m_axi_d_wvalid_o;
  assign p1_m_axi_d_wready_i  = p1_axi_d.wready;
  assign p1_m_axi_d_bid_i     = (AxiIw)'(p1_axi_d.bid);
  assign p1_m_axi_d_bresp_i   = 2'(p1_axi_d.bresp);
  assign p1_m_axi_d_bvalid_i  = p1_axi_d.bvalid;
  assign p1_axi_d.bready      = p1_m_axi_d_bready_o;
  assign p1_axi_d.arid        = p1_m_axi_d_arid_o;
  assign p1_axi_d.araddr      = p1_m_axi_d_araddr_o;
  assign p1_axi_d.arlen       = p1_m_axi_d_arlen_o;
  assign p1_axi_d.arsize      = p1_m_axi_d_arsize_o;
  assign p1_axi_d.arburst     = p1_m_axi_d_arburst_o;
  assign p1_axi_d.arlock      = p1_m_axi_d_arlock_o;
  assign p1_axi_d.arcache     = p1_m_axi_d_arcache_o;
  assign p1_axi_d.arprot      = p1_m_axi_d_arprot_o;
  assign p1_axi_d.arqos       = p1_m_axi_d_arqos_o;
  assign p1_axi_d.arvalid     = p1_m_axi_d_arvalid_o;
  assign p1_m_axi_d_arready_i = p1_axi_d.arready;
  assign p1_m_axi_d_rid_i     = (AxiIw)'(p1_axi_d.rid);
  assign p1_m_axi_d_rdata_i   = (AxiDw)'(p1_axi_d.rdata);
  assign p1_m_axi_d_rresp_i   = 2'(p1_axi_d.rresp);
  assign p1_m_axi_d_rlast_i   = p1_axi_d.rlast;
  assign p1_m_axi_d_rvalid_i  = p1_axi_d.rvalid;
  assign p1_axi_d.rready      = p1_m_axi_d_rready_o;
  assign p1_periph.req        = p1_periph_req_o;
  assign p1_periph.we         = p1_periph_we_o;
  assign p1_periph.addr       = p1_periph_addr_o;
  assign p1_periph.be         = p1_periph_be_o;
  assign p1_periph.wdata      = p1_periph_wdata_o;
  assign p1_periph_rvalid_i   = p1_periph.rvalid;
  assign p1_periph_rdata_i    = 32'(p1_periph.rdata);
  assign p1_periph_err_i      = p1_periph.err;

  // Port set 1's inputs reach ib_top_ls in split mode only; in lock mode they are idle (0, the
  // resets port set 0's), as ib_top_ls ignores them there.
  logic             p1_rst_ni_g;
  logic [     31:0] p1_boot_addr_i_g;
  logic             p1_fetch_enable_i_g;
  logic             p1_m_axi_i_arready_i_g;
  logic [AxiIw-1:0] p1_m_axi_i_rid_i_g;
  logic [AxiDw-1:0] p1_m_axi_i_rdata_i_g;
  logic [      1:0] p1_m_axi_i_rresp_i_g;
  logic             p1_m_axi_i_rlast_i_g;
  logic             p1_m_axi_i_rvalid_i_g;
  logic             p1_m_axi_d_awready_i_g;
  logic             p1_m_axi_d_wready_i_g;
  logic [AxiIw-1:0] p1_m_axi_d_bid_i_g;
  logic [      1:0] p1_m_axi_d_bresp_i_g;
  logic             p1_m_axi_d_bvalid_i_g;
  logic             p1_m_axi_d_arready_i_g;
  logic [AxiIw-1:0] p1_m_axi_d_rid_i_g;
  logic [AxiDw-1:0] p1_m_axi_d_rdata_i_g;
  logic [      1:0] p1_m_axi_d_rresp_i_g;
  logic             p1_m_axi_d_rlast_i_g;
  logic             p1_m_axi_d_rvalid_i_g;
  logic [AxiIw-1:0] p1_s_axi_awid_i_g;
  logic [     31:0] p1_s_axi_awaddr_i_g;
  logic [      7:0] p1_s_axi_awlen_i_g;
  logic [      2:0] p1_s_axi_awsize_i_g;
  logic [      1:0] p1_s_axi_awburst_i_g;
  logic             p1_s_axi_awlock_i_g;
  logic [      3:0] p1_s_axi_awcache_i_g;
  logic [      2:0] p1_s_axi_awprot_i_g;
  logic [      3:0] p1_s_axi_awqos_i_g;
  logic             p1_s_axi_awvalid_i_g;
  logic [AxiDw-1:0] p1_s_axi_wdata_i_g;
  logic [AxiSw-1:0] p1_s_axi_wstrb_i_g;
  logic             p1_s_axi_wlast_i_g;
  logic             p1_s_axi_wvalid_i_g;
  logic             p1_s_axi_bready_i_g;
  logic [AxiIw-1:0] p1_s_axi_arid_i_g;
  logic [     31:0] p1_s_axi_araddr_i_g;
  logic [      7:0] p1_s_axi_arlen_i_g;
  logic [      2:0] p1_s_axi_arsize_i_g;
  logic [      1:0] p1_s_axi_arburst_i_g;
  logic             p1_s_axi_arlock_i_g;
  logic [      3:0] p1_s_axi_arcache_i_g;
  logic [      2:0] p1_s_axi_arprot_i_g;
  logic [      3:0] p1_s_axi_arqos_i_g;
  logic             p1_s_axi_arvalid_i_g;
  logic             p1_s_axi_rready_i_g;
  logic             p1_periph_rvalid_i_g;
  logic [     31:0] p1_periph_rdata_i_g;
  logic             p1_periph_err_i_g;
  logic [ IrqN-1:0] p1_irq_i_g;
  logic             p1_nmi_i_g;
  logic             p1_wdt_rst_ni_g;
  assign p1_rst_ni_g            = ls_split_i ? p1_rst_ni : rst_ni;
  assign p1_boot_addr_i_g       = ls_split_i ? p1_boot_addr_i : '0;
  assign p1_fetch_enable_i_g    = ls_split_i ? p1_fetch_enable_i : '0;
  assign p1_m_axi_i_arready_i_g = ls_split_i ? p1_m_axi_i_arready_i : '0;
  assign p1_m_axi_i_rid_i_g     = ls_split_i ? p1_m_axi_i_rid_i : '0;
  assign p1_m_axi_i_rdata_i_g   = ls_split_i ? p1_m_axi_i_rdata_i : '0;
  assign p1_m_axi_i_rresp_i_g   = ls_split_i ? p1_m_axi_i_rresp_i : '0;
  assign p1_m_axi_i_rlast_i_g   = ls_split_i ? p1_m_axi_i_rlast_i : '0;
  assign p1_m_axi_i_rvalid_i_g  = ls_split_i ? p1_m_axi_i_rvalid_i : '0;
  assign p1_m_axi_d_awready_i_g = ls_split_i ? p1_m_axi_d_awready_i : '0;
  assign p1_m_axi_d_wready_i_g  = ls_split_i ? p1_m_axi_d_wready_i : '0;
  assign p1_m_axi_d_bid_i_g     = ls_split_i ? p1_m_axi_d_bid_i : '0;
  assign p1_m_axi_d_bresp_i_g   = ls_split_i ? p1_m_axi_d_bresp_i : '0;
  assign p1_m_axi_d_bvalid_i_g  = ls_split_i ? p1_m_axi_d_bvalid_i : '0;
  assign p1_m_axi_d_arready_i_g = ls_split_i ? p1_m_axi_d_arready_i : '0;
  assign p1_m_axi_d_rid_i_g     = ls_split_i ? p1_m_axi_d_rid_i : '0;
  assign p1_m_axi_d_rdata_i_g   = ls_split_i ? p1_m_axi_d_rdata_i : '0;
  assign p1_m_axi_d_rresp_i_g   = ls_split_i ? p1_m_axi_d_rresp_i : '0;
  assign p1_m_axi_d_rlast_i_g   = ls_split_i ? p1_m_axi_d_rlast_i : '0;
  assign p1_m_axi_d_rvalid_i_g  = ls_split_i ? p1_m_axi_d_rvalid_i : '0;
  assign p1_s_axi_awid_i_g      = ls_split_i ? p1_s_axi_awid_i : '0;
  assign p1_s_axi_awaddr_i_g    = ls_split_i ? p1_s_axi_awaddr_i : '0;
  assign p1_s_axi_awlen_i_g     = ls_split_i ? p1_s_axi_awlen_i : '0;
  assign p1_s_axi_awsize_i_g    = ls_split_i ? p1_s_axi_awsize_i : '0;
  assign p1_s_axi_awburst_i_g   = ls_split_i ? p1_s_axi_awburst_i : '0;
  assign p1_s_axi_awlock_i_g    = ls_split_i ? p1_s_axi_awlock_i : '0;
  assign p1_s_axi_awcache_i_g   = ls_split_i ? p1_s_axi_awcache_i : '0;
  assign p1_s_axi_awprot_i_g    = ls_split_i ? p1_s_axi_awprot_i : '0;
  assign p1_s_axi_awqos_i_g     = ls_split_i ? p1_s_axi_awqos_i : '0;
  assign p1_s_axi_awvalid_i_g   = ls_split_i ? p1_s_axi_awvalid_i : '0;
  assign p1_s_axi_wdata_i_g     = ls_split_i ? p1_s_axi_wdata_i : '0;
  assign p1_s_axi_wstrb_i_g     = ls_split_i ? p1_s_axi_wstrb_i : '0;
  assign p1_s_axi_wlast_i_g     = ls_split_i ? p1_s_axi_wlast_i : '0;
  assign p1_s_axi_wvalid_i_g    = ls_split_i ? p1_s_axi_wvalid_i : '0;
  assign p1_s_axi_bready_i_g    = ls_split_i ? p1_s_axi_bready_i : '0;
  assign p1_s_axi_arid_i_g      = ls_split_i ? p1_s_axi_arid_i : '0;
  assign p1_s_axi_araddr_i_g    = ls_split_i ? p1_s_axi_araddr_i : '0;
  assign p1_s_axi_arlen_i_g     = ls_split_i ? p1_s_axi_arlen_i : '0;
  assign p1_s_axi_arsize_i_g    = ls_split_i ? p1_s_axi_arsize_i : '0;
  assign p1_s_axi_arburst_i_g   = ls_split_i ? p1_s_axi_arburst_i : '0;
  assign p1_s_axi_arlock_i_g    = ls_split_i ? p1_s_axi_arlock_i : '0;
  assign p1_s_axi_arcache_i_g   = ls_split_i ? p1_s_axi_arcache_i : '0;
  assign p1_s_axi_arprot_i_g    = ls_split_i ? p1_s_axi_arprot_i : '0;
  assign p1_s_axi_arqos_i_g     = ls_split_i ? p1_s_axi_arqos_i : '0;
  assign p1_s_axi_arvalid_i_g   = ls_split_i ? p1_s_axi_arvalid_i : '0;
  assign p1_s_axi_rready_i_g    = ls_split_i ? p1_s_axi_rready_i : '0;
  assign p1_periph_rvalid_i_g   = ls_split_i ? p1_periph_rvalid_i : '0;
  assign p1_periph_rdata_i_g    = ls_split_i ? p1_periph_rdata_i : '0;
  assign p1_periph_err_i_g      = ls_split_i ? p1_periph_err_i : '0;
  assign p1_irq_i_g             = ls_split_i ? p1_irq_i : '0;
  assign p1_nmi_i_g             = ls_split_i ? p1_nmi_i : '0;
  assign p1_wdt_rst_ni_g        = ls_split_i ? p1_wdt_rst_ni : wdt_rst_ni;

  // Reset of port set 1's protocol checkers (ib_tb_ls_bind): its core reset, in split mode only.
  logic p1_chk_rst_n;
  assign p1_chk_rst_n = ls_split_i && p1_rst_ni;

  logic ls_err;

  ib_top_ls #(
      .Cfg(Cfg)
  ) u_ls (
      .clk_i               (clk_i),
      .ls_lock_i           (Lock && !ls_split_i),
      .hart_id_i           (hart_id_i),
      .dbg_pclk_i          (dbg_pclk_i),
      .dbg_presetn_i       (dbg_presetn_i),
      .dbg_psel_i          (dbg_psel_i),
      .dbg_penable_i       (dbg_penable_i),
      .dbg_paddr_i         ({dbg_sel1_i, dbg_paddr_i}),
      .dbg_pwrite_i        (dbg_pwrite_i),
      .dbg_pwdata_i        (dbg_pwdata_i),
      .dbg_pstrb_i         (dbg_pstrb_i),
      .dbg_pprot_i         (dbg_pprot_i),
      .dbg_pready_o        (dbg_pready_o),
      .dbg_prdata_o        (dbg_prdata_o),
      .dbg_pslverr_o       (dbg_pslverr_o),
      .p0_rst_ni           (rst_ni),
      .p0_boot_addr_i      (boot_addr_i),
      .p0_fetch_enable_i   (fetch_enable_i),
      .p0_m_axi_i_arid_o   (m_axi_i_arid_o),
      .p0_m_axi_i_araddr_o (m_axi_i_araddr_o),
      .p0_m_axi_i_arlen_o  (m_axi_i_arlen_o),
      .p0_m_axi_i_arsize_o (m_axi_i_arsize_o),
      .p0_m_axi_i_arburst_o(m_axi_i_arburst_o),
      .p0_m_axi_i_arlock_o (m_axi_i_arlock_o),
      .p0_m_axi_i_arcache_o(m_axi_i_arcache_o),
      .p0_m_axi_i_arprot_o (m_axi_i_arprot_o),
      .p0_m_axi_i_arqos_o  (m_axi_i_arqos_o),
      .p0_m_axi_i_arvalid_o(m_axi_i_arvalid_o),
      .p0_m_axi_i_arready_i(m_axi_i_arready_i),
      .p0_m_axi_i_rid_i    (m_axi_i_rid_i),
      .p0_m_axi_i_rdata_i  (m_axi_i_rdata_i),
      .p0_m_axi_i_rresp_i  (m_axi_i_rresp_i),
      .p0_m_axi_i_rlast_i  (m_axi_i_rlast_i),
      .p0_m_axi_i_rvalid_i (m_axi_i_rvalid_i),
      .p0_m_axi_i_rready_o (m_axi_i_rready_o),
      .p0_m_axi_d_awid_o   (m_axi_d_awid_o),
      .p0_m_axi_d_awaddr_o (m_axi_d_awaddr_o),
      .p0_m_axi_d_awlen_o  (m_axi_d_awlen_o),
      .p0_m_axi_d_awsize_o (m_axi_d_awsize_o),
      .p0_m_axi_d_awburst_o(m_axi_d_awburst_o),
      .p0_m_axi_d_awlock_o (m_axi_d_awlock_o),
      .p0_m_axi_d_awcache_o(m_axi_d_awcache_o),
      .p0_m_axi_d_awprot_o (m_axi_d_awprot_o),
      .p0_m_axi_d_awqos_o  (m_axi_d_awqos_o),
      .p0_m_axi_d_awvalid_o(m_axi_d_awvalid_o),
      .p0_m_axi_d_awready_i(m_axi_d_awready_i),
      .p0_m_axi_d_wdata_o  (m_axi_d_wdata_o),
      .p0_m_axi_d_wstrb_o  (m_axi_d_wstrb_o),
      .p0_m_axi_d_wlast_o  (m_axi_d_wlast_o),
      .p0_m_axi_d_wvalid_o (m_axi_d_wvalid_o),
      .p0_m_axi_d_wready_i (m_axi_d_wready_i),
      .p0_m_axi_d_bid_i    (m_axi_d_bid_i),
      .p0_m_axi_d_bresp_i  (m_axi_d_bresp_i),
      .p0_m_axi_d_bvalid_i (m_axi_d_bvalid_i),
      .p0_m_axi_d_bready_o (m_axi_d_bready_o),
      .p0_m_axi_d_arid_o   (m_axi_d_arid_o),
      .p0_m_axi_d_araddr_o (m_axi_d_araddr_o),
      .p0_m_axi_d_arlen_o  (m_axi_d_arlen_o),
      .p0_m_axi_d_arsize_o (m_axi_d_arsize_o),
      .p0_m_axi_d_arburst_o(m_axi_d_arburst_o),
      .p0_m_axi_d_arlock_o (m_axi_d_arlock_o),
      .p0_m_axi_d_arcache_o(m_axi_d_arcache_o),
      .p0_m_axi_d_arprot_o (m_axi_d_arprot_o),
      .p0_m_axi_d_arqos_o  (m_axi_d_arqos_o),
      .p0_m_axi_d_arvalid_o(m_axi_d_arvalid_o),
      .p0_m_axi_d_arready_i(m_axi_d_arready_i),
      .p0_m_axi_d_rid_i    (m_axi_d_rid_i),
      .p0_m_axi_d_rdata_i  (m_axi_d_rdata_i),
      .p0_m_axi_d_rresp_i  (m_axi_d_rresp_i),
      .p0_m_axi_d_rlast_i  (m_axi_d_rlast_i),
      .p0_m_axi_d_rvalid_i (m_axi_d_rvalid_i),
      .p0_m_axi_d_rready_o (m_axi_d_rready_o),
      .p0_s_axi_awid_i     (s_axi_awid_i),
      .p0_s_axi_awaddr_i   (s_axi_awaddr_i),
      .p0_s_axi_awlen_i    (s_axi_awlen_i),
      .p0_s_axi_awsize_i   (s_axi_awsize_i),
      .p0_s_axi_awburst_i  (s_axi_awburst_i),
      .p0_s_axi_awlock_i   (s_axi_awlock_i),
      .p0_s_axi_awcache_i  (s_axi_awcache_i),
      .p0_s_axi_awprot_i   (s_axi_awprot_i),
      .p0_s_axi_awqos_i    (s_axi_awqos_i),
      .p0_s_axi_awvalid_i  (s_axi_awvalid_i),
      .p0_s_axi_awready_o  (s_axi_awready_o),
      .p0_s_axi_wdata_i    (s_axi_wdata_i),
      .p0_s_axi_wstrb_i    (s_axi_wstrb_i),
      .p0_s_axi_wlast_i    (s_axi_wlast_i),
      .p0_s_axi_wvalid_i   (s_axi_wvalid_i),
      .p0_s_axi_wready_o   (s_axi_wready_o),
      .p0_s_axi_bid_o      (s_axi_bid_o),
      .p0_s_axi_bresp_o    (s_axi_bresp_o),
      .p0_s_axi_bvalid_o   (s_axi_bvalid_o),
      .p0_s_axi_bready_i   (s_axi_bready_i),
      .p0_s_axi_arid_i     (s_axi_arid_i),
      .p0_s_axi_araddr_i   (s_axi_araddr_i),
      .p0_s_axi_arlen_i    (s_axi_arlen_i),
      .p0_s_axi_arsize_i   (s_axi_arsize_i),
      .p0_s_axi_arburst_i  (s_axi_arburst_i),
      .p0_s_axi_arlock_i   (s_axi_arlock_i),
      .p0_s_axi_arcache_i  (s_axi_arcache_i),
      .p0_s_axi_arprot_i   (s_axi_arprot_i),
      .p0_s_axi_arqos_i    (s_axi_arqos_i),
      .p0_s_axi_arvalid_i  (s_axi_arvalid_i),
      .p0_s_axi_arready_o  (s_axi_arready_o),
      .p0_s_axi_rid_o      (s_axi_rid_o),
      .p0_s_axi_rdata_o    (s_axi_rdata_o),
      .p0_s_axi_rresp_o    (s_axi_rresp_o),
      .p0_s_axi_rlast_o    (s_axi_rlast_o),
      .p0_s_axi_rvalid_o   (s_axi_rvalid_o),
      .p0_s_axi_rready_i   (s_axi_rready_i),
      .p0_periph_req_o     (periph_req_o),
      .p0_periph_we_o      (periph_we_o),
      .p0_periph_addr_o    (periph_addr_o),
      .p0_periph_be_o      (periph_be_o),
      .p0_periph_wdata_o   (periph_wdata_o),
      .p0_periph_rvalid_i  (periph_rvalid_i),
      .p0_periph_rdata_i   (periph_rdata_i),
      .p0_periph_err_i     (periph_err_i),
      .p0_irq_i            (irq_i),
      .p0_nmi_i            (nmi_i),
      .p0_wdt_clk_i        (wdt_clk_i),
      .p0_wdt_rst_ni       (wdt_rst_ni),
      .p0_fault_o          (fault_o),
      .p0_safe_state_o     (safe_state_o),
      .p0_reset_req_o      (reset_req_o),
      .p1_rst_ni           (p1_rst_ni_g),
      .p1_boot_addr_i      (p1_boot_addr_i_g),
      .p1_fetch_enable_i   (p1_fetch_enable_i_g),
      .p1_m_axi_i_arid_o   (p1_m_axi_i_arid_o),
      .p1_m_axi_i_araddr_o (p1_m_axi_i_araddr_o),
      .p1_m_axi_i_arlen_o  (p1_m_axi_i_arlen_o),
      .p1_m_axi_i_arsize_o (p1_m_axi_i_arsize_o),
      .p1_m_axi_i_arburst_o(p1_m_axi_i_arburst_o),
      .p1_m_axi_i_arlock_o (p1_m_axi_i_arlock_o),
      .p1_m_axi_i_arcache_o(p1_m_axi_i_arcache_o),
      .p1_m_axi_i_arprot_o (p1_m_axi_i_arprot_o),
      .p1_m_axi_i_arqos_o  (p1_m_axi_i_arqos_o),
      .p1_m_axi_i_arvalid_o(p1_m_axi_i_arvalid_o),
      .p1_m_axi_i_arready_i(p1_m_axi_i_arready_i_g),
      .p1_m_axi_i_rid_i    (p1_m_axi_i_rid_i_g),
      .p1_m_axi_i_rdata_i  (p1_m_axi_i_rdata_i_g),
      .p1_m_axi_i_rresp_i  (p1_m_axi_i_rresp_i_g),
      .p1_m_axi_i_rlast_i  (p1_m_axi_i_rlast_i_g),
      .p1_m_axi_i_rvalid_i (p1_m_axi_i_rvalid_i_g),
      .p1_m_axi_i_rready_o (p1_m_axi_i_rready_o),
      .p1_m_axi_d_awid_o   (p1_m_axi_d_awid_o),
      .p1_m_axi_d_awaddr_o (p1_m_axi_d_awaddr_o),
      .p1_m_axi_d_awlen_o  (p1_m_axi_d_awlen_o),
      .p1_m_axi_d_awsize_o (p1_m_axi_d_awsize_o),
      .p1_m_axi_d_awburst_o(p1_m_axi_d_awburst_o),
      .p1_m_axi_d_awlock_o (p1_m_axi_d_awlock_o),
      .p1_m_axi_d_awcache_o(p1_m_axi_d_awcache_o),
      .p1_m_axi_d_awprot_o (p1_m_axi_d_awprot_o),
      .p1_m_axi_d_awqos_o  (p1_m_axi_d_awqos_o),
      .p1_m_axi_d_awvalid_o(p1_m_axi_d_awvalid_o),
      .p1_m_axi_d_awready_i(p1_m_axi_d_awready_i_g),
      .p1_m_axi_d_wdata_o  (p1_m_axi_d_wdata_o),
      .p1_m_axi_d_wstrb_o  (p1_m_axi_d_wstrb_o),
      .p1_m_axi_d_wlast_o  (p1_m_axi_d_wlast_o),
      .p1_m_axi_d_wvalid_o (p1_m_axi_d_wvalid_o),
      .p1_m_axi_d_wready_i (p1_m_axi_d_wready_i_g),
      .p1_m_axi_d_bid_i    (p1_m_axi_d_bid_i_g),
      .p1_m_axi_d_bresp_i  (p1_m_axi_d_bresp_i_g),
      .p1_m_axi_d_bvalid_i (p1_m_axi_d_bvalid_i_g),
      .p1_m_axi_d_bready_o (p1_m_axi_d_bready_o),
      .p1_m_axi_d_arid_o   (p1_m_axi_d_arid_o),
      .p1_m_axi_d_araddr_o (p1_m_axi_d_araddr_o),
      .p1_m_axi_d_arlen_o  (p1_m_axi_d_arlen_o),
      .p1_m_axi_d_arsize_o (p1_m_axi_d_arsize_o),
      .p1_m_axi_d_arburst_o(p1_m_axi_d_arburst_o),
      .p1_m_axi_d_arlock_o (p1_m_axi_d_arlock_o),
      .p1_m_axi_d_arcache_o(p1_m_axi_d_arcache_o),
      .p1_m_axi_d_arprot_o (p1_m_axi_d_arprot_o),
      .p1_m_axi_d_arqos_o  (p1_m_axi_d_arqos_o),
      .p1_m_axi_d_arvalid_o(p1_m_axi_d_arvalid_o),
      .p1_m_axi_d_arready_i(p1_m_axi_d_arready_i_g),
      .p1_m_axi_d_rid_i    (p1_m_axi_d_rid_i_g),
      .p1_m_axi_d_rdata_i  (p1_m_axi_d_rdata_i_g),
      .p1_m_axi_d_rresp_i  (p1_m_axi_d_rresp_i_g),
      .p1_m_axi_d_rlast_i  (p1_m_axi_d_rlast_i_g),
      .p1_m_axi_d_rvalid_i (p1_m_axi_d_rvalid_i_g),
      .p1_m_axi_d_rready_o (p1_m_axi_d_rready_o),
      .p1_s_axi_awid_i     (p1_s_axi_awid_i_g),
      .p1_s_axi_awaddr_i   (p1_s_axi_awaddr_i_g),
      .p1_s_axi_awlen_i    (p1_s_axi_awlen_i_g),
      .p1_s_axi_awsize_i   (p1_s_axi_awsize_i_g),
      .p1_s_axi_awburst_i  (p1_s_axi_awburst_i_g),
      .p1_s_axi_awlock_i   (p1_s_axi_awlock_i_g),
      .p1_s_axi_awcache_i  (p1_s_axi_awcache_i_g),
      .p1_s_axi_awprot_i   (p1_s_axi_awprot_i_g),
      .p1_s_axi_awqos_i    (p1_s_axi_awqos_i_g),
      .p1_s_axi_awvalid_i  (p1_s_axi_awvalid_i_g),
      .p1_s_axi_awready_o  (p1_s_axi_awready_o),
      .p1_s_axi_wdata_i    (p1_s_axi_wdata_i_g),
      .p1_s_axi_wstrb_i    (p1_s_axi_wstrb_i_g),
      .p1_s_axi_wlast_i    (p1_s_axi_wlast_i_g),
      .p1_s_axi_wvalid_i   (p1_s_axi_wvalid_i_g),
      .p1_s_axi_wready_o   (p1_s_axi_wready_o),
      .p1_s_axi_bid_o      (p1_s_axi_bid_o),
      .p1_s_axi_bresp_o    (p1_s_axi_bresp_o),
      .p1_s_axi_bvalid_o   (p1_s_axi_bvalid_o),
      .p1_s_axi_bready_i   (p1_s_axi_bready_i_g),
      .p1_s_axi_arid_i     (p1_s_axi_arid_i_g),
      .p1_s_axi_araddr_i   (p1_s_axi_araddr_i_g),
      .p1_s_axi_arlen_i    (p1_s_axi_arlen_i_g),
      .p1_s_axi_arsize_i   (p1_s_axi_arsize_i_g),
      .p1_s_axi_arburst_i  (p1_s_axi_arburst_i_g),
      .p1_s_axi_arlock_i   (p1_s_axi_arlock_i_g),
      .p1_s_axi_arcache_i  (p1_s_axi_arcache_i_g),
      .p1_s_axi_arprot_i   (p1_s_axi_arprot_i_g),
      .p1_s_axi_arqos_i    (p1_s_axi_arqos_i_g),
      .p1_s_axi_arvalid_i  (p1_s_axi_arvalid_i_g),
      .p1_s_axi_arready_o  (p1_s_axi_arready_o),
      .p1_s_axi_rid_o      (p1_s_axi_rid_o),
      .p1_s_axi_rdata_o    (p1_s_axi_rdata_o),
      .p1_s_axi_rresp_o    (p1_s_axi_rresp_o),
      .p1_s_axi_rlast_o    (p1_s_axi_rlast_o),
      .p1_s_axi_rvalid_o   (p1_s_axi_rvalid_o),
      .p1_s_axi_rready_i   (p1_s_axi_rready_i_g),
      .p1_periph_req_o     (p1_periph_req_o),
      .p1_periph_we_o      (p1_periph_we_o),
      .p1_periph_addr_o    (p1_periph_addr_o),
      .p1_periph_be_o      (p1_periph_be_o),
      .p1_periph_wdata_o   (p1_periph_wdata_o),
      .p1_periph_rvalid_i  (p1_periph_rvalid_i_g),
      .p1_periph_rdata_i   (p1_periph_rdata_i_g),
      .p1_periph_err_i     (p1_periph_err_i_g),
      .p1_irq_i            (p1_irq_i_g),
      .p1_nmi_i            (p1_nmi_i_g),
      .p1_wdt_clk_i        (wdt_clk_i),
      .p1_wdt_rst_ni       (p1_wdt_rst_ni_g),
      .p1_fault_o          (p1_fault_o),
      .p1_safe_state_o     (p1_safe_state_o),
      .p1_reset_req_o      (p1_reset_req_o),
      .ls_err_o            (ls_err)
  );

endmodule : ib_tb_ls_wrap
