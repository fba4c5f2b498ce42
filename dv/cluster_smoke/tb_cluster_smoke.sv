// tb_cluster_smoke: smoke bench of the two-core cluster ib_cluster (doc/cluster.rst). Both cores
// boot from AXI memory at 0x8000_0000 (ib_smoke_axi_mem on the L2's AXI4 master, loaded with
// the program cl_smoke, +IMAGE=<vmem>) and run it; each core's peripheral port is answered one
// cycle after its request and its writes are recorded. Checks, from the program's
// specification: each core c writes CL_CORE = c, the shared counter 128 (64 AMOADDs of each
// core) and the other core's signature 0xC0DE0000 + (1 - c), then its done word, within
// the cycle limit. The TCM slave ports and the debug port are idle; no interrupt is raised.
// Prints "PASS cluster_smoke" and exits 0, or "FAIL ..." and exits 1.
`timescale 1ns / 1ps

module tb_cluster_smoke;
  import ib_pkg::*;

  localparam ib_cfg_t Cfg = IbCfgDefault;
  localparam int unsigned NC = 2;
  localparam int unsigned Dw = Cfg.AxiDataWidth;
  localparam int unsigned Iw = Cfg.AxiIdWidth;
  localparam int unsigned MIw = ib_l2_pkg::L2AxiIdW;
  localparam int unsigned IrqN = Cfg.IrqSources;
  localparam int unsigned CycleLimit = 400000;
  localparam logic [31:0] Periph = 32'h4000_0000;
  localparam logic [31:0] SigBase = 32'hC0DE_0000;
  localparam logic [31:0] Count = 32'd128;

  logic clk = 1'b0;
  logic dbg_clk = 1'b0;
  logic wdt_clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  always #5 dbg_clk = ~dbg_clk;
  always #10 wdt_clk = ~wdt_clk;

  // L2 AXI4 master
  logic  [ MIw-1:0]       awid;
  logic  [    31:0]       awaddr;
  logic  [     7:0]       awlen;
  logic  [     2:0]       awsize;
  logic  [     1:0]       awburst;
  logic                   awvalid;
  logic                   awready;
  logic  [  Dw-1:0]       wdata;
  logic  [Dw/8-1:0]       wstrb;
  logic                   wlast;
  logic                   wvalid;
  logic                   wready;
  logic  [ MIw-1:0]       bid;
  logic  [     1:0]       bresp;
  logic                   bvalid;
  logic                   bready;
  logic  [ MIw-1:0]       arid;
  logic  [    31:0]       araddr;
  logic  [     7:0]       arlen;
  logic  [     2:0]       arsize;
  logic  [     1:0]       arburst;
  logic                   arvalid;
  logic                   arready;
  logic  [ MIw-1:0]       rid;
  logic  [  Dw-1:0]       rdata;
  logic  [     1:0]       rresp;
  logic                   rlast;
  logic                   rvalid;
  logic                   rready;
  // Peripheral ports
  logic  [  NC-1:0]       periph_req;
  logic  [  NC-1:0]       periph_we;
  logic  [  NC-1:0][31:0] periph_addr;
  logic  [  NC-1:0][31:0] periph_wdata;
  logic  [  NC-1:0]       periph_rvalid;
  // Faults
  logic                   fault;
  logic                   safe_state;
  logic                   reset_req;

  string                  image;

  ib_smoke_axi_mem #(
      .Dw(Dw),
      .Iw(MIw)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  initial begin
    if (!$value$plusargs("IMAGE=%s", image)) begin
      $display("FAIL cluster_smoke: no +IMAGE=<vmem>");
      $finish(1);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ib_cluster #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .hart_id_i      (32'd0),
      .boot_addr_i    ({NC{32'h8000_0000}}),
      .fetch_enable_i ({NC{rst_n}}),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awlock_o (),
      .m_axi_awcache_o(),
      .m_axi_awprot_o (),
      .m_axi_awqos_o  (),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arlock_o (),
      .m_axi_arcache_o(),
      .m_axi_arprot_o (),
      .m_axi_arqos_o  (),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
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
      .s_axi_bvalid_o (),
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
      .s_axi_rvalid_o (),
      .s_axi_rready_i ('1),
      .periph_req_o   (periph_req),
      .periph_we_o    (periph_we),
      .periph_addr_o  (periph_addr),
      .periph_be_o    (),
      .periph_wdata_o (periph_wdata),
      .periph_rvalid_i(periph_rvalid),
      .periph_rdata_i ('0),
      .periph_err_i   ('0),
      .irq_i          ('0),
      .nmi_i          ('0),
      .dbg_pclk_i     (dbg_clk),
      .dbg_presetn_i  (rst_n),
      .dbg_psel_i     (1'b0),
      .dbg_penable_i  (1'b0),
      .dbg_paddr_i    ('0),
      .dbg_pwrite_i   (1'b0),
      .dbg_pwdata_i   ('0),
      .dbg_pstrb_i    ('0),
      .dbg_pprot_i    ('0),
      .dbg_pready_o   (),
      .dbg_prdata_o   (),
      .dbg_pslverr_o  (),
      .wdt_clk_i      (wdt_clk),
      .wdt_rst_ni     (rst_n),
      .fault_o        (fault),
      .safe_state_o   (safe_state),
      .reset_req_o    (reset_req)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Peripheral responders and the record of each core's writes (offsets 0, 4, 8, 12).
  logic [NC-1:0][3:0][31:0] rep;
  logic [NC-1:0][3:0]       rep_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      periph_rvalid <= '0;
      rep           <= '0;
      rep_seen      <= '0;
    end else begin
      periph_rvalid <= periph_req;
      for (int c = 0; c < NC; c++) begin
        if (periph_req[c] && periph_we[c] && (periph_addr[c][31:4] == Periph[31:4])) begin
          rep[c][periph_addr[c][3:2]]      <= periph_wdata[c];
          rep_seen[c][periph_addr[c][3:2]] <= 1'b1;
        end
      end
    end
  end

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int errors;
    errors = 0;
    // Reset released between clock edges (the synchronizers release it two edges later).
    repeat (20) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    while ((rep_seen[0][3] == 1'b0 || rep_seen[1][3] == 1'b0) && cycle < CycleLimit) begin
      @(posedge clk);
      if (fault) begin
        $display("FAIL cluster_smoke: fault_o at cycle %0d", cycle);
        $finish(1);
      end
    end
    if (cycle >= CycleLimit) begin
      $display("FAIL cluster_smoke: cycle limit %0d (done seen %b %b)", CycleLimit, rep_seen[0][3],
               rep_seen[1][3]);
      $finish(1);
    end
    for (int c = 0; c < NC; c++) begin
      if (rep_seen[c][2:0] != 3'b111) begin
        $display("FAIL cluster_smoke: core %0d reported %b of its three words", c,
                 rep_seen[c][2:0]);
        errors++;
      end
      if (rep[c][0] != 32'(c)) begin
        $display("FAIL cluster_smoke: core %0d read CL_CORE %0d", c, rep[c][0]);
        errors++;
      end
      if (rep[c][1] != Count) begin
        $display("FAIL cluster_smoke: core %0d read counter %0d, expected %0d", c, rep[c][1],
                 Count);
        errors++;
      end
      if (rep[c][2] != (SigBase | 32'(1 - c))) begin
        $display("FAIL cluster_smoke: core %0d read the other's signature %h", c, rep[c][2]);
        errors++;
      end
    end
    if (errors != 0) $finish(1);
    $display("cluster_smoke: both cores done by cycle %0d", cycle);
    $display("PASS cluster_smoke");
    $finish(0);
  end

endmodule : tb_cluster_smoke
