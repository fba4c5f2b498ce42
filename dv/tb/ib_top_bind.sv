// ib_top_bind: binds the protocol checkers to every interface of ib_top (in the IB_TB_LS build,
// of ib_tb_ls_wrap: port set 0 of ib_top_ls). The bind statements resolve AxiDw, AxiIw and Cfg in
// the scope of that module, so one file serves both configurations.
`include "ib_tb_paths.svh"

bind `IB_TB_DUT_MODULE ib_axi_sva #(
    .DW      (AxiDw),
    .IW      (AxiIw),
    .HasWrite(1'b0),
    .MaxReads(Cfg.AxiMaxReads),
    .Name    ("m_axi_i")
) u_sva_m_axi_i (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awid   ('0),
    .awaddr ('0),
    .awlen  ('0),
    .awsize ('0),
    .awburst('0),
    .awvalid(1'b0),
    .awready(1'b0),
    .wdata  ('0),
    .wstrb  ('0),
    .wlast  (1'b0),
    .wvalid (1'b0),
    .wready (1'b0),
    .bid    ('0),
    .bresp  ('0),
    .bvalid (1'b0),
    .bready (1'b0),
    .arid   (m_axi_i_arid_o),
    .araddr (m_axi_i_araddr_o),
    .arlen  (m_axi_i_arlen_o),
    .arsize (m_axi_i_arsize_o),
    .arburst(m_axi_i_arburst_o),
    .arvalid(m_axi_i_arvalid_o),
    .arready(m_axi_i_arready_i),
    .rid    (m_axi_i_rid_i),
    .rdata  (m_axi_i_rdata_i),
    .rresp  (m_axi_i_rresp_i),
    .rlast  (m_axi_i_rlast_i),
    .rvalid (m_axi_i_rvalid_i),
    .rready (m_axi_i_rready_o)
);

bind `IB_TB_DUT_MODULE ib_axi_sva #(
    .DW      (AxiDw),
    .IW      (AxiIw),
    .HasWrite(1'b1),
    .MaxReads(Cfg.AxiMaxReads),
    .Name    ("m_axi_d")
) u_sva_m_axi_d (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awid   (m_axi_d_awid_o),
    .awaddr (m_axi_d_awaddr_o),
    .awlen  (m_axi_d_awlen_o),
    .awsize (m_axi_d_awsize_o),
    .awburst(m_axi_d_awburst_o),
    .awvalid(m_axi_d_awvalid_o),
    .awready(m_axi_d_awready_i),
    .wdata  (m_axi_d_wdata_o),
    .wstrb  (m_axi_d_wstrb_o),
    .wlast  (m_axi_d_wlast_o),
    .wvalid (m_axi_d_wvalid_o),
    .wready (m_axi_d_wready_i),
    .bid    (m_axi_d_bid_i),
    .bresp  (m_axi_d_bresp_i),
    .bvalid (m_axi_d_bvalid_i),
    .bready (m_axi_d_bready_o),
    .arid   (m_axi_d_arid_o),
    .araddr (m_axi_d_araddr_o),
    .arlen  (m_axi_d_arlen_o),
    .arsize (m_axi_d_arsize_o),
    .arburst(m_axi_d_arburst_o),
    .arvalid(m_axi_d_arvalid_o),
    .arready(m_axi_d_arready_i),
    .rid    (m_axi_d_rid_i),
    .rdata  (m_axi_d_rdata_i),
    .rresp  (m_axi_d_rresp_i),
    .rlast  (m_axi_d_rlast_i),
    .rvalid (m_axi_d_rvalid_i),
    .rready (m_axi_d_rready_o)
);

bind `IB_TB_DUT_MODULE ib_axi_sva #(
    .DW      (AxiDw),
    .IW      (AxiIw),
    .HasWrite(1'b1),
    .MaxReads(16),
    .Name    ("s_axi")
) u_sva_s_axi (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .awid   (s_axi_awid_i),
    .awaddr (s_axi_awaddr_i),
    .awlen  (s_axi_awlen_i),
    .awsize (s_axi_awsize_i),
    .awburst(s_axi_awburst_i),
    .awvalid(s_axi_awvalid_i),
    .awready(s_axi_awready_o),
    .wdata  (s_axi_wdata_i),
    .wstrb  (s_axi_wstrb_i),
    .wlast  (s_axi_wlast_i),
    .wvalid (s_axi_wvalid_i),
    .wready (s_axi_wready_o),
    .bid    (s_axi_bid_o),
    .bresp  (s_axi_bresp_o),
    .bvalid (s_axi_bvalid_o),
    .bready (s_axi_bready_i),
    .arid   (s_axi_arid_i),
    .araddr (s_axi_araddr_i),
    .arlen  (s_axi_arlen_i),
    .arsize (s_axi_arsize_i),
    .arburst(s_axi_arburst_i),
    .arvalid(s_axi_arvalid_i),
    .arready(s_axi_arready_o),
    .rid    (s_axi_rid_o),
    .rdata  (s_axi_rdata_o),
    .rresp  (s_axi_rresp_o),
    .rlast  (s_axi_rlast_o),
    .rvalid (s_axi_rvalid_o),
    .rready (s_axi_rready_i)
);

bind `IB_TB_DUT_MODULE ib_periph_sva #(
    .Name   ("periph"),
    .Timeout(Cfg.PeriphTimeoutReset)
) u_sva_periph (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req   (periph_req_o),
    .we    (periph_we_o),
    .addr  (periph_addr_o),
    .be    (periph_be_o),
    .wdata (periph_wdata_o),
    .rvalid(periph_rvalid_i),
    .rdata (periph_rdata_i),
    .err   (periph_err_i)
);

bind `IB_TB_DUT_MODULE ib_apb_sva #(
    .Name("dbg_apb")
) u_sva_dbg_apb (
    .pclk   (dbg_pclk_i),
    .presetn(dbg_presetn_i),
    .psel   (dbg_psel_i),
    .penable(dbg_penable_i),
    .paddr  (dbg_paddr_i),
    .pwrite (dbg_pwrite_i),
    .pwdata (dbg_pwdata_i),
    .pstrb  (dbg_pstrb_i),
    .pprot  (dbg_pprot_i),
    .pready (dbg_pready_o),
    .prdata (dbg_prdata_o),
    .pslverr(dbg_pslverr_o)
);

bind `IB_TB_DUT_MODULE ib_sig_sva #(
    .W   (IrqN + 1),
    .Name("irq_i/nmi_i")
) u_sva_irq (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sig   ({irq_i, nmi_i})
);

bind `IB_TB_DUT_MODULE ib_sig_sva #(
    .W   (65),
    .Name("hart_id_i/boot_addr_i/fetch_enable_i")
) u_sva_static (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sig   ({hart_id_i, boot_addr_i, fetch_enable_i})
);

bind `IB_TB_DUT_MODULE ib_sig_sva #(
    .W   (3),
    .Name("fault_o/safe_state_o/reset_req_o")
) u_sva_fault (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sig   ({fault_o, safe_state_o, reset_req_o})
);

// The WB stage's occupancy and store-buffer entry (every load-store unit, both complexes of
// ib_top_ls).
bind ib_lsu ib_lsu_sb_sva #(
    .N(Cfg.SbEntries)
) u_tb_sb_sva (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .load_i    (u_wb.load_i),
    .wb_valid_i(u_wb.vld_q),
    .wb_owns_i (u_wb.vld_q && u_wb.sb_q),
    .sb_spec_i (u_sb.valid_q & ~u_sb.com_q)
);
