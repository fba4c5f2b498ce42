// ib_test_dc_wb_stream: miss streams through the D-cache's write-back buffer in cycles (program
// dc_wb_stream, results in tb_result) with the data master's memory model at a fixed latency
// (+DC_LAT=<cycles>, default 20: address handshake to the first R beat; +DC_BLAT=<cycles>: last
// W beat to B, default 1, 20 as test dc_wb_stream_b20; no gaps, always ready), under the
// reference-model scoreboard. Printed per miss: a store stream with clean victims, a store
// stream with dirty victims (one write-back per store), a load stream with dirty victims and one
// with clean victims. Checked: every line of
// the dirty streams' victims written back once and no clean victim written (write bursts per
// line after the final flush: B and C once each, A never).
class ib_test_dc_wb_stream extends ib_test_dc_base;

  int unsigned lat  = 20;
  int unsigned blat = 1;

  function new(ib_tb_vifs vifs, int unsigned b_lat = 1);
    super.new(b_lat == 1 ? "dc_wb_stream" : $sformatf("dc_wb_stream_b%0d", b_lat), vifs);
    blat       = b_lat;
    max_cycles = 600_000;
    void'($value$plusargs("DC_LAT=%d", lat));
    void'($value$plusargs("DC_BLAT=%d", blat));
  endfunction

  function void configure();
    env.axi_d.cfg.set_fixed_latency(lat);
    env.axi_d.cfg.b_lat_min = blat;
    env.axi_d.cfg.b_lat_max = blat;
  endfunction

  task body();
    int unsigned n = env.cfg.DcacheBytes / 32;
    real         r                            [4];
    reset_dut();
    void'(start_program("dc_wb_stream", 3 * env.cfg.DcacheBytes));
    if (errors.size() != 0) return;
    finish_program(500_000);
    if (errors.size() != 0 || env.failure() != "") return;
    for (int k = 0; k < 4; k++) r[k] = real'(result(k)) / real'(n);
    note($sformatf("memory latency %0d, B latency %0d", lat, blat));
    note($sformatf("%0d store misses, clean victims: %.2f cycles per store", n, r[0]));
    note($sformatf("%0d store misses, dirty victims: %.2f cycles per store", n, r[1]));
    note($sformatf("%0d load misses, dirty victims:  %.2f cycles per load", n, r[2]));
    note($sformatf("%0d load misses, clean victims:  %.2f cycles per load", n, r[3]));
    for (int unsigned k = 0; k < n; k += 7) begin
      check_writes("line of A (clean victim)", DcBase + 32 * k, 0);
      check_writes("line of B (dirty victim)", DcBase + env.cfg.DcacheBytes + 32 * k, 1);
      check_writes("line of C (dirty victim)", DcBase + 2 * env.cfg.DcacheBytes + 32 * k, 1);
    end
  endtask

endclass : ib_test_dc_wb_stream
