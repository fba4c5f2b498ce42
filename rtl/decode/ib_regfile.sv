// ib_regfile: integer register file, 32 x 32 bits in flops.
// Function: x0 reads zero and is never written. NumWrite write ports; when several write the
//   same register in a cycle the highest-numbered port wins (port 1 = WB slot 1, the younger
//   instruction). NumRead combinational read ports with write-through: a read of a register
//   written in the same cycle returns the value being written (highest port first).
// Latency: reads combinational, writes at the clock edge. The flops have no reset (datapath);
//   software initializes the registers it uses.
module ib_regfile #(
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

endmodule : ib_regfile
