// ib_apb_sva: APB4 protocol checker for the debug port of ib_top.
// Checks, after reset: no X on psel, penable and (during a transfer) the payload and pready; a
// transfer starts with a setup phase (psel without penable) followed by the access phase (psel
// and penable); penable never without psel; address, direction, write data, strobes and
// protection stable from setup to completion; access held until pready; penable low after the
// completing cycle; pready, prdata and pslverr known when a transfer completes.
module ib_apb_sva #(
    parameter string Name = "apb"
) (
    input logic        pclk,
    input logic        presetn,
    input logic        psel,
    input logic        penable,
    input logic [11:0] paddr,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr
);

  a_ctrl_known :
  assert property (@(posedge pclk) disable iff (!presetn) !$isunknown({psel, penable}))
  else $error("%s: X on psel or penable", Name);
  a_payload_known :
  assert property (@(posedge pclk) disable iff (!presetn) psel |-> !$isunknown(
      {paddr, pwrite, pstrb, pprot}
  ))
  else $error("%s: X on the request while psel", Name);
  a_wdata_known :
  assert property (@(posedge pclk) disable iff (!presetn) psel && pwrite |-> !$isunknown(pwdata))
  else $error("%s: X on pwdata of a write", Name);
  a_enable_needs_sel :
  assert property (@(posedge pclk) disable iff (!presetn) penable |-> psel)
  else $error("%s: penable without psel", Name);
  a_setup_then_access :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !penable |=> psel && penable)
  else $error("%s: setup phase not followed by the access phase", Name);
  a_hold_until_ready :
  assert property (@(posedge pclk) disable iff (!presetn)
                   psel && penable && !pready
                   |=> psel && penable && $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ))
  else $error("%s: access phase changed before pready", Name);
  a_setup_stable :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !penable |=> $stable(
      {paddr, pwrite, pwdata, pstrb, pprot}
  ))
  else $error("%s: request changed between setup and access", Name);
  a_enable_drops :
  assert property (@(posedge pclk) disable iff (!presetn) psel && penable && pready |=> !penable)
  else $error("%s: penable still high after the completing cycle", Name);
  a_ready_known :
  assert property (@(posedge pclk) disable iff (!presetn) psel && penable |-> !$isunknown(pready))
  else $error("%s: X on pready in the access phase", Name);
  a_resp_known :
  assert property (@(posedge pclk) disable iff (!presetn) psel && penable && pready |-> !$isunknown(
      pslverr
  ) && (pwrite || pslverr || !$isunknown(
      prdata
  )))
  else $error("%s: X on pslverr or read data at completion", Name);

endmodule : ib_apb_sva
