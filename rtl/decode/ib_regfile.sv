// ib_regfile: integer register file, 32 x 32 bits in flops.
// Function: x0 reads zero and is never written. NumWrite write ports; when several write the
//   same register in a cycle the highest-numbered port wins (port 1 = WB slot 1, the younger
//   instruction). NumRead combinational read ports with write-through: a read of a register
//   written in the same cycle returns the value being written (highest port first).
// Latency: reads combinational, writes at the clock edge. The flops have no reset (datapath);
//   software initializes the registers it uses.
// Handshakes: none (write enables and read addresses are taken every cycle).
module ib_regfile
  import ib_pkg::*;
#(
    parameter ib_cfg_t     Cfg      = IbCfgDefault,
    parameter int unsigned NumRead  = 4,
    parameter int unsigned NumWrite = 2
) (
    // Clock
    input  logic                      clk_i,
    // Write ports (WB)
    input  logic [NumWrite-1:0]       we_i,     // write enable per port
    input  logic [NumWrite-1:0][ 4:0] waddr_i,  // register number
    input  logic [NumWrite-1:0][31:0] wdata_i,  // value
    // Read ports (IS)
    input  logic [ NumRead-1:0][ 4:0] raddr_i,  // register number
    output logic [ NumRead-1:0][31:0] rdata_o   // value, x0 = 0, written value passed through
);

  // The register file has no configurable field: Cfg is taken for the uniform unit interface.
  /* verilator lint_off UNUSEDPARAM */
  localparam ib_cfg_t UnusedCfg = Cfg;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned NumRegs = 32;

  if ((NumRead < 1) || (NumWrite < 1)) begin : g_param_err
    $error("ib_regfile: NumRead and NumWrite must be at least 1");
  end

  logic [NumRegs-1:1][31:0] regs_q;

  // Per register: write enable and value (highest port wins)
  logic [NumRegs-1:1]       reg_we;
  logic [NumRegs-1:1][31:0] reg_wdata;
  always_comb begin
    reg_we    = '0;
    reg_wdata = '0;
    for (int unsigned r = 1; r < NumRegs; r++) begin
      for (int unsigned p = 0; p < NumWrite; p++) begin
        if (we_i[p] && (waddr_i[p] == 5'(r))) begin
          reg_we[r]    = 1'b1;
          reg_wdata[r] = wdata_i[p];
        end
      end
    end
  end

  for (genvar r = 1; r < NumRegs; r++) begin : g_reg
    always_ff @(posedge clk_i) begin
      if (reg_we[r]) begin
        regs_q[r] <= reg_wdata[r];
      end
    end
  end

  // Reads with write-through: the write ports are compared with the read address directly, so
  // the written value passes through two multiplexer levels only.
  always_comb begin
    for (int unsigned p = 0; p < NumRead; p++) begin
      rdata_o[p] = '0;
      if (raddr_i[p] != 5'd0) begin
        rdata_o[p] = regs_q[raddr_i[p]];
        for (int unsigned w = 0; w < NumWrite; w++) begin
          if (we_i[w] && (waddr_i[w] == raddr_i[p])) begin
            rdata_o[p] = wdata_i[w];
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Reference per cycle, from a one-hot decode of each port (simulation only): the registers
  // written (never x0), and per read port the value a write in this cycle passes through.
  logic [ NumRegs-1:0]       chk_written;
  logic [ NumRead-1:0]       chk_through;
  logic [ NumRead-1:0][31:0] chk_value;
  logic [NumWrite-1:0]       chk_lands;  // port w is the highest writer of its register

  always_comb begin
    chk_written = '0;
    chk_through = '0;
    chk_value   = '0;
    for (int unsigned w = 0; w < NumWrite; w++) begin
      if (we_i[w] && (waddr_i[w] != 5'd0)) begin
        chk_written = chk_written | (NumRegs'(1) << waddr_i[w]);
      end
      for (int unsigned p = 0; p < NumRead; p++) begin
        if (we_i[w] && (waddr_i[w] == raddr_i[p]) && (raddr_i[p] != 5'd0)) begin
          chk_through[p] = 1'b1;
          chk_value[p]   = wdata_i[w];
        end
      end
    end
    for (int unsigned w = 0; w < NumWrite; w++) begin
      chk_lands[w] = we_i[w] && (waddr_i[w] != 5'd0);
      for (int unsigned v = w + 1; v < NumWrite; v++) begin
        if (we_i[v] && (waddr_i[v] == waddr_i[w])) chk_lands[w] = 1'b0;
      end
    end
  end

  // The array is written exactly where a port writes a register other than x0.
  a_write_decode :
  assert property (@(posedge clk_i) {reg_we, 1'b0} == chk_written)
  else $error("ib_regfile: register write enables %h, expected %h", reg_we, chk_written);

  for (genvar p = 0; p < NumRead; p++) begin : g_sva_read
    a_x0_zero :
    assert property (@(posedge clk_i) (raddr_i[p] == 5'd0) |-> (rdata_o[p] == '0))
    else $error("ib_regfile: read port %0d returns %h for x0", p, rdata_o[p]);
    a_write_through :
    assert property (@(posedge clk_i) chk_through[p] |-> (rdata_o[p] == chk_value[p]))
    else $error("ib_regfile: read port %0d misses the value written in this cycle", p);
  end

  // A write lands: the register holds the highest writer's value in the next cycle.
  for (genvar w = 0; w < NumWrite; w++) begin : g_sva_write
    a_write_lands :
    assert property (@(posedge clk_i) chk_lands[w] |=> (regs_q[$past(
        waddr_i[w]
    )] == $past(
        wdata_i[w]
    )))
    else $error("ib_regfile: write port %0d value not stored", w);
  end
`endif

endmodule : ib_regfile
