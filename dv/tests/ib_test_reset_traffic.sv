// ib_test_reset_traffic: reset under traffic. A random program runs while the DMA master sends
// random bursts (reads and writes, all burst types, strobes, backpressure) to the upper half of
// the DTCM and to addresses outside the TCMs (DECERR); the core reset is asserted at a random
// cycle in the middle of both, with bursts still queued, so that the DMA master presents them on
// the first edge after the reset release (the earliest the AXI specification allows). After the
// reset the program is reloaded and must run to its end under the scoreboard, and the DMA traffic
// must complete with the expected responses.
class ib_test_reset_traffic extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("reset_traffic", vifs);
    // About 75 times the measured run (4,000 cycles, ftl and channel): the DMA drain wait
    // below has 200,000 cycles of its own.
    max_cycles = 300_000;
  endfunction

  task dma_traffic(int unsigned n);
    bit [31:0] win = env.cfg.DtcmBase + env.cfg.DtcmBytes / 2;
    for (int unsigned i = 0; i < n; i++) begin
      bit                    w = $urandom % 2;
      ib_axi_pkg::ib_axi_txn t;
      if ($urandom % 10 == 0) t = env.dma.seq.rand_burst(w, 32'h3000_0000, 32'h1000);
      else t = env.dma.seq.rand_burst(w, win, env.cfg.DtcmBytes / 2);
      if (w) env.dma.drv.queue_write(t);
      else env.dma.drv.queue_read(t);
    end
  endtask

  task body();
    ib_gen_pkg::ib_rand_prog g = new();
    ib_mem_image             img;
    int                      code;
    bit                      ok;
    g.base                 = env.cfg.ItcmBase;
    g.limit_bytes          = (env.cfg.ItcmBytes < 32'h4000) ? env.cfg.ItcmBytes : 32'h4000;
    g.data_base            = env.cfg.DtcmBase + 32'h800;
    g.tohost_addr          = env.cfg.DtcmBase + 32'h1000;
    g.n_segments           = 300;
    img                    = g.generate_program();
    // The core writes the lower half only; DMA reads of the upper half are checked.
    env.dma_sb.check_reads = 1'b1;
    reset_dut();
    load_image(img);
    if (errors.size() != 0) return;
    dma_traffic(40);
    start_fetch();
    clks(200 + $urandom % 1500);
    note($sformatf(
         "reset with %0d instructions retired, %0d DMA bursts done",
         env.sb.n_insn,
         env.dma.drv.n_done
         ));
    dma_traffic(8);
    // Reset drops bursts in flight (the scoreboard only sees completed ones); the TCMs are
    // reloaded while the reset holds, before the queued bursts start.
    vifs.probe.fetch_enable = 1'b0;
    fork
      vifs.core_cr.pulse_reset(8);
    join_none
    clks(3);
    load_image(img);
    clks(8);
    dma_traffic(40);
    run_program(50_000, code);
    env.dma.drv.wait_idle(200_000, ok);
    check(ok, "DMA traffic did not complete after the reset");
    note($sformatf(
         "%0d instructions, %0d DMA bursts (%0d writes, %0d reads checked)",
         env.sb.n_insn,
         env.dma.drv.n_done,
         env.dma_sb.n_writes,
         env.dma_sb.n_reads
         ));
  endtask

endclass : ib_test_reset_traffic
