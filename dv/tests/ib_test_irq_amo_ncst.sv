// ib_test_irq_amo_ncst: forward progress of an AMO on non-cacheable AXI memory (a memory
// attribute region) whose word the interrupt handler itself reads and writes (program
// irq_amo_ncst: NAMO amoadd.w, each after a pause, a marker store after each; the handler adds
// 0x100 to the AMO's word with an uncached load and a posted uncached store). The AXI memory
// answers a read 20 cycles after its address and B 10 cycles after the last W, with an
// exclusive monitor per ID that never fails at random. Two cycles after the handshake of the
// AMO's exclusive read (ARLOCK 1 at its word) the test raises the level source 1, when at
// least Gap cycles (some thirty times a take) have passed since the last handler's store, and
// drops it at the handler's store. The rule (D-cache chapter, exclusive accesses and forward
// progress): the handler's store to the AMO's word drops the kept read, and the AMO executed
// again reads again (one more attempt) and completes when no interrupt comes before its write's
// B. Bound per AMO, from its previous marker: the pause, two exclusive reads and the write,
// the handler's load and store, one take and the commit,
//   Pause + 2 * Excl + Excl + TakeMax + Commit, Excl = read latency + B latency + 24,
// Pause 50 turns of at most 5 cycles. Checks: every AMO's marker within its bound and with at
// most one take; at least MinTakes takes (the scenario was reached); every take's latency at
// most 20 cycles (irq_lat's count); the program's exit code (it checks the word: initial + NAMO
// + 0x100 per handler run) and the reference model.
class ib_test_irq_amo_ncst extends ib_test_irq_axi_base;

  localparam int unsigned NAmo = 64;
  localparam int unsigned RLat = 20;
  localparam int unsigned BLat = 10;
  localparam int unsigned Gap = 1500;
  localparam int unsigned LatTarget = 20;
  localparam int unsigned TakeMax = 120;
  localparam int unsigned Pause = 50 * 5;
  localparam int unsigned Commit = 20;
  localparam int unsigned MinTakes = 3;
  localparam bit [31:0] AmoAddr = DcBase + 32'h2000;

  bit              [31:0] marker_addr;
  int unsigned            n_marker;
  longint unsigned        marker_cycle;
  int unsigned            n_ar;

  function new(ib_tb_vifs vifs);
    super.new("irq_amo_ncst", vifs);
    max_cycles    = 400_000;
    drop_at_store = 1'b1;
    axi_excl      = 1'b1;
  endfunction

  function void configure();
    set_axi_timing(RLat, BLat);
  endfunction

  function int unsigned op_bound();
    int unsigned excl = RLat + BLat + 24;
    return Pause + 3 * excl + TakeMax + Commit;
  endfunction

  function void retired(ib_pkg::ib_retire_t r);
    if (r.pc == handler_pc) count_lat(LatTarget);
    if (r.mem_valid && r.mem_we && r.mem_addr == marker_addr) begin
      n_marker++;
      marker_cycle = vifs.probe.cycle;
    end
  endfunction

  // The AMO's exclusive read: the source raised two cycles after its handshake, once Gap cycles
  // have passed since the last handler's store.
  task watch_ar();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      if (vifs.axi_d.arvalid === 1'b1 && vifs.axi_d.arready === 1'b1 &&
          vifs.axi_d.arlock === 1'b1 && vifs.axi_d.araddr == AmoAddr && n_marker < NAmo &&
          !env.irq.drv.level[1] && (n_store == 0 || cycle() >= store_cycle + Gap)) begin
        n_ar++;
        raise_later();
      end
    end
  endtask

  task body();
    ib_mem_image     img;
    int              code;
    int unsigned     n_takes;
    longint unsigned worst_op;
    longint unsigned t_prev;
    load_irq_program("irq_amo_ncst", 32'h3000, img);
    if (errors.size() != 0) return;
    marker_addr = img.sym("marker");
    worst_lat   = -1;
    fork
      watch();
      watch_ar();
    join_none
    start_fetch();
    t_prev = cycle();
    for (int unsigned i = 0; i < NAmo && env.failure() == ""; i++) begin
      int unsigned     e0 = n_entry;
      int unsigned     takes;
      longint unsigned d;
      // The first AMO's bound also covers the program's set-up (a few hundred cycles).
      longint unsigned lim = op_bound() + (i == 0 ? 2_000 : 0);
      while (n_marker <= i && cycle() - t_prev < 20 * lim && env.failure() == "") clks(1);
      takes = n_entry - e0;
      if (n_marker <= i) begin
        fail($sformatf(
             "AMO %0d not completed in %0d cycles from the previous marker: %0d takes",
             i,
             20 * lim,
             takes
             ));
        break;
      end
      d = marker_cycle - t_prev;
      if (d > worst_op) worst_op = d;
      n_takes += takes;
      check(d <= lim, $sformatf(
            "AMO %0d: marker %0d cycles after the previous one (%0d takes), bound %0d",
            i,
            d,
            takes,
            lim
            ));
      check(
          takes <= 1, $sformatf(
          "AMO %0d: %0d takes before it completed, at most 1 expected (interval %0d)", i, takes, Gap
          ));
      t_prev = marker_cycle;
    end
    env.irq.drv.set_irq(1, 1'b0);
    if (errors.size() != 0 || env.failure() != "") return;
    check(n_takes >= MinTakes, $sformatf(
          "%0d takes during the AMOs, fewer than %0d", n_takes, MinTakes));
    run_program(100_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    check(n_late == 0, $sformatf(
          "%0d takes over %0d cycles (worst %0d)", n_late, LatTarget, worst_lat));
    note($sformatf(
         "%0d AMOs, %0d takes (%0d exclusive reads raised on), worst %0d cycles (bound %0d)",
         NAmo,
         n_takes,
         n_raise,
         worst_op,
         op_bound()
         ));
  endtask

endclass : ib_test_irq_amo_ncst
