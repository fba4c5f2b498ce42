// ib_test_dc_fence_local: FENCE and FENCE.I wait until every store the core has posted on the
// data master has its B, also before a core-local access (load-store unit, fences; D-cache
// specification, uncached path), with program dc_fence_local (steps in its header) under the
// reference-model scoreboard. The memory model answers B 60 to 80 cycles after the last W beat.
// Checks, at the access itself (before its answer), that the AXI memory holds the step's word
// and that no burst of the data master is unanswered: the core-local block's write of MTIMECMPH
// (steps 0, 4) and read of MTIME (step 1), the DTCM's grant of the drained store (step 2). The
// DTCM loads (steps 3, 5) may read the RAM early (a TCM read of a load held in EX); the test
// writes their word through the AXI slave port once the step's store has reached memory, and
// the write must land while that store's B is still owed; the load must retire with the new
// word (checked here, by the program and by the scoreboard), so its value is the memory's after
// the B, not before it. Every step's access must be seen.
class ib_test_dc_fence_local extends ib_test_dc_base;

  localparam bit [31:0] TmrBase = 32'h2000_1000;
  localparam bit [31:0] TMtime = 32'h000;
  localparam bit [31:0] TMtimecmph = 32'h00C;
  localparam int unsigned Steps = 6;

  bit [31:0] mark;  // fence_mark: the DTCM words of the steps (8 bytes each)
  bit seen[Steps];  // the step's access was checked
  bit dma_landed[Steps];  // steps 3, 5: the slave-port write reached the DTCM
  int unsigned early_reads[Steps];  // steps 3, 5: DTCM reads of the word before that write

  function new(ib_tb_vifs vifs);
    super.new("dc_fence_local", vifs);
    max_cycles = 200_000;
  endfunction

  function void configure();
    env.axi_d.cfg.b_lat_min = 60;
    env.axi_d.cfg.b_lat_max = 80;
  endfunction

  function bit [31:0] store_addr(int unsigned k);
    return DcBase + 32'h400 + 4 * k;
  endfunction

  function bit [31:0] store_word(int unsigned k);
    return 32'h5e00_0000 + k;
  endfunction

  // The ordering check at the access of step k.
  function void check_step(int unsigned k, string what);
    bit [31:0] got = env.ext_mem.read32(store_addr(k));
    check(got == store_word(k), $sformatf(
          "step %0d, %s: AXI memory word %h holds %h, expected %h",
          k,
          what,
          store_addr(
              k
          ),
          got,
          store_word(
              k
          )
          ));
    check(env.axi_d.drv.outstanding() == 0, $sformatf(
          "step %0d, %s after the fence with %0d bursts of the data master unanswered",
          k,
          what,
          env.axi_d.drv.outstanding()
          ));
    check(!seen[k], $sformatf("step %0d, %s: a second access", k, what));
    seen[k] = 1'b1;
  endfunction

  // Core-local register block: the device bridge's one-cycle access.
  task watch_local();
    forever begin
      @(posedge vifs.irq.clk);
      if (vifs.irq.rst_n !== 1'b1 || vifs.irq.local_valid !== 1'b1) continue;
      if (vifs.irq.local_we === 1'b1 && vifs.irq.local_addr == TmrBase + TMtimecmph) begin
        bit [31:0] k = vifs.irq.local_wdata - 32'h7fff_0000;
        if (k == 0 || k == 4) check_step(k, "core-local register write");
        else fail($sformatf("MTIMECMPH written with %h", vifs.irq.local_wdata));
      end
      if (vifs.irq.local_we === 1'b0 && vifs.irq.local_addr == TmrBase + TMtime) begin
        check_step(1, "core-local register read");
      end
    end
  endtask

  // DTCM: the drained store of step 2, the reads of the words of steps 3 and 5.
  task watch_dtcm();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      if (vifs.probe.dtcm_drain_gnt === 1'b1 && vifs.probe.drain_addr == mark + 8 * 2) begin
        check_step(2, "DTCM store");
      end
      if (vifs.probe.dtcm_valid === 1'b1 && vifs.probe.dtcm_gnt === 1'b1) begin
        for (int unsigned k = 3; k < Steps; k += 2) begin
          if (vifs.probe.dtcm_addr == mark + 8 * k && !dma_landed[k]) early_reads[k]++;
        end
      end
      if (vifs.probe.dma_wr_valid === 1'b1) begin
        for (int unsigned k = 3; k < Steps; k += 2) begin
          if (vifs.probe.dma_wr_addr == mark + 8 * k) begin
            check(env.axi_d.drv.outstanding() != 0, $sformatf(
                  "step %0d: the slave-port write of the DTCM word landed after the B", k));
            dma_landed[k] = 1'b1;
          end
        end
      end
    end
  endtask

  // Steps 3 and 5: once the step's store has reached memory, the DTCM word is written through
  // the AXI slave port (a 64-bit beat on a 64-bit port, else one word).
  task dma_steps();
    for (int unsigned k = 3; k < Steps; k += 2) begin
      bit        ok;
      bit [63:0] d  [$];
      while (env.ext_mem.read32(store_addr(k)) != store_word(k)) clks(1);
      if (env.dma.seq.bus_bytes == 8) d.push_back({32'hd100_0000 + k, 32'hd000_0000 + k});
      else d.push_back(64'(32'hd000_0000 + k));
      env.dma.drv.queue_write(env.dma.seq.write_words(mark + 8 * k, d, 4'h2));
      env.dma.drv.wait_idle(10_000, ok);
      check(ok, $sformatf("step %0d: the slave-port write did not complete", k));
    end
  endtask

  // Steps 3 and 5: the load retires with the slave port's word.
  task watch_loads();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (r.kind != ib_pkg::RET_INSN || !r.mem_valid || r.mem_we) continue;
        for (int unsigned k = 3; k < Steps; k += 2) begin
          if (r.mem_addr == mark + 8 * k) begin
            check(dma_landed[k], $sformatf(
                  "step %0d: the DTCM load retired before the slave-port write landed", k));
            check(r.mem_rdata == 32'hd000_0000 + k, $sformatf(
                  "step %0d: the DTCM load returned %h, expected %h",
                  k,
                  r.mem_rdata,
                  32'hd000_0000 + k
                  ));
            check_step(k, "DTCM load retired");
          end
        end
      end
    end
  endtask

  task body();
    ib_mem_image img;
    reset_dut();
    img = start_program("dc_fence_local", 32'h1000);
    if (errors.size() != 0) return;
    mark = img.sym("fence_mark");
    fork
      watch_local();
      watch_dtcm();
      watch_loads();
      dma_steps();
    join_none
    finish_program();
    for (int unsigned k = 0; k < Steps; k++) begin
      check(seen[k], $sformatf("step %0d: its access was not seen", k));
    end
    note($sformatf(
         "%0d steps checked; DTCM reads before the slave-port write: step 3 %0d, step 5 %0d; %s",
         Steps,
         early_reads[3],
         early_reads[5],
         env.dc_chk.summary()
         ));
  endtask

endclass : ib_test_dc_fence_local
