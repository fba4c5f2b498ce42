// ib_test_lr_sc_dma: a DMA write into a reserved DTCM granule between LR and SC (requirements'
// corner case), with program lr_sc_dma under the reference-model scoreboard. On the retirement
// of the k-th LR.W the test writes through the AXI slave port (case 1: another word of the
// reserved granule; case 2: the next granule; case 3: the reserved word), waits for that
// write's B response, then writes k to the program's flag word, on which the program waits
// before its SC. The DMA writes reach the model in the cycle they reach the TCM, so the model
// expects the SC to fail in cases 1 and 3 and to succeed in case 2; the test also checks the
// three SC results on the retirement port (1, 0, 1) and the program checks memory.
class ib_test_lr_sc_dma extends ib_test_base;

  localparam bit [31:0] LrMask = 32'hf800_707f;
  localparam bit [31:0] LrMatch = 32'h1000_202f;  // LR.W
  localparam bit [31:0] ScMatch = 32'h1800_202f;  // SC.W

  int unsigned n_lr;
  bit [31:0] sc_rd[$];

  function new(ib_tb_vifs vifs);
    super.new("lr_sc_dma", vifs);
    max_cycles = 100_000;
  endfunction

  // LR and SC retirements (LR count, SC results).
  task watch();
    forever begin
      @(posedge vifs.probe.clk);
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (vifs.probe.rst_n === 1'b1 && r.kind == ib_pkg::RET_INSN) begin
          if ((r.insn & LrMask) == LrMatch) n_lr++;
          if ((r.insn & LrMask) == ScMatch) sc_rd.push_back(r.rd_wdata);
        end
      end
    end
  endtask

  task dma_write(bit [31:0] addr, bit [63:0] data, output bit ok);
    bit [63:0] d[$];
    d.push_back(data);
    env.dma.drv.queue_write(env.dma.seq.write_words(addr, d, 4'(addr >> 3)));
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, $sformatf("DMA write to %h did not complete", addr));
  endtask

  task body();
    ib_mem_image img;
    int code;
    bit ok;
    bit [31:0] resv;
    bit [31:0] flag;
    bit [31:0] target[3];
    bit [63:0] data[3] = '{64'hd1d1d1d1_d1d1d1d1, 64'hd2d2d2d2_d2d2d2d2, 64'hd3d3d3d3_d3d3d3d3};
    longint unsigned t0;
    reset_dut();
    img = load_program("lr_sc_dma");
    if (errors.size() != 0) return;
    resv      = img.sym("resv");
    flag      = img.sym("flag");
    target[0] = resv + 8;
    target[1] = resv + 32;
    target[2] = resv;
    fork
      watch();
    join_none
    start_fetch();
    t0 = cycle();
    for (int unsigned k = 1; k <= 3 && errors.size() == 0 && env.failure() == ""; k++) begin
      while (n_lr < k && cycle() - t0 < 50_000 && env.failure() == "") clks(1);
      if (n_lr < k) begin
        fail($sformatf("LR %0d did not retire", k));
        break;
      end
      dma_write(target[k-1], data[k-1], ok);
      if (!ok) break;
      dma_write(flag, 64'(k), ok);
      if (!ok) break;
    end
    run_program(50_000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    check(sc_rd.size() == 3, $sformatf("%0d SC.W retired, 3 expected", sc_rd.size()));
    if (sc_rd.size() == 3) begin
      check(sc_rd[0] != 0, "case 1: SC succeeded after a DMA write into the reserved granule");
      check(sc_rd[1] == 0, "case 2: SC failed after a DMA write into another granule");
      check(sc_rd[2] != 0, "case 3: SC succeeded after a DMA write to the reserved word");
    end
    note($sformatf("SC results %p; %0d DMA beats applied to the model", sc_rd, env.dma_wr.n_beats));
  endtask

endclass : ib_test_lr_sc_dma
