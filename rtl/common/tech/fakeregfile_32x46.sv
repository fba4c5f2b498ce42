// fakeregfile_32x46: behavioral simulation model of the ASAP7 register-file macro of the
// same name: one read and one write port, 32 words of 46 bits, per-bit write mask.
// Pin names as in the macro's LEF view. Simulation only: synthesis reads the macro's
// liberty view, and the synthesis file list leaves this file out.
// Write: on a rising wclk with wen_in high, bits with wmask_in high of mem[waddr_in] take
// wdata_in. Read: latency 1; on a rising rclk with ren_in high rdata_out takes mem[raddr_in],
// and holds while ren_in is low. A read and a write of the same word on the same edge (rclk and
// wclk tied) return the old contents.
// The word array `mem` is the hook for error injection by tests. Its initial contents are
// undefined (random under Verilator with --x-initial unique).
module fakeregfile_32x46 (
    // Read port
    input  logic        rclk,       // read clock
    input  logic        ren_in,     // read enable
    input  logic [ 4:0] raddr_in,   // read word address
    output logic [45:0] rdata_out,  // read data
    // Write port
    input  logic        wclk,       // write clock
    input  logic        wen_in,     // write enable
    input  logic [ 4:0] waddr_in,   // write word address
    input  logic [45:0] wdata_in,   // write data
    input  logic [45:0] wmask_in    // write mask, 1 = write the bit
);

  localparam int unsigned Words = 32;
  localparam int unsigned Bits = 46;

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
  else $error("fakeregfile_32x46: ren_in unknown");
  a_wen_known :
  assert property (@(posedge wclk) !$isunknown(wen_in))
  else $error("fakeregfile_32x46: wen_in unknown");
  a_raddr_known :
  assert property (@(posedge rclk) ren_in |-> !$isunknown(raddr_in))
  else $error("fakeregfile_32x46: raddr_in unknown during a read");
  a_waddr_known :
  assert property (@(posedge wclk) wen_in |-> !$isunknown(waddr_in))
  else $error("fakeregfile_32x46: waddr_in unknown during a write");
`endif

endmodule : fakeregfile_32x46
