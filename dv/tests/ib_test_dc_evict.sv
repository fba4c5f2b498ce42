// ib_test_dc_evict: dirty evictions racing cache-block operations on the same line, and accesses
// to a line held by the write-back buffer (requirements' corner case), with program dc_evict
// (variants in its header) under the reference-model scoreboard. The data master's memory model
// takes write data slowly (W ready 15 %, B after 20 to 60 cycles, stalls) so that the write-back
// buffer still holds the victim when the operation or the access comes; reads answer after 5 to
// 40 cycles. The program checks every line it wrote; at the end (after a whole-cache flush) the
// test checks that the AXI memory model holds the model's bytes and that no dirty data was lost
// or written twice: each line has exactly the expected number of write bursts.
class ib_test_dc_evict extends ib_test_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("dc_evict", vifs);
    max_cycles = 600_000;
  endfunction

  function void configure();
    env.axi_d.cfg.w_ready_pct = 15;
    env.axi_d.cfg.b_lat_min   = 20;
    env.axi_d.cfg.b_lat_max   = 60;
    env.axi_d.cfg.lat_min     = 5;
    env.axi_d.cfg.lat_max     = 40;
    env.axi_d.cfg.stall_pct   = 1;
  endfunction

  task body();
    int unsigned ways = env.cfg.DcacheWays;
    int unsigned way_bytes = env.cfg.DcacheBytes / ways;
    reset_dut();
    void'(load_dc_program("dc_evict"));
    if (errors.size() != 0) return;
    init_axi(32'h2_0000);
    finish_program(400_000);
    if (errors.size() != 0 || env.failure() != "") return;
    clks(200);
    check(env.axi_d.drv.outstanding() == 0, "data master not idle after the program");
    compare_area("after the final flush", 32'h2_0000);
    for (int unsigned k = 0; k < 12; k++) begin
      int unsigned v = k % 6;
      for (int unsigned j = 0; j <= ways; j++) begin
        bit          [31:0] line = DcBase + 32'h800 + 32 * k + j * way_bytes;
        int unsigned        exp = 1;
        if (j == ways) exp = (v == 1 || v == 2) ? 0 : 1;
        else if (j == 0 && v == 5) exp = 2;
        check_writes($sformatf("iteration %0d (variant %0d) line %0d", k, v, j), line, exp);
      end
    end
    note($sformatf(
         "%0d write bursts, %0d read bursts", env.axi_d.drv.n_writes, env.axi_d.drv.n_reads));
    note(env.dc_chk.summary());
  endtask

endclass : ib_test_dc_evict
