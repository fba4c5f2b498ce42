// ib_local_regs: page decoder of the core-local register block (64 KiB at Cfg.LocalBase).
// Function: routes one device access of the core to the 4 KiB page of the unit that owns it
//   (ib_local_page_e) and returns that page's read data and error. Pages with no unit, accesses
//   from U-mode and accesses that are not naturally aligned words answer an error (access fault)
//   without reaching a page.
// Latency: combinational; the device bridge registers the request before and the response after.
// Handshakes: req_valid_i is a one-cycle access; page_valid_o[p] is that access to page p, whose
//   page_rsp_i[p] is taken in the same cycle. Writes have no side effect on an error.
module ib_local_regs
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg       = IbCfgDefault,
    parameter type     dev_req_t = ib_dev_req_t,
    parameter type     dev_rsp_t = ib_dev_rsp_t,
    parameter type     reg_req_t = ib_reg_req_t,
    parameter type     reg_rsp_t = ib_reg_rsp_t
) (
    input  logic                        clk_i,           // assertions only
    input  logic                        rst_ni,
    // Access from the device bridge
    input  logic                        req_valid_i,
    input  dev_req_t                    req_i,
    output dev_rsp_t                    rsp_o,
    // Pages
    input  logic     [IbLocalPages-1:0] page_present_i,  // a unit is connected to the page
    output logic     [IbLocalPages-1:0] page_valid_o,
    output reg_req_t                    page_req_o,
    input  reg_rsp_t [IbLocalPages-1:0] page_rsp_i
);

  localparam int unsigned PageW = $clog2(IbLocalPages);

  if (IbLocalPageLog2 + PageW != IbLocalSizeLog2) begin : g_chk_pages
    $error("ib_local_regs: pages must tile the 64 KiB block");
  end
  if ((Cfg.LocalBase & ((32'h1 << IbLocalSizeLog2) - 32'h1)) != 32'h0) begin : g_chk_base
    $error("ib_local_regs: LocalBase must be aligned to 64 KiB");
  end

  logic [PageW-1:0] page;
  logic             refused;  // U-mode, not a word, or no unit at the page

  assign page = req_i.addr[IbLocalPageLog2+:PageW];
  assign refused = req_i.user || (req_i.addr[1:0] != 2'b00) || !page_present_i[page]
                || (req_i.we && (req_i.be == 4'b0000));

  always_comb begin
    page_valid_o = '0;
    if (req_valid_i && !refused) begin
      page_valid_o[page] = 1'b1;
    end
  end

  always_comb begin
    page_req_o        = '0;
    page_req_o.offset = req_i.addr[IbLocalPageLog2-1:0];
    page_req_o.we     = req_i.we;
    page_req_o.be     = req_i.be;
    page_req_o.wdata  = req_i.wdata;
  end

  always_comb begin
    rsp_o = '0;
    if (refused) begin
      rsp_o.err = 1'b1;
    end else begin
      rsp_o.rdata = page_rsp_i[page].rdata;
      rsp_o.err   = page_rsp_i[page].err;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // At most one page is accessed per cycle.
  a_page_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(page_valid_o));
  // A page is accessed only on a request.
  a_page_on_req :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|page_valid_o) |-> req_valid_i);
`endif

endmodule : ib_local_regs
