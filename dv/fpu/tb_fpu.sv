// tb_fpu: unit bench of ib_fpu (ftl: the only configuration with HasFpu), written from the FP
// unit chapter and the RV32F specification. Every operation is checked against the reference
// model's RV32F arithmetic (dv/model, ib_ref_fp over DPI-C) by ib_fpu_sb; ib_fpu_driver issues
// back-to-back and gapped requests, commits, flushes, stalls the response consumer and resets
// the unit under traffic. +ops=N sets the number of checked operations (default 1,000,000).
// Prints "PASS fpu" with the figures, or "FAIL fpu" and the first mismatches.
module tb_fpu;
  import ib_fpu_pkg::*;
  import ib_fpu_tb_pkg::*;

  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgDefault;
  localparam int MaxCycles = 40_000_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  ib_fpu_if fif (.clk(clk));

  ib_fpu #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (fif.rst_n),
      .req_valid_i(fif.req_valid),
      .req_ready_o(fif.req_ready),
      .req_i      (fif.req),
      .rsp_valid_o(fif.rsp_valid),
      .rsp_ready_i(fif.rsp_ready),
      .rsp_o      (fif.rsp),
      .commit_i   (fif.commit),
      .flush_i    (fif.flush),
      .idle_o     (fif.idle)
  );

  initial begin
    ib_fpu_driver drv;
    longint       n_ops;
    n_ops = 1_000_000;
    void'($value$plusargs("ops=%d", n_ops));
    drv = new(fif);
    drv.run(n_ops);
    $display("fpu: %0d operations checked, %0d accepted, %0d killed, %0d with exact latency",
             drv.sb.n_checked, drv.sb.n_accepted, drv.sb.n_killed, drv.sb.n_exact);
    $display("fpu: %0d cycles, %0d resets under traffic, FMA stream %0d of %0d cycles taken",
             drv.now, drv.n_resets, drv.stream_acc, drv.stream_cycles);
    $display("fpu: %0d requests refused, %0d of them with eight operations in the unit",
             drv.sb.n_refused, drv.sb.n_full);
    $display("fpu: %0d checked results rounded from an exact tie", drv.sb.n_tie);
    if (drv.sb.errors == 0 && drv.sb.n_checked >= n_ops && drv.sb.n_exact > 0 &&
        drv.n_resets > 0) begin
      $display("PASS fpu");
    end else begin
      $display("FAIL fpu: %0d errors", drv.sb.errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (MaxCycles) @(posedge clk);
    $display("FAIL fpu: watchdog after %0d cycles", MaxCycles);
    $finish;
  end
endmodule : tb_fpu
