// tb_cl_ls: the cluster programs on a two-core system without caches, for the cluster bench's
// own validation: the split-lock pair ib_top_ls in split mode (hart IDs hart_id_i and
// hart_id_i + 1) with all four AXI masters (each complex's instruction and data master) on one
// shared memory (the AXI memory-model slaves of dv/agents/axi_mem over one ib_axi_mem). The
// programs of the cl-uc image set turn their D-cache off at start (CL_UNCACHED), so every load
// and store of AXI memory reaches the shared memory in program order and AMOs and LR/SC are AXI
// exclusive accesses: a memory that is coherent by construction, against which the programs,
// the per-core model checks and the coherence checker of ib_cl_test must pass. Complex 1's data
// master IDs are moved to 8..15 on the memory side (XOR 8), so that the memory's exclusive
// monitors, one per ID, are not shared by the two cores. Peripheral ports answered one cycle
// after each request, TCM slave ports, debug port and interrupts idle, as in tb_cluster.
module tb_cl_ls;

  timeunit 1ps; timeprecision 1ps;

  import ib_pkg::*;

  localparam ib_cfg_t Cfg = IbCfgDefault;
  localparam int unsigned NC = 2;
  localparam int unsigned AxiDw = Cfg.AxiDataWidth;
  localparam int unsigned AxiSw = AxiDw / 8;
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
  ib_axi_if axi_i0_if (
      .clk  (clk),
      .rst_n(cl_if.rst_n)
  );
  ib_axi_if axi_d0_if (
      .clk  (clk),
      .rst_n(cl_if.rst_n)
  );
  ib_axi_if axi_i1_if (
      .clk  (clk),
      .rst_n(cl_if.rst_n)
  );
  ib_axi_if axi_d1_if (
      .clk  (clk),
      .rst_n(cl_if.rst_n)
  );

  initial begin
    axi_i0_if.bus_bytes = AxiSw;
    axi_d0_if.bus_bytes = AxiSw;
    axi_i1_if.bus_bytes = AxiSw;
    axi_d1_if.bus_bytes = AxiSw;
  end

  // Write channels of the read-only instruction masters stay idle.
  assign axi_i0_if.awvalid = 1'b0;
  assign axi_i0_if.wvalid  = 1'b0;
  assign axi_i0_if.bready  = 1'b0;
  assign axi_i1_if.awvalid = 1'b0;
  assign axi_i1_if.wvalid  = 1'b0;
  assign axi_i1_if.bready  = 1'b0;

  logic [AxiDw-1:0] d0_wdata;
  logic [AxiSw-1:0] d0_wstrb;
  logic [AxiDw-1:0] d1_wdata;
  logic [AxiSw-1:0] d1_wstrb;
  logic [      3:0] d1_awid;
  logic [      3:0] d1_arid;

  assign axi_d0_if.wdata = 64'(d0_wdata);
  assign axi_d0_if.wstrb = 8'(d0_wstrb);
  assign axi_d1_if.wdata = 64'(d1_wdata);
  assign axi_d1_if.wstrb = 8'(d1_wstrb);
  assign axi_d1_if.awid  = d1_awid ^ 4'h8;
  assign axi_d1_if.arid  = d1_arid ^ 4'h8;

  // Peripheral ports: an answer one cycle after each request.
  logic [NC-1:0] periph_req;
  logic [NC-1:0] periph_rvalid;
  logic [NC-1:0] fault;
  logic [NC-1:0] safe_state;
  logic [NC-1:0] reset_req;
  logic          ls_err;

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

  assign cl_if.fault      = |fault || ls_err;
  assign cl_if.safe_state = |safe_state;
  assign cl_if.reset_req  = |reset_req;
  initial cl_if.id_hi_seen = 1'b0;

  ib_top_ls #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i               (clk),
      .ls_lock_i           (1'b0),
      .hart_id_i           (cl_if.hart_id),
      .dbg_pclk_i          (dbg_clk),
      .dbg_presetn_i       (cl_if.dbg_rst_n),
      .dbg_psel_i          (1'b0),
      .dbg_penable_i       (1'b0),
      .dbg_paddr_i         ('0),
      .dbg_pwrite_i        (1'b0),
      .dbg_pwdata_i        ('0),
      .dbg_pstrb_i         ('0),
      .dbg_pprot_i         ('0),
      .dbg_pready_o        (),
      .dbg_prdata_o        (),
      .dbg_pslverr_o       (),
      .p0_rst_ni           (cl_if.rst_n),
      .p0_fetch_enable_i   (cl_if.fetch_enable[0]),
      .p0_irq_i            ('0),
      .p0_nmi_i            (1'b0),
      .p0_wdt_clk_i        (wdt_clk),
      .p0_wdt_rst_ni       (cl_if.wdt_rst_n),
      .p0_boot_addr_i      (cl_if.boot_addr[0]),
      .p0_m_axi_i_arid_o   (axi_i0_if.arid),
      .p0_m_axi_i_araddr_o (axi_i0_if.araddr),
      .p0_m_axi_i_arlen_o  (axi_i0_if.arlen),
      .p0_m_axi_i_arsize_o (axi_i0_if.arsize),
      .p0_m_axi_i_arburst_o(axi_i0_if.arburst),
      .p0_m_axi_i_arlock_o (axi_i0_if.arlock),
      .p0_m_axi_i_arcache_o(axi_i0_if.arcache),
      .p0_m_axi_i_arprot_o (axi_i0_if.arprot),
      .p0_m_axi_i_arqos_o  (axi_i0_if.arqos),
      .p0_m_axi_i_arvalid_o(axi_i0_if.arvalid),
      .p0_m_axi_i_arready_i(axi_i0_if.arready),
      .p0_m_axi_i_rid_i    (axi_i0_if.rid),
      .p0_m_axi_i_rdata_i  (axi_i0_if.rdata[AxiDw-1:0]),
      .p0_m_axi_i_rresp_i  (axi_i0_if.rresp),
      .p0_m_axi_i_rlast_i  (axi_i0_if.rlast),
      .p0_m_axi_i_rvalid_i (axi_i0_if.rvalid),
      .p0_m_axi_i_rready_o (axi_i0_if.rready),
      .p0_m_axi_d_awid_o   (axi_d0_if.awid),
      .p0_m_axi_d_awaddr_o (axi_d0_if.awaddr),
      .p0_m_axi_d_awlen_o  (axi_d0_if.awlen),
      .p0_m_axi_d_awsize_o (axi_d0_if.awsize),
      .p0_m_axi_d_awburst_o(axi_d0_if.awburst),
      .p0_m_axi_d_awlock_o (axi_d0_if.awlock),
      .p0_m_axi_d_awcache_o(axi_d0_if.awcache),
      .p0_m_axi_d_awprot_o (axi_d0_if.awprot),
      .p0_m_axi_d_awqos_o  (axi_d0_if.awqos),
      .p0_m_axi_d_awvalid_o(axi_d0_if.awvalid),
      .p0_m_axi_d_awready_i(axi_d0_if.awready),
      .p0_m_axi_d_wdata_o  (d0_wdata),
      .p0_m_axi_d_wstrb_o  (d0_wstrb),
      .p0_m_axi_d_wlast_o  (axi_d0_if.wlast),
      .p0_m_axi_d_wvalid_o (axi_d0_if.wvalid),
      .p0_m_axi_d_wready_i (axi_d0_if.wready),
      .p0_m_axi_d_bid_i    (axi_d0_if.bid),
      .p0_m_axi_d_bresp_i  (axi_d0_if.bresp),
      .p0_m_axi_d_bvalid_i (axi_d0_if.bvalid),
      .p0_m_axi_d_bready_o (axi_d0_if.bready),
      .p0_m_axi_d_arid_o   (axi_d0_if.arid),
      .p0_m_axi_d_araddr_o (axi_d0_if.araddr),
      .p0_m_axi_d_arlen_o  (axi_d0_if.arlen),
      .p0_m_axi_d_arsize_o (axi_d0_if.arsize),
      .p0_m_axi_d_arburst_o(axi_d0_if.arburst),
      .p0_m_axi_d_arlock_o (axi_d0_if.arlock),
      .p0_m_axi_d_arcache_o(axi_d0_if.arcache),
      .p0_m_axi_d_arprot_o (axi_d0_if.arprot),
      .p0_m_axi_d_arqos_o  (axi_d0_if.arqos),
      .p0_m_axi_d_arvalid_o(axi_d0_if.arvalid),
      .p0_m_axi_d_arready_i(axi_d0_if.arready),
      .p0_m_axi_d_rid_i    (axi_d0_if.rid),
      .p0_m_axi_d_rdata_i  (axi_d0_if.rdata[AxiDw-1:0]),
      .p0_m_axi_d_rresp_i  (axi_d0_if.rresp),
      .p0_m_axi_d_rlast_i  (axi_d0_if.rlast),
      .p0_m_axi_d_rvalid_i (axi_d0_if.rvalid),
      .p0_m_axi_d_rready_o (axi_d0_if.rready),
      .p0_s_axi_awid_i     ('0),
      .p0_s_axi_awaddr_i   ('0),
      .p0_s_axi_awlen_i    ('0),
      .p0_s_axi_awsize_i   ('0),
      .p0_s_axi_awburst_i  ('0),
      .p0_s_axi_awlock_i   ('0),
      .p0_s_axi_awcache_i  ('0),
      .p0_s_axi_awprot_i   ('0),
      .p0_s_axi_awqos_i    ('0),
      .p0_s_axi_awvalid_i  ('0),
      .p0_s_axi_awready_o  (),
      .p0_s_axi_wdata_i    ('0),
      .p0_s_axi_wstrb_i    ('0),
      .p0_s_axi_wlast_i    ('0),
      .p0_s_axi_wvalid_i   ('0),
      .p0_s_axi_wready_o   (),
      .p0_s_axi_bid_o      (),
      .p0_s_axi_bresp_o    (),
      .p0_s_axi_bvalid_o   (),
      .p0_s_axi_bready_i   (1'b1),
      .p0_s_axi_arid_i     ('0),
      .p0_s_axi_araddr_i   ('0),
      .p0_s_axi_arlen_i    ('0),
      .p0_s_axi_arsize_i   ('0),
      .p0_s_axi_arburst_i  ('0),
      .p0_s_axi_arlock_i   ('0),
      .p0_s_axi_arcache_i  ('0),
      .p0_s_axi_arprot_i   ('0),
      .p0_s_axi_arqos_i    ('0),
      .p0_s_axi_arvalid_i  ('0),
      .p0_s_axi_arready_o  (),
      .p0_s_axi_rid_o      (),
      .p0_s_axi_rdata_o    (),
      .p0_s_axi_rresp_o    (),
      .p0_s_axi_rlast_o    (),
      .p0_s_axi_rvalid_o   (),
      .p0_s_axi_rready_i   (1'b1),
      .p0_periph_req_o     (periph_req[0]),
      .p0_periph_we_o      (),
      .p0_periph_addr_o    (),
      .p0_periph_be_o      (),
      .p0_periph_wdata_o   (),
      .p0_periph_rvalid_i  (periph_rvalid[0]),
      .p0_periph_rdata_i   ('0),
      .p0_periph_err_i     (1'b0),
      .p0_fault_o          (fault[0]),
      .p0_safe_state_o     (safe_state[0]),
      .p0_reset_req_o      (reset_req[0]),
      .p1_rst_ni           (cl_if.rst_n),
      .p1_fetch_enable_i   (cl_if.fetch_enable[1]),
      .p1_irq_i            ('0),
      .p1_nmi_i            (1'b0),
      .p1_wdt_clk_i        (wdt_clk),
      .p1_wdt_rst_ni       (cl_if.wdt_rst_n),
      .p1_boot_addr_i      (cl_if.boot_addr[1]),
      .p1_m_axi_i_arid_o   (axi_i1_if.arid),
      .p1_m_axi_i_araddr_o (axi_i1_if.araddr),
      .p1_m_axi_i_arlen_o  (axi_i1_if.arlen),
      .p1_m_axi_i_arsize_o (axi_i1_if.arsize),
      .p1_m_axi_i_arburst_o(axi_i1_if.arburst),
      .p1_m_axi_i_arlock_o (axi_i1_if.arlock),
      .p1_m_axi_i_arcache_o(axi_i1_if.arcache),
      .p1_m_axi_i_arprot_o (axi_i1_if.arprot),
      .p1_m_axi_i_arqos_o  (axi_i1_if.arqos),
      .p1_m_axi_i_arvalid_o(axi_i1_if.arvalid),
      .p1_m_axi_i_arready_i(axi_i1_if.arready),
      .p1_m_axi_i_rid_i    (axi_i1_if.rid),
      .p1_m_axi_i_rdata_i  (axi_i1_if.rdata[AxiDw-1:0]),
      .p1_m_axi_i_rresp_i  (axi_i1_if.rresp),
      .p1_m_axi_i_rlast_i  (axi_i1_if.rlast),
      .p1_m_axi_i_rvalid_i (axi_i1_if.rvalid),
      .p1_m_axi_i_rready_o (axi_i1_if.rready),
      .p1_m_axi_d_awid_o   (d1_awid),
      .p1_m_axi_d_awaddr_o (axi_d1_if.awaddr),
      .p1_m_axi_d_awlen_o  (axi_d1_if.awlen),
      .p1_m_axi_d_awsize_o (axi_d1_if.awsize),
      .p1_m_axi_d_awburst_o(axi_d1_if.awburst),
      .p1_m_axi_d_awlock_o (axi_d1_if.awlock),
      .p1_m_axi_d_awcache_o(axi_d1_if.awcache),
      .p1_m_axi_d_awprot_o (axi_d1_if.awprot),
      .p1_m_axi_d_awqos_o  (axi_d1_if.awqos),
      .p1_m_axi_d_awvalid_o(axi_d1_if.awvalid),
      .p1_m_axi_d_awready_i(axi_d1_if.awready),
      .p1_m_axi_d_wdata_o  (d1_wdata),
      .p1_m_axi_d_wstrb_o  (d1_wstrb),
      .p1_m_axi_d_wlast_o  (axi_d1_if.wlast),
      .p1_m_axi_d_wvalid_o (axi_d1_if.wvalid),
      .p1_m_axi_d_wready_i (axi_d1_if.wready),
      .p1_m_axi_d_bid_i    (axi_d1_if.bid ^ 4'h8),
      .p1_m_axi_d_bresp_i  (axi_d1_if.bresp),
      .p1_m_axi_d_bvalid_i (axi_d1_if.bvalid),
      .p1_m_axi_d_bready_o (axi_d1_if.bready),
      .p1_m_axi_d_arid_o   (d1_arid),
      .p1_m_axi_d_araddr_o (axi_d1_if.araddr),
      .p1_m_axi_d_arlen_o  (axi_d1_if.arlen),
      .p1_m_axi_d_arsize_o (axi_d1_if.arsize),
      .p1_m_axi_d_arburst_o(axi_d1_if.arburst),
      .p1_m_axi_d_arlock_o (axi_d1_if.arlock),
      .p1_m_axi_d_arcache_o(axi_d1_if.arcache),
      .p1_m_axi_d_arprot_o (axi_d1_if.arprot),
      .p1_m_axi_d_arqos_o  (axi_d1_if.arqos),
      .p1_m_axi_d_arvalid_o(axi_d1_if.arvalid),
      .p1_m_axi_d_arready_i(axi_d1_if.arready),
      .p1_m_axi_d_rid_i    (axi_d1_if.rid ^ 4'h8),
      .p1_m_axi_d_rdata_i  (axi_d1_if.rdata[AxiDw-1:0]),
      .p1_m_axi_d_rresp_i  (axi_d1_if.rresp),
      .p1_m_axi_d_rlast_i  (axi_d1_if.rlast),
      .p1_m_axi_d_rvalid_i (axi_d1_if.rvalid),
      .p1_m_axi_d_rready_o (axi_d1_if.rready),
      .p1_s_axi_awid_i     ('0),
      .p1_s_axi_awaddr_i   ('0),
      .p1_s_axi_awlen_i    ('0),
      .p1_s_axi_awsize_i   ('0),
      .p1_s_axi_awburst_i  ('0),
      .p1_s_axi_awlock_i   ('0),
      .p1_s_axi_awcache_i  ('0),
      .p1_s_axi_awprot_i   ('0),
      .p1_s_axi_awqos_i    ('0),
      .p1_s_axi_awvalid_i  ('0),
      .p1_s_axi_awready_o  (),
      .p1_s_axi_wdata_i    ('0),
      .p1_s_axi_wstrb_i    ('0),
      .p1_s_axi_wlast_i    ('0),
      .p1_s_axi_wvalid_i   ('0),
      .p1_s_axi_wready_o   (),
      .p1_s_axi_bid_o      (),
      .p1_s_axi_bresp_o    (),
      .p1_s_axi_bvalid_o   (),
      .p1_s_axi_bready_i   (1'b1),
      .p1_s_axi_arid_i     ('0),
      .p1_s_axi_araddr_i   ('0),
      .p1_s_axi_arlen_i    ('0),
      .p1_s_axi_arsize_i   ('0),
      .p1_s_axi_arburst_i  ('0),
      .p1_s_axi_arlock_i   ('0),
      .p1_s_axi_arcache_i  ('0),
      .p1_s_axi_arprot_i   ('0),
      .p1_s_axi_arqos_i    ('0),
      .p1_s_axi_arvalid_i  ('0),
      .p1_s_axi_arready_o  (),
      .p1_s_axi_rid_o      (),
      .p1_s_axi_rdata_o    (),
      .p1_s_axi_rresp_o    (),
      .p1_s_axi_rlast_o    (),
      .p1_s_axi_rvalid_o   (),
      .p1_s_axi_rready_i   (1'b1),
      .p1_periph_req_o     (periph_req[1]),
      .p1_periph_we_o      (),
      .p1_periph_addr_o    (),
      .p1_periph_be_o      (),
      .p1_periph_wdata_o   (),
      .p1_periph_rvalid_i  (periph_rvalid[1]),
      .p1_periph_rdata_i   ('0),
      .p1_periph_err_i     (1'b0),
      .p1_fault_o          (fault[1]),
      .p1_safe_state_o     (safe_state[1]),
      .p1_reset_req_o      (reset_req[1]),
      .ls_err_o            (ls_err)
  );

  // Retirement ports of both complexes
  assign cl_if.ret0[0] = u_dut.g_core[0].u_core.u_complex.u_cpu.u_core.retire_o[0];
  assign cl_if.ret0[1] = u_dut.g_core[0].u_core.u_complex.u_cpu.u_core.retire_o[1];
  assign cl_if.ret1[0] = u_dut.g_core[1].u_core.u_complex.u_cpu.u_core.retire_o[0];
  assign cl_if.ret1[1] = u_dut.g_core[1].u_core.u_complex.u_cpu.u_core.retire_o[1];

  import "DPI-C" function int ib_cl_assert_on();
  initial begin
    cl_if.asserts_on = 1'b0;
    @(posedge clk);
    cl_if.asserts_on = ib_cl_assert_on() != 0;
  end

  initial begin
    ib_axi_pkg::ib_axi_vif vifs [$];
    ib_cl_pkg::ib_cl_test  test;
    vifs.push_back(axi_i0_if);
    vifs.push_back(axi_d0_if);
    vifs.push_back(axi_i1_if);
    vifs.push_back(axi_d1_if);
    test = new(cl_if, vifs);
    test.run();
  end

endmodule : tb_cl_ls
