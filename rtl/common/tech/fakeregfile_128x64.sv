// fakeregfile_128x64: behavioral simulation model of the ASAP7 register-file macro of the
// same name: one read and one write port, 128 words of 64 bits, per-bit write mask.
// Pin names as in the macro's LEF view. Simulation only: synthesis reads the macro's
// liberty view, and the synthesis file list leaves this file out.
// The behavior (latency 1, read before write, the word array `mem` for error injection) is the
// body shared by every register-file model, ib_fakeregfile_body.svh.
module fakeregfile_128x64 (
    // Read port
    input  logic        rclk,       // read clock
    input  logic        ren_in,     // read enable
    input  logic [ 6:0] raddr_in,   // read word address
    output logic [63:0] rdata_out,  // read data
    // Write port
    input  logic        wclk,       // write clock
    input  logic        wen_in,     // write enable
    input  logic [ 6:0] waddr_in,   // write word address
    input  logic [63:0] wdata_in,   // write data
    input  logic [63:0] wmask_in    // write mask, 1 = write the bit
);

  localparam int unsigned Words = 128;
  localparam int unsigned Bits = 64;

  `include "ib_fakeregfile_body.svh"

endmodule : fakeregfile_128x64
