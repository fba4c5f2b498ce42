// ib_test_dc_maint: Zicbom and the whole-cache operations checked against the AXI memory model's
// contents, with program dc_maint under the reference-model scoreboard (steps in the program's
// header). At each SYNC point the test checks the AXI memory blocks and the number of write
// bursts per line: a cbo.clean writes a dirty line once and a clean line never; a cbo.flush
// writes it; a cbo.inval drops dirty data (nothing written); a whole-cache clean or flush writes
// each dirty line once; an invalidate-all drops them; in U-mode cbo.inval is a flush with
// menvcfg.CBIE = 01 and an invalidate with 11. Software coherence with DMA: after a cbo.clean
// (step 1) and a whole-cache clean (step 6) the data is in memory when the program signals (what
// a DMA read would see); before steps 4 and 5 the test writes new data behind the cache after
// a cbo.inval or cbo.flush, and the program reads the new data. The memory model answers at
// random latency with reordering and backpressure.
class ib_test_dc_maint extends ib_test_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("dc_maint", vifs);
    max_cycles = 600_000;
  endfunction

  function void configure();
    env.axi_d.cfg.lat_max   = 30;
    env.axi_d.cfg.b_lat_max = 20;
    env.axi_d.cfg.stall_pct = 2;
  endfunction

  task body();
    bit        ok;
    bit [31:0] a = DcBase;
    bit [31:0] b = DcBase + 32'h040;
    bit [31:0] c = DcBase + 32'h080;
    bit [31:0] d = DcBase + 32'h0c0;
    bit [31:0] e = DcBase + 32'h100;
    bit [31:0] f = DcBase + 32'h300;
    bit [31:0] u1 = DcBase + 32'h340;
    bit [31:0] u2 = DcBase + 32'h380;
    reset_dut();
    void'(start_program("dc_maint", 32'h1000));
    if (errors.size() != 0) return;
    // 1
    wait_sync(1, ok);
    if (!ok) return;
    check_block("1: cbo.clean A", a, 32'ha100_0000);
    check_block("1: B dirty in the cache", b, 0);
    check_writes("1: cbo.clean A", a, 1);
    check_writes("1: B not written back", b, 0);
    ack(1);
    // 2
    wait_sync(2, ok);
    if (!ok) return;
    check_writes("2: cbo.clean of a clean A", a, 1);
    check_block("2: cbo.flush B", b, 32'hb100_0000);
    check_writes("2: cbo.flush B", b, 1);
    ack(2);
    // 3
    wait_sync(3, ok);
    if (!ok) return;
    check_block("3: cbo.inval of a dirty A", a, 32'ha100_0000);
    check_writes("3: cbo.inval of a dirty A", a, 1);
    ack(3);
    // 4: new data behind the invalidated C
    wait_sync(4, ok);
    if (!ok) return;
    check_writes("4: cbo.inval of a clean C", c, 0);
    for (int k = 0; k < 8; k++) write_behind(c + 4 * k, 32'hc900_0000 + k);
    ack(4);
    // 5: new data behind the flushed D
    wait_sync(5, ok);
    if (!ok) return;
    check_writes("5: cbo.flush of a clean D", d, 0);
    for (int k = 0; k < 8; k++) write_behind(d + 4 * k, 32'hd900_0000 + k);
    ack(5);
    // 6: whole-cache clean
    wait_sync(6, ok);
    if (!ok) return;
    for (int k = 0; k < 8; k++) begin
      check_block($sformatf("6: clean-all E%0d", k), e + 32 * k, 32'he100_0000);
      check_writes($sformatf("6: clean-all E%0d", k), e + 32 * k, 1);
    end
    check_writes("6: clean-all, A clean", a, 1);
    ack(6);
    // 7: whole-cache flush
    wait_sync(7, ok);
    if (!ok) return;
    for (int k = 0; k < 8; k++) begin
      check_block($sformatf("7: flush-all E%0d", k), e + 32 * k,
                  (k < 4) ? 32'he200_0000 : 32'he100_0000);
      check_writes($sformatf("7: flush-all E%0d", k), e + 32 * k, (k < 4) ? 2 : 1);
    end
    ack(7);
    // 8: whole-cache invalidate
    wait_sync(8, ok);
    if (!ok) return;
    check_block("8: invalidate-all of a dirty F", f, 0);
    check_writes("8: invalidate-all of a dirty F", f, 0);
    ack(8);
    // 9, 10: U-mode
    wait_sync(9, ok);
    if (!ok) return;
    check_block("9: U-mode cbo.inval with CBIE = 01 (flush)", u1, 32'hc100_0000);
    check_writes("9: U-mode cbo.inval with CBIE = 01 (flush)", u1, 1);
    ack(9);
    wait_sync(10, ok);
    if (!ok) return;
    check_block("10: U-mode cbo.inval with CBIE = 11", u2, 0);
    check_writes("10: U-mode cbo.inval with CBIE = 11", u2, 0);
    ack(10);
    finish_program();
    note(env.dc_chk.summary());
  endtask

endclass : ib_test_dc_maint
