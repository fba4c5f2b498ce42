// ib_test_irq_lat: interrupt latency and preemption at the top level, with program irq_lat under
// the reference-model scoreboard. The irq agent raises random sources while the program's
// workload (divides, device loads, AMOs, store bursts drained by a fence, CSR writes, FENCE.I)
// runs from the TCMs: even sources are rising edge (pulses of one to three cycles), odd sources
// level (held until the handler's mailbox store retires). Every fourth take is a preemption: a
// priority-1 source is taken, and once its handler has re-enabled MIE a priority-7 source is
// raised; it must be taken inside the first handler. The latency is counted from the clock edge
// at which the agent's monitor sees the pin high (the edge that samples it) to the edge at which
// the retirement port shows the instruction at the source's vector (mtvec + 4 x (16 + n)), and
// checked against the specification's 20 cycles. The worst case is reported overall, for
// preemption, and by what the pipeline waited on between the raise and the take (probe
// core_wait: divider busy, device access waiting, AMO in ME, fence waiting for the store-buffer
// drain); each of those must have been seen at least once. +IRQ_TAKES=<n> sets the number of
// takes (default 240).
class ib_test_irq_lat extends ib_test_base;

  localparam int unsigned LatTarget = 20;
  localparam bit [31:0] CsrsiMie = 32'h3004_6073;  // csrsi mstatus, 8
  localparam bit [31:0] Mret = 32'h3020_0073;

  int unsigned n_src;
  bit [31:0] vec_base;
  bit [31:0] h_lo;  // handler code range [h_lo, h_hi)
  bit [31:0] h_hi;
  bit [31:0] mailbox;
  bit [31:0] ready_addr;
  bit ready_seen;
  int unsigned entry_cnt[64];
  longint unsigned entry_cycle[64];
  int unsigned mie_on_cnt;
  int open_handlers;  // handler entries not yet returned from
  bit level_held[64];
  ib_mem_image img;
  bit [3:0] wait_acc;  // what the pipeline waited on since the last raise (probe core_wait)
  bit [3:0] entry_wait[64];
  bit [3:0] nmi_wait;
  int unsigned nmi_entries;
  longint unsigned nmi_entry_cycle;
  bit [31:0] entry_epc[64];
  int unsigned cat_max[string];
  int unsigned cat_n[string];
  int unsigned lat_max;
  int unsigned pre_max;
  int unsigned n_takes;
  int unsigned n_pre;

  function new(ib_tb_vifs vifs);
    super.new("irq_lat", vifs);
    max_cycles = 2_000_000;
  endfunction

  localparam string WaitName[4] = '{"divide", "device", "amo", "drain"};


  // Retirement port: handler entries, mailbox stores (level sources dropped), MIE re-enable.
  task watch();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      wait_acc |= vifs.probe.core_wait;
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (r.kind == ib_pkg::RET_INTR && r.nmi) nmi_wait = wait_acc;
        if (r.kind == ib_pkg::RET_INTR && !r.nmi && r.cause[30:0] >= 16) begin
          int unsigned src = r.cause[30:0] - 16;
          if (src < 64) begin
            entry_wait[src] = wait_acc;
            entry_epc[src]  = r.pc;
          end
        end
        if (r.kind != ib_pkg::RET_INSN) continue;
        if (r.pc == ib_pkg::IbCfgDefault.NmiVector) begin
          nmi_entries++;
          nmi_entry_cycle = vifs.probe.cycle;
        end
        if (r.pc >= vec_base + 64 && r.pc < vec_base + 64 + 4 * n_src) begin
          int unsigned src = (r.pc - vec_base) / 4 - 16;
          entry_cnt[src]++;
          entry_cycle[src] = vifs.probe.cycle;
          open_handlers++;
        end
        if (r.mem_valid && r.mem_we && r.mem_addr == ready_addr) ready_seen = 1'b1;
        if (r.mem_valid && r.mem_we && r.mem_addr == mailbox && r.mem_wdata < 64) begin
          int unsigned src = r.mem_wdata;
          if (level_held[src]) begin
            level_held[src] = 1'b0;
            fork
              env.irq.drv.set_irq(src, 1'b0);
            join_none
          end
        end
        if (r.insn == CsrsiMie && r.pc >= h_lo && r.pc < h_hi) mie_on_cnt++;
        if (r.insn == Mret && r.pc >= h_lo && r.pc < h_hi) open_handlers--;
      end
    end
  endtask

  // Raises src (edge: a pulse of 1..3 cycles; level: held until its mailbox store) and waits
  // for its handler entry; returns the latency, or -1 when it was not taken.
  task raise_and_measure(int unsigned src, output int lat);
    // Outside a preemption the caller waits for the previous handler's return (wait_idle).
    int unsigned     e0 = entry_cnt[src];
    longint unsigned t0;
    lat      = -1;
    wait_acc = '0;
    if (src % 2 == 0) begin
      fork
        env.irq.drv.pulse_irq(src, 1 + $urandom % 3);
      join_none
    end else begin
      level_held[src] = 1'b1;
      fork
        env.irq.drv.set_irq(src, 1'b1);
      join_none
    end
    t0 = cycle();
    while (entry_cnt[src] == e0 && cycle() - t0 < 400 && env.failure() == "") clks(1);
    if (entry_cnt[src] == e0) begin
      fail($sformatf("source %0d was not taken within 400 cycles", src));
      return;
    end
    lat = int'(entry_cycle[src] - env.irq.mon.rise_cycle[src]);
    n_takes++;
    if (lat > LatTarget) begin
      fail($sformatf("source %0d: latency %0d cycles > %0d", src, lat, LatTarget));
    end
    if (lat > lat_max) lat_max = lat;
    for (int k = 0; k < 5; k++) begin
      string c;
      if (k < 4 && !entry_wait[src][k]) continue;
      if (k == 4 && entry_wait[src] != 0) continue;
      c = (k < 4) ? WaitName[k] : "none";
      if (!cat_max.exists(c) || lat > cat_max[c]) cat_max[c] = lat;
      cat_n[c]++;
    end
    // A level source is dropped at its mailbox store; wait for that before the next one.
    t0 = cycle();
    while (level_held[src] && cycle() - t0 < 400) clks(1);
    clks(2);
  endtask

  // Waits until no handler is open.
  task wait_idle();
    longint unsigned t0 = cycle();
    while (open_handlers != 0 && cycle() - t0 < 400) clks(1);
    check(open_handlers == 0, "a handler did not return within 400 cycles");
  endtask

  // NMIs at random cycles over the workload (no maskable interrupt meanwhile): a jump to nmi_h is
  // written at the NMI vector through the AXI slave port (so the reference model sees it); the
  // input is held until the vector's instruction retires. The scoreboard checks that every
  // device access happens once on the bus and the model every trap entry; the test checks that
  // NMIs were taken while a device access and while an AMO were under way.
  task nmi_phase(ib_mem_image img);
    bit              [31:0] vec = ib_pkg::IbCfgDefault.NmiVector;
    bit              [31:0] off = img.sym("nmi_h") - vec;
    bit              [31:0] jal;
    bit              [63:0] d                                    [$];
    bit                     ok;
    bit              [ 3:0] seen = '0;
    int unsigned            n_nmi = 40;
    longint unsigned        t0;
    longint unsigned        worst = 0;
    jal = {off[20], off[10:1], off[11], off[19:12], 5'd0, 7'h6f};
    // The 64-bit beat holding the vector: the jump there, the image's other word kept.
    if (vec[2]) d.push_back({jal, img.read32({vec[31:3], 3'b000})});
    else d.push_back({img.read32({vec[31:3], 3'b100}), jal});
    env.dma.drv.queue_write(env.dma.seq.write_words({vec[31:3], 3'b000}, d, 4'h2));
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, "DMA write of the NMI vector did not complete");
    for (int unsigned k = 0; k < n_nmi && errors.size() == 0 && env.failure() == ""; k++) begin
      int unsigned e0 = nmi_entries;
      wait_idle();
      clks(3 + $urandom % 120);
      wait_acc = '0;
      env.irq.drv.set_nmi(1'b1);
      t0 = cycle();
      while (nmi_entries == e0 && cycle() - t0 < 400) clks(1);
      env.irq.drv.set_nmi(1'b0);
      if (nmi_entries == e0) begin
        fail("NMI was not taken within 400 cycles");
        break;
      end
      seen |= nmi_wait;
      if (nmi_entry_cycle - env.irq.mon.nmi_rise_cycle > worst) begin
        worst = nmi_entry_cycle - env.irq.mon.nmi_rise_cycle;
      end
      clks(30);
    end
    // The vector may lie inside the start-up code (channel: images start at the TCM base):
    // restore the image's bytes there.
    d.delete();
    d.push_back({img.read32({vec[31:3], 3'b100}), img.read32({vec[31:3], 3'b000})});
    env.dma.drv.queue_write(env.dma.seq.write_words({vec[31:3], 3'b000}, d, 4'h2));
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, "DMA write restoring the NMI vector did not complete");
    check(seen[1] && seen[2], $sformatf(
          "NMIs were not taken during both a device access and an AMO (seen %b)", seen));
    note($sformatf(
         "NMI: %0d taken, worst %0d cycles to the vector's instruction, waits seen %b",
         nmi_entries,
         worst,
         seen
         ));
  endtask

  task body();
    int                 code;
    int                 lat;
    bit                 ok;
    int unsigned        n_iter;
    bit          [63:0] d      [$];
    string              trace;
    if ($value$plusargs("TRACE=%s", trace)) env.sb.open_trace(trace);
    reset_dut();
    img = load_program("irq_lat");
    if (errors.size() != 0) return;
    n_src      = vifs.irq.num_src;
    vec_base   = img.sym("vec_table");
    h_lo       = img.sym("irq_h");
    h_hi       = img.sym("main");
    mailbox    = img.sym("mailbox");
    ready_addr = img.sym("ready");
    fork
      watch();
    join_none
    start_fetch();
    while (!ready_seen && cycle() < 20_000 && env.failure() == "") clks(1);
    check(ready_seen, "program did not set up the controller");
    if (!$value$plusargs("IRQ_TAKES=%d", n_iter)) n_iter = 240;
    for (int unsigned it = 0; it < n_iter && errors.size() == 0 && env.failure() == ""; it++) begin
      clks(3 + $urandom % 120);
      if (it % 4 != 3) begin
        wait_idle();
        raise_and_measure($urandom % n_src, lat);
      end else begin
        // Preemption: priority 1 (n mod 7 = 0, even: edge), then priority 7 (n mod 7 = 6, even)
        int unsigned     lo = 14 * ($urandom % ((n_src + 13) / 14));
        int unsigned     hi = 6 + 14 * ($urandom % ((n_src + 7) / 14));
        int unsigned     e_lo = entry_cnt[lo];
        int unsigned     m0;
        longint unsigned t0;
        wait_idle();
        m0 = mie_on_cnt;
        fork
          env.irq.drv.pulse_irq(lo, 1);
        join_none
        t0 = cycle();
        while ((entry_cnt[lo] == e_lo || mie_on_cnt == m0) && cycle() - t0 < 400) clks(1);
        if (entry_cnt[lo] == e_lo || mie_on_cnt == m0) begin
          fail($sformatf("preemption: source %0d not taken or MIE not re-enabled", lo));
          break;
        end
        clks($urandom % 4);
        raise_and_measure(hi, lat);
        if (lat >= 0) begin
          n_pre++;
          if (lat > pre_max) pre_max = lat;
          check(entry_epc[hi] >= h_lo && entry_epc[hi] < h_hi, $sformatf(
                "source %0d (priority 7) did not preempt the handler of %0d (mepc %h)",
                hi,
                lo,
                entry_epc[hi]
                ));
        end
      end
    end
    if (errors.size() == 0 && env.failure() == "") nmi_phase(img);
    // Stop the workload.
    d.push_back(64'h1);
    env.dma.drv.queue_write(env.dma.seq.write_words(img.sym("stop"), d, 4'h1));
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, "DMA write of the stop flag did not complete");
    run_program(100_000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    foreach (cat_n[c]) begin
      note($sformatf("worst latency (%s) %0d cycles over %0d takes", c, cat_max[c], cat_n[c]));
    end
    check(cat_n.exists("divide") && cat_n.exists("drain") && cat_n.exists("amo") && cat_n.exists(
          "device"),
          "not every pipeline state (divide, drain, AMO, device access) was interrupted");
    note($sformatf(
         "interrupt latency: worst %0d cycles over %0d takes (target %0d)",
         lat_max,
         n_takes,
         LatTarget
         ));
    note($sformatf(
         "preemption latency: worst %0d cycles over %0d preemptions (target %0d)",
         pre_max,
         n_pre,
         LatTarget
         ));
  endtask

endclass : ib_test_irq_lat
