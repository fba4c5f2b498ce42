// fakeram_256x64: behavioral model of the ASAP7 macro of the same name for the netlist tests
// (Icarus, dv/netlist): one port, 256 words of 64 bits, no write mask, pin names as in the macro's
// LEF view. The behavior (latency 1, pessimistic on unknown controls, no initialization) is the
// body shared by the netlist tests' RAM models, ib_nl_ram_body.svh.
module fakeram_256x64 (
    input  logic        clk,      // clock
    input  logic        ce_in,    // chip enable: request in this cycle
    input  logic        we_in,    // write (1) or read (0)
    input  logic [ 7:0] addr_in,  // word address
    input  logic [63:0] wd_in,    // write data
    output logic [63:0] rd_out    // read data
);

  localparam int unsigned Words = 256;
  localparam int unsigned Bits = 64;

  `include "ib_nl_ram_body.svh"

endmodule : fakeram_256x64
