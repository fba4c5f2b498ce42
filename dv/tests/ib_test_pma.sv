// ib_test_pma: memory attribute regions with both caches enabled (program pma, under the
// reference-model scoreboard and the data-master checker): a dirty line written back by the
// region-change sequence and read uncached, word, halfword and byte stores and loads in a
// region, a fetch region with code copied there. Between the program's SYNC(1) (region 0 over
// P2 enabled) and SYNC(2) (region 1 over P3 enabled and its code called twice) the data master
// refills no line of P2 or P3 (no read on IDs 0 or 1 there) and reads and writes P2 only by
// single uncached transfers (ID 3 reads, ID 5 writes, one beat); every instruction-master read
// of P3 is one 64-bit block. The test counts those transfers (at least the program's accesses).
class ib_test_pma extends ib_test_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("pma", vifs);
    max_cycles = 400_000;
  endfunction

  function void configure();
    env.axi_d.drv.keep_log = 1'b1;
    env.axi_i.drv.keep_log = 1'b1;
  endfunction

  function bit in_page(bit [31:0] a, bit [31:0] page);
    return (a & ~32'hfff) == page;
  endfunction

  task body();
    ib_mem_image        img;
    bit                 ok;
    bit          [31:0] p2 = DcBase + 32'h2000;
    bit          [31:0] p3 = DcBase + 32'h3000;
    int                 d0;
    int                 i0;
    int unsigned        n_rd = 0;
    int unsigned        n_wr = 0;
    int unsigned        n_fetch = 0;
    reset_dut();
    img = start_program("pma", 32'h4000);
    if (errors.size() != 0) return;
    wait_sync(1, ok);
    if (!ok) return;
    d0 = env.axi_d.drv.log_q.size();
    i0 = env.axi_i.drv.log_q.size();
    ack(1);
    wait_sync(2, ok);
    if (!ok) return;
    for (int i = d0; i < env.axi_d.drv.log_q.size(); i++) begin
      ib_axi_pkg::ib_axi_txn t = env.axi_d.drv.log_q[i];
      if (!(in_page(t.addr, p2) || in_page(t.addr, p3))) continue;
      if (!t.is_write && t.id inside {4'd0, 4'd1}) begin
        fail($sformatf("data master: %s refills a line of a non-cacheable region", t.sprint()));
      end else if (in_page(t.addr, p2)) begin
        if (t.len != 0 || !((!t.is_write && t.id == 4'd3) || (t.is_write && t.id == 4'd5)))
          fail($sformatf(
               "data master: %s in the data region is not an uncached transfer", t.sprint()));
        if (t.is_write) n_wr++;
        else n_rd++;
      end
    end
    for (int i = i0; i < env.axi_i.drv.log_q.size(); i++) begin
      ib_axi_pkg::ib_axi_txn t = env.axi_i.drv.log_q[i];
      if (!in_page(t.addr, p3)) continue;
      n_fetch++;
      check(t.beats() * t.bytes_per_beat() <= 8, $sformatf(
            "instruction master: %s is more than one 64-bit block in the fetch region", t.sprint()
            ));
    end
    ack(2);
    finish_program(200_000);
    note($sformatf(
         "in the regions: %0d uncached reads, %0d uncached writes, %0d fetches; %s",
         n_rd,
         n_wr,
         n_fetch,
         env.dc_chk.summary()
         ));
    check(n_rd >= 13, $sformatf("%0d uncached reads of the data region, 13 loads", n_rd));
    check(n_wr >= 10, $sformatf("%0d uncached writes of the data region, 10 stores", n_wr));
    check(n_fetch >= 1, $sformatf("%0d fetches of the fetch region", n_fetch));
  endtask

endclass : ib_test_pma
