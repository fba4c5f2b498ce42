// fakeram7_256x32: behavioral model of the ASAP7 macro of the same name for the netlist tests
// (Icarus, dv/netlist): one port, 256 words of 32 bits, no write mask, pin names as in the macro's
// LEF view. The behavior (latency 1, pessimistic on unknown controls, no initialization) is the
// body shared by the netlist tests' RAM models, ib_nl_ram_body.svh.
module fakeram7_256x32 (
    input  logic        clk,      // clock
    input  logic        ce_in,    // chip enable: request in this cycle
    input  logic        we_in,    // write (1) or read (0)
    input  logic [ 7:0] addr_in,  // word address
    input  logic [31:0] wd_in,    // write data
    output logic [31:0] rd_out    // read data
);

  localparam int unsigned Words = 256;
  localparam int unsigned Bits = 32;

  `include "ib_nl_ram_body.svh"

endmodule : fakeram7_256x32
