// ib_test_atomic_irq: SC.W and AMOs on the DTCM under interrupts and DMA (LSU chapter, LR and SC
// and AMO; irq chapter, latency budget: an SC or AMO that has issued its access completes, once),
// with program lrsc_irq (+PROG=lrsc_irq: LR/ADDI/SC/BNEZ increments) or amo_irq (amoadd.w and
// amomaxu.w) under the reference-model scoreboard. The program increments a DTCM word N times
// (3000 in ftl, 2000 in channel: fixed by the program), with loads of the same DTCM bank before
// and between the atomics, TCM_STARVE set to 1. Meanwhile the test
//  * raises the level external interrupt source 1 (priority 1, direct mode; the handler is
//    `sw x0, 0(x21)` to a peripheral register, then `mret`), drops it right after the edge at
//    which the handler's store is on the peripheral port and raises it again 1 to 40 cycles
//    after the last handler store, until the program's loop ends;
//  * streams back-to-back INCR bursts of 8 full-width beats (zero-wait DMA master) into the
//    program's 2 KiB window `dma_win`, half of the beats with a single byte strobe (read-modify-
//    writes in the TCM), at most four bursts queued.
// Checked: the program's result words (the counter, and in AMO mode the amomaxu word) equal N,
// every retirement against the reference model, no assertion, at least 100 interrupts taken and
// 100 bursts written during the loop, and the window read back through the slave port against
// the model (DMA scoreboard).
class ib_test_atomic_irq extends ib_test_base;

  localparam int unsigned MinTakes = 100;
  localparam int unsigned MinBursts = 100;

  string                  prog;
  bit              [31:0] periph_reg;
  bit              [31:0] irq_on_addr;
  bit              [31:0] done_addr;
  bit                     irq_on;
  bit                     loop_done;
  int unsigned            n_handler;  // handler stores seen on the peripheral port
  longint unsigned        last_store;  // cycle of the last one
  int unsigned            n_bursts;
  int unsigned            n_rmw_beats;

  function new(ib_tb_vifs vifs);
    super.new("atomic_irq", vifs);
    max_cycles = 1_500_000;
  endfunction

  function void configure();
    env.dma.cfg.set_zero_wait();
  endfunction

  // The program's start and end of its loop (stores to irq_on and done) on the retirement port;
  // the handler's store on the peripheral port.
  task watch();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (r.kind != ib_pkg::RET_INSN || !r.mem_valid || !r.mem_we) continue;
        if (r.mem_addr == irq_on_addr) irq_on = 1'b1;
        if (r.mem_addr == done_addr) loop_done = 1'b1;
      end
      // The device drops its request at the handler's store (at once, after this edge).
      if (vifs.periph.req === 1'b1 && vifs.periph.we === 1'b1 && vifs.periph.addr == periph_reg)
      begin
        n_handler++;
        last_store           = vifs.probe.cycle;
        env.irq.drv.level[1] = 1'b0;
        vifs.irq.irq[1] <= 1'b0;
      end
    end
  endtask

  // Level source 1: raised, dropped at the handler's store (watch), raised again 1 to 40 cycles
  // after the last handler store (a store meanwhile, of a take that began before the level fell,
  // starts the count again).
  task irq_stream();
    while (!irq_on && env.failure() == "") clks(1);
    while (!loop_done && env.failure() == "" && errors.size() == 0) begin
      int unsigned     h0 = n_handler;
      int unsigned     d = 1 + $urandom % 40;
      longint unsigned t0;
      longint unsigned ls;
      env.irq.drv.set_irq(1, 1'b1);
      t0 = cycle();
      while (n_handler == h0 && !loop_done && cycle() - t0 < 2_000) clks(1);
      if (n_handler == h0 && !loop_done) begin
        fail("interrupt source 1 not taken within 2,000 cycles");
        break;
      end
      do begin
        ls = last_store;
        while (last_store == ls && cycle() < ls + d && !loop_done) clks(1);
      end while (last_store != ls && !loop_done);
    end
    env.irq.drv.set_irq(1, 1'b0);
  endtask

  // Back-to-back bursts of 8 beats into the window, half of the beats with one byte strobe.
  task dma_stream(bit [31:0] win);
    int unsigned bus = vifs.axi_s.bus_bytes;
    int unsigned n_start = env.dma.drv.n_done;
    while (!irq_on && env.failure() == "") clks(1);
    while (!loop_done && env.failure() == "" && errors.size() == 0) begin
      bit                    [31:0] off = 32'(($urandom % (2048 / bus - 8 + 1)) * bus);
      ib_axi_pkg::ib_axi_txn        b = env.dma.seq.full_write(win + off, 8, 4'(n_bursts));
      for (int unsigned i = 0; i < 8; i++) begin
        if ($urandom % 2 == 0) begin
          b.strb[i] = 8'(1 << ($urandom % bus));
          n_rmw_beats++;
        end
      end
      env.dma.drv.queue_write(b);
      n_bursts++;
      while (n_bursts - (env.dma.drv.n_done - n_start) > 4 && env.failure() == "") clks(1);
    end
  endtask

  task body();
    ib_mem_image        img;
    int                 code;
    bit                 ok;
    int unsigned        n = (env.cfg_id == 1) ? 2000 : 3000;
    bit          [31:0] win;
    if (!$value$plusargs("PROG=%s", prog)) prog = "lrsc_irq";
    check(prog == "lrsc_irq" || prog == "amo_irq", {"unknown program ", prog});
    if (errors.size() != 0) return;
    reset_dut();
    img = load_program(prog);
    if (errors.size() != 0) return;
    periph_reg  = env.cfg.PeriphBase + 32'h20;
    irq_on_addr = img.sym("irq_on");
    done_addr   = img.sym("done");
    win         = img.sym("dma_win");
    fork
      watch();
      irq_stream();
      dma_stream(win);
    join_none
    run_program(max_cycles - 50_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    check(result(0) == n, $sformatf("counter %0d after %0d increments", result(0), n));
    if (prog == "amo_irq") begin
      check(result(1) == n, $sformatf("amomaxu word %0d, expected %0d", result(1), n));
    end
    check(n_handler >= MinTakes, $sformatf(
          "%0d interrupts taken (at least %0d expected)", n_handler, MinTakes));
    check(n_bursts >= MinBursts, $sformatf(
          "%0d DMA bursts during the loop (at least %0d expected)", n_bursts, MinBursts));
    env.dma.drv.wait_idle(20_000, ok);
    check(ok, "DMA bursts did not complete");
    // Read back the window through the slave port (the DMA scoreboard compares with the model).
    for (int unsigned a = 0; a < 2048; a += 8 * vifs.axi_s.bus_bytes) begin
      env.dma.drv.queue_read(env.dma.seq.full_write(win + a, 8, 4'(a >> 6)));
    end
    env.dma.drv.wait_idle(20_000, ok);
    check(ok, "DMA read-back did not complete");
    check(env.dma_sb.n_reads != 0, "no DMA read checked");
    note($sformatf(
         "%s: counter %0d (N %0d); %0d interrupts taken; %0d DMA bursts (%0d single-byte beats)",
         prog,
         result(
             0
         ),
         n,
         n_handler,
         n_bursts,
         n_rmw_beats
         ));
  endtask

endclass : ib_test_atomic_irq
