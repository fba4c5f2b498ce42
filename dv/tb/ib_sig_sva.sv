// ib_sig_sva: checks that level signals of ib_top (interrupt inputs, NMI, static inputs, fault
// outputs) carry no X after reset.
module ib_sig_sva #(
    parameter int unsigned W    = 1,
    parameter string       Name = "sig"
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [W-1:0] sig
);

  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig))
  else $error("%s: X after reset", Name);

endmodule : ib_sig_sva
