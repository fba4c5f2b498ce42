// tb_fpu_regfile: unit bench of ib_fpu_regfile (ftl) against an array model, from the FP unit
// chapter: three combinational read ports with write-through (a register written in this cycle
// reads the value being written), two write ports taking effect at the clock edge, no reset
// (a register is compared only after its first write). Random addresses and enables, reads of
// registers written in the same cycle biased. The two ports never write one register in a cycle
// here: the chapter's "port 1 wins" is reported by the unit's assertion, which would stop the
// run. Prints "PASS fpu_regfile" with the number of read checks.
module tb_fpu_regfile;
  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgDefault;
  localparam int unsigned NumCycles = 200_000;

  logic             clk = 1'b0;
  logic             rst_n;
  logic [1:0]       we;
  logic [1:0][ 4:0] waddr;
  logic [1:0][31:0] wdata;
  logic [2:0][ 4:0] raddr;
  logic [2:0][31:0] rdata;

  always #5 clk = ~clk;

  ib_fpu_regfile #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  initial begin
    logic   [31:0] model       [32];
    bit            known       [32];
    int            errors = 0;
    longint        checks = 0;
    longint        through = 0;
    rst_n = 1'b0;
    we    = '0;
    waddr = '0;
    wdata = '0;
    raddr = '0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int n = 0; n < NumCycles; n++) begin
      @(negedge clk);
      for (int p = 0; p < 2; p++) begin
        we[p]    = $urandom_range(99, 0) < 40;
        waddr[p] = 5'($urandom);
        wdata[p] = $urandom;
      end
      if (we[0] && we[1] && waddr[0] == waddr[1]) waddr[1] = waddr[0] + 5'd1;
      for (int p = 0; p < 3; p++) begin
        unique case ($urandom_range(
            3, 0
        ))
          0:       raddr[p] = waddr[0];
          1:       raddr[p] = waddr[1];
          default: raddr[p] = 5'($urandom);
        endcase
      end
      #1;
      for (int p = 0; p < 3; p++) begin
        logic [31:0] exp;
        bit          have;
        exp  = model[raddr[p]];
        have = known[raddr[p]];
        if (we[0] && waddr[0] == raddr[p]) begin
          exp  = wdata[0];
          have = 1'b1;
        end
        if (we[1] && waddr[1] == raddr[p]) begin
          exp  = wdata[1];
          have = 1'b1;
        end
        if (have) begin
          checks++;
          if ((we[0] && waddr[0] == raddr[p]) || (we[1] && waddr[1] == raddr[p])) through++;
          if (rdata[p] !== exp) begin
            errors++;
            if (errors <= 10) begin
              $display("FAIL fpu_regfile: cycle %0d port %0d x%0d read %08x expected %08x", n, p,
                       raddr[p], rdata[p], exp);
            end
          end
        end
      end
      @(posedge clk);
      for (int p = 0; p < 2; p++) begin
        if (we[p]) begin
          model[waddr[p]] = wdata[p];
          known[waddr[p]] = 1'b1;
        end
      end
    end
    if (errors == 0 && checks > 0 && through > 0) begin
      $display("PASS fpu_regfile: %0d reads checked, %0d of them write-through", checks, through);
    end else begin
      $display("FAIL fpu_regfile: %0d errors in %0d reads", errors, checks);
    end
    $finish;
  end
endmodule : tb_fpu_regfile
