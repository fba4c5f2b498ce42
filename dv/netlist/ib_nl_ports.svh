// ib_nl_ports.svh: the port set of one core of the netlist tests' DUT (every port of ib_top
// but the clock, the hart ID and the debug APB port), as macros of a name prefix: empty for
// ib_top, p0_ and p1_ for the two port sets of ib_top_ls. Channel widths (AXI ID 4, data 32
// bits, 16 interrupt sources). IB_NL_SET_DECL declares the testbench signals of the same names,
// IB_NL_SET_CONN connects them by name, IB_NL_SET_CTRL is the vector of control outputs
// (valids, readies, requests, fault, safe state, reset request) in the order of ib_nl_ctrl_name.

`define IB_NL_SET_DECL(p) \
  logic p``rst_ni; \
  logic p``fetch_enable_i; \
  logic [15:0] p``irq_i; \
  logic p``nmi_i; \
  logic p``wdt_clk_i; \
  logic p``wdt_rst_ni; \
  logic [31:0] p``boot_addr_i; \
  logic [3:0] p``m_axi_i_arid_o; \
  logic [31:0] p``m_axi_i_araddr_o; \
  logic [7:0] p``m_axi_i_arlen_o; \
  logic [2:0] p``m_axi_i_arsize_o; \
  logic [1:0] p``m_axi_i_arburst_o; \
  logic p``m_axi_i_arlock_o; \
  logic [3:0] p``m_axi_i_arcache_o; \
  logic [2:0] p``m_axi_i_arprot_o; \
  logic [3:0] p``m_axi_i_arqos_o; \
  logic p``m_axi_i_arvalid_o; \
  logic p``m_axi_i_arready_i; \
  logic [3:0] p``m_axi_i_rid_i; \
  logic [31:0] p``m_axi_i_rdata_i; \
  logic [1:0] p``m_axi_i_rresp_i; \
  logic p``m_axi_i_rlast_i; \
  logic p``m_axi_i_rvalid_i; \
  logic p``m_axi_i_rready_o; \
  logic [3:0] p``m_axi_d_awid_o; \
  logic [31:0] p``m_axi_d_awaddr_o; \
  logic [7:0] p``m_axi_d_awlen_o; \
  logic [2:0] p``m_axi_d_awsize_o; \
  logic [1:0] p``m_axi_d_awburst_o; \
  logic p``m_axi_d_awlock_o; \
  logic [3:0] p``m_axi_d_awcache_o; \
  logic [2:0] p``m_axi_d_awprot_o; \
  logic [3:0] p``m_axi_d_awqos_o; \
  logic p``m_axi_d_awvalid_o; \
  logic p``m_axi_d_awready_i; \
  logic [31:0] p``m_axi_d_wdata_o; \
  logic [3:0] p``m_axi_d_wstrb_o; \
  logic p``m_axi_d_wlast_o; \
  logic p``m_axi_d_wvalid_o; \
  logic p``m_axi_d_wready_i; \
  logic [3:0] p``m_axi_d_bid_i; \
  logic [1:0] p``m_axi_d_bresp_i; \
  logic p``m_axi_d_bvalid_i; \
  logic p``m_axi_d_bready_o; \
  logic [3:0] p``m_axi_d_arid_o; \
  logic [31:0] p``m_axi_d_araddr_o; \
  logic [7:0] p``m_axi_d_arlen_o; \
  logic [2:0] p``m_axi_d_arsize_o; \
  logic [1:0] p``m_axi_d_arburst_o; \
  logic p``m_axi_d_arlock_o; \
  logic [3:0] p``m_axi_d_arcache_o; \
  logic [2:0] p``m_axi_d_arprot_o; \
  logic [3:0] p``m_axi_d_arqos_o; \
  logic p``m_axi_d_arvalid_o; \
  logic p``m_axi_d_arready_i; \
  logic [3:0] p``m_axi_d_rid_i; \
  logic [31:0] p``m_axi_d_rdata_i; \
  logic [1:0] p``m_axi_d_rresp_i; \
  logic p``m_axi_d_rlast_i; \
  logic p``m_axi_d_rvalid_i; \
  logic p``m_axi_d_rready_o; \
  logic [3:0] p``s_axi_awid_i; \
  logic [31:0] p``s_axi_awaddr_i; \
  logic [7:0] p``s_axi_awlen_i; \
  logic [2:0] p``s_axi_awsize_i; \
  logic [1:0] p``s_axi_awburst_i; \
  logic p``s_axi_awlock_i; \
  logic [3:0] p``s_axi_awcache_i; \
  logic [2:0] p``s_axi_awprot_i; \
  logic [3:0] p``s_axi_awqos_i; \
  logic p``s_axi_awvalid_i; \
  logic p``s_axi_awready_o; \
  logic [31:0] p``s_axi_wdata_i; \
  logic [3:0] p``s_axi_wstrb_i; \
  logic p``s_axi_wlast_i; \
  logic p``s_axi_wvalid_i; \
  logic p``s_axi_wready_o; \
  logic [3:0] p``s_axi_bid_o; \
  logic [1:0] p``s_axi_bresp_o; \
  logic p``s_axi_bvalid_o; \
  logic p``s_axi_bready_i; \
  logic [3:0] p``s_axi_arid_i; \
  logic [31:0] p``s_axi_araddr_i; \
  logic [7:0] p``s_axi_arlen_i; \
  logic [2:0] p``s_axi_arsize_i; \
  logic [1:0] p``s_axi_arburst_i; \
  logic p``s_axi_arlock_i; \
  logic [3:0] p``s_axi_arcache_i; \
  logic [2:0] p``s_axi_arprot_i; \
  logic [3:0] p``s_axi_arqos_i; \
  logic p``s_axi_arvalid_i; \
  logic p``s_axi_arready_o; \
  logic [3:0] p``s_axi_rid_o; \
  logic [31:0] p``s_axi_rdata_o; \
  logic [1:0] p``s_axi_rresp_o; \
  logic p``s_axi_rlast_o; \
  logic p``s_axi_rvalid_o; \
  logic p``s_axi_rready_i; \
  logic p``periph_req_o; \
  logic p``periph_we_o; \
  logic [31:0] p``periph_addr_o; \
  logic [3:0] p``periph_be_o; \
  logic [31:0] p``periph_wdata_o; \
  logic p``periph_rvalid_i; \
  logic [31:0] p``periph_rdata_i; \
  logic p``periph_err_i; \
  logic p``fault_o; \
  logic p``safe_state_o; \
  logic p``reset_req_o;

`define IB_NL_SET_CONN(p) \
      .p``rst_ni(p``rst_ni), \
      .p``fetch_enable_i(p``fetch_enable_i), \
      .p``irq_i(p``irq_i), \
      .p``nmi_i(p``nmi_i), \
      .p``wdt_clk_i(p``wdt_clk_i), \
      .p``wdt_rst_ni(p``wdt_rst_ni), \
      .p``boot_addr_i(p``boot_addr_i), \
      .p``m_axi_i_arid_o(p``m_axi_i_arid_o), \
      .p``m_axi_i_araddr_o(p``m_axi_i_araddr_o), \
      .p``m_axi_i_arlen_o(p``m_axi_i_arlen_o), \
      .p``m_axi_i_arsize_o(p``m_axi_i_arsize_o), \
      .p``m_axi_i_arburst_o(p``m_axi_i_arburst_o), \
      .p``m_axi_i_arlock_o(p``m_axi_i_arlock_o), \
      .p``m_axi_i_arcache_o(p``m_axi_i_arcache_o), \
      .p``m_axi_i_arprot_o(p``m_axi_i_arprot_o), \
      .p``m_axi_i_arqos_o(p``m_axi_i_arqos_o), \
      .p``m_axi_i_arvalid_o(p``m_axi_i_arvalid_o), \
      .p``m_axi_i_arready_i(p``m_axi_i_arready_i), \
      .p``m_axi_i_rid_i(p``m_axi_i_rid_i), \
      .p``m_axi_i_rdata_i(p``m_axi_i_rdata_i), \
      .p``m_axi_i_rresp_i(p``m_axi_i_rresp_i), \
      .p``m_axi_i_rlast_i(p``m_axi_i_rlast_i), \
      .p``m_axi_i_rvalid_i(p``m_axi_i_rvalid_i), \
      .p``m_axi_i_rready_o(p``m_axi_i_rready_o), \
      .p``m_axi_d_awid_o(p``m_axi_d_awid_o), \
      .p``m_axi_d_awaddr_o(p``m_axi_d_awaddr_o), \
      .p``m_axi_d_awlen_o(p``m_axi_d_awlen_o), \
      .p``m_axi_d_awsize_o(p``m_axi_d_awsize_o), \
      .p``m_axi_d_awburst_o(p``m_axi_d_awburst_o), \
      .p``m_axi_d_awlock_o(p``m_axi_d_awlock_o), \
      .p``m_axi_d_awcache_o(p``m_axi_d_awcache_o), \
      .p``m_axi_d_awprot_o(p``m_axi_d_awprot_o), \
      .p``m_axi_d_awqos_o(p``m_axi_d_awqos_o), \
      .p``m_axi_d_awvalid_o(p``m_axi_d_awvalid_o), \
      .p``m_axi_d_awready_i(p``m_axi_d_awready_i), \
      .p``m_axi_d_wdata_o(p``m_axi_d_wdata_o), \
      .p``m_axi_d_wstrb_o(p``m_axi_d_wstrb_o), \
      .p``m_axi_d_wlast_o(p``m_axi_d_wlast_o), \
      .p``m_axi_d_wvalid_o(p``m_axi_d_wvalid_o), \
      .p``m_axi_d_wready_i(p``m_axi_d_wready_i), \
      .p``m_axi_d_bid_i(p``m_axi_d_bid_i), \
      .p``m_axi_d_bresp_i(p``m_axi_d_bresp_i), \
      .p``m_axi_d_bvalid_i(p``m_axi_d_bvalid_i), \
      .p``m_axi_d_bready_o(p``m_axi_d_bready_o), \
      .p``m_axi_d_arid_o(p``m_axi_d_arid_o), \
      .p``m_axi_d_araddr_o(p``m_axi_d_araddr_o), \
      .p``m_axi_d_arlen_o(p``m_axi_d_arlen_o), \
      .p``m_axi_d_arsize_o(p``m_axi_d_arsize_o), \
      .p``m_axi_d_arburst_o(p``m_axi_d_arburst_o), \
      .p``m_axi_d_arlock_o(p``m_axi_d_arlock_o), \
      .p``m_axi_d_arcache_o(p``m_axi_d_arcache_o), \
      .p``m_axi_d_arprot_o(p``m_axi_d_arprot_o), \
      .p``m_axi_d_arqos_o(p``m_axi_d_arqos_o), \
      .p``m_axi_d_arvalid_o(p``m_axi_d_arvalid_o), \
      .p``m_axi_d_arready_i(p``m_axi_d_arready_i), \
      .p``m_axi_d_rid_i(p``m_axi_d_rid_i), \
      .p``m_axi_d_rdata_i(p``m_axi_d_rdata_i), \
      .p``m_axi_d_rresp_i(p``m_axi_d_rresp_i), \
      .p``m_axi_d_rlast_i(p``m_axi_d_rlast_i), \
      .p``m_axi_d_rvalid_i(p``m_axi_d_rvalid_i), \
      .p``m_axi_d_rready_o(p``m_axi_d_rready_o), \
      .p``s_axi_awid_i(p``s_axi_awid_i), \
      .p``s_axi_awaddr_i(p``s_axi_awaddr_i), \
      .p``s_axi_awlen_i(p``s_axi_awlen_i), \
      .p``s_axi_awsize_i(p``s_axi_awsize_i), \
      .p``s_axi_awburst_i(p``s_axi_awburst_i), \
      .p``s_axi_awlock_i(p``s_axi_awlock_i), \
      .p``s_axi_awcache_i(p``s_axi_awcache_i), \
      .p``s_axi_awprot_i(p``s_axi_awprot_i), \
      .p``s_axi_awqos_i(p``s_axi_awqos_i), \
      .p``s_axi_awvalid_i(p``s_axi_awvalid_i), \
      .p``s_axi_awready_o(p``s_axi_awready_o), \
      .p``s_axi_wdata_i(p``s_axi_wdata_i), \
      .p``s_axi_wstrb_i(p``s_axi_wstrb_i), \
      .p``s_axi_wlast_i(p``s_axi_wlast_i), \
      .p``s_axi_wvalid_i(p``s_axi_wvalid_i), \
      .p``s_axi_wready_o(p``s_axi_wready_o), \
      .p``s_axi_bid_o(p``s_axi_bid_o), \
      .p``s_axi_bresp_o(p``s_axi_bresp_o), \
      .p``s_axi_bvalid_o(p``s_axi_bvalid_o), \
      .p``s_axi_bready_i(p``s_axi_bready_i), \
      .p``s_axi_arid_i(p``s_axi_arid_i), \
      .p``s_axi_araddr_i(p``s_axi_araddr_i), \
      .p``s_axi_arlen_i(p``s_axi_arlen_i), \
      .p``s_axi_arsize_i(p``s_axi_arsize_i), \
      .p``s_axi_arburst_i(p``s_axi_arburst_i), \
      .p``s_axi_arlock_i(p``s_axi_arlock_i), \
      .p``s_axi_arcache_i(p``s_axi_arcache_i), \
      .p``s_axi_arprot_i(p``s_axi_arprot_i), \
      .p``s_axi_arqos_i(p``s_axi_arqos_i), \
      .p``s_axi_arvalid_i(p``s_axi_arvalid_i), \
      .p``s_axi_arready_o(p``s_axi_arready_o), \
      .p``s_axi_rid_o(p``s_axi_rid_o), \
      .p``s_axi_rdata_o(p``s_axi_rdata_o), \
      .p``s_axi_rresp_o(p``s_axi_rresp_o), \
      .p``s_axi_rlast_o(p``s_axi_rlast_o), \
      .p``s_axi_rvalid_o(p``s_axi_rvalid_o), \
      .p``s_axi_rready_i(p``s_axi_rready_i), \
      .p``periph_req_o(p``periph_req_o), \
      .p``periph_we_o(p``periph_we_o), \
      .p``periph_addr_o(p``periph_addr_o), \
      .p``periph_be_o(p``periph_be_o), \
      .p``periph_wdata_o(p``periph_wdata_o), \
      .p``periph_rvalid_i(p``periph_rvalid_i), \
      .p``periph_rdata_i(p``periph_rdata_i), \
      .p``periph_err_i(p``periph_err_i), \
      .p``fault_o(p``fault_o), \
      .p``safe_state_o(p``safe_state_o), \
      .p``reset_req_o(p``reset_req_o)

`define IB_NL_SET_CTRL(p) \
  { \
    p``m_axi_i_arvalid_o, \
    p``m_axi_i_rready_o, \
    p``m_axi_d_awvalid_o, \
    p``m_axi_d_wvalid_o, \
    p``m_axi_d_bready_o, \
    p``m_axi_d_arvalid_o, \
    p``m_axi_d_rready_o, \
    p``s_axi_awready_o, \
    p``s_axi_wready_o, \
    p``s_axi_bvalid_o, \
    p``s_axi_arready_o, \
    p``s_axi_rvalid_o, \
    p``periph_req_o, \
    p``fault_o, \
    p``safe_state_o, \
    p``reset_req_o \
  }

`define IB_NL_SET_NCTRL 16

// Inputs of a port set held idle (no request, no response, no interrupt), resets low; the
// watchdog clock is the testbench's.
`define IB_NL_SET_IDLE(p) \
  p``rst_ni = '0; \
  p``fetch_enable_i = '0; \
  p``irq_i = '0; \
  p``nmi_i = '0; \
  p``wdt_rst_ni = '0; \
  p``boot_addr_i = '0; \
  p``m_axi_i_arready_i = '0; \
  p``m_axi_i_rid_i = '0; \
  p``m_axi_i_rdata_i = '0; \
  p``m_axi_i_rresp_i = '0; \
  p``m_axi_i_rlast_i = '0; \
  p``m_axi_i_rvalid_i = '0; \
  p``m_axi_d_awready_i = '0; \
  p``m_axi_d_wready_i = '0; \
  p``m_axi_d_bid_i = '0; \
  p``m_axi_d_bresp_i = '0; \
  p``m_axi_d_bvalid_i = '0; \
  p``m_axi_d_arready_i = '0; \
  p``m_axi_d_rid_i = '0; \
  p``m_axi_d_rdata_i = '0; \
  p``m_axi_d_rresp_i = '0; \
  p``m_axi_d_rlast_i = '0; \
  p``m_axi_d_rvalid_i = '0; \
  p``s_axi_awid_i = '0; \
  p``s_axi_awaddr_i = '0; \
  p``s_axi_awlen_i = '0; \
  p``s_axi_awsize_i = '0; \
  p``s_axi_awburst_i = '0; \
  p``s_axi_awlock_i = '0; \
  p``s_axi_awcache_i = '0; \
  p``s_axi_awprot_i = '0; \
  p``s_axi_awqos_i = '0; \
  p``s_axi_awvalid_i = '0; \
  p``s_axi_wdata_i = '0; \
  p``s_axi_wstrb_i = '0; \
  p``s_axi_wlast_i = '0; \
  p``s_axi_wvalid_i = '0; \
  p``s_axi_bready_i = '0; \
  p``s_axi_arid_i = '0; \
  p``s_axi_araddr_i = '0; \
  p``s_axi_arlen_i = '0; \
  p``s_axi_arsize_i = '0; \
  p``s_axi_arburst_i = '0; \
  p``s_axi_arlock_i = '0; \
  p``s_axi_arcache_i = '0; \
  p``s_axi_arprot_i = '0; \
  p``s_axi_arqos_i = '0; \
  p``s_axi_arvalid_i = '0; \
  p``s_axi_rready_i = '0; \
  p``periph_rvalid_i = '0; \
  p``periph_rdata_i = '0; \
  p``periph_err_i = '0;

