// ib_tb: top-level testbench of ib_top (with IB_TB_LS: of ib_top_ls behind ib_tb_ls_wrap, with
// the lockstep checker and fault injector, and port set 1's interfaces for split mode).
// Generates the core (425 MHz), debug (100 MHz) and watchdog (50 MHz) clocks, instantiates the
// DUT with the build's configuration and connects every port to an interface (AXI ports through
// the 64-bit interface, padded in channel); observes the core through ib_probe_if (paths in
// ib_tb_paths.svh); runs the test named by +TEST=<name>. The protocol checkers are bound to ib_top by ib_top_bind.sv.
`include "ib_tb_paths.svh"

module ib_tb;

  timeunit 1ps; timeprecision 1ps;

  import ib_pkg::*;

  localparam ib_cfg_t Cfg = IbCfgDefault;
  localparam int unsigned AxiDw = Cfg.AxiDataWidth;
  localparam int unsigned AxiSw = AxiDw / 8;
  localparam int unsigned IrqN = Cfg.IrqSources;
  localparam int unsigned CoreHalfPs = 1176;  // 2.353 ns period (rounded to 2.352 ns)
  localparam int unsigned DbgHalfPs = 5000;
  localparam int unsigned WdtHalfPs = 10000;

  // ---------------------------------------------------------------------------------------------
  // Clocks and interfaces
  // ---------------------------------------------------------------------------------------------
  logic clk = 1'b0;
  logic dbg_clk = 1'b0;
  logic wdt_clk = 1'b0;

  // After the first half period the core and debug clocks follow their interfaces' period_ps,
  // which a test may change (other clock ratios); core_cr.hold stops the core clock (APB
  // timeout). Half periods of whole picoseconds.
  initial begin
    #(CoreHalfPs);
    forever begin
      if (core_cr.hold !== 1'b1) clk = ~clk;
      #(core_cr.period_ps / 2);
    end
  end
  initial begin
    #(DbgHalfPs);
    forever begin
      dbg_clk = ~dbg_clk;
      #(dbg_cr.period_ps / 2);
    end
  end
  // The watchdog clock starts at a phase against the core clock drawn from the test's seed
  // (+verilator+seed+<n>), without taking a number from the simulator's random stream, so the
  // other random choices of a test do not change. Its first rising edge comes within one period,
  // before the core reset is first released, so that the watchdog domain's flops see their reset
  // applied at a clock edge (a reset that starts low gives no edge in simulation).
  initial begin
    int unsigned seed = 0;
    int unsigned phase;
    void'($value$plusargs("verilator+seed+%d", seed));
    phase = (seed * 32'd2654435761) % (2 * WdtHalfPs);
    $display("[tb] wdt_clk phase %0d ps", phase);
    #(phase * 1ps);
    forever begin
      wdt_clk = 1'b1;
      #(WdtHalfPs);
      wdt_clk = 1'b0;
      #(WdtHalfPs);
    end
  end

  ib_clk_rst_if core_cr (.clk(clk));
  ib_clk_rst_if dbg_cr (.clk(dbg_clk));
  ib_clk_rst_if wdt_cr (.clk(wdt_clk));
  ib_axi_if axi_i_if (
      .clk  (clk),
      .rst_n(core_cr.rst_n)
  );
  ib_axi_if axi_d_if (
      .clk  (clk),
      .rst_n(core_cr.rst_n)
  );
  ib_axi_if axi_s_if (
      .clk  (clk),
      .rst_n(core_cr.rst_n)
  );
  ib_periph_if periph_if (
      .clk  (clk),
      .rst_n(core_cr.rst_n)
  );
  ib_irq_if irq_if (
      .clk  (clk),
      .rst_n(core_cr.rst_n)
  );
  ib_apb_if apb_if (
      .pclk   (dbg_clk),
      .presetn(dbg_cr.rst_n)
  );
  ib_probe_if probe_if (
      .clk  (clk),
      .rst_n(core_cr.rst_n)
  );
  ib_tcm_bd_if bd_if ();
  ib_dc_bd_if dc_bd_if ();
  ib_dc_probe_if dc_probe_if (
      .clk  (clk),
      .rst_n(core_cr.rst_n)
  );
  ib_fault_if fault_if (
      .clk    (clk),
      .rst_n  (core_cr.rst_n),
      .wdt_clk(wdt_clk)
  );
  ib_ic_bd_if ic_bd_if ();
  ib_tcm_wr_if tcm_wr_if (
      .clk  (clk),
      .rst_n(core_cr.rst_n)
  );
  ib_ls_if ls_if (.clk(clk));
  logic p1_rst_n;  // port set 1's core reset (IB_TB_LS build; port set 0's otherwise)
  ib_axi_if axi_s1_if (
      .clk  (clk),
      .rst_n(p1_rst_n)
  );
`ifdef IB_TB_LS
  // Port set 1 (split mode): its own core and watchdog resets on the shared clocks, AXI ports,
  // peripheral port, interrupts, complex 1's probes and TCM backdoor. dbg_nc_cr and apb1_if are
  // not connected: the debug port and its reset are shared and stay port set 0's.
  ib_clk_rst_if core1_cr (.clk(clk));
  ib_clk_rst_if wdt1_cr (.clk(wdt_clk));
  ib_clk_rst_if dbg_nc_cr (.clk(dbg_clk));
  ib_axi_if axi_i1_if (
      .clk  (clk),
      .rst_n(p1_rst_n)
  );
  ib_axi_if axi_d1_if (
      .clk  (clk),
      .rst_n(p1_rst_n)
  );
  ib_periph_if periph1_if (
      .clk  (clk),
      .rst_n(p1_rst_n)
  );
  ib_irq_if irq1_if (
      .clk  (clk),
      .rst_n(p1_rst_n)
  );
  ib_apb_if apb1_if (
      .pclk   (dbg_clk),
      .presetn(dbg_nc_cr.rst_n)
  );
  ib_probe_if probe1_if (
      .clk  (clk),
      .rst_n(p1_rst_n)
  );
  ib_tcm_bd_if bd1_if ();
  ib_dc_probe_if dc_probe1_if (
      .clk  (clk),
      .rst_n(p1_rst_n)
  );
  ib_fault_if fault1_if (
      .clk    (clk),
      .rst_n  (p1_rst_n),
      .wdt_clk(wdt_clk)
  );
  assign p1_rst_n = core1_cr.rst_n;
`else
  assign p1_rst_n = core_cr.rst_n;
`endif

  initial begin
    core_cr.period_ps   = 2 * CoreHalfPs;
    dbg_cr.period_ps    = 2 * DbgHalfPs;
    wdt_cr.period_ps    = 2 * WdtHalfPs;
    axi_i_if.bus_bytes  = AxiSw;
    axi_d_if.bus_bytes  = AxiSw;
    axi_s_if.bus_bytes  = AxiSw;
    axi_s1_if.bus_bytes = AxiSw;
    irq_if.num_src      = IrqN;
  end

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  logic [AxiDw-1:0] d_wdata;
  logic [AxiSw-1:0] d_wstrb;
  logic [AxiDw-1:0] s_rdata;

  assign axi_d_if.wdata = 64'(d_wdata);
  assign axi_d_if.wstrb = 8'(d_wstrb);
  assign axi_s_if.rdata = 64'(s_rdata);

`ifdef IB_TB_LS
  // Split mode from +LS_SPLIT, static from time 0 (the mode is sampled in the core reset).
  logic [AxiDw-1:0] s1_rdata;

  initial begin
    ls_if.split    = $test$plusargs("LS_SPLIT");
    ls_if.dbg_sel1 = 1'b0;
    // The backdoor writes reach both complexes in lock mode, one each in split mode.
    bd_if.cplx     = ls_if.split ? 2'b01 : 2'b11;
    bd1_if.cplx    = 2'b10;
  end

  assign axi_s1_if.rdata = 64'(s1_rdata);
`endif

  `IB_TB_DUT_MODULE #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk),
      .rst_ni            (core_cr.rst_n),
      .hart_id_i         (probe_if.hart_id),
      .boot_addr_i       (probe_if.boot_addr),
      .fetch_enable_i    (probe_if.fetch_enable),
      .m_axi_i_arid_o    (axi_i_if.arid),
      .m_axi_i_araddr_o  (axi_i_if.araddr),
      .m_axi_i_arlen_o   (axi_i_if.arlen),
      .m_axi_i_arsize_o  (axi_i_if.arsize),
      .m_axi_i_arburst_o (axi_i_if.arburst),
      .m_axi_i_arlock_o  (axi_i_if.arlock),
      .m_axi_i_arcache_o (axi_i_if.arcache),
      .m_axi_i_arprot_o  (axi_i_if.arprot),
      .m_axi_i_arqos_o   (axi_i_if.arqos),
      .m_axi_i_arvalid_o (axi_i_if.arvalid),
      .m_axi_i_arready_i (axi_i_if.arready),
      .m_axi_i_rid_i     (axi_i_if.rid),
      .m_axi_i_rdata_i   (axi_i_if.rdata[AxiDw-1:0]),
      .m_axi_i_rresp_i   (axi_i_if.rresp),
      .m_axi_i_rlast_i   (axi_i_if.rlast),
      .m_axi_i_rvalid_i  (axi_i_if.rvalid),
      .m_axi_i_rready_o  (axi_i_if.rready),
      .m_axi_d_awid_o    (axi_d_if.awid),
      .m_axi_d_awaddr_o  (axi_d_if.awaddr),
      .m_axi_d_awlen_o   (axi_d_if.awlen),
      .m_axi_d_awsize_o  (axi_d_if.awsize),
      .m_axi_d_awburst_o (axi_d_if.awburst),
      .m_axi_d_awlock_o  (axi_d_if.awlock),
      .m_axi_d_awcache_o (axi_d_if.awcache),
      .m_axi_d_awprot_o  (axi_d_if.awprot),
      .m_axi_d_awqos_o   (axi_d_if.awqos),
      .m_axi_d_awvalid_o (axi_d_if.awvalid),
      .m_axi_d_awready_i (axi_d_if.awready),
      .m_axi_d_wdata_o   (d_wdata),
      .m_axi_d_wstrb_o   (d_wstrb),
      .m_axi_d_wlast_o   (axi_d_if.wlast),
      .m_axi_d_wvalid_o  (axi_d_if.wvalid),
      .m_axi_d_wready_i  (axi_d_if.wready),
      .m_axi_d_bid_i     (axi_d_if.bid),
      .m_axi_d_bresp_i   (axi_d_if.bresp),
      .m_axi_d_bvalid_i  (axi_d_if.bvalid),
      .m_axi_d_bready_o  (axi_d_if.bready),
      .m_axi_d_arid_o    (axi_d_if.arid),
      .m_axi_d_araddr_o  (axi_d_if.araddr),
      .m_axi_d_arlen_o   (axi_d_if.arlen),
      .m_axi_d_arsize_o  (axi_d_if.arsize),
      .m_axi_d_arburst_o (axi_d_if.arburst),
      .m_axi_d_arlock_o  (axi_d_if.arlock),
      .m_axi_d_arcache_o (axi_d_if.arcache),
      .m_axi_d_arprot_o  (axi_d_if.arprot),
      .m_axi_d_arqos_o   (axi_d_if.arqos),
      .m_axi_d_arvalid_o (axi_d_if.arvalid),
      .m_axi_d_arready_i (axi_d_if.arready),
      .m_axi_d_rid_i     (axi_d_if.rid),
      .m_axi_d_rdata_i   (axi_d_if.rdata[AxiDw-1:0]),
      .m_axi_d_rresp_i   (axi_d_if.rresp),
      .m_axi_d_rlast_i   (axi_d_if.rlast),
      .m_axi_d_rvalid_i  (axi_d_if.rvalid),
      .m_axi_d_rready_o  (axi_d_if.rready),
      .s_axi_awid_i      (axi_s_if.awid),
      .s_axi_awaddr_i    (axi_s_if.awaddr),
      .s_axi_awlen_i     (axi_s_if.awlen),
      .s_axi_awsize_i    (axi_s_if.awsize),
      .s_axi_awburst_i   (axi_s_if.awburst),
      .s_axi_awlock_i    (axi_s_if.awlock),
      .s_axi_awcache_i   (axi_s_if.awcache),
      .s_axi_awprot_i    (axi_s_if.awprot),
      .s_axi_awqos_i     (axi_s_if.awqos),
      .s_axi_awvalid_i   (axi_s_if.awvalid),
      .s_axi_awready_o   (axi_s_if.awready),
      .s_axi_wdata_i     (axi_s_if.wdata[AxiDw-1:0]),
      .s_axi_wstrb_i     (axi_s_if.wstrb[AxiSw-1:0]),
      .s_axi_wlast_i     (axi_s_if.wlast),
      .s_axi_wvalid_i    (axi_s_if.wvalid),
      .s_axi_wready_o    (axi_s_if.wready),
      .s_axi_bid_o       (axi_s_if.bid),
      .s_axi_bresp_o     (axi_s_if.bresp),
      .s_axi_bvalid_o    (axi_s_if.bvalid),
      .s_axi_bready_i    (axi_s_if.bready),
      .s_axi_arid_i      (axi_s_if.arid),
      .s_axi_araddr_i    (axi_s_if.araddr),
      .s_axi_arlen_i     (axi_s_if.arlen),
      .s_axi_arsize_i    (axi_s_if.arsize),
      .s_axi_arburst_i   (axi_s_if.arburst),
      .s_axi_arlock_i    (axi_s_if.arlock),
      .s_axi_arcache_i   (axi_s_if.arcache),
      .s_axi_arprot_i    (axi_s_if.arprot),
      .s_axi_arqos_i     (axi_s_if.arqos),
      .s_axi_arvalid_i   (axi_s_if.arvalid),
      .s_axi_arready_o   (axi_s_if.arready),
      .s_axi_rid_o       (axi_s_if.rid),
      .s_axi_rdata_o     (s_rdata),
      .s_axi_rresp_o     (axi_s_if.rresp),
      .s_axi_rlast_o     (axi_s_if.rlast),
      .s_axi_rvalid_o    (axi_s_if.rvalid),
      .s_axi_rready_i    (axi_s_if.rready),
      .periph_req_o      (periph_if.req),
      .periph_we_o       (periph_if.we),
      .periph_addr_o     (periph_if.addr),
      .periph_be_o       (periph_if.be),
      .periph_wdata_o    (periph_if.wdata),
      .periph_rvalid_i   (periph_if.rvalid),
      .periph_rdata_i    (periph_if.rdata),
      .periph_err_i      (periph_if.err),
      .irq_i             (irq_if.irq[IrqN-1:0]),
      .nmi_i             (irq_if.nmi),
      .dbg_pclk_i        (dbg_clk),
      .dbg_presetn_i     (dbg_cr.rst_n),
      .dbg_psel_i        (apb_if.psel),
      .dbg_penable_i     (apb_if.penable),
      .dbg_paddr_i       (apb_if.paddr),
      .dbg_pwrite_i      (apb_if.pwrite),
      .dbg_pwdata_i      (apb_if.pwdata),
      .dbg_pstrb_i       (apb_if.pstrb),
      .dbg_pprot_i       (apb_if.pprot),
      .dbg_pready_o      (apb_if.pready),
      .dbg_prdata_o      (apb_if.prdata),
      .dbg_pslverr_o     (apb_if.pslverr),
      .wdt_clk_i         (wdt_clk),
      .wdt_rst_ni        (wdt_cr.rst_n),
      .fault_o           (probe_if.fault),
      .safe_state_o      (probe_if.safe_state),
`ifdef IB_TB_LS
      .ls_split_i        (ls_if.split),
      .dbg_sel1_i        (ls_if.dbg_sel1),
      .p1_rst_ni         (core1_cr.rst_n),
      .p1_wdt_rst_ni     (wdt1_cr.rst_n),
      .p1_boot_addr_i    (probe1_if.boot_addr),
      .p1_fetch_enable_i (probe1_if.fetch_enable),
      .p1_axi_i          (axi_i1_if),
      .p1_axi_d          (axi_d1_if),
      .p1_periph         (periph1_if),
      .p1_irq            (irq1_if),
      .p1_fault_o        (probe1_if.fault),
      .p1_safe_state_o   (probe1_if.safe_state),
      .p1_reset_req_o    (probe1_if.reset_req),
      .p1_s_axi_awid_i   (axi_s1_if.awid),
      .p1_s_axi_awaddr_i (axi_s1_if.awaddr),
      .p1_s_axi_awlen_i  (axi_s1_if.awlen),
      .p1_s_axi_awsize_i (axi_s1_if.awsize),
      .p1_s_axi_awburst_i(axi_s1_if.awburst),
      .p1_s_axi_awlock_i (axi_s1_if.awlock),
      .p1_s_axi_awcache_i(axi_s1_if.awcache),
      .p1_s_axi_awprot_i (axi_s1_if.awprot),
      .p1_s_axi_awqos_i  (axi_s1_if.awqos),
      .p1_s_axi_awvalid_i(axi_s1_if.awvalid),
      .p1_s_axi_awready_o(axi_s1_if.awready),
      .p1_s_axi_wdata_i  (axi_s1_if.wdata[AxiDw-1:0]),
      .p1_s_axi_wstrb_i  (axi_s1_if.wstrb[AxiSw-1:0]),
      .p1_s_axi_wlast_i  (axi_s1_if.wlast),
      .p1_s_axi_wvalid_i (axi_s1_if.wvalid),
      .p1_s_axi_wready_o (axi_s1_if.wready),
      .p1_s_axi_bid_o    (axi_s1_if.bid),
      .p1_s_axi_bresp_o  (axi_s1_if.bresp),
      .p1_s_axi_bvalid_o (axi_s1_if.bvalid),
      .p1_s_axi_bready_i (axi_s1_if.bready),
      .p1_s_axi_arid_i   (axi_s1_if.arid),
      .p1_s_axi_araddr_i (axi_s1_if.araddr),
      .p1_s_axi_arlen_i  (axi_s1_if.arlen),
      .p1_s_axi_arsize_i (axi_s1_if.arsize),
      .p1_s_axi_arburst_i(axi_s1_if.arburst),
      .p1_s_axi_arlock_i (axi_s1_if.arlock),
      .p1_s_axi_arcache_i(axi_s1_if.arcache),
      .p1_s_axi_arprot_i (axi_s1_if.arprot),
      .p1_s_axi_arqos_i  (axi_s1_if.arqos),
      .p1_s_axi_arvalid_i(axi_s1_if.arvalid),
      .p1_s_axi_arready_o(axi_s1_if.arready),
      .p1_s_axi_rid_o    (axi_s1_if.rid),
      .p1_s_axi_rdata_o  (s1_rdata),
      .p1_s_axi_rresp_o  (axi_s1_if.rresp),
      .p1_s_axi_rlast_o  (axi_s1_if.rlast),
      .p1_s_axi_rvalid_o (axi_s1_if.rvalid),
      .p1_s_axi_rready_i (axi_s1_if.rready),
`endif
      .reset_req_o       (probe_if.reset_req)
  );

  // Split-lock pair (IB_TB_LS build): lockstep checks of every test, fault injection.
`ifdef IB_TB_LS
  // The widest compare group as the lockstep chapter lists them: the retirement port's two slots,
  // or the data master's AW and AR (ID, address 32, len 8, size 3, burst 2, lock, cache 4, prot 3,
  // qos 4), W (data, strobes, last) and five valids and readies.
  localparam int unsigned LsRetireW = 2 * $bits(ib_retire_t);
  localparam int unsigned LsAxiDW = 2 * (Cfg.AxiIdWidth + 57) + AxiDw + AxiSw + 1 + 5;
  localparam int unsigned LsCmpW = LsRetireW > LsAxiDW ? LsRetireW : LsAxiDW;

  ib_ls_checker #(
      .LsDelay(2),
      .CmpW   (LsCmpW)
  ) u_ls_checker (
      .clk_i       (clk),
      .rst_core_ni (`IB_TB_PAIR.src_in[0].rst_core_n),
      .ls_err_i    (`IB_TB_PAIR.ls_err_o),
      .split_i     (ls_if.split),
      .lock_i      (`IB_TB_PAIR.lock),
      .st_busy_i   (`IB_TB_PAIR.u_lockstep.u_ctrl.status[ib_ls_pkg::LsStBusy]),
      .st_done_i   (`IB_TB_PAIR.u_lockstep.u_ctrl.st_done_q),
      .st_fail_i   (`IB_TB_PAIR.u_lockstep.u_ctrl.fail_q),
      .st_seen_i   (`IB_TB_PAIR.u_lockstep.u_ctrl.st_seen_q),
      .err_groups_i(`IB_TB_PAIR.u_lockstep.u_ctrl.grp_q)
  );

  ib_ls_inject #(
      .LsDelay(2)
  ) u_ls_inject (
      .clk_i(clk),
      .ls   (ls_if)
  );
  // Complex 1 (split-mode tests): retirement port and core reset.
  assign ls_if.ret1   = `IB_TB_PAIR.g_core[1].u_core.u_complex.u_cpu.u_core.retire_o;
  assign ls_if.rst1_n = `IB_TB_PAIR.cpl_in[1].rst_core_n;
  assign ls_if.lock   = `IB_TB_PAIR.lock;
  // Complex 1's probes and the idle inputs of port set 1 (split mode)
  `include "ib_tb_ls_p1.svh"
`else
  initial ls_if.present = 1'b0;
`endif

  // Write channels of the read-only instruction master stay idle.
  assign axi_i_if.awvalid = 1'b0;
  assign axi_i_if.wvalid  = 1'b0;
  assign axi_i_if.bready  = 1'b0;

  // ---------------------------------------------------------------------------------------------
  // Probes into the core
  // ---------------------------------------------------------------------------------------------
  assign probe_if.retire  = `IB_TB_RETIRE;
`ifdef IB_TB_FP_IFACE
  for (genvar s = 0; s < 2; s++) begin : g_fp_ret
    assign probe_if.ret_frd_we[s]    = `IB_TB_RETIRE[s].frd_we;
    assign probe_if.ret_frd[s]       = `IB_TB_RETIRE[s].frd;
    assign probe_if.ret_frd_wdata[s] = `IB_TB_RETIRE[s].frd_wdata;
    assign probe_if.ret_fp_late[s]   = `IB_TB_RETIRE[s].fp_late;
    assign probe_if.ret_fp_tag[s]    = `IB_TB_RETIRE[s].fp_tag;
    assign probe_if.ret_fflags[s]    = `IB_TB_RETIRE[s].fflags;
  end
  assign probe_if.fp_done_valid  = `IB_TB_FP_DONE.valid;
  assign probe_if.fp_done_tag    = `IB_TB_FP_DONE.tag;
  assign probe_if.fp_done_frd    = `IB_TB_FP_DONE.frd;
  assign probe_if.fp_done_wdata  = `IB_TB_FP_DONE.frd_wdata;
  assign probe_if.fp_done_fflags = `IB_TB_FP_DONE.fflags;
`else
  assign probe_if.ret_frd_we     = '0;
  assign probe_if.ret_frd        = '0;
  assign probe_if.ret_frd_wdata  = '0;
  assign probe_if.ret_fp_late    = '0;
  assign probe_if.ret_fp_tag     = '0;
  assign probe_if.ret_fflags     = '0;
  assign probe_if.fp_done_valid  = 1'b0;
  assign probe_if.fp_done_tag    = '0;
  assign probe_if.fp_done_frd    = '0;
  assign probe_if.fp_done_wdata  = '0;
  assign probe_if.fp_done_fflags = '0;
`endif
  assign probe_if.dtcm_valid = `IB_TB_DTCM_VALID;
  assign probe_if.dtcm_gnt = `IB_TB_DTCM_GNT;
  assign probe_if.dtcm_addr = `IB_TB_DTCM_ADDR;
  assign probe_if.dtcm_drain_gnt = `IB_TB_DTCM_DRAIN_GNT;
  assign probe_if.drain_addr = `IB_TB_DRAIN_ADDR;
  assign probe_if.core_irq = `IB_TB_CORE_IRQ;
  assign probe_if.dma_wr_valid = `IB_TB_DMA_WR_VALID;
  assign probe_if.dma_wr_addr = `IB_TB_DMA_WR_ADDR;
  assign probe_if.dma_wr_err = `IB_TB_DMA_WR_ERR;
  assign probe_if.core_wait = {
    `IB_TB_CORE_GATED, `IB_TB_WAIT_DRAIN, `IB_TB_WAIT_AMO, `IB_TB_WAIT_DEV, `IB_TB_WAIT_DIV
  };
  assign probe_if.itcm_err_valid = `IB_TB_ITCM_ERR_VALID;
  assign probe_if.itcm_err = `IB_TB_ITCM_ERR;
  assign probe_if.dtcm_err_valid = `IB_TB_DTCM_ERR_VALID;
  assign probe_if.dtcm_err = `IB_TB_DTCM_ERR;
  assign probe_if.scrub_pass = `IB_TB_SCRUB_PASS;
  assign probe_if.scrub_valid = `IB_TB_SCRUB_VALID;
  assign probe_if.scrub_gnt = `IB_TB_SCRUB_GNT;
  assign probe_if.scrub_bank[0] = `IB_TB_SCRUB_REQ[0].addr[3];
  assign probe_if.scrub_bank[1] = `IB_TB_SCRUB_REQ[1].addr[3];
  assign probe_if.scrub_cnt = `IB_TB_SCRUB_CNT;
  // Fault collector
  assign fault_if.core_rst_n = `IB_TB_FAULT.rst_ni;
  assign fault_if.ev_valid = `IB_TB_FAULT.ev_valid;
  assign fault_if.ev = `IB_TB_FAULT.ev;
  assign fault_if.reg_valid = `IB_TB_FAULT.reg_valid_i;
  assign fault_if.reg_req = `IB_TB_FAULT.reg_req_i;
  assign fault_if.reg_rsp = `IB_TB_FAULT.reg_rsp_o;
  assign fault_if.retire_insn = `IB_TB_FAULT.retire_valid_i;
  assign fault_if.retire_pc = `IB_TB_FAULT.retire_pc_i;
  assign fault_if.fetch_enable = `IB_TB_FAULT.fetch_enable_i;
  assign fault_if.halted = `IB_TB_FAULT.halted_i;
  assign fault_if.wfi = `IB_TB_FAULT.wfi_i;
  assign fault_if.nmi_ack = `IB_TB_FAULT.nmi_ack_i;
  assign fault_if.nmi = `IB_TB_FAULT.nmi_o;
  assign fault_if.fault = `IB_TB_FAULT.fault_o;
  assign fault_if.safe_state = `IB_TB_FAULT.safe_state_o;
  assign fault_if.reset_req = `IB_TB_FAULT.reset_req_o;
  assign fault_if.axi_timeout_limit = `IB_TB_FAULT.axi_timeout_limit_o;
  assign fault_if.periph_timeout_limit = `IB_TB_FAULT.periph_timeout_limit_o;
  assign fault_if.inject = `IB_TB_FAULT.inject_o;
  assign fault_if.inject_ack = `IB_TB_FAULT.inject_ack_i;
  assign fault_if.w_rst_n = `IB_TB_WDT.rst_wdt_n;
  assign fault_if.w_cfg_valid = `IB_TB_WDT.w_cfg_valid;
  assign fault_if.w_cfg = `IB_TB_WDT.w_cfg_data;
  assign fault_if.w_kick = `IB_TB_WDT.w_kick;
  assign fault_if.local_valid = `IB_TB_LOCAL.req_valid_i;
  assign fault_if.local_req = `IB_TB_LOCAL.req_i;
  assign fault_if.local_rsp = `IB_TB_LOCAL.rsp_o;
  assign probe_if.imem_valid = `IB_TB_IMEM_VALID;
  assign probe_if.imem_addr = `IB_TB_IMEM_ADDR;
  assign probe_if.imem_gnt = `IB_TB_IMEM_GNT;
  assign probe_if.imem_rvalid = `IB_TB_IMEM_RVALID;
  assign probe_if.ic_err_valid = `IB_TB_IC_ERR_VALID;
  assign probe_if.ic_err = `IB_TB_IC_ERR;
  assign probe_if.im_err_valid = `IB_TB_IM_ERR_VALID;
  assign probe_if.im_err = `IB_TB_IM_ERR;
`ifdef IB_TB_DC_EVENTS
  assign dc_probe_if.connected     = 1'b1;
  assign dc_probe_if.dc_err_valid  = `IB_TB_DC_ERR_VALID;
  assign dc_probe_if.dc_err        = `IB_TB_DC_ERR;
  assign dc_probe_if.axi_err_valid = `IB_TB_AXI_D_ERR_VALID;
  assign dc_probe_if.axi_err       = `IB_TB_AXI_D_ERR;
`else
  assign dc_probe_if.connected     = 1'b0;
  assign dc_probe_if.dc_err_valid  = 1'b0;
  assign dc_probe_if.dc_err        = '0;
  assign dc_probe_if.axi_err_valid = 1'b0;
  assign dc_probe_if.axi_err       = '0;
`endif
  assign probe_if.dbg_halt_req   = `IB_TB_DBG_HALT_REQ;
  assign probe_if.dbg_resume_req = `IB_TB_DBG_RESUME_REQ;
  assign probe_if.dbg_halted     = `IB_TB_DBG_HALTED;
  assign probe_if.dbg_abs_busy   = `IB_TB_DBG_ABS_BUSY;
  assign probe_if.dbg_cause      = `IB_TB_DBG_CAUSE;
  assign probe_if.dbg_abs_start  = `IB_TB_DBG_ABS_REGS.start_q;
  assign probe_if.dbg_abs_kind   = `IB_TB_DBG_ABS_REGS.kind_q;
  assign probe_if.dbg_abs_size   = `IB_TB_DBG_ABS_REGS.size_q;
  assign probe_if.dbg_abs_err    = `IB_TB_DBG_ABS_REGS.err_q;
  for (genvar s = 0; s < 2; s++) begin : g_dbg_trig_probe
    logic [ib_pkg::IbDbgTriggers-1:0] load_kind;
    logic [ib_pkg::IbDbgTriggers-1:0] store_kind;
    for (genvar i = 0; i < ib_pkg::IbDbgTriggers; i++) begin : g_kind
      assign load_kind[i]  = `IB_TB_DBG_TRIG_CFG[i].load;
      assign store_kind[i] = `IB_TB_DBG_TRIG_CFG[i].store;
    end
    assign probe_if.dbg_trig_stop[s] = `IB_TB_DBG_TRIG_STOP(s) && |`IB_TB_DBG_WB_UOP(s).trig_hit;
    assign probe_if.dbg_trig_halt[s] = `IB_TB_DBG_WB_UOP(s).trig_halt;
    assign probe_if.dbg_trig_load[s] = |(
        `IB_TB_DBG_WB_UOP(s).trig_hit
        & load_kind) && (
        `IB_TB_DBG_WB_UOP(s).mem_op
        inside {ib_pkg::MEM_LOAD, ib_pkg::MEM_LR, ib_pkg::MEM_AMO});
    assign probe_if.dbg_trig_store[s] = |(
        `IB_TB_DBG_WB_UOP(s).trig_hit
        & store_kind) && (
        `IB_TB_DBG_WB_UOP(s).mem_op
        inside {ib_pkg::MEM_STORE, ib_pkg::MEM_SC, ib_pkg::MEM_AMO});
  end

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  initial begin
    ib_env_pkg::ib_tb_vifs     vifs = new();
    ib_tests_pkg::ib_test_base test;
    string                     name;
    vifs.core_cr = core_cr;
    vifs.dbg_cr  = dbg_cr;
    vifs.wdt_cr  = wdt_cr;
    vifs.axi_i   = axi_i_if;
    vifs.axi_d   = axi_d_if;
    vifs.axi_s   = axi_s_if;
    vifs.periph  = periph_if;
    vifs.irq     = irq_if;
    vifs.apb     = apb_if;
    vifs.probe   = probe_if;
    vifs.bd      = bd_if;
    vifs.dc      = dc_probe_if;
    vifs.dc_bd   = dc_bd_if;
    vifs.fault   = fault_if;
    vifs.ic_bd   = ic_bd_if;
    vifs.ls      = ls_if;
    vifs.axi_s1  = axi_s1_if;
    vifs.tcm_wr  = tcm_wr_if;
`ifdef IB_TB_LS
    vifs.p1         = new();
    vifs.p1.core_cr = core1_cr;
    vifs.p1.dbg_cr  = dbg_nc_cr;
    vifs.p1.wdt_cr  = wdt1_cr;
    vifs.p1.axi_i   = axi_i1_if;
    vifs.p1.axi_d   = axi_d1_if;
    vifs.p1.axi_s   = axi_s1_if;
    vifs.p1.periph  = periph1_if;
    vifs.p1.irq     = irq1_if;
    vifs.p1.apb     = apb1_if;
    vifs.p1.probe   = probe1_if;
    vifs.p1.bd      = bd1_if;
    vifs.p1.dc      = dc_probe1_if;
    vifs.p1.fault   = fault1_if;
    vifs.p1.ls      = ls_if;
    // Port set 1's resets are asserted from time 0 (ignored in lock mode).
    fork
      core1_cr.power_on();
      wdt1_cr.power_on();
      dbg_nc_cr.power_on();
    join_none
`endif
    if (!$value$plusargs("TEST=%s", name)) name = "idle";
    test = ib_tests_pkg::ib_test_select::create(name, vifs);
    if (test == null) begin
      $display("FAIL %s: unknown test", name);
      $fatal(1, "unknown test %s", name);
    end
    test.run();
  end

  // Core-local register block accesses for the interrupt-controller model
  assign irq_if.local_valid = `IB_TB_LREG_VALID;
  assign irq_if.local_addr  = `IB_TB_LREG_REQ.addr;
  assign irq_if.local_we    = `IB_TB_LREG_REQ.we;
  assign irq_if.local_be    = `IB_TB_LREG_REQ.be;
  assign irq_if.local_wdata = `IB_TB_LREG_REQ.wdata;
  assign irq_if.local_user  = `IB_TB_LREG_REQ.user;
  assign irq_if.local_rdata = `IB_TB_LREG_RSP.rdata;
  assign irq_if.local_err   = `IB_TB_LREG_RSP.err;

endmodule : ib_tb
