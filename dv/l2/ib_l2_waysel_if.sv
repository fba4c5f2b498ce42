// ib_l2_waysel_if: the ports of one ib_l2_waysel (an L2 bank's tag compare and victim choice),
// driven alone by the bench's unit check (ib_l2_waysel_chk, mode waysel).
interface ib_l2_waysel_if (
    input logic clk  // core clock
);
  import ib_pkg::*;
  import ib_l2_pkg::*;

  localparam int unsigned Ways = IbCfgDefault.L2Ways;
  localparam int unsigned TagW = l2_tag_w(IbCfgDefault);

  logic                                    rst_n;  // reset of the unit
  logic                                    valid;  // a pass is in P2
  logic      [             31:5]           line;  // its line
  logic      [         Ways-1:0][TagW-1:0] tag;  // the row's tags
  l2_state_t [         Ways-1:0]           st;  // the row's states
  logic      [         Ways-1:0]           dbl;  // ways with a double error
  l2_tt_t    [L2TtabEntries-1:0]           ent;  // transaction-table entries
  logic                                    advance;  // a lookup missed
  logic      [         Ways-1:0]           hitv;  // ways holding the line
  logic                                    vc_valid;  // a victim candidate
  logic      [              2:0]           vc_way;
endinterface : ib_l2_waysel_if
