// ib_fpu_regfile: FP register file, 32 x 32 bits in flops, one write enable per register.
// Function: three combinational read ports (rs1, rs2, rs3 of the FP operation in IS; FSW reads
//   its data on the rs2 port) with write-through: a read of a register written in the same
//   cycle returns the value being written. Two write ports: port 0 the FP unit's responses,
//   port 1 FLW at WB; when both write one register port 1 wins (the core's scoreboard keeps
//   them apart: assertion).
// Latency: reads combinational, writes at the clock edge. The flops have no reset (datapath):
//   FP registers are undefined after reset and software writes them before reading them.
// Handshakes: none (write enables and read addresses are taken every cycle).
module ib_fpu_regfile
  import ib_pkg::*;
#(
    parameter ib_cfg_t Cfg = IbCfgDefault
) (
    // Clock and reset (the reset only qualifies the assertions)
    input  logic             clk_i,
    input  logic             rst_ni,
    // Write ports: 0 = FP unit, 1 = FLW
    input  logic [1:0]       we_i,     // write enable per port
    input  logic [1:0][ 4:0] waddr_i,  // register number
    input  logic [1:0][31:0] wdata_i,  // value
    // Read ports: 0 = rs1, 1 = rs2, 2 = rs3
    input  logic [2:0][ 4:0] raddr_i,  // register number
    output logic [2:0][31:0] rdata_o   // value, written value passed through
);

  if (!Cfg.HasFpu) begin : g_cfg_err
    $error("ib_fpu_regfile: the configuration has no FPU (HasFpu off)");
  end

  localparam int unsigned NumRegs = 32;
  localparam int unsigned NumRead = 3;
  localparam int unsigned NumWrite = 2;

  logic [NumRegs-1:0][31:0] regs_q;

  // Per register: write enable and value (port 1 over port 0)
  logic [NumRegs-1:0]       reg_we;
  logic [NumRegs-1:0][31:0] reg_wdata;
  always_comb begin
    reg_we    = '0;
    reg_wdata = '0;
    for (int unsigned r = 0; r < NumRegs; r++) begin
      for (int unsigned p = 0; p < NumWrite; p++) begin
        if (we_i[p] && (waddr_i[p] == 5'(r))) begin
          reg_we[r]    = 1'b1;
          reg_wdata[r] = wdata_i[p];
        end
      end
    end
  end

  for (genvar r = 0; r < NumRegs; r++) begin : g_reg
    always_ff @(posedge clk_i) begin
      if (reg_we[r]) begin
        regs_q[r] <= reg_wdata[r];
      end
    end
  end

  // Reads with write-through (port 1 over port 0).
  always_comb begin
    for (int unsigned p = 0; p < NumRead; p++) begin
      rdata_o[p] = regs_q[raddr_i[p]];
      for (int unsigned w = 0; w < NumWrite; w++) begin
        if (we_i[w] && (waddr_i[w] == raddr_i[p])) begin
          rdata_o[p] = wdata_i[w];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The assertions read the asynchronous reset in disable iff; no logic samples it.
  /* verilator lint_off SYNCASYNCNET */
  a_no_collision :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(we_i[0] && we_i[1] && (waddr_i[0] == waddr_i[1])))
  else $error("ib_fpu_regfile: both write ports write f%0d", waddr_i[0]);
  a_write_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(reg_we) <= 2)
  else $error("ib_fpu_regfile: more registers written than write ports");
  for (genvar p = 0; p < NumRead; p++) begin : g_sva_read
    // The value read is the value written in this cycle, or else the stored one.
    a_read_through :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (we_i[1] && (waddr_i[1] == raddr_i[p])) |-> (rdata_o[p] == wdata_i[1]))
    else $error("ib_fpu_regfile: read port %0d missed the FLW write-through", p);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule : ib_fpu_regfile
