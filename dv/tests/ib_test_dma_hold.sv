// ib_test_dma_hold: DMA write throughput into the DTCM while the core runs program dma_hold,
// whose DTCM loads wait in EX (paired with a divide, or behind a device load in ME). Full-strobe
// INCR bursts of 256 full-width beats, 4096 beats in all, from the DMA master in zero-wait mode,
// into the third quarter of the DTCM (the program's data lies in the first). Rate = beats /
// cycles from the first to the last W handshake, checked against the 0.9 beats per cycle that
// the requirements set with the core idle: a held load must not take its bank from the AXI
// slave in every cycle. Also counted: the core's DTCM grants during the stream (a held load
// reads its word once). The program runs under the scoreboard and checks its loaded data; the
// written words are compared with the data sent through the slave port.
class ib_test_dma_hold extends ib_test_base;

  bit              streaming;
  longint unsigned n_core_gnt;  // core DTCM grants while the DMA streams

  function new(ib_tb_vifs vifs);
    super.new("dma_hold", vifs);
    max_cycles = 400_000;
  endfunction

  function void configure();
    env.dma.cfg.set_zero_wait();
  endfunction

  task count_core();
    forever begin
      @(posedge vifs.probe.clk);
      if (streaming && vifs.probe.rst_n === 1'b1 && vifs.probe.dtcm_valid === 1'b1
          && vifs.probe.dtcm_gnt === 1'b1) begin
        n_core_gnt++;
      end
    end
  endtask

  task body();
    int unsigned            beats = 4096;
    int unsigned            per_burst = 256;
    int unsigned            bus = vifs.axi_s.bus_bytes;
    bit              [31:0] quarter = env.cfg.DtcmBytes / 4;
    bit              [31:0] base = env.cfg.DtcmBase + 2 * quarter;
    ib_mem_image            img;
    int                     code;
    bit                     ok;
    real                    rate;
    longint unsigned        t_dma_end;
    reset_dut();
    img = load_program("dma_hold");
    if (errors.size() != 0) return;
    env.dma.mon.clear_stats();
    fork
      count_core();
      begin
        // Start the stream once the program is in its loop (first divides and device loads).
        clks(400);
        streaming = 1'b1;
        for (int unsigned b = 0; b < beats / per_burst; b++) begin
          bit [31:0] addr = base + ((b * per_burst * bus) % quarter);
          env.dma.drv.queue_write(env.dma.seq.full_write(addr, per_burst, 4'(b)));
        end
        env.dma.drv.wait_idle(200_000, ok);
        streaming = 1'b0;
        t_dma_end = cycle();
      end
    join_none
    run_program(max_cycles - 50_000, code);
    if (errors.size() != 0) return;
    check(code == 0, $sformatf("program exit code %0d", code));
    // The stream must have ended while the program still ran (the rate is that of a busy core).
    check(t_dma_end != 0 && ok, "DMA bursts did not complete before the program ended");
    if (t_dma_end == 0 || !ok) return;
    check(env.dma.mon.n_wbeats == beats, $sformatf("%0d W beats seen", env.dma.mon.n_wbeats));
    rate = real'(env.dma.mon.n_wbeats) /
           real'(env.dma.mon.last_wbeat_cycle - env.dma.mon.first_wbeat_cycle + 1);
    note($sformatf(
         {
           "DMA into DTCM with loads held in EX: %0d beats of %0d bytes in %0d cycles: ",
           "%.3f beats/cycle; core DTCM grants during the stream %0d"
         },
         env.dma.mon.n_wbeats,
         bus,
         env.dma.mon.last_wbeat_cycle - env.dma.mon.first_wbeat_cycle + 1,
         rate,
         n_core_gnt
         ));
    if (env.cfg.AxiDataWidth == 64) begin
      check(rate >= 0.9, $sformatf("DMA rate %.3f beats/cycle below 0.9", rate));
    end
    // Read back through the slave port (the DMA scoreboard compares with the model).
    for (int unsigned b = 0; b < quarter / (per_burst * bus) && b < 4; b++) begin
      env.dma.drv.queue_read(env.dma.seq.full_write(base + b * per_burst * bus, per_burst, 4'(b)));
    end
    env.dma.drv.wait_idle(50_000, ok);
    check(ok, "DMA read-back did not complete");
    check(env.dma_sb.n_reads != 0, "no read checked");
  endtask

endclass : ib_test_dma_hold
