// ib_test_irq_amo_flush: forward progress of an AMO and of an LR/SC loop on cacheable AXI memory
// whose line the interrupt handler flushes or cleans at every take (program irq_amo_flush:
// NAMO amoadd.w, then NLRSC LR/SC increments, each after a cbo.flush of the line, so each
// starts a refill; a marker store after each). The AXI memory answers a read 20 cycles after
// its address and B 10 cycles after the last W. Two cycles after the handshake of a refill of
// the line on the data master's AR channel the test raises the level source 1, when at least
// Gap cycles (some thirty times a take) have passed since the last handler's store, and drops
// it at the handler's store; the handler then removes (cbo.flush) or cleans (cbo.clean) the
// line the operation is refilling. The rule (D-cache chapter, forward progress; irq chapter,
// latency budget): the operation completes at its first execution after which no interrupt
// is requested until the work it starts has ended; a handler that flushes the line makes it
// refill once more. Bound per operation, from its previous marker: its own flush's
// write-back, the pause, two refills, one take and the commit,
//   2 * WbCost + Pause + 2 * Refill + TakeMax + Commit,
// with WbCost = copy (4) + beats + B latency + 6, Refill = read latency + beats + 12, Pause 50
// turns of at most 5 cycles (an addi and a mispredicted branch). Checks: every operation's
// marker within its bound and with at most one take; takes in both phases (the scenario was
// reached); every take's latency at most 20 cycles (irq_lat's count); the program's exit code
// (it checks both words) and the reference model.
class ib_test_irq_amo_flush extends ib_test_irq_axi_base;

  localparam int unsigned NAmo = 48;
  localparam int unsigned NLrsc = 48;
  localparam int unsigned NOps = NAmo + NLrsc;
  localparam int unsigned RLat = 20;
  localparam int unsigned BLat = 10;
  localparam int unsigned Gap = 1500;
  localparam int unsigned LatTarget = 20;
  localparam int unsigned TakeMax = 120;  // rise to the handler's MRET retired
  localparam int unsigned Pause = 50 * 5;
  localparam int unsigned Commit = 20;
  localparam int unsigned MinTakes = 3;  // per phase
  localparam bit [31:0] AmoAddr = DcBase + 32'h3000;

  bit              [31:0] marker_addr;
  int unsigned            n_marker;
  longint unsigned        marker_cycle;
  int unsigned            n_ar;

  function new(ib_tb_vifs vifs);
    super.new("irq_amo_flush", vifs);
    max_cycles    = 400_000;
    drop_at_store = 1'b1;
  endfunction

  function void configure();
    set_axi_timing(RLat, BLat);
  endfunction

  function int unsigned op_bound();
    int unsigned beats = env.cfg.CacheLineBytes / (env.cfg.AxiDataWidth / 8);
    int unsigned wb_cost = 4 + beats + BLat + 6;
    int unsigned refill = RLat + beats + 12;
    return 2 * wb_cost + Pause + 2 * refill + TakeMax + Commit;
  endfunction

  function void retired(ib_pkg::ib_retire_t r);
    if (r.pc == handler_pc) count_lat(LatTarget);
    if (r.mem_valid && r.mem_we && r.mem_addr == marker_addr) begin
      n_marker++;
      marker_cycle = vifs.probe.cycle;
    end
  endfunction

  // A refill of the line: the source raised two cycles after its handshake, once Gap cycles
  // have passed since the last handler's store.
  task watch_ar();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      if (vifs.axi_d.arvalid === 1'b1 && vifs.axi_d.arready === 1'b1 &&
          vifs.axi_d.arlock === 1'b0 && (vifs.axi_d.araddr & ~32'h1f) == AmoAddr &&
          n_marker < NOps && !env.irq.drv.level[1] &&
          (n_store == 0 || cycle() >= store_cycle + Gap)) begin
        n_ar++;
        raise_later();
      end
    end
  endtask

  task body();
    ib_mem_image     img;
    int              code;
    int unsigned     takes_phase[2];
    longint unsigned worst_op   [2];
    longint unsigned t_prev;
    load_irq_program("irq_amo_flush", 32'h3000 + 32'h20, img);
    if (errors.size() != 0) return;
    marker_addr = img.sym("marker");
    worst_lat   = -1;
    fork
      watch();
      watch_ar();
    join_none
    start_fetch();
    t_prev = cycle();
    for (int unsigned i = 0; i < NOps && env.failure() == ""; i++) begin
      int unsigned     e0 = n_entry;
      int unsigned     takes;
      int unsigned     ph = (i < NAmo) ? 0 : 1;
      longint unsigned d;
      // The first operation's bound also covers the program's set-up (a few hundred cycles).
      longint unsigned lim = op_bound() + (i == 0 ? 2_000 : 0);
      while (n_marker <= i && cycle() - t_prev < 20 * lim && env.failure() == "") clks(1);
      takes = n_entry - e0;
      if (n_marker <= i) begin
        fail($sformatf(
             "%s %0d not completed in %0d cycles from the previous marker: %0d takes meanwhile",
             ph == 0 ? "AMO" : "LR/SC",
             ph == 0 ? i : i - NAmo,
             20 * lim,
             takes
             ));
        break;
      end
      d = marker_cycle - t_prev;
      if (d > worst_op[ph]) worst_op[ph] = d;
      takes_phase[ph] += takes;
      check(d <= lim, $sformatf(
            "%s %0d: marker %0d cycles after the previous one (%0d takes), bound %0d",
            ph == 0 ? "AMO" : "LR/SC",
            ph == 0 ? i : i - NAmo,
            d,
            takes,
            lim
            ));
      check(takes <= 1, $sformatf(
            "%s %0d: %0d takes before it completed, at most 1 expected (interval %0d)",
            ph == 0 ? "AMO" : "LR/SC",
            ph == 0 ? i : i - NAmo,
            takes,
            Gap
            ));
      t_prev = marker_cycle;
    end
    env.irq.drv.set_irq(1, 1'b0);
    if (errors.size() != 0 || env.failure() != "") return;
    check(takes_phase[0] >= MinTakes && takes_phase[1] >= MinTakes, $sformatf(
          "takes during the AMOs %0d, during the LR/SC loops %0d: fewer than %0d",
          takes_phase[0],
          takes_phase[1],
          MinTakes
          ));
    run_program(100_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    check(n_late == 0, $sformatf(
          "%0d takes over %0d cycles (worst %0d)", n_late, LatTarget, worst_lat));
    note($sformatf(
         "%0d AMOs (%0d takes, worst %0d cycles), %0d LR/SC (%0d takes, worst %0d); bound %0d",
         NAmo,
         takes_phase[0],
         worst_op[0],
         NLrsc,
         takes_phase[1],
         worst_op[1],
         op_bound()
         ));
    note($sformatf("%0d refills raised on, worst latency %0d cycles", n_raise, worst_lat));
  endtask

endclass : ib_test_irq_amo_flush
