// ib_test_irq_axi_base: common frame of the D-cache tests under the level interrupt source 1 with a
// program of dv/tests/cases whose handler (irq_handler) stores to the peripheral register
// PeriphBase + 0x20 and returns at irq_ret: fixed AXI-memory timing (a read answered r_lat cycles
// after its address, B b_lat cycles after the last W, no other delay; with axi_excl an exclusive
// monitor per ID that never fails at random), the program's set-up, and the watcher of the
// retirement and peripheral ports. At each clock edge after reset the watcher counts the handler's
// first instruction (n_entry, entry_cycle) and its return (n_ret, ret_cycle), passes every retired
// instruction to retired(), then counts the handler's store on the peripheral port (n_store,
// store_cycle) and, with drop_at_store, drops the source at once (after this edge, as the device
// does). entry_lat() is irq_lat's latency count of the last take: from the edge at which the
// agent's monitor sees the pin high to the handler's first instruction. count_lat() keeps the
// worst entry latency (worst_lat) and counts takes over a target (n_late); raise_later() raises
// the source two cycles later (n_raise); take_round() makes one checked take.
virtual class ib_test_irq_axi_base extends ib_test_dc_base;

  bit              [31:0] handler_pc;
  bit              [31:0] ret_pc;
  bit              [31:0] periph_reg;
  bit                     drop_at_store;
  bit                     axi_excl;
  int unsigned            n_entry;
  longint unsigned        entry_cycle;
  int unsigned            n_ret;
  longint unsigned        ret_cycle;
  int unsigned            n_store;
  longint unsigned        store_cycle;
  int                     worst_lat;
  int                     worst_take;
  int unsigned            n_late;
  int unsigned            n_raise;

  function new(string name, ib_tb_vifs vifs);
    super.new(name, vifs);
  endfunction

  function void set_axi_timing(int unsigned r_lat, int unsigned b_lat);
    env.axi_d.cfg.lat_min      = r_lat;
    env.axi_d.cfg.lat_max      = r_lat;
    env.axi_d.cfg.b_lat_min    = b_lat;
    env.axi_d.cfg.b_lat_max    = b_lat;
    env.axi_d.cfg.ar_ready_pct = 100;
    env.axi_d.cfg.aw_ready_pct = 100;
    env.axi_d.cfg.w_ready_pct  = 100;
    env.axi_d.cfg.r_gap_pct    = 0;
    env.axi_d.cfg.stall_pct    = 0;
    if (axi_excl) begin
      env.axi_d.cfg.excl_en       = 1'b1;
      env.axi_d.cfg.excl_fail_pct = 0;
    end
  endfunction

  // Reset, the program loaded, its AXI-memory area initialized (none when bytes is 0), the
  // handler's entry and return addresses and the peripheral register. The caller checks errors.
  task load_irq_program(string prog, int unsigned bytes, output ib_mem_image img);
    reset_dut();
    img = load_dc_program(prog);
    if (errors.size() != 0) return;
    if (bytes != 0) init_axi(bytes);
    handler_pc = img.sym("irq_handler");
    ret_pc     = img.sym("irq_ret");
    periph_reg = env.cfg.PeriphBase + 32'h20;
  endtask

  // Each retired instruction (after the handler's entry and return counts of the same record).
  virtual function void retired(ib_pkg::ib_retire_t r);
  endfunction

  function int entry_lat();
    return int'(entry_cycle - env.irq.mon.rise_cycle[1]);
  endfunction

  // At the handler's entry: the take's latency into worst_lat, and n_late when over lat_target.
  function void count_lat(int lat_target);
    int lat = entry_lat();
    if (lat > worst_lat) worst_lat = lat;
    if (lat > lat_target) n_late++;
  endfunction

  // Source 1 raised two cycles from now unless it is high by then (a trigger seen on a bus).
  task raise_later();
    fork
      begin
        clks(2);
        if (!env.irq.drv.level[1]) begin
          n_raise++;
          env.irq.drv.set_irq(1, 1'b1);
        end
      end
    join_none
  endtask

  // One take of round rd (0-based), raised now: the handler's entry within 2,000 cycles and
  // within lat_target of the pin, its store and return within 2,000 cycles of the raise, the
  // take (raise to return) within take_max; the worst figures in worst_lat and worst_take.
  // ok is 0 when the entry or the return did not come (reported as a failure).
  task take_round(int unsigned rd, int lat_target, longint unsigned take_max, output bit ok);
    int unsigned     s0 = n_store;
    int unsigned     e0 = n_entry;
    int unsigned     r0 = n_ret;
    longint unsigned t0 = cycle();
    int              lat;
    ok = 1'b0;
    env.irq.drv.set_irq(1, 1'b1);
    while (n_entry == e0 && cycle() - t0 < 2_000 && env.failure() == "") clks(1);
    if (n_entry == e0) begin
      fail($sformatf("round %0d: interrupt not taken within 2,000 cycles", rd + 1));
      return;
    end
    lat = entry_lat();
    if (lat > worst_lat) worst_lat = lat;
    if (lat > lat_target)
      fail($sformatf("round %0d: latency %0d cycles > %0d", rd + 1, lat, lat_target));
    while ((n_store == s0 || n_ret == r0) && cycle() - t0 < 2_000) clks(1);
    if (n_ret == r0) begin
      fail($sformatf("round %0d: handler not returned within 2,000 cycles", rd + 1));
      return;
    end
    if (int'(ret_cycle - t0) > worst_take) worst_take = int'(ret_cycle - t0);
    if (ret_cycle - t0 > take_max)
      fail($sformatf("round %0d: take of %0d cycles > %0d", rd + 1, ret_cycle - t0, take_max));
    ok = 1'b1;
  endtask

  task watch();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (r.kind != ib_pkg::RET_INSN) continue;
        if (r.pc == handler_pc) begin
          n_entry++;
          entry_cycle = vifs.probe.cycle;
        end
        if (r.pc == ret_pc) begin
          n_ret++;
          ret_cycle = vifs.probe.cycle;
        end
        retired(r);
      end
      if (vifs.periph.req === 1'b1 && vifs.periph.we === 1'b1 && vifs.periph.addr == periph_reg)
      begin
        n_store++;
        store_cycle = vifs.probe.cycle;
        if (drop_at_store) begin
          env.irq.drv.level[1] = 1'b0;
          vifs.irq.irq[1] <= 1'b0;
        end
      end
    end
  endtask

endclass : ib_test_irq_axi_base
