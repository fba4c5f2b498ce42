// ib_test_dc_evict: dirty evictions racing cache-block operations on the same line, and accesses
// to a line held by the write-back buffer (requirements' corner case), with program dc_evict
// (variants in its header) under the reference-model scoreboard. The data master's memory model
// takes write data slowly (W ready 15 %, B after 20 to 60 cycles, stalls) so that the write-back
// buffer still holds the victim when the operation or the access comes; reads answer after 5 to
// 40 cycles. The program checks every line it wrote; at the end (after a whole-cache flush) the
// test checks that the AXI memory model holds the model's bytes and that no dirty data was lost
// or written twice: each line has exactly one write burst (XW none when only loaded), the
// target of variant 5 one, or two with different data when it had left the cache before the
// second store, the target of variant 3 at most one; and that at least one cache-block
// operation retired while a write-back of its line was in flight (ib_dc_checker n_cbo_wbb).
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
    env.axi_d.drv.keep_log    = 1'b1;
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
        bit [31:0] line = DcBase + 32'h800 + 32 * k + j * way_bytes;
        int unsigned exp = 1;
        string what = $sformatf("iteration %0d (variant %0d) line %0d", k, v, j);
        ib_axi_pkg::ib_axi_txn q[$];
        if (j == ways) exp = (v == 1 || v == 2) ? 0 : 1;
        writes_to(line, q);
        if (j == k % ways && v == 3) begin
          // Invalidated: written once if it was the victim, dropped if it was still cached.
          check(q.size() <= 1, $sformatf(
                "%s: line %h written %0d times, expected 0 or 1", what, line, q.size()));
          continue;
        end
        if (j == k % ways && v == 5) begin
          // Written a second time: once more only if it had left the cache in between, and
          // then with the new data.
          check(q.size() == 1 || q.size() == 2, $sformatf(
                "%s: line %h written %0d times, expected 1 or 2", what, line, q.size()));
          if (q.size() == 2) begin
            check(q[0].data != q[1].data, $sformatf(
                  "%s: line %h written twice with the same data", what, line));
          end
          continue;
        end
        check_writes(what, line, exp);
      end
    end
    note($sformatf(
         "%0d write bursts, %0d read bursts", env.axi_d.drv.n_writes, env.axi_d.drv.n_reads));
    check(env.dc_chk.n_cbo_wbb != 0,
          "no cache-block operation met a write-back of its line (corner case not reached)");
    note(env.dc_chk.summary());
  endtask

endclass : ib_test_dc_evict
