// fakeram7_256x32: behavioral simulation model of the ASAP7 macro of the same name:
// one port, 256 words of 32 bits, no write mask. Pin names as in the macro's LEF view.
// Simulation only: synthesis reads the macro's liberty view instead, and the synthesis
// file list leaves this file out.
// Latency 1: on a rising clk with ce_in high, we_in high writes wd_in to mem[addr_in] and we_in
// low reads mem[addr_in] onto rd_out, which then holds while ce_in is low. After a write rd_out is
// undefined (scrambled here, so that no user relies on it).
// The word array `mem` is the hook for error injection by tests. Its initial contents are
// undefined (random under Verilator with --x-initial unique).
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

  logic [Bits-1:0] mem[Words];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        for (int unsigned i = 0; i < Bits; i++) begin
          rd_out[i] <= 1'($urandom());
        end
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

`ifndef SYNTHESIS
  a_ctrl_known :
  assert property (@(posedge clk) !$isunknown(ce_in))
  else $error("fakeram7_256x32: ce_in unknown");
  a_req_known :
  assert property (@(posedge clk) ce_in |-> !$isunknown({we_in, addr_in}))
  else $error("fakeram7_256x32: we_in or addr_in unknown during a request");
`endif

endmodule : fakeram7_256x32
