// fakeram7_64x28: behavioral model of the ASAP7 macro of the same name for the netlist tests
// (Icarus, dv/netlist): one port, 64 words of 28 bits, no write mask, pin names as in the macro's
// LEF view. The behavior (latency 1, pessimistic on unknown controls, no initialization) is the
// body shared by the netlist tests' RAM models, ib_nl_ram_body.svh.
module fakeram7_64x28 (
    input  logic        clk,      // clock
    input  logic        ce_in,    // chip enable: request in this cycle
    input  logic        we_in,    // write (1) or read (0)
    input  logic [ 5:0] addr_in,  // word address
    input  logic [27:0] wd_in,    // write data
    output logic [27:0] rd_out    // read data
);

  localparam int unsigned Words = 64;
  localparam int unsigned Bits = 28;

  `include "ib_nl_ram_body.svh"

endmodule : fakeram7_64x28
