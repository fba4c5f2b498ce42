// ib_test_dc_fence_wr: FENCE and FENCE.I wait until every store the core has posted on the
// data master has its B (D-cache specification, uncached path; load-store unit, fences), with
// program dc_fence_wr (steps in its header) under the reference-model scoreboard. With the
// D-cache disabled the program stores a word to AXI memory (posted: the drain is released at
// the AW/W handshake), executes FENCE (FENCE.I the last time) and writes the peripheral register
// PERIPH + 0x10. The memory model answers B 60 to 80 cycles after the last W beat. The test
// watches the peripheral port: at each write of that register (value k) it checks, before the
// peripheral model's answer, that the AXI memory holds the word of step k and that no write
// burst of the data master is waiting for its B; all four writes must be seen.
class ib_test_dc_fence_wr extends ib_test_dc_base;

  int unsigned n_checked;

  function new(ib_tb_vifs vifs);
    super.new("dc_fence_wr", vifs);
    max_cycles = 200_000;
  endfunction

  function void configure();
    env.axi_d.cfg.b_lat_min = 60;
    env.axi_d.cfg.b_lat_max = 80;
  endfunction

  task watch_periph();
    bit [31:0] reg_addr = env.cfg.PeriphBase + 32'h10;
    forever begin
      @(posedge vifs.periph.clk);
      if (vifs.periph.rst_n !== 1'b1) continue;
      if (vifs.periph.req === 1'b1 && vifs.periph.we === 1'b1 && vifs.periph.addr == reg_addr) begin
        bit [31:0] k = vifs.periph.wdata;
        bit [31:0] got = env.ext_mem.read32(DcBase + 32'h400 + 4 * k);
        check(got == 32'h5e00_0000 + k, $sformatf(
              "peripheral write %0d: AXI memory word %h holds %h, expected %h",
              k,
              DcBase + 32'h400 + 4 * k,
              got,
              32'h5e00_0000 + k
              ));
        check(env.axi_d.drv.outstanding() == 0, $sformatf(
              "peripheral write %0d after the FENCE with %0d bursts of the data master unanswered",
              k,
              env.axi_d.drv.outstanding()
              ));
        n_checked++;
      end
    end
  endtask

  task body();
    reset_dut();
    void'(start_program("dc_fence_wr", 32'h1000));
    if (errors.size() != 0) return;
    fork
      watch_periph();
    join_none
    finish_program();
    check(n_checked == 4, $sformatf("%0d of 4 peripheral writes seen", n_checked));
    note($sformatf("%0d peripheral writes checked; %s", n_checked, env.dc_chk.summary()));
  endtask

endclass : ib_test_dc_fence_wr
