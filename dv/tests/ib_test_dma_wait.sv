// ib_test_dma_wait: core DTCM wait under continuous DMA. The DMA master streams zero-wait
// full-strobe bursts into the upper half of the DTCM for the whole run while the core runs a
// random load/store-heavy program whose data lies in the lower half. The monitor on the core's
// DTCM port (valid/gnt inside ib_top) measures the wait of every request; the requirement is at
// most four cycles. The program also runs under the scoreboard.
class ib_test_dma_wait extends ib_test_base;

  bit stop_dma;

  function new(ib_tb_vifs vifs);
    super.new("dma_wait", vifs);
    max_cycles = 2_000_000;
  endfunction

  function void configure();
    env.dma.cfg.set_zero_wait();
    env.dma_sb.check_reads = 1'b0;
  endfunction

  task dma_stream();
    bit          [31:0] half = env.cfg.DtcmBytes / 2;
    int unsigned        bus = vifs.axi_s.bus_bytes;
    int unsigned        b = 0;
    while (!stop_dma) begin
      // Keep four bursts queued.
      if (env.dma.drv.n_done + 4 > b) begin
        bit [31:0] addr = env.cfg.DtcmBase + half + ((b * 64 * bus) % (half - 64));
        env.dma.drv.queue_write(env.dma.seq.full_write(addr & ~32'(bus * 64 - 1), 64, 4'(b)));
        b++;
      end
      clks(1);
    end
  endtask

  task body();
    ib_gen_pkg::ib_rand_prog g = new();
    ib_mem_image             img;
    int                      code;
    bit                      ok;
    g.base        = env.cfg.ItcmBase;
    g.limit_bytes = (env.cfg.ItcmBytes < 32'h4000) ? env.cfg.ItcmBytes : 32'h4000;
    g.data_base   = env.cfg.DtcmBase + 32'h800;
    g.tohost_addr = env.cfg.DtcmBase + 32'h1000;
    g.n_segments  = 300;
    g.allow_exc   = 1'b0;
    g.w_mem       = 50;
    g.w_pair      = 20;
    img           = g.generate_program();
    reset_dut();
    load_image(img);
    if (errors.size() != 0) return;
    fork
      dma_stream();
    join_none
    clks(100);
    env.dtcm_mon.clear();
    run_program(1_000_000, code);
    stop_dma = 1'b1;
    env.dma.drv.wait_idle(50_000, ok);
    check(ok, "DMA stream did not drain");
    note($sformatf(
         "core DTCM requests %0d under DMA (%0d bursts): max wait %0d cycles, mean %.2f",
         env.dtcm_mon.n_req,
         env.dma.drv.n_done,
         env.dtcm_mon.max_wait,
         real'(env.dtcm_mon.total_wait) / real'(env.dtcm_mon.n_req + 1)
         ));
    check(env.dtcm_mon.n_req > 100, $sformatf("only %0d core DTCM requests", env.dtcm_mon.n_req));
    check(env.dtcm_mon.max_wait <= 4, $sformatf(
          "core DTCM wait %0d cycles, more than 4", env.dtcm_mon.max_wait));
  endtask

endclass : ib_test_dma_wait
