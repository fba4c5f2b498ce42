// ib_tb_ls_bind: the protocol checkers of ib_top_bind on port set 1 of ib_tb_ls_wrap (IB_TB_LS
// build): AXI4 instruction and data masters, AXI4 slave port, peripheral port, interrupt, static
// and fault signals, each in reset while port set 1's core reset is asserted and throughout
// lock mode (port set 1 idle). The debug port is shared (ib_top_bind checks it).

bind ib_tb_ls_wrap ib_axi_sva #(
    .DW      (AxiDw),
    .IW      (AxiIw),
    .HasWrite(1'b0),
    .MaxReads(Cfg.AxiMaxReads),
    .Name    ("p1_m_axi_i")
) u_sva_m_axi_i_p1 (
    .clk_i  (clk_i),
    .rst_ni (p1_chk_rst_n),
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
    .arid   (p1_m_axi_i_arid_o),
    .araddr (p1_m_axi_i_araddr_o),
    .arlen  (p1_m_axi_i_arlen_o),
    .arsize (p1_m_axi_i_arsize_o),
    .arburst(p1_m_axi_i_arburst_o),
    .arvalid(p1_m_axi_i_arvalid_o),
    .arready(p1_m_axi_i_arready_i),
    .rid    (p1_m_axi_i_rid_i),
    .rdata  (p1_m_axi_i_rdata_i),
    .rresp  (p1_m_axi_i_rresp_i),
    .rlast  (p1_m_axi_i_rlast_i),
    .rvalid (p1_m_axi_i_rvalid_i),
    .rready (p1_m_axi_i_rready_o)
);

bind ib_tb_ls_wrap ib_axi_sva #(
    .DW      (AxiDw),
    .IW      (AxiIw),
    .HasWrite(1'b1),
    .MaxReads(Cfg.AxiMaxReads),
    .Name    ("p1_m_axi_d")
) u_sva_m_axi_d_p1 (
    .clk_i  (clk_i),
    .rst_ni (p1_chk_rst_n),
    .awid   (p1_m_axi_d_awid_o),
    .awaddr (p1_m_axi_d_awaddr_o),
    .awlen  (p1_m_axi_d_awlen_o),
    .awsize (p1_m_axi_d_awsize_o),
    .awburst(p1_m_axi_d_awburst_o),
    .awvalid(p1_m_axi_d_awvalid_o),
    .awready(p1_m_axi_d_awready_i),
    .wdata  (p1_m_axi_d_wdata_o),
    .wstrb  (p1_m_axi_d_wstrb_o),
    .wlast  (p1_m_axi_d_wlast_o),
    .wvalid (p1_m_axi_d_wvalid_o),
    .wready (p1_m_axi_d_wready_i),
    .bid    (p1_m_axi_d_bid_i),
    .bresp  (p1_m_axi_d_bresp_i),
    .bvalid (p1_m_axi_d_bvalid_i),
    .bready (p1_m_axi_d_bready_o),
    .arid   (p1_m_axi_d_arid_o),
    .araddr (p1_m_axi_d_araddr_o),
    .arlen  (p1_m_axi_d_arlen_o),
    .arsize (p1_m_axi_d_arsize_o),
    .arburst(p1_m_axi_d_arburst_o),
    .arvalid(p1_m_axi_d_arvalid_o),
    .arready(p1_m_axi_d_arready_i),
    .rid    (p1_m_axi_d_rid_i),
    .rdata  (p1_m_axi_d_rdata_i),
    .rresp  (p1_m_axi_d_rresp_i),
    .rlast  (p1_m_axi_d_rlast_i),
    .rvalid (p1_m_axi_d_rvalid_i),
    .rready (p1_m_axi_d_rready_o)
);

bind ib_tb_ls_wrap ib_axi_sva #(
    .DW      (AxiDw),
    .IW      (AxiIw),
    .HasWrite(1'b1),
    .MaxReads(16),
    .Name    ("p1_s_axi")
) u_sva_s_axi_p1 (
    .clk_i  (clk_i),
    .rst_ni (p1_chk_rst_n),
    .awid   (p1_s_axi_awid_i),
    .awaddr (p1_s_axi_awaddr_i),
    .awlen  (p1_s_axi_awlen_i),
    .awsize (p1_s_axi_awsize_i),
    .awburst(p1_s_axi_awburst_i),
    .awvalid(p1_s_axi_awvalid_i),
    .awready(p1_s_axi_awready_o),
    .wdata  (p1_s_axi_wdata_i),
    .wstrb  (p1_s_axi_wstrb_i),
    .wlast  (p1_s_axi_wlast_i),
    .wvalid (p1_s_axi_wvalid_i),
    .wready (p1_s_axi_wready_o),
    .bid    (p1_s_axi_bid_o),
    .bresp  (p1_s_axi_bresp_o),
    .bvalid (p1_s_axi_bvalid_o),
    .bready (p1_s_axi_bready_i),
    .arid   (p1_s_axi_arid_i),
    .araddr (p1_s_axi_araddr_i),
    .arlen  (p1_s_axi_arlen_i),
    .arsize (p1_s_axi_arsize_i),
    .arburst(p1_s_axi_arburst_i),
    .arvalid(p1_s_axi_arvalid_i),
    .arready(p1_s_axi_arready_o),
    .rid    (p1_s_axi_rid_o),
    .rdata  (p1_s_axi_rdata_o),
    .rresp  (p1_s_axi_rresp_o),
    .rlast  (p1_s_axi_rlast_o),
    .rvalid (p1_s_axi_rvalid_o),
    .rready (p1_s_axi_rready_i)
);

bind ib_tb_ls_wrap ib_periph_sva #(
    .Name   ("p1_periph"),
    .Timeout(Cfg.PeriphTimeoutReset)
) u_sva_periph_p1 (
    .clk_i (clk_i),
    .rst_ni(p1_chk_rst_n),
    .req   (p1_periph_req_o),
    .we    (p1_periph_we_o),
    .addr  (p1_periph_addr_o),
    .be    (p1_periph_be_o),
    .wdata (p1_periph_wdata_o),
    .rvalid(p1_periph_rvalid_i),
    .rdata (p1_periph_rdata_i),
    .err   (p1_periph_err_i)
);

bind ib_tb_ls_wrap ib_sig_sva #(
    .W   (IrqN + 1),
    .Name("p1_irq_i/nmi_i")
) u_sva_irq_p1 (
    .clk_i (clk_i),
    .rst_ni(p1_chk_rst_n),
    .sig   ({p1_irq_i, p1_nmi_i})
);

bind ib_tb_ls_wrap ib_sig_sva #(
    .W   (33),
    .Name("p1_boot_addr_i/fetch_enable_i")
) u_sva_static_p1 (
    .clk_i (clk_i),
    .rst_ni(p1_chk_rst_n),
    .sig   ({p1_boot_addr_i, p1_fetch_enable_i})
);

bind ib_tb_ls_wrap ib_sig_sva #(
    .W   (3),
    .Name("p1_fault_o/safe_state_o/reset_req_o")
) u_sva_fault_p1 (
    .clk_i (clk_i),
    .rst_ni(p1_chk_rst_n),
    .sig   ({p1_fault_o, p1_safe_state_o, p1_reset_req_o})
);
