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
virtual class ib_test_irq_dc_base extends ib_test_irq_axi_base;

  localparam int unsigned LatTarget = 20;
  localparam int unsigned NK = 24;

  string prog;  // program of dv/tests/cases
  int unsigned axi_bytes;  // bytes of its AXI-memory area
  string case_name[$];  // one per case, in the program's order
  bit [31:0] marker_addr;
  int unsigned marker_q[$];  // marker values, in retirement order
  longint unsigned marker_cycle[$];
  int worst[];
  int unsigned n_meas[];

  function new(string name, ib_tb_vifs vifs);
    super.new(name, vifs);
    max_cycles = 1_000_000;
  endfunction

  virtual function void configure();
    set_axi_timing(20, 10);
  endfunction

  function void retired(ib_pkg::ib_retire_t r);
    if (r.mem_valid && r.mem_we && r.mem_addr == marker_addr) begin
      marker_q.push_back(r.mem_wdata);
      marker_cycle.push_back(vifs.probe.cycle);
    end
  endfunction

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
    load_irq_program(prog, axi_bytes, img);
    if (errors.size() != 0) return;
    marker_addr = img.sym("marker");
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
      lat = entry_lat();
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
