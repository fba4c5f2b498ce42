// ib_top_ls: split-lock pair of Ibadan-CPU cores: two shells, two core complexes and the
//   lockstep unit.
// Function: ls_lock_i (static, sampled in the reset of port set 0) selects the mode.
//   Split mode: two independent cores, complex k with shell k on port set k, hart IDs hart_id_i
//   and hart_id_i + 1; the APB4 debug port reaches debug unit k at dbg_paddr_i[12] = k.
//   Lock mode: complex 0 (main) runs on port set 0; complex 1 (checker) takes complex 0's
//   synchronized inputs, resets included, delayed by LsDelay cycles, and its compare groups are
//   compared with complex 0's, delayed alike (ib_lockstep). A mismatch raises ls_err_o (sticky
//   until p0_rst_ni), forces p0_safe_state_o and sends a fatal event (ESRC_LOCKSTEP) to complex
//   0's fault collector. Port set 1's outputs are idle and its inputs ignored; debug accesses
//   with dbg_paddr_i[12] = 1 answer PSLVERR. Both modes: the lockstep page LPAGE_LS of each
//   complex's core-local block reads the lockstep status.
// Clocks: clk_i (both complexes), dbg_pclk_i (debug APB), p0/p1_wdt_clk_i (watchdogs); resets
//   per port set, the debug reset shared; each released synchronously inside its shell.
// Latency: as ib_top on each port set; ls_err_o within LsDelay + 2 cycles of a divergent output.
// Handshakes: as ib_top on each port set; APB4 on the shared debug port.
module ib_top_ls
  import ib_pkg::*;
  import ib_dbg_pkg::*;
  import ib_ls_pkg::*;
#(
    parameter  ib_cfg_t     Cfg     = IbCfgDefault,
    parameter  int unsigned LsDelay = 2,
    localparam int unsigned AxiDw   = Cfg.AxiDataWidth,
    localparam int unsigned AxiIw   = Cfg.AxiIdWidth,
    localparam int unsigned AxiSw   = AxiDw / 8,
    localparam int unsigned IrqN    = Cfg.IrqSources
) (
    // Core clock of both complexes
    input  logic             clk_i,
    // Mode: 1 lock, 0 split (static, sampled in the reset of port set 0)
    input  logic             ls_lock_i,
    // Hart ID of complex 0 (complex 1: hart_id_i + 1 in split mode)
    input  logic [     31:0] hart_id_i,
    // APB4 debug port (own clock and reset); dbg_paddr_i[12] selects the complex
    input  logic             dbg_pclk_i,
    input  logic             dbg_presetn_i,
    input  logic             dbg_psel_i,
    input  logic             dbg_penable_i,
    input  logic [     12:0] dbg_paddr_i,
    input  logic             dbg_pwrite_i,
    input  logic [     31:0] dbg_pwdata_i,
    input  logic [      3:0] dbg_pstrb_i,
    input  logic [      2:0] dbg_pprot_i,
    output logic             dbg_pready_o,
    output logic [     31:0] dbg_prdata_o,
    output logic             dbg_pslverr_o,
    // Port set 0: core reset, static inputs, interrupts, watchdog clock (as ib_top)
    input  logic             p0_rst_ni,
    input  logic             p0_fetch_enable_i,
    input  logic [ IrqN-1:0] p0_irq_i,
    input  logic             p0_nmi_i,
    input  logic             p0_wdt_clk_i,
    input  logic             p0_wdt_rst_ni,
    // Port set 0: boot address, AXI4 instruction and data masters, AXI4 slave, peripheral port,
    // fault outputs (as ib_top)
    input  logic [     31:0] p0_boot_addr_i,
    output logic [AxiIw-1:0] p0_m_axi_i_arid_o,
    output logic [     31:0] p0_m_axi_i_araddr_o,
    output logic [      7:0] p0_m_axi_i_arlen_o,
    output logic [      2:0] p0_m_axi_i_arsize_o,
    output logic [      1:0] p0_m_axi_i_arburst_o,
    output logic             p0_m_axi_i_arlock_o,
    output logic [      3:0] p0_m_axi_i_arcache_o,
    output logic [      2:0] p0_m_axi_i_arprot_o,
    output logic [      3:0] p0_m_axi_i_arqos_o,
    output logic             p0_m_axi_i_arvalid_o,
    input  logic             p0_m_axi_i_arready_i,
    input  logic [AxiIw-1:0] p0_m_axi_i_rid_i,
    input  logic [AxiDw-1:0] p0_m_axi_i_rdata_i,
    input  logic [      1:0] p0_m_axi_i_rresp_i,
    input  logic             p0_m_axi_i_rlast_i,
    input  logic             p0_m_axi_i_rvalid_i,
    output logic             p0_m_axi_i_rready_o,
    output logic [AxiIw-1:0] p0_m_axi_d_awid_o,
    output logic [     31:0] p0_m_axi_d_awaddr_o,
    output logic [      7:0] p0_m_axi_d_awlen_o,
    output logic [      2:0] p0_m_axi_d_awsize_o,
    output logic [      1:0] p0_m_axi_d_awburst_o,
    output logic             p0_m_axi_d_awlock_o,
    output logic [      3:0] p0_m_axi_d_awcache_o,
    output logic [      2:0] p0_m_axi_d_awprot_o,
    output logic [      3:0] p0_m_axi_d_awqos_o,
    output logic             p0_m_axi_d_awvalid_o,
    input  logic             p0_m_axi_d_awready_i,
    output logic [AxiDw-1:0] p0_m_axi_d_wdata_o,
    output logic [AxiSw-1:0] p0_m_axi_d_wstrb_o,
    output logic             p0_m_axi_d_wlast_o,
    output logic             p0_m_axi_d_wvalid_o,
    input  logic             p0_m_axi_d_wready_i,
    input  logic [AxiIw-1:0] p0_m_axi_d_bid_i,
    input  logic [      1:0] p0_m_axi_d_bresp_i,
    input  logic             p0_m_axi_d_bvalid_i,
    output logic             p0_m_axi_d_bready_o,
    output logic [AxiIw-1:0] p0_m_axi_d_arid_o,
    output logic [     31:0] p0_m_axi_d_araddr_o,
    output logic [      7:0] p0_m_axi_d_arlen_o,
    output logic [      2:0] p0_m_axi_d_arsize_o,
    output logic [      1:0] p0_m_axi_d_arburst_o,
    output logic             p0_m_axi_d_arlock_o,
    output logic [      3:0] p0_m_axi_d_arcache_o,
    output logic [      2:0] p0_m_axi_d_arprot_o,
    output logic [      3:0] p0_m_axi_d_arqos_o,
    output logic             p0_m_axi_d_arvalid_o,
    input  logic             p0_m_axi_d_arready_i,
    input  logic [AxiIw-1:0] p0_m_axi_d_rid_i,
    input  logic [AxiDw-1:0] p0_m_axi_d_rdata_i,
    input  logic [      1:0] p0_m_axi_d_rresp_i,
    input  logic             p0_m_axi_d_rlast_i,
    input  logic             p0_m_axi_d_rvalid_i,
    output logic             p0_m_axi_d_rready_o,
    input  logic [AxiIw-1:0] p0_s_axi_awid_i,
    input  logic [     31:0] p0_s_axi_awaddr_i,
    input  logic [      7:0] p0_s_axi_awlen_i,
    input  logic [      2:0] p0_s_axi_awsize_i,
    input  logic [      1:0] p0_s_axi_awburst_i,
    input  logic             p0_s_axi_awlock_i,
    input  logic [      3:0] p0_s_axi_awcache_i,
    input  logic [      2:0] p0_s_axi_awprot_i,
    input  logic [      3:0] p0_s_axi_awqos_i,
    input  logic             p0_s_axi_awvalid_i,
    output logic             p0_s_axi_awready_o,
    input  logic [AxiDw-1:0] p0_s_axi_wdata_i,
    input  logic [AxiSw-1:0] p0_s_axi_wstrb_i,
    input  logic             p0_s_axi_wlast_i,
    input  logic             p0_s_axi_wvalid_i,
    output logic             p0_s_axi_wready_o,
    output logic [AxiIw-1:0] p0_s_axi_bid_o,
    output logic [      1:0] p0_s_axi_bresp_o,
    output logic             p0_s_axi_bvalid_o,
    input  logic             p0_s_axi_bready_i,
    input  logic [AxiIw-1:0] p0_s_axi_arid_i,
    input  logic [     31:0] p0_s_axi_araddr_i,
    input  logic [      7:0] p0_s_axi_arlen_i,
    input  logic [      2:0] p0_s_axi_arsize_i,
    input  logic [      1:0] p0_s_axi_arburst_i,
    input  logic             p0_s_axi_arlock_i,
    input  logic [      3:0] p0_s_axi_arcache_i,
    input  logic [      2:0] p0_s_axi_arprot_i,
    input  logic [      3:0] p0_s_axi_arqos_i,
    input  logic             p0_s_axi_arvalid_i,
    output logic             p0_s_axi_arready_o,
    output logic [AxiIw-1:0] p0_s_axi_rid_o,
    output logic [AxiDw-1:0] p0_s_axi_rdata_o,
    output logic [      1:0] p0_s_axi_rresp_o,
    output logic             p0_s_axi_rlast_o,
    output logic             p0_s_axi_rvalid_o,
    input  logic             p0_s_axi_rready_i,
    output logic             p0_periph_req_o,
    output logic             p0_periph_we_o,
    output logic [     31:0] p0_periph_addr_o,
    output logic [      3:0] p0_periph_be_o,
    output logic [     31:0] p0_periph_wdata_o,
    input  logic             p0_periph_rvalid_i,
    input  logic [     31:0] p0_periph_rdata_i,
    input  logic             p0_periph_err_i,
    output logic             p0_fault_o,
    output logic             p0_safe_state_o,
    output logic             p0_reset_req_o,
    // Port set 1: core reset, static inputs, interrupts, watchdog clock (as ib_top)
    input  logic             p1_rst_ni,
    input  logic             p1_fetch_enable_i,
    input  logic [ IrqN-1:0] p1_irq_i,
    input  logic             p1_nmi_i,
    input  logic             p1_wdt_clk_i,
    input  logic             p1_wdt_rst_ni,
    // Port set 1: boot address, AXI4 instruction and data masters, AXI4 slave, peripheral port,
    // fault outputs (as ib_top)
    input  logic [     31:0] p1_boot_addr_i,
    output logic [AxiIw-1:0] p1_m_axi_i_arid_o,
    output logic [     31:0] p1_m_axi_i_araddr_o,
    output logic [      7:0] p1_m_axi_i_arlen_o,
    output logic [      2:0] p1_m_axi_i_arsize_o,
    output logic [      1:0] p1_m_axi_i_arburst_o,
    output logic             p1_m_axi_i_arlock_o,
    output logic [      3:0] p1_m_axi_i_arcache_o,
    output logic [      2:0] p1_m_axi_i_arprot_o,
    output logic [      3:0] p1_m_axi_i_arqos_o,
    output logic             p1_m_axi_i_arvalid_o,
    input  logic             p1_m_axi_i_arready_i,
    input  logic [AxiIw-1:0] p1_m_axi_i_rid_i,
    input  logic [AxiDw-1:0] p1_m_axi_i_rdata_i,
    input  logic [      1:0] p1_m_axi_i_rresp_i,
    input  logic             p1_m_axi_i_rlast_i,
    input  logic             p1_m_axi_i_rvalid_i,
    output logic             p1_m_axi_i_rready_o,
    output logic [AxiIw-1:0] p1_m_axi_d_awid_o,
    output logic [     31:0] p1_m_axi_d_awaddr_o,
    output logic [      7:0] p1_m_axi_d_awlen_o,
    output logic [      2:0] p1_m_axi_d_awsize_o,
    output logic [      1:0] p1_m_axi_d_awburst_o,
    output logic             p1_m_axi_d_awlock_o,
    output logic [      3:0] p1_m_axi_d_awcache_o,
    output logic [      2:0] p1_m_axi_d_awprot_o,
    output logic [      3:0] p1_m_axi_d_awqos_o,
    output logic             p1_m_axi_d_awvalid_o,
    input  logic             p1_m_axi_d_awready_i,
    output logic [AxiDw-1:0] p1_m_axi_d_wdata_o,
    output logic [AxiSw-1:0] p1_m_axi_d_wstrb_o,
    output logic             p1_m_axi_d_wlast_o,
    output logic             p1_m_axi_d_wvalid_o,
    input  logic             p1_m_axi_d_wready_i,
    input  logic [AxiIw-1:0] p1_m_axi_d_bid_i,
    input  logic [      1:0] p1_m_axi_d_bresp_i,
    input  logic             p1_m_axi_d_bvalid_i,
    output logic             p1_m_axi_d_bready_o,
    output logic [AxiIw-1:0] p1_m_axi_d_arid_o,
    output logic [     31:0] p1_m_axi_d_araddr_o,
    output logic [      7:0] p1_m_axi_d_arlen_o,
    output logic [      2:0] p1_m_axi_d_arsize_o,
    output logic [      1:0] p1_m_axi_d_arburst_o,
    output logic             p1_m_axi_d_arlock_o,
    output logic [      3:0] p1_m_axi_d_arcache_o,
    output logic [      2:0] p1_m_axi_d_arprot_o,
    output logic [      3:0] p1_m_axi_d_arqos_o,
    output logic             p1_m_axi_d_arvalid_o,
    input  logic             p1_m_axi_d_arready_i,
    input  logic [AxiIw-1:0] p1_m_axi_d_rid_i,
    input  logic [AxiDw-1:0] p1_m_axi_d_rdata_i,
    input  logic [      1:0] p1_m_axi_d_rresp_i,
    input  logic             p1_m_axi_d_rlast_i,
    input  logic             p1_m_axi_d_rvalid_i,
    output logic             p1_m_axi_d_rready_o,
    input  logic [AxiIw-1:0] p1_s_axi_awid_i,
    input  logic [     31:0] p1_s_axi_awaddr_i,
    input  logic [      7:0] p1_s_axi_awlen_i,
    input  logic [      2:0] p1_s_axi_awsize_i,
    input  logic [      1:0] p1_s_axi_awburst_i,
    input  logic             p1_s_axi_awlock_i,
    input  logic [      3:0] p1_s_axi_awcache_i,
    input  logic [      2:0] p1_s_axi_awprot_i,
    input  logic [      3:0] p1_s_axi_awqos_i,
    input  logic             p1_s_axi_awvalid_i,
    output logic             p1_s_axi_awready_o,
    input  logic [AxiDw-1:0] p1_s_axi_wdata_i,
    input  logic [AxiSw-1:0] p1_s_axi_wstrb_i,
    input  logic             p1_s_axi_wlast_i,
    input  logic             p1_s_axi_wvalid_i,
    output logic             p1_s_axi_wready_o,
    output logic [AxiIw-1:0] p1_s_axi_bid_o,
    output logic [      1:0] p1_s_axi_bresp_o,
    output logic             p1_s_axi_bvalid_o,
    input  logic             p1_s_axi_bready_i,
    input  logic [AxiIw-1:0] p1_s_axi_arid_i,
    input  logic [     31:0] p1_s_axi_araddr_i,
    input  logic [      7:0] p1_s_axi_arlen_i,
    input  logic [      2:0] p1_s_axi_arsize_i,
    input  logic [      1:0] p1_s_axi_arburst_i,
    input  logic             p1_s_axi_arlock_i,
    input  logic [      3:0] p1_s_axi_arcache_i,
    input  logic [      2:0] p1_s_axi_arprot_i,
    input  logic [      3:0] p1_s_axi_arqos_i,
    input  logic             p1_s_axi_arvalid_i,
    output logic             p1_s_axi_arready_o,
    output logic [AxiIw-1:0] p1_s_axi_rid_o,
    output logic [AxiDw-1:0] p1_s_axi_rdata_o,
    output logic [      1:0] p1_s_axi_rresp_o,
    output logic             p1_s_axi_rlast_o,
    output logic             p1_s_axi_rvalid_o,
    input  logic             p1_s_axi_rready_i,
    output logic             p1_periph_req_o,
    output logic             p1_periph_we_o,
    output logic [     31:0] p1_periph_addr_o,
    output logic [      3:0] p1_periph_be_o,
    output logic [     31:0] p1_periph_wdata_o,
    input  logic             p1_periph_rvalid_i,
    input  logic [     31:0] p1_periph_rdata_i,
    input  logic             p1_periph_err_i,
    output logic             p1_fault_o,
    output logic             p1_safe_state_o,
    output logic             p1_reset_req_o,
    // Lockstep error (sticky until p0_rst_ni)
    output logic             ls_err_o
);

  if (Cfg.AxiDataWidth != LsAxiDw || Cfg.AxiIdWidth != LsAxiIw || IrqN != LsIrqN) begin : g_chk_cfg
    $error("ib_top_ls: the port structs of ib_ls_pkg are those of IbCfgDefault");
  end

  // ---------------------------------------------------------------------------------------------
  // Port sets
  // ---------------------------------------------------------------------------------------------
  ib_ls_in_t  [1:0]           port_in;  // what port set k gives complex k (synchronous inputs)
  ib_ls_in_t  [1:0]           src_in;  // the same with shell k's outputs
  ib_ls_in_t  [1:0]           cpl_in;  // what complex k takes
  ib_ls_out_t [1:0]           cpl_out;  // what complex k drives
  ib_ls_out_t [1:0]           ps_out;  // what port set k and shell k see
  logic       [1:0]           ps_rst_n;
  logic       [1:0]           ps_fetch_enable;
  logic       [1:0][IrqN-1:0] ps_irq;
  logic       [1:0]           ps_nmi;
  logic       [1:0]           ps_wdt_clk;
  logic       [1:0]           ps_wdt_rst_n;

  assign ps_rst_n                 = {p1_rst_ni, p0_rst_ni};
  assign ps_fetch_enable          = {p1_fetch_enable_i, p0_fetch_enable_i};
  assign ps_irq                   = {p1_irq_i, p0_irq_i};
  assign ps_nmi                   = {p1_nmi_i, p0_nmi_i};
  assign ps_wdt_clk               = {p1_wdt_clk_i, p0_wdt_clk_i};
  assign ps_wdt_rst_n             = {p1_wdt_rst_ni, p0_wdt_rst_ni};

  // Port set 0
  assign port_in[0].boot_addr     = p0_boot_addr_i;
  assign p0_m_axi_i_arid_o        = ps_out[0].i_ar.id;
  assign p0_m_axi_i_araddr_o      = ps_out[0].i_ar.addr;
  assign p0_m_axi_i_arlen_o       = ps_out[0].i_ar.len;
  assign p0_m_axi_i_arsize_o      = ps_out[0].i_ar.size;
  assign p0_m_axi_i_arburst_o     = ps_out[0].i_ar.burst;
  assign p0_m_axi_i_arlock_o      = ps_out[0].i_ar.lock;
  assign p0_m_axi_i_arcache_o     = ps_out[0].i_ar.cache;
  assign p0_m_axi_i_arprot_o      = ps_out[0].i_ar.prot;
  assign p0_m_axi_i_arqos_o       = ps_out[0].i_ar.qos;
  assign p0_m_axi_i_arvalid_o     = ps_out[0].i_arvalid;
  assign port_in[0].i_arready     = p0_m_axi_i_arready_i;
  assign port_in[0].i_r.id        = p0_m_axi_i_rid_i;
  assign port_in[0].i_r.data      = p0_m_axi_i_rdata_i;
  assign port_in[0].i_r.resp      = p0_m_axi_i_rresp_i;
  assign port_in[0].i_r.last      = p0_m_axi_i_rlast_i;
  assign port_in[0].i_rvalid      = p0_m_axi_i_rvalid_i;
  assign p0_m_axi_i_rready_o      = ps_out[0].i_rready;
  assign p0_m_axi_d_awid_o        = ps_out[0].d_aw.id;
  assign p0_m_axi_d_awaddr_o      = ps_out[0].d_aw.addr;
  assign p0_m_axi_d_awlen_o       = ps_out[0].d_aw.len;
  assign p0_m_axi_d_awsize_o      = ps_out[0].d_aw.size;
  assign p0_m_axi_d_awburst_o     = ps_out[0].d_aw.burst;
  assign p0_m_axi_d_awlock_o      = ps_out[0].d_aw.lock;
  assign p0_m_axi_d_awcache_o     = ps_out[0].d_aw.cache;
  assign p0_m_axi_d_awprot_o      = ps_out[0].d_aw.prot;
  assign p0_m_axi_d_awqos_o       = ps_out[0].d_aw.qos;
  assign p0_m_axi_d_awvalid_o     = ps_out[0].d_awvalid;
  assign port_in[0].d_awready     = p0_m_axi_d_awready_i;
  assign p0_m_axi_d_wdata_o       = ps_out[0].d_w.data;
  assign p0_m_axi_d_wstrb_o       = ps_out[0].d_w.strb;
  assign p0_m_axi_d_wlast_o       = ps_out[0].d_w.last;
  assign p0_m_axi_d_wvalid_o      = ps_out[0].d_wvalid;
  assign port_in[0].d_wready      = p0_m_axi_d_wready_i;
  assign port_in[0].d_b.id        = p0_m_axi_d_bid_i;
  assign port_in[0].d_b.resp      = p0_m_axi_d_bresp_i;
  assign port_in[0].d_bvalid      = p0_m_axi_d_bvalid_i;
  assign p0_m_axi_d_bready_o      = ps_out[0].d_bready;
  assign p0_m_axi_d_arid_o        = ps_out[0].d_ar.id;
  assign p0_m_axi_d_araddr_o      = ps_out[0].d_ar.addr;
  assign p0_m_axi_d_arlen_o       = ps_out[0].d_ar.len;
  assign p0_m_axi_d_arsize_o      = ps_out[0].d_ar.size;
  assign p0_m_axi_d_arburst_o     = ps_out[0].d_ar.burst;
  assign p0_m_axi_d_arlock_o      = ps_out[0].d_ar.lock;
  assign p0_m_axi_d_arcache_o     = ps_out[0].d_ar.cache;
  assign p0_m_axi_d_arprot_o      = ps_out[0].d_ar.prot;
  assign p0_m_axi_d_arqos_o       = ps_out[0].d_ar.qos;
  assign p0_m_axi_d_arvalid_o     = ps_out[0].d_arvalid;
  assign port_in[0].d_arready     = p0_m_axi_d_arready_i;
  assign port_in[0].d_r.id        = p0_m_axi_d_rid_i;
  assign port_in[0].d_r.data      = p0_m_axi_d_rdata_i;
  assign port_in[0].d_r.resp      = p0_m_axi_d_rresp_i;
  assign port_in[0].d_r.last      = p0_m_axi_d_rlast_i;
  assign port_in[0].d_rvalid      = p0_m_axi_d_rvalid_i;
  assign p0_m_axi_d_rready_o      = ps_out[0].d_rready;
  assign port_in[0].s_aw.id       = p0_s_axi_awid_i;
  assign port_in[0].s_aw.addr     = p0_s_axi_awaddr_i;
  assign port_in[0].s_aw.len      = p0_s_axi_awlen_i;
  assign port_in[0].s_aw.size     = p0_s_axi_awsize_i;
  assign port_in[0].s_aw.burst    = p0_s_axi_awburst_i;
  assign port_in[0].s_aw.lock     = p0_s_axi_awlock_i;
  assign port_in[0].s_aw.cache    = p0_s_axi_awcache_i;
  assign port_in[0].s_aw.prot     = p0_s_axi_awprot_i;
  assign port_in[0].s_aw.qos      = p0_s_axi_awqos_i;
  assign port_in[0].s_awvalid     = p0_s_axi_awvalid_i;
  assign p0_s_axi_awready_o       = ps_out[0].s_awready;
  assign port_in[0].s_w.data      = p0_s_axi_wdata_i;
  assign port_in[0].s_w.strb      = p0_s_axi_wstrb_i;
  assign port_in[0].s_w.last      = p0_s_axi_wlast_i;
  assign port_in[0].s_wvalid      = p0_s_axi_wvalid_i;
  assign p0_s_axi_wready_o        = ps_out[0].s_wready;
  assign p0_s_axi_bid_o           = ps_out[0].s_b.id;
  assign p0_s_axi_bresp_o         = ps_out[0].s_b.resp;
  assign p0_s_axi_bvalid_o        = ps_out[0].s_bvalid;
  assign port_in[0].s_bready      = p0_s_axi_bready_i;
  assign port_in[0].s_ar.id       = p0_s_axi_arid_i;
  assign port_in[0].s_ar.addr     = p0_s_axi_araddr_i;
  assign port_in[0].s_ar.len      = p0_s_axi_arlen_i;
  assign port_in[0].s_ar.size     = p0_s_axi_arsize_i;
  assign port_in[0].s_ar.burst    = p0_s_axi_arburst_i;
  assign port_in[0].s_ar.lock     = p0_s_axi_arlock_i;
  assign port_in[0].s_ar.cache    = p0_s_axi_arcache_i;
  assign port_in[0].s_ar.prot     = p0_s_axi_arprot_i;
  assign port_in[0].s_ar.qos      = p0_s_axi_arqos_i;
  assign port_in[0].s_arvalid     = p0_s_axi_arvalid_i;
  assign p0_s_axi_arready_o       = ps_out[0].s_arready;
  assign p0_s_axi_rid_o           = ps_out[0].s_r.id;
  assign p0_s_axi_rdata_o         = ps_out[0].s_r.data;
  assign p0_s_axi_rresp_o         = ps_out[0].s_r.resp;
  assign p0_s_axi_rlast_o         = ps_out[0].s_r.last;
  assign p0_s_axi_rvalid_o        = ps_out[0].s_rvalid;
  assign port_in[0].s_rready      = p0_s_axi_rready_i;
  assign p0_periph_req_o          = ps_out[0].periph_req;
  assign p0_periph_we_o           = ps_out[0].periph_we;
  assign p0_periph_addr_o         = ps_out[0].periph_addr;
  assign p0_periph_be_o           = ps_out[0].periph_be;
  assign p0_periph_wdata_o        = ps_out[0].periph_wdata;
  assign port_in[0].periph_rvalid = p0_periph_rvalid_i;
  assign port_in[0].periph_rdata  = p0_periph_rdata_i;
  assign port_in[0].periph_err    = p0_periph_err_i;
  assign p0_fault_o               = ps_out[0].fault;
  assign p0_safe_state_o          = ps_out[0].safe_state;
  assign p0_reset_req_o           = ps_out[0].reset_req;

  // Port set 1
  assign port_in[1].boot_addr     = p1_boot_addr_i;
  assign p1_m_axi_i_arid_o        = ps_out[1].i_ar.id;
  assign p1_m_axi_i_araddr_o      = ps_out[1].i_ar.addr;
  assign p1_m_axi_i_arlen_o       = ps_out[1].i_ar.len;
  assign p1_m_axi_i_arsize_o      = ps_out[1].i_ar.size;
  assign p1_m_axi_i_arburst_o     = ps_out[1].i_ar.burst;
  assign p1_m_axi_i_arlock_o      = ps_out[1].i_ar.lock;
  assign p1_m_axi_i_arcache_o     = ps_out[1].i_ar.cache;
  assign p1_m_axi_i_arprot_o      = ps_out[1].i_ar.prot;
  assign p1_m_axi_i_arqos_o       = ps_out[1].i_ar.qos;
  assign p1_m_axi_i_arvalid_o     = ps_out[1].i_arvalid;
  assign port_in[1].i_arready     = p1_m_axi_i_arready_i;
  assign port_in[1].i_r.id        = p1_m_axi_i_rid_i;
  assign port_in[1].i_r.data      = p1_m_axi_i_rdata_i;
  assign port_in[1].i_r.resp      = p1_m_axi_i_rresp_i;
  assign port_in[1].i_r.last      = p1_m_axi_i_rlast_i;
  assign port_in[1].i_rvalid      = p1_m_axi_i_rvalid_i;
  assign p1_m_axi_i_rready_o      = ps_out[1].i_rready;
  assign p1_m_axi_d_awid_o        = ps_out[1].d_aw.id;
  assign p1_m_axi_d_awaddr_o      = ps_out[1].d_aw.addr;
  assign p1_m_axi_d_awlen_o       = ps_out[1].d_aw.len;
  assign p1_m_axi_d_awsize_o      = ps_out[1].d_aw.size;
  assign p1_m_axi_d_awburst_o     = ps_out[1].d_aw.burst;
  assign p1_m_axi_d_awlock_o      = ps_out[1].d_aw.lock;
  assign p1_m_axi_d_awcache_o     = ps_out[1].d_aw.cache;
  assign p1_m_axi_d_awprot_o      = ps_out[1].d_aw.prot;
  assign p1_m_axi_d_awqos_o       = ps_out[1].d_aw.qos;
  assign p1_m_axi_d_awvalid_o     = ps_out[1].d_awvalid;
  assign port_in[1].d_awready     = p1_m_axi_d_awready_i;
  assign p1_m_axi_d_wdata_o       = ps_out[1].d_w.data;
  assign p1_m_axi_d_wstrb_o       = ps_out[1].d_w.strb;
  assign p1_m_axi_d_wlast_o       = ps_out[1].d_w.last;
  assign p1_m_axi_d_wvalid_o      = ps_out[1].d_wvalid;
  assign port_in[1].d_wready      = p1_m_axi_d_wready_i;
  assign port_in[1].d_b.id        = p1_m_axi_d_bid_i;
  assign port_in[1].d_b.resp      = p1_m_axi_d_bresp_i;
  assign port_in[1].d_bvalid      = p1_m_axi_d_bvalid_i;
  assign p1_m_axi_d_bready_o      = ps_out[1].d_bready;
  assign p1_m_axi_d_arid_o        = ps_out[1].d_ar.id;
  assign p1_m_axi_d_araddr_o      = ps_out[1].d_ar.addr;
  assign p1_m_axi_d_arlen_o       = ps_out[1].d_ar.len;
  assign p1_m_axi_d_arsize_o      = ps_out[1].d_ar.size;
  assign p1_m_axi_d_arburst_o     = ps_out[1].d_ar.burst;
  assign p1_m_axi_d_arlock_o      = ps_out[1].d_ar.lock;
  assign p1_m_axi_d_arcache_o     = ps_out[1].d_ar.cache;
  assign p1_m_axi_d_arprot_o      = ps_out[1].d_ar.prot;
  assign p1_m_axi_d_arqos_o       = ps_out[1].d_ar.qos;
  assign p1_m_axi_d_arvalid_o     = ps_out[1].d_arvalid;
  assign port_in[1].d_arready     = p1_m_axi_d_arready_i;
  assign port_in[1].d_r.id        = p1_m_axi_d_rid_i;
  assign port_in[1].d_r.data      = p1_m_axi_d_rdata_i;
  assign port_in[1].d_r.resp      = p1_m_axi_d_rresp_i;
  assign port_in[1].d_r.last      = p1_m_axi_d_rlast_i;
  assign port_in[1].d_rvalid      = p1_m_axi_d_rvalid_i;
  assign p1_m_axi_d_rready_o      = ps_out[1].d_rready;
  assign port_in[1].s_aw.id       = p1_s_axi_awid_i;
  assign port_in[1].s_aw.addr     = p1_s_axi_awaddr_i;
  assign port_in[1].s_aw.len      = p1_s_axi_awlen_i;
  assign port_in[1].s_aw.size     = p1_s_axi_awsize_i;
  assign port_in[1].s_aw.burst    = p1_s_axi_awburst_i;
  assign port_in[1].s_aw.lock     = p1_s_axi_awlock_i;
  assign port_in[1].s_aw.cache    = p1_s_axi_awcache_i;
  assign port_in[1].s_aw.prot     = p1_s_axi_awprot_i;
  assign port_in[1].s_aw.qos      = p1_s_axi_awqos_i;
  assign port_in[1].s_awvalid     = p1_s_axi_awvalid_i;
  assign p1_s_axi_awready_o       = ps_out[1].s_awready;
  assign port_in[1].s_w.data      = p1_s_axi_wdata_i;
  assign port_in[1].s_w.strb      = p1_s_axi_wstrb_i;
  assign port_in[1].s_w.last      = p1_s_axi_wlast_i;
  assign port_in[1].s_wvalid      = p1_s_axi_wvalid_i;
  assign p1_s_axi_wready_o        = ps_out[1].s_wready;
  assign p1_s_axi_bid_o           = ps_out[1].s_b.id;
  assign p1_s_axi_bresp_o         = ps_out[1].s_b.resp;
  assign p1_s_axi_bvalid_o        = ps_out[1].s_bvalid;
  assign port_in[1].s_bready      = p1_s_axi_bready_i;
  assign port_in[1].s_ar.id       = p1_s_axi_arid_i;
  assign port_in[1].s_ar.addr     = p1_s_axi_araddr_i;
  assign port_in[1].s_ar.len      = p1_s_axi_arlen_i;
  assign port_in[1].s_ar.size     = p1_s_axi_arsize_i;
  assign port_in[1].s_ar.burst    = p1_s_axi_arburst_i;
  assign port_in[1].s_ar.lock     = p1_s_axi_arlock_i;
  assign port_in[1].s_ar.cache    = p1_s_axi_arcache_i;
  assign port_in[1].s_ar.prot     = p1_s_axi_arprot_i;
  assign port_in[1].s_ar.qos      = p1_s_axi_arqos_i;
  assign port_in[1].s_arvalid     = p1_s_axi_arvalid_i;
  assign p1_s_axi_arready_o       = ps_out[1].s_arready;
  assign p1_s_axi_rid_o           = ps_out[1].s_r.id;
  assign p1_s_axi_rdata_o         = ps_out[1].s_r.data;
  assign p1_s_axi_rresp_o         = ps_out[1].s_r.resp;
  assign p1_s_axi_rlast_o         = ps_out[1].s_r.last;
  assign p1_s_axi_rvalid_o        = ps_out[1].s_rvalid;
  assign port_in[1].s_rready      = p1_s_axi_rready_i;
  assign p1_periph_req_o          = ps_out[1].periph_req;
  assign p1_periph_we_o           = ps_out[1].periph_we;
  assign p1_periph_addr_o         = ps_out[1].periph_addr;
  assign p1_periph_be_o           = ps_out[1].periph_be;
  assign p1_periph_wdata_o        = ps_out[1].periph_wdata;
  assign port_in[1].periph_rvalid = p1_periph_rvalid_i;
  assign port_in[1].periph_rdata  = p1_periph_rdata_i;
  assign port_in[1].periph_err    = p1_periph_err_i;
  assign p1_fault_o               = ps_out[1].fault;
  assign p1_safe_state_o          = ps_out[1].safe_state;
  assign p1_reset_req_o           = ps_out[1].reset_req;

  // ---------------------------------------------------------------------------------------------
  // Outputs: port set 0 from complex 0, its safe state forced by a lockstep error; port set 1
  // from complex 1 in split mode, idle in lock mode. The shells see the same.
  // ---------------------------------------------------------------------------------------------
  logic lock;  // lock mode, sampled in the reset of port set 0
  logic ls_err;

  always_comb begin
    ps_out[0]            = cpl_out[0];
    ps_out[0].safe_state = cpl_out[0].safe_state || ls_err;
    ps_out[1]            = lock ? '0 : cpl_out[1];
  end

  assign ls_err_o = ls_err;

  // ---------------------------------------------------------------------------------------------
  // APB4 debug port: dbg_paddr_i[12] selects shell k; the address is held through the transfer.
  // ---------------------------------------------------------------------------------------------
  logic [1:0]       apb_psel;
  logic [1:0]       apb_pready;
  logic [1:0][31:0] apb_prdata;
  logic [1:0]       apb_pslverr;
  logic             apb_sel1;

  assign apb_sel1      = dbg_paddr_i[12];
  assign apb_psel      = {dbg_psel_i && apb_sel1, dbg_psel_i && !apb_sel1};
  assign dbg_pready_o  = apb_pready[apb_sel1];
  assign dbg_prdata_o  = apb_prdata[apb_sel1];
  assign dbg_pslverr_o = apb_pslverr[apb_sel1];

  // ---------------------------------------------------------------------------------------------
  // Shells and complexes
  // ---------------------------------------------------------------------------------------------
  ib_reg_rsp_t   [1:0] ls_page_rsp;
  logic                ls_ev_valid;
  ib_err_event_t       ls_ev;

  for (genvar k = 0; k < 2; k++) begin : g_core
    // Hart IDs hart_id_i and hart_id_i + 1; the lockstep page and the lockstep event (complex 0
    // only; complex 1 takes complex 0's in lock mode). The shell's fields are filled in by
    // ib_ls_core.
    assign port_in[k].rst_core_n      = 1'b0;
    assign port_in[k].rst_dbg_core_n  = 1'b0;
    assign port_in[k].fetch_enable    = 1'b0;
    assign port_in[k].irq             = '0;
    assign port_in[k].nmi             = 1'b0;
    assign port_in[k].dbg_req_valid   = 1'b0;
    assign port_in[k].dbg_req         = '0;
    assign port_in[k].dbg_rsp_ready   = 1'b0;
    assign port_in[k].wdt_cfg_busy    = 1'b0;
    assign port_in[k].wdt_kick_busy   = 1'b0;
    assign port_in[k].wdt_err_valid   = 1'b0;
    assign port_in[k].wdt_err         = '0;
    assign port_in[k].wdt_exp         = '0;
    assign port_in[k].hart_id         = hart_id_i + 32'(k);
    assign port_in[k].ls_page_present = 1'b1;
    assign port_in[k].ls_page_rsp     = ls_page_rsp[k];
    assign port_in[k].ls_err_valid    = (k == 0) && ls_ev_valid;
    assign port_in[k].ls_err          = (k == 0) ? ls_ev : '0;

    ib_ls_core #(
        .Cfg(Cfg)
    ) u_core (
        .clk_i         (clk_i),
        .rst_ni        (ps_rst_n[k]),
        .fetch_enable_i(ps_fetch_enable[k]),
        .irq_i         (ps_irq[k]),
        .nmi_i         (ps_nmi[k]),
        .dbg_pclk_i    (dbg_pclk_i),
        .dbg_presetn_i (dbg_presetn_i),
        .dbg_psel_i    (apb_psel[k]),
        .dbg_penable_i (dbg_penable_i),
        .dbg_paddr_i   (dbg_paddr_i[11:0]),
        .dbg_pwrite_i  (dbg_pwrite_i),
        .dbg_pwdata_i  (dbg_pwdata_i),
        .dbg_pstrb_i   (dbg_pstrb_i),
        .dbg_pprot_i   (dbg_pprot_i),
        .dbg_pready_o  (apb_pready[k]),
        .dbg_prdata_o  (apb_prdata[k]),
        .dbg_pslverr_o (apb_pslverr[k]),
        .wdt_clk_i     (ps_wdt_clk[k]),
        .wdt_rst_ni    (ps_wdt_rst_n[k]),
        .port_in_i     (port_in[k]),
        .src_o         (src_in[k]),
        .cplx_in_i     (cpl_in[k]),
        .cplx_out_o    (cpl_out[k]),
        .shell_out_i   (ps_out[k])
    );
  end

  // Complex 1 takes complex 0's inputs, delayed, in lock mode, with complex 0's resets: their
  // assertion at once, their release LsDelay cycles later (ib_lockstep). The mode is known from
  // the assertion of port set 0's core reset on (ls_lock_i itself in that reset), so complex 1
  // is in reset from then on in lock mode, before any clock edge.
  ib_ls_in_t chk_in;

  assign cpl_in[0] = src_in[0];
  assign cpl_in[1] = lock ? chk_in : src_in[1];

  // ---------------------------------------------------------------------------------------------
  // Lockstep unit
  // ---------------------------------------------------------------------------------------------
  ib_lockstep #(
      .LsDelay(LsDelay)
  ) u_lockstep (
      .clk_i      (clk_i),
      .rst_ni     (src_in[0].rst_core_n),
      .rst_dbg_ni (src_in[0].rst_dbg_core_n),
      .ls_lock_i  (ls_lock_i),
      .lock_o     (lock),
      .main_in_i  (src_in[0]),
      .chk_in_o   (chk_in),
      .main_out_i (cpl_out[0]),
      .chk_out_i  (cpl_out[1]),
      .reg_valid_i({cpl_out[1].ls_page_valid, cpl_out[0].ls_page_valid}),
      .reg_req_i  ({cpl_out[1].ls_page_req, cpl_out[0].ls_page_req}),
      .reg_rsp_o  (ls_page_rsp),
      .ls_err_o   (ls_err),
      .err_valid_o(ls_ev_valid),
      .err_o      (ls_ev)
  );

endmodule : ib_top_ls
