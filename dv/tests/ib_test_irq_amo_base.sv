// ib_test_irq_amo_base: common frame of the tests of an AMO interrupted at every read it starts
// (forward progress of an AMO answered "again": D-cache chapter, sequenced port; irq chapter,
// latency budget). The test names its program (NAMO AMOs, each followed by a store of its
// iteration number to `marker`), the bytes of its AXI-memory area and the AMO's read (is_amo_ar:
// the refill of its line, or its exclusive read). The AXI memory answers a read 20 cycles
// after its address and B 10 cycles after the last W. Two cycles after each handshake of the
// AMO's read on the data master's AR channel the test raises the level source 1 (unless it is
// raised), and drops it at the handler's peripheral store; the interrupt is then taken while
// the AMO waits for that read, and the handler (the program's) would undo the read's work.
// The rule: the AMO executed again after the handler finds that work in place and completes
// without a new read, so each AMO sees one read and one take. Checks: every AMO's marker
// within 20,000 cycles of the previous one, with one or two takes in between (at least one:
// the scenario was reached; more than two: the AMO started over), every take within 20 cycles
// (irq_lat's count), the program's exit code (it checks the AMO word) and the model.
virtual class ib_test_irq_amo_base extends ib_test_irq_axi_base;

  localparam int unsigned LatTarget = 20;
  localparam int unsigned NAmo = 16;
  localparam int unsigned MaxTakes = 2;
  localparam longint unsigned AmoLimit = 20_000;

  string              prog;
  int unsigned        axi_bytes;
  bit          [31:0] marker_addr;
  int unsigned        n_marker;
  int unsigned        n_ar;

  function new(string name, ib_tb_vifs vifs);
    super.new(name, vifs);
    max_cycles    = 600_000;
    drop_at_store = 1'b1;
  endfunction

  pure virtual function bit is_amo_ar(bit [31:0] addr, bit lock);

  virtual function void configure();
    set_axi_timing(20, 10);
  endfunction

  // The latency of each take at the handler's entry; the markers. The device drops its
  // request at the handler's store (drop_at_store).
  function void retired(ib_pkg::ib_retire_t r);
    if (r.pc == handler_pc) count_lat(LatTarget);
    if (r.mem_valid && r.mem_we && r.mem_addr == marker_addr) n_marker++;
  endfunction

  // The AMO's read on the AR channel: the source raised two cycles after its handshake.
  task watch_ar();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      if (vifs.axi_d.arvalid === 1'b1 && vifs.axi_d.arready === 1'b1 && is_amo_ar(
              vifs.axi_d.araddr, vifs.axi_d.arlock
          ) && n_marker < NAmo) begin
        n_ar++;
        raise_later();
      end
    end
  endtask

  task body();
    ib_mem_image img;
    int          code;
    load_irq_program(prog, axi_bytes, img);
    if (errors.size() != 0) return;
    marker_addr = img.sym("marker");
    worst_lat   = -1;
    fork
      watch();
      watch_ar();
    join_none
    start_fetch();
    for (int unsigned i = 0; i < NAmo && env.failure() == ""; i++) begin
      longint unsigned t0 = cycle();
      int unsigned     e0 = n_entry;
      int unsigned     a0 = n_ar;
      int unsigned     takes;
      while (n_marker <= i && cycle() - t0 < AmoLimit && env.failure() == "") clks(1);
      takes = n_entry - e0;
      if (n_marker <= i) begin
        fail($sformatf(
             "AMO %0d not completed in %0d cycles: %0d takes, %0d reads of it meanwhile",
             i,
             AmoLimit,
             takes,
             n_ar - a0
             ));
        break;
      end
      check(takes >= 1 && takes <= MaxTakes, $sformatf(
            "AMO %0d: %0d takes (%0d reads of it) before it completed, expected 1 .. %0d",
            i,
            takes,
            n_ar - a0,
            MaxTakes
            ));
    end
    env.irq.drv.set_irq(1, 1'b0);
    if (errors.size() != 0 || env.failure() != "") return;
    run_program(100_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    check(n_late == 0, $sformatf(
          "%0d takes over %0d cycles (worst %0d)", n_late, LatTarget, worst_lat));
    note($sformatf(
         "%0d AMOs, %0d takes, %0d reads of the AMOs; worst latency %0d cycles",
         NAmo,
         n_entry,
         n_ar,
         worst_lat
         ));
  endtask

endclass : ib_test_irq_amo_base
