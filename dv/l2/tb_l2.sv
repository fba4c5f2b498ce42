// tb_l2: unit bench of ib_l2, the shared coherent L2 of the two-core cluster, written from the
// L2 chapter, the coherent L1 interface chapter and the architecture's two-core cluster section.
// Two L1 agents (ib_l2_agent) drive the coherent ports of core 0 and core 1, the memory slave
// (ib_l2_axi_mem) answers the AXI4 master, ib_l2_test runs the phases and the final checks.
// Plusargs: +mode=few|many|init (line pool; init: few, run by test-l2 with random initial
// values), flush or excl (directed scenarios, ib_l2_flush_dir and ib_l2_excl_dir), waysel (the
// unit check of a second, stand-alone ib_l2_waysel, the L2 held in reset); +ops=N (operations
// per core). Configuration:
// ib_pkg::IbCfgDefault (define IB_CFG_CHANNEL for the channel configuration). The L2 is enabled
// (the flush scenario clears ctl_en_i), its AXI timeouts are on with a limit far above the
// slave's latency, nothing is injected.
`include "ib_axi_typedef.svh"
`include "ib_coh_typedef.svh"

module tb_l2;
  import ib_pkg::*;
  import ib_coh_pkg::*;
  import ib_l2_pkg::*;
  import ib_l2_tb_pkg::*;

  localparam int unsigned Dw = Cfg.AxiDataWidth;

  `IB_COH_TYPEDEF_REQ(coh_req_t, L2ReqIdW)
  `IB_COH_TYPEDEF_WDAT(coh_wdat_t, Dw)
  `IB_COH_TYPEDEF_RSP(coh_rsp_t, L2ReqIdW, Dw)
  `IB_COH_TYPEDEF_SNP(coh_snp_t, L2SnpIdW)
  `IB_COH_TYPEDEF_SRSP(coh_srsp_t, L2SnpIdW, Dw)
  `IB_COH_TYPEDEF_ACK(coh_ack_t, L2ReqIdW)
  `IB_AXI_TYPEDEF_AX(ax_chan_t, L2AxiIdW)
  `IB_AXI_TYPEDEF_W(w_chan_t, Dw)
  `IB_AXI_TYPEDEF_B(b_chan_t, L2AxiIdW)
  `IB_AXI_TYPEDEF_R(r_chan_t, L2AxiIdW, Dw)

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ib_l2_core_if cif0 (.clk(clk));
  ib_l2_core_if cif1 (.clk(clk));
  ib_l2_axi_if axi (.clk(clk));
  ib_l2_waysel_if vsel (.clk(clk));

  logic           [          1:0] req_valid;
  coh_req_t       [          1:0] req;
  logic           [          1:0] req_ready;
  logic           [          1:0] wdat_valid;
  coh_wdat_t      [          1:0] wdat;
  logic           [          1:0] wdat_ready;
  logic           [          1:0] rsp_valid;
  coh_rsp_t       [          1:0] rsp;
  logic           [          1:0] rsp_ready;
  logic           [          1:0] snp_valid;
  coh_snp_t       [          1:0] snp;
  logic           [          1:0] snp_ready;
  logic           [          1:0] srsp_valid;
  coh_srsp_t      [          1:0] srsp;
  logic           [          1:0] srsp_ready;
  logic           [          1:0] ack_valid;
  coh_ack_t       [          1:0] ack;
  logic           [          1:0] ack_ready;
  ax_chan_t                       aw;
  w_chan_t                        w;
  b_chan_t                        b;
  ax_chan_t                       ar;
  r_chan_t                        r;
  l2_inject_ack_t                 inj_ack;
  ib_err_event_t  [L2ErrDets-1:0] err;
  l2_perf_t                       perf;

  // Core ports: one block per core, the interface's fields to the structs.
  `define TB_L2_CORE(c, cif) \
  assign req_valid[c]      = cif.req_valid; \
  assign req[c].op         = coh_req_op_e'(cif.req_op); \
  assign req[c].id         = cif.req_id; \
  assign req[c].addr       = cif.req_addr; \
  assign req[c].len        = cif.req_len; \
  assign req[c].size       = cif.req_size; \
  assign req[c].wrap       = cif.req_wrap; \
  assign req[c].cache      = cif.req_cache; \
  assign req[c].user       = cif.req_user; \
  assign cif.req_ready     = req_ready[c]; \
  assign wdat_valid[c]     = cif.wdat_valid; \
  assign wdat[c].data      = cif.wdat_data[Dw-1:0]; \
  assign wdat[c].strb      = cif.wdat_strb[Dw/8-1:0]; \
  assign wdat[c].last      = cif.wdat_last; \
  assign cif.wdat_ready    = wdat_ready[c]; \
  assign cif.rsp_valid     = rsp_valid[c]; \
  assign cif.rsp_kind      = rsp[c].kind; \
  assign cif.rsp_id        = rsp[c].id; \
  assign cif.rsp_data      = 64'(rsp[c].data); \
  assign cif.rsp_last      = rsp[c].last; \
  assign cif.rsp_resp      = rsp[c].resp; \
  assign cif.rsp_grant     = rsp[c].grant; \
  assign rsp_ready[c]      = cif.rsp_ready; \
  assign cif.snp_valid     = snp_valid[c]; \
  assign cif.snp_op        = snp[c].op; \
  assign cif.snp_id        = snp[c].id; \
  assign cif.snp_line      = snp[c].line; \
  assign snp_ready[c]      = cif.snp_ready; \
  assign srsp_valid[c]     = cif.srsp_valid; \
  assign srsp[c].id        = cif.srsp_id; \
  assign srsp[c].was_present = cif.srsp_was_present; \
  assign srsp[c].data_valid = cif.srsp_data_valid; \
  assign srsp[c].data      = cif.srsp_data[Dw-1:0]; \
  assign srsp[c].last      = cif.srsp_last; \
  assign cif.srsp_ready    = srsp_ready[c]; \
  assign ack_valid[c]      = cif.ack_valid; \
  assign ack[c].id         = cif.ack_id; \
  assign cif.ack_ready     = ack_ready[c];

  `TB_L2_CORE(0, cif0)
  `TB_L2_CORE(1, cif1)

  assign axi.awid            = aw.id;
  assign axi.awaddr          = aw.addr;
  assign axi.awlen           = aw.len;
  assign axi.awsize          = aw.size;
  assign axi.awburst         = aw.burst;
  assign axi.awlock          = aw.lock;
  assign axi.awcache         = aw.cache;
  assign axi.wdata           = 64'(w.data);
  assign axi.wstrb           = 8'(w.strb);
  assign axi.wlast           = w.last;
  assign axi.arid            = ar.id;
  assign axi.araddr          = ar.addr;
  assign axi.arlen           = ar.len;
  assign axi.arsize          = ar.size;
  assign axi.arburst         = ar.burst;
  assign axi.arlock          = ar.lock;
  assign axi.arcache         = ar.cache;
  assign axi.perf_hit        = perf.hit;
  assign axi.perf_miss       = perf.miss;
  assign axi.perf_back_inval = perf.back_inval;
  assign axi.perf_victim_wb  = perf.victim_wb;
  assign b.id                = axi.bid;
  assign b.resp              = axi.bresp;
  assign r.id                = axi.rid;
  assign r.data              = axi.rdata[Dw-1:0];
  assign r.resp              = axi.rresp;
  assign r.last              = axi.rlast;

  ib_l2 #(
      .Cfg       (Cfg),
      .coh_req_t (coh_req_t),
      .coh_wdat_t(coh_wdat_t),
      .coh_rsp_t (coh_rsp_t),
      .coh_snp_t (coh_snp_t),
      .coh_srsp_t(coh_srsp_t),
      .coh_ack_t (coh_ack_t),
      .aw_chan_t (ax_chan_t),
      .w_chan_t  (w_chan_t),
      .b_chan_t  (b_chan_t),
      .ar_chan_t (ax_chan_t),
      .r_chan_t  (r_chan_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (axi.rst_n),
      .req_valid_i    (req_valid),
      .req_i          (req),
      .req_ready_o    (req_ready),
      .wdat_valid_i   (wdat_valid),
      .wdat_i         (wdat),
      .wdat_ready_o   (wdat_ready),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .rsp_ready_i    (rsp_ready),
      .snp_valid_o    (snp_valid),
      .snp_o          (snp),
      .snp_ready_i    (snp_ready),
      .srsp_valid_i   (srsp_valid),
      .srsp_i         (srsp),
      .srsp_ready_o   (srsp_ready),
      .ack_valid_i    (ack_valid),
      .ack_i          (ack),
      .ack_ready_o    (ack_ready),
      .aw_valid_o     (axi.awvalid),
      .aw_o           (aw),
      .aw_ready_i     (axi.awready),
      .w_valid_o      (axi.wvalid),
      .w_o            (w),
      .w_ready_i      (axi.wready),
      .b_valid_i      (axi.bvalid),
      .b_i            (b),
      .b_ready_o      (axi.bready),
      .ar_valid_o     (axi.arvalid),
      .ar_o           (ar),
      .ar_ready_i     (axi.arready),
      .r_valid_i      (axi.rvalid),
      .r_i            (r),
      .r_ready_o      (axi.rready),
      .ctl_en_i       (axi.ctl_en),
      .ctl_op_valid_i (axi.ctl_op_valid),
      .ctl_op_ready_o (axi.ctl_op_ready),
      .ctl_op_i       (l2_op_e'(axi.ctl_op)),
      .ctl_op_all_i   (axi.ctl_op_all),
      .ctl_op_addr_i  (axi.ctl_op_addr),
      .ctl_busy_o     (axi.ctl_busy),
      .timeout_limit_i(32'd100_000),
      .inj_i          ('0),
      .inj_ack_o      (inj_ack),
      .err_valid_o    (axi.err_valid),
      .err_o          (err),
      .perf_o         (perf)
  );

  // Stand-alone tag compare and victim choice of a bank, for the unit check of mode waysel.
  ib_l2_waysel #(
      .Cfg(Cfg)
  ) u_waysel (
      .clk_i     (clk),
      .rst_ni    (vsel.rst_n),
      .valid_i   (vsel.valid),
      .line_i    (vsel.line),
      .tag_i     (vsel.tag),
      .st_i      (vsel.st),
      .dbl_i     (vsel.dbl),
      .ent_i     (vsel.ent),
      .advance_i (vsel.advance),
      .hitv_o    (vsel.hitv),
      .vc_valid_o(vsel.vc_valid),
      .vc_way_o  (vsel.vc_way)
  );

  // The L2's assertions are off while its reset is asserted; ib_l2_test turns them on at its
  // release.
  initial $assertoff(0, u_dut);

  initial begin
    ib_l2_test t = new(axi, cif0, cif1, vsel);
    t.run();
  end
endmodule
