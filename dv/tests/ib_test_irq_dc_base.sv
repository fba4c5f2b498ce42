// ib_test_irq_dc_base: common frame of the interrupt-latency tests behind D-cache sequences
// (requirement 3: with the handler in ITCM an interrupt reaches the handler's first instruction
// within 20 cycles, whatever the interrupted program does). The test names its program, the
// bytes of its AXI-memory area and its cases (case c is the program's marker value c+1 in bits
// 15:8). The AXI memory answers a read 20 cycles after its address and B 10 cycles after the
// last W (no other delay). At each marker store (case c, iteration k) the test raises the level
// source 1 k cycles after the store's record on the retirement port (k = 0 .. 23) and drops it
// when the handler's store reaches the peripheral port. Latency as irq_lat counts it: from the
// clock edge at which the agent's monitor sees the pin high (E0) to the edge at which the
// retirement port shows the handler's first instruction (`csrr x20, mcycle`, at mtvec, direct
// mode; 14 nominal, irq chapter, latency budget). The worst case of each case is reported; each
// must be at most 20 cycles, every take must be measured, the program's exit code must be 0.
virtual class ib_test_irq_dc_base extends ib_test_dc_base;

  localparam int unsigned LatTarget = 20;
  localparam int unsigned NK = 24;

  string prog;  // program of dv/tests/cases
  int unsigned axi_bytes;  // bytes of its AXI-memory area
  string case_name[$];  // one per case, in the program's order
  bit [31:0] marker_addr;
  bit [31:0] handler_pc;
  bit [31:0] periph_reg;
  int unsigned marker_q[$];  // marker values, in retirement order
  longint unsigned marker_cycle[$];
  int unsigned n_entry;  // handler entries (first instruction retired)
  longint unsigned entry_cycle;
  int unsigned n_store;  // handler stores on the peripheral port
  int worst[];
  int unsigned n_meas[];

  function new(string name, ib_tb_vifs vifs);
    super.new(name, vifs);
    max_cycles = 1_000_000;
  endfunction

  virtual function void configure();
    env.axi_d.cfg.lat_min      = 20;
    env.axi_d.cfg.lat_max      = 20;
    env.axi_d.cfg.b_lat_min    = 10;
    env.axi_d.cfg.b_lat_max    = 10;
    env.axi_d.cfg.ar_ready_pct = 100;
    env.axi_d.cfg.aw_ready_pct = 100;
    env.axi_d.cfg.w_ready_pct  = 100;
    env.axi_d.cfg.r_gap_pct    = 0;
    env.axi_d.cfg.stall_pct    = 0;
  endfunction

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
        if (r.mem_valid && r.mem_we && r.mem_addr == marker_addr) begin
          marker_q.push_back(r.mem_wdata);
          marker_cycle.push_back(vifs.probe.cycle);
        end
      end
      if (vifs.periph.req === 1'b1 && vifs.periph.we === 1'b1 && vifs.periph.addr == periph_reg)
        n_store++;
    end
  endtask

  task body();
    ib_mem_image img;
    int          code;
    int unsigned n_cases;
    n_cases = case_name.size();
    if (n_cases == 0) begin
      fail("no cases");
      return;
    end
    worst  = new[n_cases];
    n_meas = new[n_cases];
    reset_dut();
    img = load_dc_program(prog);
    if (errors.size() != 0) return;
    init_axi(axi_bytes);
    marker_addr = img.sym("marker");
    handler_pc  = img.sym("irq_handler");
    periph_reg  = env.cfg.PeriphBase + 32'h20;
    foreach (worst[c]) worst[c] = -1;
    fork
      watch();
    join_none
    start_fetch();
    for (
        int unsigned n = 0; n < n_cases * NK && env.failure() == "" && errors.size() == 0; n++
    ) begin
      longint unsigned t0 = cycle();
      int unsigned     m;
      int unsigned     c;
      int unsigned     k;
      longint unsigned mc;
      int unsigned     e0;
      int unsigned     s0;
      int              lat;
      while (marker_q.size() == 0 && cycle() - t0 < 50_000 && env.failure() == "") clks(1);
      if (marker_q.size() == 0) begin
        fail($sformatf("marker store %0d not reached", n));
        break;
      end
      m  = marker_q.pop_front();
      mc = marker_cycle.pop_front();
      c  = (m >> 8) - 1;
      k  = m & 8'hff;
      if (c >= n_cases || k != n % NK || c != n / NK) begin
        fail($sformatf("marker %h out of order (take %0d)", m, n));
        break;
      end
      e0 = n_entry;
      s0 = n_store;
      while (cycle() < mc + k) clks(1);
      env.irq.drv.set_irq(1, 1'b1);
      t0 = cycle();
      while (n_entry == e0 && cycle() - t0 < 20_000 && env.failure() == "") clks(1);
      if (n_entry == e0) begin
        fail($sformatf("%s, k %0d: interrupt not taken in 20,000 cycles", case_name[c], k));
        break;
      end
      lat = int'(entry_cycle - env.irq.mon.rise_cycle[1]);
      n_meas[c]++;
      if (lat > worst[c]) worst[c] = lat;
      while (n_store == s0 && cycle() - t0 < 20_000) clks(1);
      env.irq.drv.set_irq(1, 1'b0);
      if (lat > LatTarget) begin
        note($sformatf(
             "%s, raised %0d cycles after the marker: latency %0d cycles", case_name[c], k, lat));
      end
    end
    run_program(200_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    for (int unsigned c = 0; c < n_cases; c++) begin
      note($sformatf(
           "%s: worst latency %0d cycles over %0d takes (target %0d)",
           case_name[c],
           worst[c],
           n_meas[c],
           LatTarget
           ));
    end
    for (int unsigned c = 0; c < n_cases; c++) begin
      check(n_meas[c] == NK, $sformatf("%s: %0d of %0d takes measured", case_name[c], n_meas[c], NK
            ));
      check(worst[c] <= LatTarget, $sformatf(
            "%s: worst latency %0d cycles > %0d", case_name[c], worst[c], LatTarget));
    end
  endtask

endclass : ib_test_irq_dc_base
