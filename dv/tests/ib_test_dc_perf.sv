// ib_test_dc_perf: D-cache latencies in cycles (program dc_perf, results in tb_result) with the
// data master's memory model at a fixed read latency (+DC_LAT=<cycles>, default 20: address
// handshake to the first R beat, no gaps, always ready). Printed per load: hit in the D-cache,
// the same dependent loads in DTCM, miss (load to load of a dependent chain), and hits under a
// miss (16 independent hits after a miss, against the same hits alone). Checked: a D-cache hit
// has a DTCM load's latency (the two chains take the same cycles, within 1 %); hits after a
// miss are not held by the rest of the line's fill (their cycles exceed those of the hits alone
// by at most the four fill-write cycles per miss).
class ib_test_dc_perf extends ib_test_dc_base;

  int unsigned lat = 20;

  function new(ib_tb_vifs vifs);
    super.new("dc_perf", vifs);
    max_cycles = 400_000;
    void'($value$plusargs("DC_LAT=%d", lat));
  endfunction

  function void configure();
    env.axi_d.cfg.set_fixed_latency(lat);
  endfunction

  task body();
    real hit, dtcm, miss, hum, alone;
    reset_dut();
    void'(load_dc_program("dc_perf"));
    if (errors.size() != 0) return;
    init_axi(32'h8000);
    finish_program(300_000);
    if (errors.size() != 0 || env.failure() != "") return;
    hit   = real'(result(0)) / 64.0;
    dtcm  = real'(result(1)) / 64.0;
    miss  = real'(result(2)) / 64.0;
    hum   = real'(int'(result(4)) - int'(result(3))) / 256.0;
    alone = real'(result(5)) / 256.0;
    note($sformatf("D-cache load hit (dependent chain): %.2f cycles per load", hit));
    note($sformatf("DTCM load (dependent chain):        %.2f cycles per load", dtcm));
    note($sformatf("D-cache load miss at memory latency %0d: %.2f cycles per load", lat, miss));
    note($sformatf(
         "hits under a miss: %.2f cycles per hit (alone %.2f); miss and use %.2f cycles",
         hum,
         alone,
         real'(result(
             3
         )) / 16.0
         ));
    check(result(0) <= result(1) + result(1) / 100, $sformatf(
          "a D-cache hit (%.2f) is slower than a DTCM load (%.2f)", hit, dtcm));
    check(int'(result(4)) - int'(result(3)) <= int'(result(5)) + 16 * 4, $sformatf(
          "hits after a miss take %.2f cycles each, alone %.2f", hum, alone));
  endtask

endclass : ib_test_dc_perf
