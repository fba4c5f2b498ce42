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
`include "ib_axi_typedef.svh"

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

  // ---------------------------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------------------------
  `IB_AXI_TYPEDEF_AX(axi_ax_t, AxiIw)
  `IB_AXI_TYPEDEF_W(axi_w_t, AxiDw)
  `IB_AXI_TYPEDEF_B(axi_b_t, AxiIw)
  `IB_AXI_TYPEDEF_R(axi_r_t, AxiIw, AxiDw)

  // Inputs of a complex, all synchronous to clk_i: what its shell and its port set give it.
  typedef struct packed {
    logic                      rst_core_n;
    logic                      rst_dbg_core_n;
    logic [31:0]               hart_id;
    logic [31:0]               boot_addr;
    logic                      fetch_enable;
    logic                      i_arready;
    axi_r_t                    i_r;
    logic                      i_rvalid;
    logic                      d_awready;
    logic                      d_wready;
    axi_b_t                    d_b;
    logic                      d_bvalid;
    logic                      d_arready;
    axi_r_t                    d_r;
    logic                      d_rvalid;
    axi_ax_t                   s_aw;
    logic                      s_awvalid;
    axi_w_t                    s_w;
    logic                      s_wvalid;
    logic                      s_bready;
    axi_ax_t                   s_ar;
    logic                      s_arvalid;
    logic                      s_rready;
    logic                      periph_rvalid;
    logic [31:0]               periph_rdata;
    logic                      periph_err;
    logic [IrqN-1:0]           irq;
    logic                      nmi;
    logic                      dbg_req_valid;
    ib_dbg_req_t               dbg_req;
    logic                      dbg_rsp_ready;
    logic                      wdt_cfg_busy;
    logic                      wdt_kick_busy;
    logic                      wdt_err_valid;
    ib_err_event_t             wdt_err;
    ib_fault_pkg::ib_wdt_exp_t wdt_exp;
    logic                      ls_page_present;
    ib_reg_rsp_t               ls_page_rsp;
    logic                      ls_err_valid;
    ib_err_event_t             ls_err;
  } cplx_in_t;

  // Outputs of a complex.
  typedef struct packed {
    axi_ax_t                   i_ar;
    logic                      i_arvalid;
    logic                      i_rready;
    axi_ax_t                   d_aw;
    logic                      d_awvalid;
    axi_w_t                    d_w;
    logic                      d_wvalid;
    logic                      d_bready;
    axi_ax_t                   d_ar;
    logic                      d_arvalid;
    logic                      d_rready;
    logic                      s_awready;
    logic                      s_wready;
    axi_b_t                    s_b;
    logic                      s_bvalid;
    logic                      s_arready;
    axi_r_t                    s_r;
    logic                      s_rvalid;
    logic                      periph_req;
    logic                      periph_we;
    logic [31:0]               periph_addr;
    logic [3:0]                periph_be;
    logic [31:0]               periph_wdata;
    logic                      dbg_req_ready;
    logic                      dbg_rsp_valid;
    ib_dbg_rsp_t               dbg_rsp;
    logic                      dbg_core_up;
    ib_fault_pkg::ib_wdt_cfg_t wdt_cfg;
    logic                      wdt_cfg_write;
    logic                      wdt_kick;
    logic                      fault;
    logic                      safe_state;
    logic                      reset_req;
    logic                      ls_page_valid;
    ib_reg_req_t               ls_page_req;
    ib_retire_t [1:0]          retire;
    logic                      irq_ack;
    logic [6:0]                irq_ack_id;
    logic [4:0]                irq_ack_cause;
    logic                      nmi_ack;
    logic                      exc_ack;
    logic                      mret;
  } cplx_out_t;

  // Compare groups (ib_ls_pkg::ib_ls_group_e): widths, and the widest one.
  localparam int unsigned AxW = $bits(axi_ax_t);
  localparam int unsigned GwAxiI = AxW + 2;
  localparam int unsigned GwAxiD = 2 * AxW + $bits(axi_w_t) + 5;
  localparam int unsigned GwAxiS = $bits(axi_b_t) + $bits(axi_r_t) + 5;
  localparam int unsigned GwPeriph = 71 + $bits(ib_reg_req_t);
  localparam int unsigned GwDebug = $bits(ib_dbg_rsp_t) + 3;
  localparam int unsigned GwIrq = 16;
  localparam int unsigned GwFault = $bits(ib_fault_pkg::ib_wdt_cfg_t) + 5;
  localparam int unsigned GwRetire = 2 * $bits(ib_retire_t);
  localparam int unsigned CmpW = GwRetire > GwAxiD ? GwRetire : GwAxiD;

  if (GwAxiI > CmpW || GwAxiS > CmpW || GwPeriph > CmpW || GwDebug > CmpW || GwIrq > CmpW
      || GwFault > CmpW)
  begin : g_chk_cmp_w
    $error("ib_top_ls: a compare group is wider than CmpW");
  end

  typedef logic [LsGroups-1:0][CmpW-1:0] cmp_t;

  // A retirement slot under its kind, each field under its own qualifier: the destination and
  // its value under rd_we, the data access under mem_valid (write data under mem_we, read data
  // without it), cause under an exception or interrupt, tval under an exception, nmi under an
  // interrupt.
  function automatic ib_retire_t ret_masked(ib_retire_t r);
    ib_retire_t m;
    m = '0;
    if (r.kind != RET_NONE) begin
      m.kind    = r.kind;
      m.pc      = r.pc;
      m.insn    = r.insn;
      m.priv    = r.priv;
      m.next_pc = r.next_pc;
      m.rd_we   = r.rd_we;
      if (r.rd_we) begin
        m.rd       = r.rd;
        m.rd_wdata = r.rd_wdata;
      end
      m.mem_valid = r.mem_valid;
      if (r.mem_valid) begin
        m.mem_we   = r.mem_we;
        m.mem_addr = r.mem_addr;
        m.mem_be   = r.mem_be;
        if (r.mem_we) begin
          m.mem_wdata = r.mem_wdata;
        end else begin
          m.mem_rdata = r.mem_rdata;
        end
      end
      if (r.kind == RET_EXC || r.kind == RET_INTR) begin
        m.cause = r.cause;
      end
      if (r.kind == RET_EXC) begin
        m.tval = r.tval;
      end
      if (r.kind == RET_INTR) begin
        m.nmi = r.nmi;
      end
    end
    return m;
  endfunction

  // Compare-group vectors of a complex's outputs: payloads under their valids, so that a payload
  // register that is not reset compares only once it has been loaded.
  function automatic cmp_t cmp_groups(cplx_out_t o);
    cmp_t       g;
    ib_retire_t r0;
    ib_retire_t r1;
    g = '0;
    r0 = ret_masked(o.retire[0]);
    r1 = ret_masked(o.retire[1]);
    g[LSG_AXI_I] = CmpW'({o.i_arvalid, o.i_arvalid ? o.i_ar : '0, o.i_rready});
    g[LSG_AXI_D] = CmpW'({
      o.d_awvalid,
      o.d_awvalid ? o.d_aw : '0,
      o.d_wvalid,
      o.d_wvalid ? o.d_w : '0,
      o.d_bready,
      o.d_arvalid,
      o.d_arvalid ? o.d_ar : '0,
      o.d_rready
    });
    g[LSG_AXI_S] = CmpW'({
      o.s_awready,
      o.s_wready,
      o.s_arready,
      o.s_bvalid,
      o.s_bvalid ? o.s_b : '0,
      o.s_rvalid,
      o.s_rvalid ? o.s_r : '0
    });
    g[LSG_PERIPH] = CmpW'({
      o.periph_req,
      o.periph_req ? {o.periph_we, o.periph_addr, o.periph_be, o.periph_wdata} : '0,
      o.ls_page_valid,
      o.ls_page_valid ? o.ls_page_req : '0
    });
    g[LSG_DEBUG] = CmpW'({
      o.dbg_req_ready, o.dbg_rsp_valid, o.dbg_rsp_valid ? o.dbg_rsp : '0, o.dbg_core_up
    });
    g[LSG_IRQ] = CmpW'({
      o.irq_ack, o.irq_ack ? {o.irq_ack_id, o.irq_ack_cause} : 12'h0, o.nmi_ack, o.exc_ack, o.mret
    });
    g[LSG_FAULT] = CmpW'({
      o.fault, o.safe_state, o.reset_req, o.wdt_cfg, o.wdt_cfg_write, o.wdt_kick
    });
    g[LSG_RETIRE] = CmpW'({r1, r0});
    return g;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Port sets
  // ---------------------------------------------------------------------------------------------
  cplx_in_t  [1:0]           src_in;  // what shell k and port set k give complex k
  cplx_in_t  [1:0]           cpl_in;  // what complex k takes
  cplx_out_t [1:0]           cpl_out;  // what complex k drives
  cplx_out_t [1:0]           ps_out;  // what port set k and shell k see
  logic      [1:0]           ps_rst_n;
  logic      [1:0]           ps_fetch_enable;
  logic      [1:0][IrqN-1:0] ps_irq;
  logic      [1:0]           ps_nmi;
  logic      [1:0]           ps_wdt_clk;
  logic      [1:0]           ps_wdt_rst_n;

  assign ps_rst_n                = {p1_rst_ni, p0_rst_ni};
  assign ps_fetch_enable         = {p1_fetch_enable_i, p0_fetch_enable_i};
  assign ps_irq                  = {p1_irq_i, p0_irq_i};
  assign ps_nmi                  = {p1_nmi_i, p0_nmi_i};
  assign ps_wdt_clk              = {p1_wdt_clk_i, p0_wdt_clk_i};
  assign ps_wdt_rst_n            = {p1_wdt_rst_ni, p0_wdt_rst_ni};

  // Port set 0
  assign src_in[0].boot_addr     = p0_boot_addr_i;
  assign p0_m_axi_i_arid_o       = ps_out[0].i_ar.id;
  assign p0_m_axi_i_araddr_o     = ps_out[0].i_ar.addr;
  assign p0_m_axi_i_arlen_o      = ps_out[0].i_ar.len;
  assign p0_m_axi_i_arsize_o     = ps_out[0].i_ar.size;
  assign p0_m_axi_i_arburst_o    = ps_out[0].i_ar.burst;
  assign p0_m_axi_i_arlock_o     = ps_out[0].i_ar.lock;
  assign p0_m_axi_i_arcache_o    = ps_out[0].i_ar.cache;
  assign p0_m_axi_i_arprot_o     = ps_out[0].i_ar.prot;
  assign p0_m_axi_i_arqos_o      = ps_out[0].i_ar.qos;
  assign p0_m_axi_i_arvalid_o    = ps_out[0].i_arvalid;
  assign src_in[0].i_arready     = p0_m_axi_i_arready_i;
  assign src_in[0].i_r.id        = p0_m_axi_i_rid_i;
  assign src_in[0].i_r.data      = p0_m_axi_i_rdata_i;
  assign src_in[0].i_r.resp      = p0_m_axi_i_rresp_i;
  assign src_in[0].i_r.last      = p0_m_axi_i_rlast_i;
  assign src_in[0].i_rvalid      = p0_m_axi_i_rvalid_i;
  assign p0_m_axi_i_rready_o     = ps_out[0].i_rready;
  assign p0_m_axi_d_awid_o       = ps_out[0].d_aw.id;
  assign p0_m_axi_d_awaddr_o     = ps_out[0].d_aw.addr;
  assign p0_m_axi_d_awlen_o      = ps_out[0].d_aw.len;
  assign p0_m_axi_d_awsize_o     = ps_out[0].d_aw.size;
  assign p0_m_axi_d_awburst_o    = ps_out[0].d_aw.burst;
  assign p0_m_axi_d_awlock_o     = ps_out[0].d_aw.lock;
  assign p0_m_axi_d_awcache_o    = ps_out[0].d_aw.cache;
  assign p0_m_axi_d_awprot_o     = ps_out[0].d_aw.prot;
  assign p0_m_axi_d_awqos_o      = ps_out[0].d_aw.qos;
  assign p0_m_axi_d_awvalid_o    = ps_out[0].d_awvalid;
  assign src_in[0].d_awready     = p0_m_axi_d_awready_i;
  assign p0_m_axi_d_wdata_o      = ps_out[0].d_w.data;
  assign p0_m_axi_d_wstrb_o      = ps_out[0].d_w.strb;
  assign p0_m_axi_d_wlast_o      = ps_out[0].d_w.last;
  assign p0_m_axi_d_wvalid_o     = ps_out[0].d_wvalid;
  assign src_in[0].d_wready      = p0_m_axi_d_wready_i;
  assign src_in[0].d_b.id        = p0_m_axi_d_bid_i;
  assign src_in[0].d_b.resp      = p0_m_axi_d_bresp_i;
  assign src_in[0].d_bvalid      = p0_m_axi_d_bvalid_i;
  assign p0_m_axi_d_bready_o     = ps_out[0].d_bready;
  assign p0_m_axi_d_arid_o       = ps_out[0].d_ar.id;
  assign p0_m_axi_d_araddr_o     = ps_out[0].d_ar.addr;
  assign p0_m_axi_d_arlen_o      = ps_out[0].d_ar.len;
  assign p0_m_axi_d_arsize_o     = ps_out[0].d_ar.size;
  assign p0_m_axi_d_arburst_o    = ps_out[0].d_ar.burst;
  assign p0_m_axi_d_arlock_o     = ps_out[0].d_ar.lock;
  assign p0_m_axi_d_arcache_o    = ps_out[0].d_ar.cache;
  assign p0_m_axi_d_arprot_o     = ps_out[0].d_ar.prot;
  assign p0_m_axi_d_arqos_o      = ps_out[0].d_ar.qos;
  assign p0_m_axi_d_arvalid_o    = ps_out[0].d_arvalid;
  assign src_in[0].d_arready     = p0_m_axi_d_arready_i;
  assign src_in[0].d_r.id        = p0_m_axi_d_rid_i;
  assign src_in[0].d_r.data      = p0_m_axi_d_rdata_i;
  assign src_in[0].d_r.resp      = p0_m_axi_d_rresp_i;
  assign src_in[0].d_r.last      = p0_m_axi_d_rlast_i;
  assign src_in[0].d_rvalid      = p0_m_axi_d_rvalid_i;
  assign p0_m_axi_d_rready_o     = ps_out[0].d_rready;
  assign src_in[0].s_aw.id       = p0_s_axi_awid_i;
  assign src_in[0].s_aw.addr     = p0_s_axi_awaddr_i;
  assign src_in[0].s_aw.len      = p0_s_axi_awlen_i;
  assign src_in[0].s_aw.size     = p0_s_axi_awsize_i;
  assign src_in[0].s_aw.burst    = p0_s_axi_awburst_i;
  assign src_in[0].s_aw.lock     = p0_s_axi_awlock_i;
  assign src_in[0].s_aw.cache    = p0_s_axi_awcache_i;
  assign src_in[0].s_aw.prot     = p0_s_axi_awprot_i;
  assign src_in[0].s_aw.qos      = p0_s_axi_awqos_i;
  assign src_in[0].s_awvalid     = p0_s_axi_awvalid_i;
  assign p0_s_axi_awready_o      = ps_out[0].s_awready;
  assign src_in[0].s_w.data      = p0_s_axi_wdata_i;
  assign src_in[0].s_w.strb      = p0_s_axi_wstrb_i;
  assign src_in[0].s_w.last      = p0_s_axi_wlast_i;
  assign src_in[0].s_wvalid      = p0_s_axi_wvalid_i;
  assign p0_s_axi_wready_o       = ps_out[0].s_wready;
  assign p0_s_axi_bid_o          = ps_out[0].s_b.id;
  assign p0_s_axi_bresp_o        = ps_out[0].s_b.resp;
  assign p0_s_axi_bvalid_o       = ps_out[0].s_bvalid;
  assign src_in[0].s_bready      = p0_s_axi_bready_i;
  assign src_in[0].s_ar.id       = p0_s_axi_arid_i;
  assign src_in[0].s_ar.addr     = p0_s_axi_araddr_i;
  assign src_in[0].s_ar.len      = p0_s_axi_arlen_i;
  assign src_in[0].s_ar.size     = p0_s_axi_arsize_i;
  assign src_in[0].s_ar.burst    = p0_s_axi_arburst_i;
  assign src_in[0].s_ar.lock     = p0_s_axi_arlock_i;
  assign src_in[0].s_ar.cache    = p0_s_axi_arcache_i;
  assign src_in[0].s_ar.prot     = p0_s_axi_arprot_i;
  assign src_in[0].s_ar.qos      = p0_s_axi_arqos_i;
  assign src_in[0].s_arvalid     = p0_s_axi_arvalid_i;
  assign p0_s_axi_arready_o      = ps_out[0].s_arready;
  assign p0_s_axi_rid_o          = ps_out[0].s_r.id;
  assign p0_s_axi_rdata_o        = ps_out[0].s_r.data;
  assign p0_s_axi_rresp_o        = ps_out[0].s_r.resp;
  assign p0_s_axi_rlast_o        = ps_out[0].s_r.last;
  assign p0_s_axi_rvalid_o       = ps_out[0].s_rvalid;
  assign src_in[0].s_rready      = p0_s_axi_rready_i;
  assign p0_periph_req_o         = ps_out[0].periph_req;
  assign p0_periph_we_o          = ps_out[0].periph_we;
  assign p0_periph_addr_o        = ps_out[0].periph_addr;
  assign p0_periph_be_o          = ps_out[0].periph_be;
  assign p0_periph_wdata_o       = ps_out[0].periph_wdata;
  assign src_in[0].periph_rvalid = p0_periph_rvalid_i;
  assign src_in[0].periph_rdata  = p0_periph_rdata_i;
  assign src_in[0].periph_err    = p0_periph_err_i;
  assign p0_fault_o              = ps_out[0].fault;
  assign p0_safe_state_o         = ps_out[0].safe_state;
  assign p0_reset_req_o          = ps_out[0].reset_req;

  // Port set 1
  assign src_in[1].boot_addr     = p1_boot_addr_i;
  assign p1_m_axi_i_arid_o       = ps_out[1].i_ar.id;
  assign p1_m_axi_i_araddr_o     = ps_out[1].i_ar.addr;
  assign p1_m_axi_i_arlen_o      = ps_out[1].i_ar.len;
  assign p1_m_axi_i_arsize_o     = ps_out[1].i_ar.size;
  assign p1_m_axi_i_arburst_o    = ps_out[1].i_ar.burst;
  assign p1_m_axi_i_arlock_o     = ps_out[1].i_ar.lock;
  assign p1_m_axi_i_arcache_o    = ps_out[1].i_ar.cache;
  assign p1_m_axi_i_arprot_o     = ps_out[1].i_ar.prot;
  assign p1_m_axi_i_arqos_o      = ps_out[1].i_ar.qos;
  assign p1_m_axi_i_arvalid_o    = ps_out[1].i_arvalid;
  assign src_in[1].i_arready     = p1_m_axi_i_arready_i;
  assign src_in[1].i_r.id        = p1_m_axi_i_rid_i;
  assign src_in[1].i_r.data      = p1_m_axi_i_rdata_i;
  assign src_in[1].i_r.resp      = p1_m_axi_i_rresp_i;
  assign src_in[1].i_r.last      = p1_m_axi_i_rlast_i;
  assign src_in[1].i_rvalid      = p1_m_axi_i_rvalid_i;
  assign p1_m_axi_i_rready_o     = ps_out[1].i_rready;
  assign p1_m_axi_d_awid_o       = ps_out[1].d_aw.id;
  assign p1_m_axi_d_awaddr_o     = ps_out[1].d_aw.addr;
  assign p1_m_axi_d_awlen_o      = ps_out[1].d_aw.len;
  assign p1_m_axi_d_awsize_o     = ps_out[1].d_aw.size;
  assign p1_m_axi_d_awburst_o    = ps_out[1].d_aw.burst;
  assign p1_m_axi_d_awlock_o     = ps_out[1].d_aw.lock;
  assign p1_m_axi_d_awcache_o    = ps_out[1].d_aw.cache;
  assign p1_m_axi_d_awprot_o     = ps_out[1].d_aw.prot;
  assign p1_m_axi_d_awqos_o      = ps_out[1].d_aw.qos;
  assign p1_m_axi_d_awvalid_o    = ps_out[1].d_awvalid;
  assign src_in[1].d_awready     = p1_m_axi_d_awready_i;
  assign p1_m_axi_d_wdata_o      = ps_out[1].d_w.data;
  assign p1_m_axi_d_wstrb_o      = ps_out[1].d_w.strb;
  assign p1_m_axi_d_wlast_o      = ps_out[1].d_w.last;
  assign p1_m_axi_d_wvalid_o     = ps_out[1].d_wvalid;
  assign src_in[1].d_wready      = p1_m_axi_d_wready_i;
  assign src_in[1].d_b.id        = p1_m_axi_d_bid_i;
  assign src_in[1].d_b.resp      = p1_m_axi_d_bresp_i;
  assign src_in[1].d_bvalid      = p1_m_axi_d_bvalid_i;
  assign p1_m_axi_d_bready_o     = ps_out[1].d_bready;
  assign p1_m_axi_d_arid_o       = ps_out[1].d_ar.id;
  assign p1_m_axi_d_araddr_o     = ps_out[1].d_ar.addr;
  assign p1_m_axi_d_arlen_o      = ps_out[1].d_ar.len;
  assign p1_m_axi_d_arsize_o     = ps_out[1].d_ar.size;
  assign p1_m_axi_d_arburst_o    = ps_out[1].d_ar.burst;
  assign p1_m_axi_d_arlock_o     = ps_out[1].d_ar.lock;
  assign p1_m_axi_d_arcache_o    = ps_out[1].d_ar.cache;
  assign p1_m_axi_d_arprot_o     = ps_out[1].d_ar.prot;
  assign p1_m_axi_d_arqos_o      = ps_out[1].d_ar.qos;
  assign p1_m_axi_d_arvalid_o    = ps_out[1].d_arvalid;
  assign src_in[1].d_arready     = p1_m_axi_d_arready_i;
  assign src_in[1].d_r.id        = p1_m_axi_d_rid_i;
  assign src_in[1].d_r.data      = p1_m_axi_d_rdata_i;
  assign src_in[1].d_r.resp      = p1_m_axi_d_rresp_i;
  assign src_in[1].d_r.last      = p1_m_axi_d_rlast_i;
  assign src_in[1].d_rvalid      = p1_m_axi_d_rvalid_i;
  assign p1_m_axi_d_rready_o     = ps_out[1].d_rready;
  assign src_in[1].s_aw.id       = p1_s_axi_awid_i;
  assign src_in[1].s_aw.addr     = p1_s_axi_awaddr_i;
  assign src_in[1].s_aw.len      = p1_s_axi_awlen_i;
  assign src_in[1].s_aw.size     = p1_s_axi_awsize_i;
  assign src_in[1].s_aw.burst    = p1_s_axi_awburst_i;
  assign src_in[1].s_aw.lock     = p1_s_axi_awlock_i;
  assign src_in[1].s_aw.cache    = p1_s_axi_awcache_i;
  assign src_in[1].s_aw.prot     = p1_s_axi_awprot_i;
  assign src_in[1].s_aw.qos      = p1_s_axi_awqos_i;
  assign src_in[1].s_awvalid     = p1_s_axi_awvalid_i;
  assign p1_s_axi_awready_o      = ps_out[1].s_awready;
  assign src_in[1].s_w.data      = p1_s_axi_wdata_i;
  assign src_in[1].s_w.strb      = p1_s_axi_wstrb_i;
  assign src_in[1].s_w.last      = p1_s_axi_wlast_i;
  assign src_in[1].s_wvalid      = p1_s_axi_wvalid_i;
  assign p1_s_axi_wready_o       = ps_out[1].s_wready;
  assign p1_s_axi_bid_o          = ps_out[1].s_b.id;
  assign p1_s_axi_bresp_o        = ps_out[1].s_b.resp;
  assign p1_s_axi_bvalid_o       = ps_out[1].s_bvalid;
  assign src_in[1].s_bready      = p1_s_axi_bready_i;
  assign src_in[1].s_ar.id       = p1_s_axi_arid_i;
  assign src_in[1].s_ar.addr     = p1_s_axi_araddr_i;
  assign src_in[1].s_ar.len      = p1_s_axi_arlen_i;
  assign src_in[1].s_ar.size     = p1_s_axi_arsize_i;
  assign src_in[1].s_ar.burst    = p1_s_axi_arburst_i;
  assign src_in[1].s_ar.lock     = p1_s_axi_arlock_i;
  assign src_in[1].s_ar.cache    = p1_s_axi_arcache_i;
  assign src_in[1].s_ar.prot     = p1_s_axi_arprot_i;
  assign src_in[1].s_ar.qos      = p1_s_axi_arqos_i;
  assign src_in[1].s_arvalid     = p1_s_axi_arvalid_i;
  assign p1_s_axi_arready_o      = ps_out[1].s_arready;
  assign p1_s_axi_rid_o          = ps_out[1].s_r.id;
  assign p1_s_axi_rdata_o        = ps_out[1].s_r.data;
  assign p1_s_axi_rresp_o        = ps_out[1].s_r.resp;
  assign p1_s_axi_rlast_o        = ps_out[1].s_r.last;
  assign p1_s_axi_rvalid_o       = ps_out[1].s_rvalid;
  assign src_in[1].s_rready      = p1_s_axi_rready_i;
  assign p1_periph_req_o         = ps_out[1].periph_req;
  assign p1_periph_we_o          = ps_out[1].periph_we;
  assign p1_periph_addr_o        = ps_out[1].periph_addr;
  assign p1_periph_be_o          = ps_out[1].periph_be;
  assign p1_periph_wdata_o       = ps_out[1].periph_wdata;
  assign src_in[1].periph_rvalid = p1_periph_rvalid_i;
  assign src_in[1].periph_rdata  = p1_periph_rdata_i;
  assign src_in[1].periph_err    = p1_periph_err_i;
  assign p1_fault_o              = ps_out[1].fault;
  assign p1_safe_state_o         = ps_out[1].safe_state;
  assign p1_reset_req_o          = ps_out[1].reset_req;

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
    ib_shell #(
        .Cfg(Cfg)
    ) u_shell (
        .clk_i              (clk_i),
        .rst_ni             (ps_rst_n[k]),
        .fetch_enable_i     (ps_fetch_enable[k]),
        .irq_i              (ps_irq[k]),
        .nmi_i              (ps_nmi[k]),
        .dbg_pclk_i         (dbg_pclk_i),
        .dbg_presetn_i      (dbg_presetn_i),
        .dbg_psel_i         (apb_psel[k]),
        .dbg_penable_i      (dbg_penable_i),
        .dbg_paddr_i        (dbg_paddr_i[11:0]),
        .dbg_pwrite_i       (dbg_pwrite_i),
        .dbg_pwdata_i       (dbg_pwdata_i),
        .dbg_pstrb_i        (dbg_pstrb_i),
        .dbg_pprot_i        (dbg_pprot_i),
        .dbg_pready_o       (apb_pready[k]),
        .dbg_prdata_o       (apb_prdata[k]),
        .dbg_pslverr_o      (apb_pslverr[k]),
        .wdt_clk_i          (ps_wdt_clk[k]),
        .wdt_rst_ni         (ps_wdt_rst_n[k]),
        .rst_core_no        (src_in[k].rst_core_n),
        .rst_dbg_core_no    (src_in[k].rst_dbg_core_n),
        .fetch_enable_sync_o(src_in[k].fetch_enable),
        .irq_sync_o         (src_in[k].irq),
        .nmi_sync_o         (src_in[k].nmi),
        .dbg_req_valid_o    (src_in[k].dbg_req_valid),
        .dbg_req_o          (src_in[k].dbg_req),
        .dbg_req_ready_i    (ps_out[k].dbg_req_ready),
        .dbg_rsp_valid_i    (ps_out[k].dbg_rsp_valid),
        .dbg_rsp_i          (ps_out[k].dbg_rsp),
        .dbg_rsp_ready_o    (src_in[k].dbg_rsp_ready),
        .dbg_core_up_i      (ps_out[k].dbg_core_up),
        .wdt_cfg_i          (ps_out[k].wdt_cfg),
        .wdt_cfg_write_i    (ps_out[k].wdt_cfg_write),
        .wdt_kick_i         (ps_out[k].wdt_kick),
        .wdt_cfg_busy_o     (src_in[k].wdt_cfg_busy),
        .wdt_kick_busy_o    (src_in[k].wdt_kick_busy),
        .wdt_err_valid_o    (src_in[k].wdt_err_valid),
        .wdt_err_o          (src_in[k].wdt_err),
        .wdt_exp_o          (src_in[k].wdt_exp)
    );

    // Hart IDs hart_id_i and hart_id_i + 1; the lockstep page and the lockstep event (complex 0
    // only; complex 1 takes complex 0's in lock mode).
    assign src_in[k].hart_id         = hart_id_i + 32'(k);
    assign src_in[k].ls_page_present = 1'b1;
    assign src_in[k].ls_page_rsp     = ls_page_rsp[k];
    assign src_in[k].ls_err_valid    = (k == 0) && ls_ev_valid;
    assign src_in[k].ls_err          = (k == 0) ? ls_ev : '0;

    ib_complex #(
        .Cfg(Cfg)
    ) u_complex (
        .clk_i              (clk_i),
        .rst_core_ni        (cpl_in[k].rst_core_n),
        .rst_dbg_core_ni    (cpl_in[k].rst_dbg_core_n),
        .hart_id_i          (cpl_in[k].hart_id),
        .boot_addr_i        (cpl_in[k].boot_addr),
        .fetch_enable_sync_i(cpl_in[k].fetch_enable),
        .m_axi_i_arid_o     (cpl_out[k].i_ar.id),
        .m_axi_i_araddr_o   (cpl_out[k].i_ar.addr),
        .m_axi_i_arlen_o    (cpl_out[k].i_ar.len),
        .m_axi_i_arsize_o   (cpl_out[k].i_ar.size),
        .m_axi_i_arburst_o  (cpl_out[k].i_ar.burst),
        .m_axi_i_arlock_o   (cpl_out[k].i_ar.lock),
        .m_axi_i_arcache_o  (cpl_out[k].i_ar.cache),
        .m_axi_i_arprot_o   (cpl_out[k].i_ar.prot),
        .m_axi_i_arqos_o    (cpl_out[k].i_ar.qos),
        .m_axi_i_arvalid_o  (cpl_out[k].i_arvalid),
        .m_axi_i_arready_i  (cpl_in[k].i_arready),
        .m_axi_i_rid_i      (cpl_in[k].i_r.id),
        .m_axi_i_rdata_i    (cpl_in[k].i_r.data),
        .m_axi_i_rresp_i    (cpl_in[k].i_r.resp),
        .m_axi_i_rlast_i    (cpl_in[k].i_r.last),
        .m_axi_i_rvalid_i   (cpl_in[k].i_rvalid),
        .m_axi_i_rready_o   (cpl_out[k].i_rready),
        .m_axi_d_awid_o     (cpl_out[k].d_aw.id),
        .m_axi_d_awaddr_o   (cpl_out[k].d_aw.addr),
        .m_axi_d_awlen_o    (cpl_out[k].d_aw.len),
        .m_axi_d_awsize_o   (cpl_out[k].d_aw.size),
        .m_axi_d_awburst_o  (cpl_out[k].d_aw.burst),
        .m_axi_d_awlock_o   (cpl_out[k].d_aw.lock),
        .m_axi_d_awcache_o  (cpl_out[k].d_aw.cache),
        .m_axi_d_awprot_o   (cpl_out[k].d_aw.prot),
        .m_axi_d_awqos_o    (cpl_out[k].d_aw.qos),
        .m_axi_d_awvalid_o  (cpl_out[k].d_awvalid),
        .m_axi_d_awready_i  (cpl_in[k].d_awready),
        .m_axi_d_wdata_o    (cpl_out[k].d_w.data),
        .m_axi_d_wstrb_o    (cpl_out[k].d_w.strb),
        .m_axi_d_wlast_o    (cpl_out[k].d_w.last),
        .m_axi_d_wvalid_o   (cpl_out[k].d_wvalid),
        .m_axi_d_wready_i   (cpl_in[k].d_wready),
        .m_axi_d_bid_i      (cpl_in[k].d_b.id),
        .m_axi_d_bresp_i    (cpl_in[k].d_b.resp),
        .m_axi_d_bvalid_i   (cpl_in[k].d_bvalid),
        .m_axi_d_bready_o   (cpl_out[k].d_bready),
        .m_axi_d_arid_o     (cpl_out[k].d_ar.id),
        .m_axi_d_araddr_o   (cpl_out[k].d_ar.addr),
        .m_axi_d_arlen_o    (cpl_out[k].d_ar.len),
        .m_axi_d_arsize_o   (cpl_out[k].d_ar.size),
        .m_axi_d_arburst_o  (cpl_out[k].d_ar.burst),
        .m_axi_d_arlock_o   (cpl_out[k].d_ar.lock),
        .m_axi_d_arcache_o  (cpl_out[k].d_ar.cache),
        .m_axi_d_arprot_o   (cpl_out[k].d_ar.prot),
        .m_axi_d_arqos_o    (cpl_out[k].d_ar.qos),
        .m_axi_d_arvalid_o  (cpl_out[k].d_arvalid),
        .m_axi_d_arready_i  (cpl_in[k].d_arready),
        .m_axi_d_rid_i      (cpl_in[k].d_r.id),
        .m_axi_d_rdata_i    (cpl_in[k].d_r.data),
        .m_axi_d_rresp_i    (cpl_in[k].d_r.resp),
        .m_axi_d_rlast_i    (cpl_in[k].d_r.last),
        .m_axi_d_rvalid_i   (cpl_in[k].d_rvalid),
        .m_axi_d_rready_o   (cpl_out[k].d_rready),
        .s_axi_awid_i       (cpl_in[k].s_aw.id),
        .s_axi_awaddr_i     (cpl_in[k].s_aw.addr),
        .s_axi_awlen_i      (cpl_in[k].s_aw.len),
        .s_axi_awsize_i     (cpl_in[k].s_aw.size),
        .s_axi_awburst_i    (cpl_in[k].s_aw.burst),
        .s_axi_awlock_i     (cpl_in[k].s_aw.lock),
        .s_axi_awcache_i    (cpl_in[k].s_aw.cache),
        .s_axi_awprot_i     (cpl_in[k].s_aw.prot),
        .s_axi_awqos_i      (cpl_in[k].s_aw.qos),
        .s_axi_awvalid_i    (cpl_in[k].s_awvalid),
        .s_axi_awready_o    (cpl_out[k].s_awready),
        .s_axi_wdata_i      (cpl_in[k].s_w.data),
        .s_axi_wstrb_i      (cpl_in[k].s_w.strb),
        .s_axi_wlast_i      (cpl_in[k].s_w.last),
        .s_axi_wvalid_i     (cpl_in[k].s_wvalid),
        .s_axi_wready_o     (cpl_out[k].s_wready),
        .s_axi_bid_o        (cpl_out[k].s_b.id),
        .s_axi_bresp_o      (cpl_out[k].s_b.resp),
        .s_axi_bvalid_o     (cpl_out[k].s_bvalid),
        .s_axi_bready_i     (cpl_in[k].s_bready),
        .s_axi_arid_i       (cpl_in[k].s_ar.id),
        .s_axi_araddr_i     (cpl_in[k].s_ar.addr),
        .s_axi_arlen_i      (cpl_in[k].s_ar.len),
        .s_axi_arsize_i     (cpl_in[k].s_ar.size),
        .s_axi_arburst_i    (cpl_in[k].s_ar.burst),
        .s_axi_arlock_i     (cpl_in[k].s_ar.lock),
        .s_axi_arcache_i    (cpl_in[k].s_ar.cache),
        .s_axi_arprot_i     (cpl_in[k].s_ar.prot),
        .s_axi_arqos_i      (cpl_in[k].s_ar.qos),
        .s_axi_arvalid_i    (cpl_in[k].s_arvalid),
        .s_axi_arready_o    (cpl_out[k].s_arready),
        .s_axi_rid_o        (cpl_out[k].s_r.id),
        .s_axi_rdata_o      (cpl_out[k].s_r.data),
        .s_axi_rresp_o      (cpl_out[k].s_r.resp),
        .s_axi_rlast_o      (cpl_out[k].s_r.last),
        .s_axi_rvalid_o     (cpl_out[k].s_rvalid),
        .s_axi_rready_i     (cpl_in[k].s_rready),
        .periph_req_o       (cpl_out[k].periph_req),
        .periph_we_o        (cpl_out[k].periph_we),
        .periph_addr_o      (cpl_out[k].periph_addr),
        .periph_be_o        (cpl_out[k].periph_be),
        .periph_wdata_o     (cpl_out[k].periph_wdata),
        .periph_rvalid_i    (cpl_in[k].periph_rvalid),
        .periph_rdata_i     (cpl_in[k].periph_rdata),
        .periph_err_i       (cpl_in[k].periph_err),
        .irq_sync_i         (cpl_in[k].irq),
        .nmi_sync_i         (cpl_in[k].nmi),
        .dbg_req_valid_i    (cpl_in[k].dbg_req_valid),
        .dbg_req_i          (cpl_in[k].dbg_req),
        .dbg_req_ready_o    (cpl_out[k].dbg_req_ready),
        .dbg_rsp_valid_o    (cpl_out[k].dbg_rsp_valid),
        .dbg_rsp_o          (cpl_out[k].dbg_rsp),
        .dbg_rsp_ready_i    (cpl_in[k].dbg_rsp_ready),
        .dbg_core_up_o      (cpl_out[k].dbg_core_up),
        .wdt_cfg_o          (cpl_out[k].wdt_cfg),
        .wdt_cfg_write_o    (cpl_out[k].wdt_cfg_write),
        .wdt_kick_o         (cpl_out[k].wdt_kick),
        .wdt_cfg_busy_i     (cpl_in[k].wdt_cfg_busy),
        .wdt_kick_busy_i    (cpl_in[k].wdt_kick_busy),
        .wdt_err_valid_i    (cpl_in[k].wdt_err_valid),
        .wdt_err_i          (cpl_in[k].wdt_err),
        .wdt_exp_i          (cpl_in[k].wdt_exp),
        .fault_o            (cpl_out[k].fault),
        .safe_state_o       (cpl_out[k].safe_state),
        .reset_req_o        (cpl_out[k].reset_req),
        .ls_page_present_i  (cpl_in[k].ls_page_present),
        .ls_page_valid_o    (cpl_out[k].ls_page_valid),
        .ls_page_req_o      (cpl_out[k].ls_page_req),
        .ls_page_rsp_i      (cpl_in[k].ls_page_rsp),
        .ls_err_valid_i     (cpl_in[k].ls_err_valid),
        .ls_err_i           (cpl_in[k].ls_err),
        .retire_o           (cpl_out[k].retire),
        .irq_ack_o          (cpl_out[k].irq_ack),
        .irq_ack_id_o       (cpl_out[k].irq_ack_id),
        .irq_ack_cause_o    (cpl_out[k].irq_ack_cause),
        .nmi_ack_o          (cpl_out[k].nmi_ack),
        .exc_ack_o          (cpl_out[k].exc_ack),
        .mret_o             (cpl_out[k].mret)
    );
  end

  // Complex 1 takes complex 0's inputs, delayed, in lock mode. The delay line is not reset: until
  // it has been filled after complex 0's core reset (line_full), complex 1's resets are also
  // asserted with complex 0's, so they hold from power-on; a debug reset alone arrives delayed.
  cplx_in_t chk_in;
  logic     line_full;

  assign cpl_in[0] = src_in[0];

  always_comb begin
    if (lock) begin
      cpl_in[1]                = chk_in;
      cpl_in[1].rst_core_n     = chk_in.rst_core_n && (src_in[0].rst_core_n || line_full);
      cpl_in[1].rst_dbg_core_n = chk_in.rst_dbg_core_n && (src_in[0].rst_dbg_core_n || line_full);
    end else begin
      cpl_in[1] = src_in[1];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lockstep unit
  // ---------------------------------------------------------------------------------------------
  cmp_t main_cmp;
  cmp_t chk_cmp;

  assign main_cmp = cmp_groups(cpl_out[0]);
  assign chk_cmp  = cmp_groups(cpl_out[1]);

  ib_lockstep #(
      .Cfg    (Cfg),
      .LsDelay(LsDelay),
      .CmpW   (CmpW),
      .in_t   (cplx_in_t)
  ) u_lockstep (
      .clk_i      (clk_i),
      .rst_ni     (src_in[0].rst_core_n),
      .ls_lock_i  (ls_lock_i),
      .lock_o     (lock),
      .line_full_o(line_full),
      .main_in_i  (src_in[0]),
      .chk_in_o   (chk_in),
      .main_cmp_i (main_cmp),
      .chk_cmp_i  (chk_cmp),
      .reg_valid_i({cpl_out[1].ls_page_valid, cpl_out[0].ls_page_valid}),
      .reg_req_i  ({cpl_out[1].ls_page_req, cpl_out[0].ls_page_req}),
      .reg_rsp_o  (ls_page_rsp),
      .ls_err_o   (ls_err),
      .err_valid_o(ls_ev_valid),
      .err_o      (ls_ev)
  );

endmodule : ib_top_ls
