// ib_iside: instruction-side subsystem of the complex: the I-side L1 (ib_icache_l1: the I-cache
// with the coherent L1 interface of doc/coherence.rst as its memory side, ReadOnce fills and
// ReadNoSnoop uncached fetches) and, unless CohPorts, the bridge of that interface to the AXI4
// instruction master (ib_icoh_axi_bridge around ib_axi_imaster), with the m_axi_i pins. With
// CohPorts (the cluster) the request and response channels are the coh_* ports, the m_axi_i
// pins are driven inactive and no timeout is detected here (the L2's AXI master does that);
// the unused port set is tied off by the instantiating module.
// Fetch port: that of ib_icache (req_valid_i/gnt_o in one cycle, responses in grant order at
// least one cycle after the grant, flush_i abandons the requests not answered; the following
// block of a used double grant with the response or as the next one); dbl_gnt_o comes
// combinationally from the request's address and registers, gnt_o and idle_o from registers.
// AXI4: AR and R only; ARVALID and the AR fields come from registers (the master's AR FIFO
// head), RREADY is always high. Coherent ports: the L1's request (combinational from its fill
// buffers' registers) and response (taken in every cycle).
// Error events: the I-cache's per way, the master's per detector (bus error, timeout per ID;
// none with CohPorts).
`include "ib_axi_typedef.svh"
`include "ib_coh_typedef.svh"

module ib_iside
  import ib_pkg::*;
  import ib_pmp_pkg::ib_pmp_entry_t;
#(
    parameter  ib_cfg_t     Cfg        = IbCfgDefault,
    parameter  type         imem_req_t = ib_pkg::ib_imem_req_t,
    parameter  type         mem_rsp_t  = ib_pkg::ib_mem_rsp_t,
    parameter  type         ar_chan_t  = `IB_AXI_AX_T(Cfg.AxiIdWidth),
    parameter  type         r_chan_t   = `IB_AXI_R_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    // Coherent ports instead of the AXI4 instruction master (the two-core cluster)
    parameter  bit          CohPorts   = 1'b0,
    // Coherent channel payloads (ib_coh_typedef.svh): IDs Cfg.AxiIdWidth
    parameter  type         coh_req_t  = `IB_COH_REQ_T(Cfg.AxiIdWidth),
    parameter  type         coh_rsp_t  = `IB_COH_RSP_T(Cfg.AxiIdWidth, Cfg.AxiDataWidth),
    localparam int unsigned AxiDw      = Cfg.AxiDataWidth,
    localparam int unsigned AxiIw      = Cfg.AxiIdWidth,
    localparam int unsigned PmpW       = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1,
    localparam int unsigned IcDets     = IbErrIcDets,
    localparam int unsigned MDets      = IbErrAxiIDets
) (
    // Clock and reset
    input  logic                       clk_i,              // clock
    input  logic                       rst_ni,             // reset, active low
    // Fetch port
    input  logic                       req_valid_i,        // block request
    input  imem_req_t                  req_i,
    input  logic                       req_dbl_i,          // next block too
    input  logic                       req_dbl_use_i,      // and it is used
    input  logic                       req_deny_i,         // PMP: not executable
    output logic                       gnt_o,              // request taken
    output logic                       dbl_gnt_o,          // both blocks taken
    input  logic                       flush_i,            // drop the requests
    output logic                       rsp_valid_o,        // response
    output mem_rsp_t                   rsp_o,
    output mem_rsp_t                   rsp_hi_o,           // following block
    output logic                       rsp_hi_valid_o,     // rsp_hi_o holds it
    output logic                       idle_o,             // no request held
    // Speculation and PMP state of the core
    input  logic                       nonspec_i,          // nothing older
    input  ib_pmp_entry_t [  PmpW-1:0] pmp_entry_i,        // PMP entries
    // Cache control and status
    input  ib_cache_ctl_t              ctl_i,              // enable, maintenance
    input  ib_pma_t                    pma_i,              // memory attribute regions
    output logic                       busy_o,             // walk or invalidate
    // AXI4 instruction master: read address and read data channels
    output logic          [ AxiIw-1:0] m_axi_i_arid_o,
    output logic          [      31:0] m_axi_i_araddr_o,
    output logic          [       7:0] m_axi_i_arlen_o,
    output logic          [       2:0] m_axi_i_arsize_o,
    output logic          [       1:0] m_axi_i_arburst_o,
    output logic                       m_axi_i_arlock_o,
    output logic          [       3:0] m_axi_i_arcache_o,
    output logic          [       2:0] m_axi_i_arprot_o,
    output logic          [       3:0] m_axi_i_arqos_o,
    output logic                       m_axi_i_arvalid_o,
    input  logic                       m_axi_i_arready_i,
    input  logic          [ AxiIw-1:0] m_axi_i_rid_i,
    input  logic          [ AxiDw-1:0] m_axi_i_rdata_i,
    input  logic          [       1:0] m_axi_i_rresp_i,
    input  logic                       m_axi_i_rlast_i,
    input  logic                       m_axi_i_rvalid_i,
    output logic                       m_axi_i_rready_o,
    // Coherent L1 interface (CohPorts; doc/coherence.rst): request and response
    output logic                       coh_req_valid_o,
    output coh_req_t                   coh_req_o,
    input  logic                       coh_req_ready_i,
    input  logic                       coh_rsp_valid_i,
    input  coh_rsp_t                   coh_rsp_i,
    output logic                       coh_rsp_ready_o,
    // Timeout limit and injection (fault collector)
    input  logic          [      31:0] timeout_limit_i,    // AXI_TIMEOUT
    input  logic                       timeout_force_i,    // next one expires
    // Error events
    output logic          [IcDets-1:0] ic_err_valid_o,     // parity, per way
    output ib_err_event_t [IcDets-1:0] ic_err_o,
    output logic          [ MDets-1:0] axi_err_valid_o,    // master, per detector
    output ib_err_event_t [ MDets-1:0] axi_err_o,
    // Performance events (registered)
    output logic                       perf_miss_o,        // demand miss
    output logic                       perf_fill_wait_o,   // L waits for a fill
    // Error injection: tag parity flip on the next allocation
    input  logic                       inject_arm_i,
    output logic                       inject_done_o
);

  localparam int unsigned NumIds = 2 ** ib_icache_pkg::IcAxiIdW;

  // Coherent L1 interface between the L1 and the bridge
  logic                  coh_req_valid;
  coh_req_t              coh_req;
  logic                  coh_req_ready;
  logic                  coh_rsp_valid;
  coh_rsp_t              coh_rsp;
  logic                  coh_rsp_ready;
  logic     [NumIds-1:0] expire;
  logic     [NumIds-1:0] quarantine;
  ar_chan_t              ar;
  r_chan_t               r;

  ib_icache_l1 #(
      .Cfg       (Cfg),
      .imem_req_t(imem_req_t),
      .mem_rsp_t (mem_rsp_t),
      .coh_req_t (coh_req_t),
      .coh_rsp_t (coh_rsp_t)
  ) u_l1 (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .req_valid_i         (req_valid_i),
      .req_i               (req_i),
      .req_dbl_i           (req_dbl_i),
      .req_dbl_use_i       (req_dbl_use_i),
      .req_deny_i          (req_deny_i),
      .gnt_o               (gnt_o),
      .dbl_gnt_o           (dbl_gnt_o),
      .flush_i             (flush_i),
      .rsp_valid_o         (rsp_valid_o),
      .rsp_o               (rsp_o),
      .rsp_hi_o            (rsp_hi_o),
      .rsp_hi_valid_o      (rsp_hi_valid_o),
      .idle_o              (idle_o),
      .nonspec_i           (nonspec_i),
      .pmp_entry_i         (pmp_entry_i),
      .ctl_i               (ctl_i),
      .pma_i               (pma_i),
      .busy_o              (busy_o),
      .coh_req_valid_o     (coh_req_valid),
      .coh_req_o           (coh_req),
      .coh_req_ready_i     (coh_req_ready),
      .coh_rsp_valid_i     (coh_rsp_valid),
      .coh_rsp_i           (coh_rsp),
      .coh_rsp_ready_o     (coh_rsp_ready),
      .coh_rsp_expire_i    (expire),
      .coh_rsp_quarantine_i(quarantine),
      .err_valid_o         (ic_err_valid_o),
      .err_o               (ic_err_o),
      .perf_miss_o         (perf_miss_o),
      .perf_fill_wait_o    (perf_fill_wait_o),
      .inject_arm_i        (inject_arm_i),
      .inject_done_o       (inject_done_o)
  );

  if (!CohPorts) begin : g_bridge
    // AXI4 instruction master; the coherent ports are not used.
    always_comb begin
      r      = '0;
      r.id   = m_axi_i_rid_i;
      r.data = m_axi_i_rdata_i;
      r.resp = m_axi_i_rresp_i;
      r.last = m_axi_i_rlast_i;
    end

    ib_icoh_axi_bridge #(
        .Cfg      (Cfg),
        .coh_req_t(coh_req_t),
        .coh_rsp_t(coh_rsp_t),
        .ar_chan_t(ar_chan_t),
        .r_chan_t (r_chan_t)
    ) u_bridge (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .req_valid_i     (coh_req_valid),
        .req_i           (coh_req),
        .req_ready_o     (coh_req_ready),
        .rsp_valid_o     (coh_rsp_valid),
        .rsp_o           (coh_rsp),
        .rsp_ready_i     (coh_rsp_ready),
        .rsp_expire_o    (expire),
        .rsp_quarantine_o(quarantine),
        .ar_valid_o      (m_axi_i_arvalid_o),
        .ar_o            (ar),
        .ar_ready_i      (m_axi_i_arready_i),
        .r_valid_i       (m_axi_i_rvalid_i),
        .r_i             (r),
        .r_ready_o       (m_axi_i_rready_o),
        .timeout_limit_i (timeout_limit_i),
        .timeout_force_i (timeout_force_i),
        .err_valid_o     (axi_err_valid_o),
        .err_o           (axi_err_o)
    );

    assign coh_req_valid_o = 1'b0;
    assign coh_req_o       = '0;
    assign coh_rsp_ready_o = 1'b0;

    logic unused_coh;
    assign unused_coh = ^{coh_req_ready_i, coh_rsp_valid_i, coh_rsp_i};
  end else begin : g_coh
    // Coherent ports (the cluster's L2); the AXI4 instruction master is not used. No timeout is
    // detected here: no ID expires or is quarantined, and there are no master error events.
    assign coh_req_valid_o   = coh_req_valid;
    assign coh_req_o         = coh_req;
    assign coh_req_ready     = coh_req_ready_i;
    assign coh_rsp_valid     = coh_rsp_valid_i;
    assign coh_rsp           = coh_rsp_i;
    assign coh_rsp_ready_o   = coh_rsp_ready;
    assign expire            = '0;
    assign quarantine        = '0;
    assign axi_err_valid_o   = '0;
    assign axi_err_o         = '0;

    assign ar                = '0;
    assign r                 = '0;
    assign m_axi_i_arvalid_o = 1'b0;
    assign m_axi_i_rready_o  = 1'b0;

    logic unused_axi;
    assign unused_axi = ^{m_axi_i_arready_i, m_axi_i_rid_i, m_axi_i_rdata_i, m_axi_i_rresp_i,
                          m_axi_i_rlast_i, m_axi_i_rvalid_i, timeout_limit_i, timeout_force_i,
                          r};
  end

  assign m_axi_i_arid_o    = ar.id;
  assign m_axi_i_araddr_o  = ar.addr;
  assign m_axi_i_arlen_o   = ar.len;
  assign m_axi_i_arsize_o  = ar.size;
  assign m_axi_i_arburst_o = ar.burst;
  assign m_axi_i_arlock_o  = ar.lock;
  assign m_axi_i_arcache_o = ar.cache;
  assign m_axi_i_arprot_o  = ar.prot;
  assign m_axi_i_arqos_o   = ar.qos;

`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  // A response answers a request held in the I-cache (idle_o is registered).
  a_rsp_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !idle_o)
  else $error("ib_iside: response with no request held");
  a_hi_with_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_hi_valid_o |-> rsp_valid_o)
  else $error("ib_iside: following block without a response");
  a_ar_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {m_axi_i_arvalid_o, m_axi_i_rready_o}
  ))
  else $error("ib_iside: AXI control unknown");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_iside
