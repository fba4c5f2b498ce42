// ib_fakeregfile_body.svh: the one behavioral body of every fakeregfile_<words>x<bits> model
// (rtl/common/tech/fakeregfile_*.sv), included inside the model's module after its port list
// and its localparams Words and Bits. Simulation only (the synthesis file list leaves the models
// out). Write: on a rising wclk with wen_in high, the bits with wmask_in high of mem[waddr_in]
// take wdata_in. Read: latency 1; on a rising rclk with ren_in high rdata_out takes
// mem[raddr_in] and holds while ren_in is low. A read and a write of the same word on the same
// edge (rclk and wclk tied) return the old contents. The word array `mem` is the hook for error
// injection by tests; its initial contents are undefined (random under Verilator with
// --x-initial unique).

logic [Bits-1:0] mem[Words];

always_ff @(posedge wclk) begin
  if (wen_in) begin
    mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end
end

always_ff @(posedge rclk) begin
  if (ren_in) begin
    rdata_out <= mem[raddr_in];
  end
end

`ifndef SYNTHESIS
a_ren_known :
assert property (@(posedge rclk) !$isunknown(ren_in))
else $error("%m: ren_in unknown");
a_wen_known :
assert property (@(posedge wclk) !$isunknown(wen_in))
else $error("%m: wen_in unknown");
a_raddr_known :
assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
else $error("%m: raddr_in unknown during a read");
a_waddr_known :
assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in))
else $error("%m: waddr_in unknown during a write");
`endif
