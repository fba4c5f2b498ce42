// ib_test_irq_dc_load: FENCE.I behind dirty D-cache lines under an interrupt load, with program
// irq_dc_load under the reference-model scoreboard (AXI memory as irq_dc_lat: a read answered 20
// cycles after its address, B 10 cycles after the last W). Six times the program makes 16 lines
// dirty, stores a first marker, runs fence.i and stores a second marker. From the first marker's
// record on the retirement port until the second's the test keeps the level source 1 raised
// again 20 cycles after each handler's return (the record of its mret), dropped at the handler's
// peripheral store: an interrupt arrives while the FENCE.I waits, at about one take per handler
// and 20 cycles. Checks: each FENCE.I completes (its second marker retires) within 10,000
// cycles with at least 2 takes during it (the scenario was reached: interrupts taken while the
// FENCE.I waits), its 16 lines hold their new words in the AXI memory
// model at its second marker (the clean came before the FENCE.I completed), every take within
// 20 cycles from the pin (irq_lat's count), the program's exit code 0.
class ib_test_irq_dc_load extends ib_test_irq_axi_base;

  localparam int unsigned LatTarget = 20;
  localparam int unsigned NIt = 6;
  localparam int unsigned RaiseGap = 20;  // cycles from the handler's return to the next raise
  localparam longint unsigned FenceLimit = 10_000;
  localparam int unsigned MinTakes = 2;

  bit [31:0] marker_addr;
  int unsigned marker_q[$];
  int worst;

  function new(ib_tb_vifs vifs);
    super.new("irq_dc_load", vifs);
    max_cycles = 1_000_000;
  endfunction

  function void configure();
    set_axi_timing(20, 10);
  endfunction

  function void retired(ib_pkg::ib_retire_t r);
    if (r.mem_valid && r.mem_we && r.mem_addr == marker_addr) marker_q.push_back(r.mem_wdata);
  endfunction

  // Waits for the next marker; returns it, or -1 after limit cycles.
  task next_marker(longint unsigned limit, output int m);
    longint unsigned t0 = cycle();
    m = -1;
    while (marker_q.size() == 0 && cycle() - t0 < limit && env.failure() == "") clks(1);
    if (marker_q.size() != 0) m = marker_q.pop_front();
  endtask

  // One take: raise, wait for the handler's first instruction (latency), drop at its store,
  // wait for its return. Returns 0 when the handler did not run.
  task take(output bit ok);
    int unsigned     e0 = n_entry;
    int unsigned     s0 = n_store;
    int unsigned     r0 = n_ret;
    longint unsigned t0;
    int              lat;
    ok = 0;
    env.irq.drv.set_irq(1, 1'b1);
    t0 = cycle();
    while (n_entry == e0 && cycle() - t0 < 2_000 && env.failure() == "") clks(1);
    if (n_entry == e0) begin
      env.irq.drv.set_irq(1, 1'b0);
      return;
    end
    lat = entry_lat();
    if (lat > worst) worst = lat;
    if (lat > LatTarget) fail($sformatf("latency %0d cycles > %0d", lat, LatTarget));
    while (n_store == s0 && cycle() - t0 < 2_000) clks(1);
    env.irq.drv.set_irq(1, 1'b0);
    while (n_ret == r0 && cycle() - t0 < 2_000) clks(1);
    ok = (n_ret != r0);
  endtask

  task body();
    ib_mem_image img;
    int          code;
    int          m;
    load_irq_program("irq_dc_load", 32'h1000, img);
    if (errors.size() != 0) return;
    marker_addr = img.sym("marker");
    worst       = -1;
    fork
      watch();
    join_none
    start_fetch();
    for (int unsigned k = 0; k < NIt && env.failure() == "" && errors.size() == 0; k++) begin
      longint unsigned t0;
      int unsigned     n_take = 0;
      bit              ok;
      next_marker(50_000, m);
      if (m != int'(32'h100 | k)) begin
        fail($sformatf("iteration %0d: first marker %h, expected %h", k, m, 32'h100 | k));
        break;
      end
      t0 = cycle();
      // Interrupts until the FENCE.I has completed (its second marker retired).
      while (marker_q.size() == 0 && cycle() - t0 < FenceLimit && env.failure() == "") begin
        take(ok);
        if (!ok) begin
          fail($sformatf("iteration %0d: handler not run within 2,000 cycles", k));
          break;
        end
        n_take++;
        while (cycle() < ret_cycle + RaiseGap && marker_q.size() == 0) clks(1);
      end
      if (errors.size() != 0 || env.failure() != "") break;
      next_marker(1, m);
      if (m != int'(32'h200 | k)) begin
        fail($sformatf(
             "iteration %0d: FENCE.I not completed in %0d cycles under %0d takes (marker %h)",
             k,
             FenceLimit,
             n_take,
             m
             ));
        break;
      end
      note($sformatf(
           "iteration %0d: FENCE.I completed %0d cycles after its marker, %0d takes meanwhile",
           k,
           cycle() - t0,
           n_take
           ));
      check(n_take >= MinTakes, $sformatf(
            "iteration %0d: only %0d takes during the FENCE.I", k, n_take));
      for (int unsigned j = 0; j < 16; j++) begin
        bit [31:0] a = DcBase + 32'h400 + 32 * j;
        bit [31:0] got = env.ext_mem.read32(a);
        check(got == k + j, $sformatf(
              "iteration %0d: after FENCE.I the AXI memory word %h holds %h, expected %h",
              k,
              a,
              got,
              k + j
              ));
      end
    end
    if (errors.size() != 0 || env.failure() != "") return;
    run_program(200_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    note($sformatf("worst latency %0d cycles over %0d takes (target %0d)", worst, n_entry, LatTarget
         ));
  endtask

endclass : ib_test_irq_dc_load
