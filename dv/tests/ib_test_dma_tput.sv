// ib_test_dma_tput: DMA write throughput into the DTCM with the core idle (fetch disabled).
// Full-strobe INCR bursts of 256 full-width beats, 4096 beats in all, from the DMA master in
// zero-wait mode. Rate = beats / cycles from the first to the last W handshake; the requirement
// is at least 0.9 beats per cycle (64-bit AXI, ftl; the channel build prints its figure). Then
// every written word is read back by backdoor (check bits decoded by the testbench's own SECDED
// model, which must find no error) and through the slave port, and compared with the data sent.
class ib_test_dma_tput extends ib_test_base;

  function new(ib_tb_vifs vifs);
    super.new("dma_tput", vifs);
    max_cycles = 200_000;
  endfunction

  function void configure();
    env.dma.cfg.set_zero_wait();
  endfunction

  task body();
    int unsigned        beats = 4096;
    int unsigned        per_burst = 256;
    int unsigned        bus = vifs.axi_s.bus_bytes;
    bit          [31:0] span = env.cfg.DtcmBytes;
    bit                 ok;
    real                rate;
    int unsigned        bad = 0;
    reset_dut();
    env.loader.clear(1);
    env.dma.mon.clear_stats();
    for (int unsigned b = 0; b < beats / per_burst; b++) begin
      bit [31:0] addr = env.cfg.DtcmBase + ((b * per_burst * bus) % span);
      env.dma.drv.queue_write(env.dma.seq.full_write(addr, per_burst, 4'(b)));
    end
    env.dma.drv.wait_idle(100_000, ok);
    check(ok, "DMA bursts did not complete");
    if (!ok) return;
    check(env.dma.mon.n_wbeats == beats, $sformatf("%0d W beats seen", env.dma.mon.n_wbeats));
    rate = real'(env.dma.mon.n_wbeats) /
           real'(env.dma.mon.last_wbeat_cycle - env.dma.mon.first_wbeat_cycle + 1);
    note($sformatf(
         "DMA into DTCM: %0d beats of %0d bytes in %0d cycles: %.3f beats/cycle",
         env.dma.mon.n_wbeats,
         bus,
         env.dma.mon.last_wbeat_cycle - env.dma.mon.first_wbeat_cycle + 1,
         rate
         ));
    if (env.cfg.AxiDataWidth == 64) begin
      check(rate >= 0.9, $sformatf("DMA rate %.3f beats/cycle below 0.9", rate));
    end
    // Backdoor check of the written words (the model holds what the bursts wrote).
    for (bit [31:0] a = env.cfg.DtcmBase; a < env.cfg.DtcmBase + 4 * per_burst * bus; a += 4) begin
      int unsigned        st;
      bit          [31:0] got = env.loader.read_word(a, st);
      bit          [31:0] exp = '0;
      for (int i = 0; i < 4; i++) exp[8*i+:8] = ib_ref_dpi_pkg::ib_ref_mem_read8(a + i);
      if ((got != exp || st != 0) && bad < 5) begin
        fail($sformatf("DTCM %h: backdoor %h (ECC status %0d), written %h", a, got, st, exp));
        bad++;
      end
    end
    // Read back through the slave port (the DMA scoreboard compares with the model).
    for (int unsigned b = 0; b < 4; b++) begin
      ib_axi_pkg::ib_axi_txn t = env.dma.seq.full_write(
          env.cfg.DtcmBase + b * per_burst * bus, per_burst, 4'(b)
      );
      env.dma.drv.queue_read(t);
    end
    env.dma.drv.wait_idle(50_000, ok);
    check(ok, "DMA read-back did not complete");
    check(env.dma_sb.n_reads == 4, $sformatf("%0d reads checked", env.dma_sb.n_reads));
  endtask

endclass : ib_test_dma_tput
