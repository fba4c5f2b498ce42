// ib_test_dc_clean_dma: completion of the whole-cache clean and flush (mcachectl DC_BUSY) and of
// the FENCE.I clean as software sees it (D-cache specification, cache control: DC_BUSY stays
// high until every write-back of the operation has its B response), with program dc_clean_dma
// (steps in its header) under the reference-model scoreboard. The program dirties every way of
// the last two sets, starts the operation, polls DC_BUSY (FENCE.I: waits for it to retire) and
// signals SYNC(n) at once. In the cycle the test sees the signal it checks what a DMA master
// reading the buffer then would see: words 0 and 7 of every line in the AXI memory model hold
// the program's data, and no write burst is still waiting for its B. The memory model takes
// writes slowly (AW and W ready 30 percent of the cycles, B 20 to 40 cycles after the last
// beat), so a write-back still in flight after the busy bit fell shows.
class ib_test_dc_clean_dma extends ib_test_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("dc_clean_dma", vifs);
    max_cycles = 300_000;
  endfunction

  function void configure();
    env.axi_d.cfg.aw_ready_pct = 30;
    env.axi_d.cfg.w_ready_pct  = 30;
    env.axi_d.cfg.b_lat_min    = 20;
    env.axi_d.cfg.b_lat_max    = 40;
  endfunction

  // The lines of the program's step (tag 0xd0000000 + (n << 24)), in memory now.
  function void check_step(int unsigned n, string what);
    int unsigned way_bytes = env.cfg.DcacheBytes / env.cfg.DcacheWays;
    check(env.axi_d.drv.outstanding() == 0, $sformatf(
          "%0d: %s signalled with %0d bursts of the data master unanswered",
          n,
          what,
          env.axi_d.drv.outstanding()
          ));
    for (int unsigned s = 0; s < 2; s++) begin
      for (int unsigned j = 0; j < env.cfg.DcacheWays; j++) begin
        bit [31:0] line = DcBase + way_bytes - 64 + 32 * s + j * way_bytes;
        bit [31:0] exp = 32'hd000_0000 + (n << 24) + (s << 8) + j;
        bit [31:0] w0 = env.ext_mem.read32(line);
        bit [31:0] w7 = env.ext_mem.read32(line + 28);
        if (w0 != exp || w7 != exp) begin
          fail($sformatf(
               "%0d: %s signalled, AXI memory line %h holds %h / %h, expected %h",
               n,
               what,
               line,
               w0,
               w7,
               exp
               ));
          return;
        end
      end
    end
  endfunction

  task body();
    bit    ok;
    string what[3] = '{"whole-cache clean", "whole-cache flush", "FENCE.I"};
    reset_dut();
    void'(start_program("dc_clean_dma", 32'h1_0000));
    if (errors.size() != 0) return;
    for (int unsigned n = 1; n <= 3; n++) begin
      wait_sync(n, ok);
      if (!ok) return;
      check_step(n, what[n-1]);
      if (errors.size() != 0) return;
      ack(n);
    end
    finish_program();
    note(env.dc_chk.summary());
  endtask

endclass : ib_test_dc_clean_dma
