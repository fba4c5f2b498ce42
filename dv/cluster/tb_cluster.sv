// tb_cluster: bench of the two-core cluster ib_cluster (configuration of the build: ftl, or
// channel with IB_CFG_CHANNEL). Core clock 425 MHz, debug clock 100 MHz, watchdog clock 50 MHz.
// The L2's AXI4 master goes to the AXI memory-model slave of dv/agents/axi_mem through an
// ib_axi_if (the cluster issues IDs 0 to 13, so the interface's 4-bit IDs carry them; a higher
// ID sets id_hi_seen) with the AXI protocol checker on it. Per core: the TCM slave port idle
// (valids low, bready and rready high), the peripheral port answered one cycle after each
// request (read data zero, no error; requests are counted), interrupt pins and NMI from the
// test (low unless the program asks for pin interrupts). The debug APB port is driven by the
// test's APB master (ib_apb_driver on an ib_apb_if, dbg_paddr_i[12] from cl_if.dbg_core; idle
// unless the program asks for a debug sequence). Both cores' retirement ports, interrupt
// requests, debug-mode states and the L2's snoop handshakes are observed at the paths of
// ib_cl_paths.svh. The test (ib_cl_xtest, the base test ib_cl_test with the extended checks;
// ib_cl_ipc_test or ib_cl_rst_test by +CL_TEST) runs the program given by +PROG.
`include "ib_cl_paths.svh"

module tb_cluster;

  timeunit 1ps; timeprecision 1ps;

  import ib_pkg::*;

  localparam ib_cfg_t Cfg = IbCfgDefault;
  localparam int unsigned NC = 2;
  localparam int unsigned AxiDw = Cfg.AxiDataWidth;
  localparam int unsigned AxiSw = AxiDw / 8;
  localparam int unsigned AxiIw = Cfg.AxiIdWidth;
  localparam int unsigned MIw = ib_l2_pkg::L2AxiIdW;
  localparam int unsigned IrqN = Cfg.IrqSources;
  localparam int unsigned CoreHalfPs = 1176;  // 2.352 ns
  localparam int unsigned DbgHalfPs = 5000;
  localparam int unsigned WdtHalfPs = 10000;

  logic clk = 1'b0;
  logic dbg_clk = 1'b0;
  logic wdt_clk = 1'b0;

  always #(CoreHalfPs) clk = ~clk;
  always #(DbgHalfPs) dbg_clk = ~dbg_clk;
  always #(WdtHalfPs) wdt_clk = ~wdt_clk;

  ib_cl_if cl_if (.clk(clk));
  ib_axi_if axi_m_if (
      .clk  (clk),
      .rst_n(cl_if.rst_n)
  );

  initial axi_m_if.bus_bytes = AxiSw;

  ib_apb_if apb_if (
      .pclk   (dbg_clk),
      .presetn(cl_if.dbg_rst_n)
  );

  initial begin
    apb_if.psel    = 1'b0;
    apb_if.penable = 1'b0;
    apb_if.paddr   = '0;
    apb_if.pwrite  = 1'b0;
    apb_if.pwdata  = '0;
    apb_if.pstrb   = '0;
    apb_if.pprot   = '0;
    cl_if.dbg_core = 1'b0;
    cl_if.irq      = '{default: '0};
    cl_if.nmi      = '0;
  end

  logic [NC-1:0][IrqN-1:0] irq_pins;
  assign irq_pins[0] = cl_if.irq[0][IrqN-1:0];
  assign irq_pins[1] = cl_if.irq[1][IrqN-1:0];

  // ---------------------------------------------------------------------------------------------
  // AXI master of the L2 onto the 4-bit interface
  // ---------------------------------------------------------------------------------------------
  logic [  MIw-1:0] m_awid;
  logic [  MIw-1:0] m_arid;
  logic [AxiDw-1:0] m_wdata;
  logic [AxiSw-1:0] m_wstrb;

  assign axi_m_if.awid  = m_awid[3:0];
  assign axi_m_if.arid  = m_arid[3:0];
  assign axi_m_if.wdata = 64'(m_wdata);
  assign axi_m_if.wstrb = 8'(m_wstrb);

  initial cl_if.id_hi_seen = 1'b0;
  always @(posedge clk) begin
    if (cl_if.rst_n === 1'b1 && ((axi_m_if.awvalid === 1'b1 && m_awid[MIw-1:4] != '0) ||
                                 (axi_m_if.arvalid === 1'b1 && m_arid[MIw-1:4] != '0))) begin
      if (cl_if.id_hi_seen !== 1'b1) begin
        $display("[tb] cycle %0d: AXI ID above 15: AW %b id %h, AR %b id %h", cl_if.cycle,
                 axi_m_if.awvalid, m_awid, axi_m_if.arvalid, m_arid);
      end
      cl_if.id_hi_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Peripheral ports: an answer one cycle after each request
  // ---------------------------------------------------------------------------------------------
  logic [NC-1:0] periph_req;
  logic [NC-1:0] periph_rvalid;

  initial cl_if.periph_reqs = 0;
  always @(posedge clk) begin
    if (cl_if.rst_n !== 1'b1) begin
      periph_rvalid <= '0;
    end else begin
      periph_rvalid <= periph_req;
      for (int c = 0; c < NC; c++) begin
        if (periph_req[c] === 1'b1) cl_if.periph_reqs <= cl_if.periph_reqs + 1;
      end
    end
  end

  logic [NC-1:0][31:0] boot_addr;
  assign boot_addr[0] = cl_if.boot_addr[0];
  assign boot_addr[1] = cl_if.boot_addr[1];

  // ---------------------------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------------------------
  ib_cluster #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (cl_if.rst_n),
      .hart_id_i      (cl_if.hart_id),
      .boot_addr_i    (boot_addr),
      .fetch_enable_i (cl_if.fetch_enable),
      .m_axi_awid_o   (m_awid),
      .m_axi_awaddr_o (axi_m_if.awaddr),
      .m_axi_awlen_o  (axi_m_if.awlen),
      .m_axi_awsize_o (axi_m_if.awsize),
      .m_axi_awburst_o(axi_m_if.awburst),
      .m_axi_awlock_o (axi_m_if.awlock),
      .m_axi_awcache_o(axi_m_if.awcache),
      .m_axi_awprot_o (axi_m_if.awprot),
      .m_axi_awqos_o  (axi_m_if.awqos),
      .m_axi_awvalid_o(axi_m_if.awvalid),
      .m_axi_awready_i(axi_m_if.awready),
      .m_axi_wdata_o  (m_wdata),
      .m_axi_wstrb_o  (m_wstrb),
      .m_axi_wlast_o  (axi_m_if.wlast),
      .m_axi_wvalid_o (axi_m_if.wvalid),
      .m_axi_wready_i (axi_m_if.wready),
      .m_axi_bid_i    (MIw'(axi_m_if.bid)),
      .m_axi_bresp_i  (axi_m_if.bresp),
      .m_axi_bvalid_i (axi_m_if.bvalid),
      .m_axi_bready_o (axi_m_if.bready),
      .m_axi_arid_o   (m_arid),
      .m_axi_araddr_o (axi_m_if.araddr),
      .m_axi_arlen_o  (axi_m_if.arlen),
      .m_axi_arsize_o (axi_m_if.arsize),
      .m_axi_arburst_o(axi_m_if.arburst),
      .m_axi_arlock_o (axi_m_if.arlock),
      .m_axi_arcache_o(axi_m_if.arcache),
      .m_axi_arprot_o (axi_m_if.arprot),
      .m_axi_arqos_o  (axi_m_if.arqos),
      .m_axi_arvalid_o(axi_m_if.arvalid),
      .m_axi_arready_i(axi_m_if.arready),
      .m_axi_rid_i    (MIw'(axi_m_if.rid)),
      .m_axi_rdata_i  (axi_m_if.rdata[AxiDw-1:0]),
      .m_axi_rresp_i  (axi_m_if.rresp),
      .m_axi_rlast_i  (axi_m_if.rlast),
      .m_axi_rvalid_i (axi_m_if.rvalid),
      .m_axi_rready_o (axi_m_if.rready),
      .s_axi_awid_i   ('0),
      .s_axi_awaddr_i ('0),
      .s_axi_awlen_i  ('0),
      .s_axi_awsize_i ('0),
      .s_axi_awburst_i('0),
      .s_axi_awlock_i ('0),
      .s_axi_awcache_i('0),
      .s_axi_awprot_i ('0),
      .s_axi_awqos_i  ('0),
      .s_axi_awvalid_i('0),
      .s_axi_awready_o(),
      .s_axi_wdata_i  ('0),
      .s_axi_wstrb_i  ('0),
      .s_axi_wlast_i  ('0),
      .s_axi_wvalid_i ('0),
      .s_axi_wready_o (),
      .s_axi_bid_o    (),
      .s_axi_bresp_o  (),
      .s_axi_bvalid_o (cl_if.s_bvalid),
      .s_axi_bready_i ('1),
      .s_axi_arid_i   ('0),
      .s_axi_araddr_i ('0),
      .s_axi_arlen_i  ('0),
      .s_axi_arsize_i ('0),
      .s_axi_arburst_i('0),
      .s_axi_arlock_i ('0),
      .s_axi_arcache_i('0),
      .s_axi_arprot_i ('0),
      .s_axi_arqos_i  ('0),
      .s_axi_arvalid_i('0),
      .s_axi_arready_o(),
      .s_axi_rid_o    (),
      .s_axi_rdata_o  (),
      .s_axi_rresp_o  (),
      .s_axi_rlast_o  (),
      .s_axi_rvalid_o (cl_if.s_rvalid),
      .s_axi_rready_i ('1),
      .periph_req_o   (periph_req),
      .periph_we_o    (),
      .periph_addr_o  (),
      .periph_be_o    (),
      .periph_wdata_o (),
      .periph_rvalid_i(periph_rvalid),
      .periph_rdata_i ('0),
      .periph_err_i   ('0),
      .irq_i          (irq_pins),
      .nmi_i          (cl_if.nmi),
      .dbg_pclk_i     (dbg_clk),
      .dbg_presetn_i  (cl_if.dbg_rst_n),
      .dbg_psel_i     (apb_if.psel),
      .dbg_penable_i  (apb_if.penable),
      .dbg_paddr_i    ({cl_if.dbg_core, apb_if.paddr}),
      .dbg_pwrite_i   (apb_if.pwrite),
      .dbg_pwdata_i   (apb_if.pwdata),
      .dbg_pstrb_i    (apb_if.pstrb),
      .dbg_pprot_i    (apb_if.pprot),
      .dbg_pready_o   (apb_if.pready),
      .dbg_prdata_o   (apb_if.prdata),
      .dbg_pslverr_o  (apb_if.pslverr),
      .wdt_clk_i      (wdt_clk),
      .wdt_rst_ni     (cl_if.wdt_rst_n),
      .fault_o        (cl_if.fault),
      .safe_state_o   (cl_if.safe_state),
      .reset_req_o    (cl_if.reset_req)
  );

  // AXI protocol checks on the L2's master (IDs 0 to 13 fit the checker's 4 bits).
  ib_axi_sva #(
      .DW      (AxiDw),
      .IW      (4),
      .HasWrite(1'b1),
      .MaxReads(16),
      .Name    ("cl_m_axi")
  ) u_sva_m_axi (
      .clk_i  (clk),
      .rst_ni (cl_if.rst_n),
      .awid   (axi_m_if.awid),
      .awaddr (axi_m_if.awaddr),
      .awlen  (axi_m_if.awlen),
      .awsize (axi_m_if.awsize),
      .awburst(axi_m_if.awburst),
      .awvalid(axi_m_if.awvalid),
      .awready(axi_m_if.awready),
      .wdata  (m_wdata),
      .wstrb  (m_wstrb),
      .wlast  (axi_m_if.wlast),
      .wvalid (axi_m_if.wvalid),
      .wready (axi_m_if.wready),
      .bid    (axi_m_if.bid),
      .bresp  (axi_m_if.bresp),
      .bvalid (axi_m_if.bvalid),
      .bready (axi_m_if.bready),
      .arid   (axi_m_if.arid),
      .araddr (axi_m_if.araddr),
      .arlen  (axi_m_if.arlen),
      .arsize (axi_m_if.arsize),
      .arburst(axi_m_if.arburst),
      .arvalid(axi_m_if.arvalid),
      .arready(axi_m_if.arready),
      .rid    (axi_m_if.rid),
      .rdata  (axi_m_if.rdata[AxiDw-1:0]),
      .rresp  (axi_m_if.rresp),
      .rlast  (axi_m_if.rlast),
      .rvalid (axi_m_if.rvalid),
      .rready (axi_m_if.rready)
  );

  // ---------------------------------------------------------------------------------------------
  // Retirement ports of both cores
  // ---------------------------------------------------------------------------------------------
  assign cl_if.ret0[0]     = `IB_CL_RETIRE(0) [0];
  assign cl_if.ret0[1]     = `IB_CL_RETIRE(0) [1];
  assign cl_if.ret1[0]     = `IB_CL_RETIRE(1) [0];
  assign cl_if.ret1[1]     = `IB_CL_RETIRE(1) [1];
  assign cl_if.core_irq[0] = `IB_CL_CORE_IRQ(0);
  assign cl_if.core_irq[1] = `IB_CL_CORE_IRQ(1);
  assign cl_if.halted      = `IB_CL_HALTED;
  assign cl_if.snp_hs      = `IB_CL_SNP_VALID & `IB_CL_SNP_READY;
  assign cl_if.m_awvalid   = axi_m_if.awvalid;
  assign cl_if.m_wvalid    = axi_m_if.wvalid;
  assign cl_if.m_arvalid   = axi_m_if.arvalid;
  assign cl_if.periph_req  = periph_req;

  // D-side coherent channels, snoops and L1 events of both cores for the measurement monitor
  // and the bus error checker.
  ib_cl_mon_if mon_if (.clk(clk));
  for (genvar c = 0; c < NC; c++) begin : g_mon
    assign mon_if.req_valid[c]  = `IB_CL_DC_REQ_VALID(c);
    assign mon_if.req_ready[c]  = `IB_CL_DC_REQ_READY(c);
    assign mon_if.req_op[c]     = 4'(`IB_CL_DC_REQ(c).op);
    assign mon_if.req_id[c]     = 4'(`IB_CL_DC_REQ(c).id);
    assign mon_if.req_addr[c]   = `IB_CL_DC_REQ(c).addr;
    assign mon_if.rsp_valid[c]  = `IB_CL_DC_RSP_VALID(c);
    assign mon_if.rsp_kind[c]   = 1'(`IB_CL_DC_RSP(c).kind);
    assign mon_if.rsp_id[c]     = 4'(`IB_CL_DC_RSP(c).id);
    assign mon_if.rsp_last[c]   = `IB_CL_DC_RSP(c).last;
    assign mon_if.rsp_resp[c]   = 2'(`IB_CL_DC_RSP(c).resp);
    assign mon_if.rsp_grant[c]  = 2'(`IB_CL_DC_RSP(c).grant);
    assign mon_if.snp_valid[c]  = `IB_CL_SNP_VALID[c];
    assign mon_if.snp_ready[c]  = `IB_CL_SNP_READY[c];
    assign mon_if.snp_line[c]   = `IB_CL_SNP(c).line;
    assign mon_if.srsp_valid[c] = `IB_CL_SRSP_VALID(c);
    assign mon_if.srsp_ready[c] = `IB_CL_SRSP_READY(c);
    assign mon_if.srsp_data[c]  = `IB_CL_SRSP(c).data_valid;
    assign mon_if.miss[c]       = `IB_CL_DC_MISS(c);
    assign mon_if.rd_answer[c]  = `IB_CL_DC_RD_ANSWER(c);
    assign mon_if.abs_done[c]   = `IB_CL_ABS_DONE(c);
  end

  // Power-up: the L2's deferred assertions are not gated by reset and would judge the random
  // state of its pipeline registers at time 0, before the first reset edge has reached them
  // (doc/known_issues.rst, cluster bench). The bench runs with +verilator+noassert; every
  // assertion is turned on at the first clock edge, with the reset asserted.
  import "DPI-C" function int ib_cl_assert_on();
  initial begin
    cl_if.asserts_on = 1'b0;
    @(posedge clk);
    cl_if.asserts_on = ib_cl_assert_on() != 0;
  end

  // The test: ib_cl_xtest, or with +CL_TEST=ipc the two-core IPC test (ib_cl_ipc_test), with
  // +CL_TEST=rst the reset under traffic (ib_cl_rst_test).
  initial begin
    ib_axi_pkg::ib_axi_vif      vifs     [$];
    ib_cl_pkg::ib_cl_test       test;
    ib_cl_x_pkg::ib_cl_xtest    xtest;
    ib_cl_x_pkg::ib_cl_ipc_test ipc_test;
    ib_cl_x_pkg::ib_cl_rst_test rst_test;
    string                      kind;
    vifs.push_back(axi_m_if);
    if (!$value$plusargs("CL_TEST=%s", kind)) kind = "";
    if (kind == "ipc") begin
      ipc_test = new(cl_if, vifs, mon_if);
      test     = ipc_test;
    end else if (kind == "rst") begin
      rst_test = new(cl_if, vifs);
      test     = rst_test;
    end else begin
      xtest = new(cl_if, vifs, axi_m_if, apb_if, mon_if);
      test  = xtest;
    end
    test.run();
  end

endmodule : tb_cluster
