// tb_dcache_coh: coherent D-cache bench: ib_dcache_l1 (the D-cache with its MSHRs, write-back
// buffer and uncached and device path, whose memory side is the coherent L1 interface) alone,
// written from the interface chapter and the D-cache chapter. The core-side classes of
// ib_dcache_tb_pkg drive the core ports as in tb_dcache; ib_dcache_coh_tb_pkg's L2 agent answers
// the coherent requests from its memory and directory, its snoop agent sends snoops, and the
// reference checks every load, snoop answer and datum leaving the L1. ib_dc_coh_checker holds
// the assertions of the coherent channels (handshakes, transaction rules). The mode
// (+dcc_mode=excl, shared, snoop) selects the grants and whether snoops run. A cycle watchdog
// ends the run with FAIL.
// Configuration: ib_pkg::IbCfgDefault (define IB_CFG_CHANNEL for the channel configuration).
`include "ib_coh_typedef.svh"

module tb_dcache_coh;
  import ib_pkg::*;
  import ib_dcache_pkg::*;
  import ib_common_tb_pkg::*;
  import ib_dcache_tb_pkg::*;
  import ib_dcache_coh_tb_pkg::*;

  localparam int unsigned DataW = Cfg.AxiDataWidth;
  localparam int unsigned IdW = Cfg.AxiIdWidth;
  localparam int unsigned SnpIdW = 4;
  localparam longint unsigned WatchdogCycles = 2_000_000;

  `IB_COH_TYPEDEF_REQ(coh_req_t, IdW)
  `IB_COH_TYPEDEF_WDAT(coh_wdat_t, DataW)
  `IB_COH_TYPEDEF_RSP(coh_rsp_t, IdW, DataW)
  `IB_COH_TYPEDEF_SNP(coh_snp_t, SnpIdW)
  `IB_COH_TYPEDEF_SRSP(coh_srsp_t, SnpIdW, DataW)
  `IB_COH_TYPEDEF_ACK(coh_ack_t, IdW)

  logic clk;
  wire  rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ib_dc_lsu_if lsu (.clk(clk));
  ib_dc_coh_if coh (.clk(clk));
  // The L2 agent extends the AXI slave of the D-cache bench; its AXI port stays idle.
  ib_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );
  assign rst_n = lsu.rst_n;

  coh_req_t  req;
  coh_wdat_t wdat;
  coh_rsp_t  rsp;
  coh_snp_t  snp;
  coh_srsp_t srsp;
  coh_ack_t  ack;

  assign coh.req_op        = req.op;
  assign coh.req_id        = 8'(req.id);
  assign coh.req_addr      = req.addr;
  assign coh.req_len       = req.len;
  assign coh.req_size      = req.size;
  assign coh.req_wrap      = req.wrap;
  assign coh.req_cache     = req.cache;
  assign coh.req_user      = req.user;
  assign coh.wd_data       = 64'(wdat.data);
  assign coh.wd_strb       = 8'(wdat.strb);
  assign coh.wd_last       = wdat.last;
  assign rsp.kind          = coh.rsp_kind;
  assign rsp.id            = IdW'(coh.rsp_id);
  assign rsp.data          = DataW'(coh.rsp_data);
  assign rsp.last          = coh.rsp_last;
  assign rsp.resp          = coh.rsp_resp;
  assign rsp.grant         = coh.rsp_grant;
  assign snp.op            = coh.snp_op;
  assign snp.id            = SnpIdW'(coh.snp_id);
  assign snp.line          = coh.snp_line;
  assign coh.sr_id         = 8'(srsp.id);
  assign coh.sr_present    = srsp.was_present;
  assign coh.sr_data_valid = srsp.data_valid;
  assign coh.sr_data       = 64'(srsp.data);
  assign coh.sr_last       = srsp.last;
  assign coh.ack_id        = 8'(ack.id);

  initial begin
    axi.awvalid = 1'b0;
    axi.wvalid  = 1'b0;
    axi.arvalid = 1'b0;
    axi.rready  = 1'b1;
    axi.bready  = 1'b1;
  end

  ib_dcache_l1 #(
      .Cfg       (Cfg),
      .coh_req_t (coh_req_t),
      .coh_wdat_t(coh_wdat_t),
      .coh_rsp_t (coh_rsp_t),
      .coh_snp_t (coh_snp_t),
      .coh_srsp_t(coh_srsp_t),
      .coh_ack_t (coh_ack_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cache_ctl_i    (lsu.ctl),
      .dc_busy_o      (lsu.dc_busy),
      .core_idle_o    (lsu.core_idle),
      .wr_idle_o      (lsu.wr_idle),
      .rd_valid_i     (lsu.rd_valid),
      .rd_spec_i      (lsu.rd_spec),
      .rd_row_addr_i  (lsu.rd_req.addr[3+:ib_dcache_pkg::dc_row_addr_w(Cfg)]),
      .rd_req_i       (lsu.rd_req),
      .rd_gnt_o       (lsu.rd_gnt),
      .rd_rsp_valid_o (lsu.rd_rsp_valid),
      .rd_rsp_o       (lsu.rd_rsp),
      .rd_deny_i      (lsu.rd_deny),
      .rd_live_i      (lsu.rd_live),
      .rd_oldest_i    (lsu.rd_oldest),
      .st_valid_i     (lsu.st_valid),
      .st_req_i       (lsu.st_req),
      .st_gnt_o       (lsu.st_gnt),
      .dcs_valid_i    (lsu.dcs_valid),
      .dcs_req_i      (lsu.dcs_req),
      .dcs_gnt_o      (lsu.dcs_gnt),
      .dcs_done_o     (lsu.dcs_done),
      .dcs_rsp_o      (lsu.dcs_rsp),
      .evict_valid_o  (lsu.evict_valid),
      .evict_addr_o   (lsu.evict_addr),
      .evict_set_o    (lsu.evict_set),
      .dev_valid_i    (lsu.dev_valid),
      .dev_req_i      (lsu.dev_req),
      .dev_ready_o    (lsu.dev_ready),
      .dev_rsp_valid_o(lsu.dev_rsp_valid),
      .dev_rsp_o      (lsu.dev_rsp),
      .req_valid_o    (coh.req_valid),
      .req_o          (req),
      .req_ready_i    (coh.req_ready),
      .wdat_valid_o   (coh.wd_valid),
      .wdat_o         (wdat),
      .wdat_ready_i   (coh.wd_ready),
      .rsp_valid_i    (coh.rsp_valid),
      .rsp_i          (rsp),
      .rsp_ready_o    (coh.rsp_ready),
      .rsp_timeout_i  (coh.rsp_timeout),
      .snp_valid_i    (coh.snp_valid),
      .snp_i          (snp),
      .snp_ready_o    (coh.snp_ready),
      .srsp_valid_o   (coh.sr_valid),
      .srsp_o         (srsp),
      .srsp_ready_i   (coh.sr_ready),
      .ack_valid_o    (coh.ack_valid),
      .ack_o          (ack),
      .ack_ready_i    (coh.ack_ready),
      .err_valid_o    (lsu.err_valid),
      .err_o          (lsu.err),
      .mem_err_valid_o(lsu.axi_err_valid),
      .mem_err_o      (lsu.axi_err),
      .perf_miss_o    (lsu.perf_miss),
      .inj_i          (lsu.inj),
      .inj_done_o     (lsu.inj_done),
      .inj_tag_done_o (lsu.inj_tag_done)
  );

  ib_dc_coh_checker #(
      .Beats(Beats)
  ) u_coh_chk (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cif   (coh)
  );

  ib_dcc_test test;

  initial begin : watchdog
    wait (lsu.cycle >= WatchdogCycles);
    tb_fail(Name, $sformatf("watchdog: %0d cycles", WatchdogCycles));
  end

  initial begin
    axi.bus_bytes = DataW / 8;
    lsu.rst_n     = 1'b0;
    test          = new(lsu, coh, axi);
    fork
      test.cycle_loop();
    join_none
    test.run();
    $finish;
  end
endmodule : tb_dcache_coh
