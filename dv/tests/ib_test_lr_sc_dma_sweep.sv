// ib_test_lr_sc_dma_sweep: a DMA write into a reserved DTCM granule between LR and SC
// (requirements' corner case) at every cycle around the SC, with program lr_sc_dma_sweep under
// the reference-model scoreboard. The DMA master runs without gaps or backpressure; iteration i
// waits Delay = i / 4 cycles after the retirement of the i-th LR.W, then writes one bus-wide beat
// to the target i % 4: the reserved word (same bank as the SC's word), word 2 of the granule
// (the other bank), word 4 (the same bank, another word) or word 0 of the next granule (control,
// outside the reservation); after that write's B it writes i + 1 to the program's flag word.
// Rule (load-store unit chapter, LR and SC; TCM chapter, AXI slave timing): the slave reports a
// write beat (dma_wr_valid) in the cycle after the TCM granted it; an SC checks the reservation
// in every cycle it requests and succeeds in the cycle its write is granted if no DMA write into
// the granule is reported in that cycle or was before (a report clears the reservation). So a
// DMA write performed before the SC's write (granted in an earlier cycle, reported in the SC's
// grant cycle or before) fails the SC; one granted in the SC's grant cycle (the other bank) or
// later comes after it, and the SC succeeds.
// The test observes the report cycle c of the target write, the SC's DTCM grant g (the first
// grant of the SC's word after the LR retired; the program has no other access to that word in
// between) and the SC's retirement R. A failed SC has no grant: its failing check is in cycle
// R - K, where K = R - g of the successful SCs (ME completes in the cycle after the check either
// way; K must be the same for every successful SC). Expected: for a target in the granule, the
// SC fails iff c <= (its check or grant cycle); for the control target it always succeeds. The
// SC's result on the retirement port must agree. The test applies the DMA writes to the
// reference model itself (the write monitor's own application is off, its checks stay) in the
// order of the rule: at their report, except a write reported after the SC's grant and before
// its retirement, which it applies in the cycle after the SC's retirement has been checked. So
// the model decides the SC's result and the memory words from that order, and the program's
// loads of the four words (after the model's window for racing writes) are checked against it.
// Coverage: for every target, every offset c - s (s the SC's check or grant cycle) from -OffMax
// to +OffMax must occur, except +1 and +2 for the targets in the SC's bank (address bit 3
// clear: the reserved word, word 4 and the next granule's word 0): the bank grants the SC's
// write in g and, the core's write being deferred, nobody in g + 1 (TCM chapter, Writes and
// read-modify-write), so a DMA write to that bank is granted in g + 2 at the earliest.
class ib_test_lr_sc_dma_sweep extends ib_test_base;

  localparam bit [31:0] LrMask = 32'hf800_707f;
  localparam bit [31:0] LrMatch = 32'h1000_202f;  // LR.W
  localparam bit [31:0] ScMatch = 32'h1800_202f;  // SC.W
  localparam int unsigned SweepN = 128;  // the program's SWEEP_N
  localparam int unsigned NTargets = 4;
  localparam int OffMax = 6;

  typedef struct {
    bit [31:0] addr;  // beat address
    bit [63:0] data;
    int        iter;  // iteration of a target write, -1 for a flag write
  } wr_t;

  bit [31:0] resv;
  bit [31:0] flag;
  bit [31:0] target_off[NTargets] = '{32'h0, 32'h8, 32'h10, 32'h20};
  // Per iteration: report cycle of the target write, SC grant (0: none), SC retirement, result
  longint unsigned rep_cyc[SweepN];
  longint unsigned gnt_cyc[SweepN];
  longint unsigned ret_cyc[SweepN];
  bit [31:0] sc_rd[SweepN];
  int unsigned n_lr;
  int unsigned n_sc;
  wr_t pend[$];  // queued slave-port writes, not yet reported
  wr_t defer[$];  // reported after the SC's grant, applied after its retirement
  bit apply_defer;  // apply defer in the next cycle
  int unsigned n_deferred;

  function new(ib_tb_vifs vifs);
    super.new("lr_sc_dma_sweep", vifs);
    max_cycles = 400_000;
  endfunction

  function void configure();
    env.dma.cfg.set_zero_wait();
  endfunction

  // The bytes of a reported beat into the reference model (the bus's lanes of the beat address).
  function void to_model(wr_t w);
    int unsigned        bus = vifs.axi_s.bus_bytes;
    bit          [31:0] base = w.addr & ~(32'(bus) - 1);
    for (int unsigned b = 0; b < bus; b++)
    ib_env_pkg::ib_ref_dma_write8_at(env.ref_inst, base + b, w.data[8*b+:8]);
  endfunction

  // Retirements, the SC's DTCM grant and the slave-port reports, once per cycle. The iteration in
  // flight is n_sc (its LR retired when n_lr > n_sc).
  task watch();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      if (apply_defer) begin
        while (defer.size() != 0) to_model(defer.pop_front());
        apply_defer = 1'b0;
      end
      if (vifs.probe.dma_wr_valid === 1'b1) begin
        if (pend.size() == 0) begin
          fail($sformatf(
               "slave-port write report at %h without a queued write", vifs.probe.dma_wr_addr));
        end else begin
          wr_t w = pend.pop_front();
          check((w.addr & ~32'h7) == vifs.probe.dma_wr_addr, $sformatf(
                "slave-port write report at %h, %h queued", vifs.probe.dma_wr_addr, w.addr));
          if (w.iter >= 0) rep_cyc[w.iter] = cycle();
          // After the SC's grant and before its retirement: the model takes it after the SC.
          if (defer.size() != 0 || (w.iter >= 0 && w.iter == int'(n_sc) && n_lr > n_sc &&
                                    gnt_cyc[n_sc] != 0)) begin
            defer.push_back(w);
            n_deferred++;
          end else begin
            to_model(w);
          end
        end
      end
      // The SC's grant after the report: a report in the grant cycle is of a write granted before.
      if (vifs.probe.dtcm_valid === 1'b1 && vifs.probe.dtcm_gnt === 1'b1 && n_lr > n_sc &&
          n_sc < SweepN && gnt_cyc[n_sc] == 0 &&
          (vifs.probe.dtcm_addr & ~32'h7) == (resv & ~32'h7))
        gnt_cyc[n_sc] = cycle();
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (r.kind != ib_pkg::RET_INSN) continue;
        if ((r.insn & LrMask) == LrMatch) n_lr++;
        if ((r.insn & LrMask) == ScMatch && n_sc < SweepN) begin
          ret_cyc[n_sc] = cycle();
          sc_rd[n_sc]   = r.rd_wdata;
          n_sc++;
          if (defer.size() != 0) apply_defer = 1'b1;
        end
      end
    end
  endtask

  task dma_write(bit [31:0] addr, bit [31:0] word, int iter, output bit ok);
    bit  [63:0] d [$];
    wr_t        w;
    w.addr = addr;
    w.data = {word, word};
    w.iter = iter;
    pend.push_back(w);
    d.push_back(w.data);
    env.dma.drv.queue_write(env.dma.seq.write_words(addr, d, 4'(iter)));
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, $sformatf("slave-port write to %h did not complete", addr));
  endtask

  // The expected outcomes from the observed cycles, the offsets' coverage.
  function void check_sweep();
    longint k = -1;
    bit     hit    [NTargets][int];
    for (int unsigned i = 0; i < SweepN; i++) begin
      if (gnt_cyc[i] == 0) continue;
      if (k < 0) k = longint'(ret_cyc[i] - gnt_cyc[i]);
      check(longint'(ret_cyc[i] - gnt_cyc[i]) == k, $sformatf(
            "iteration %0d: SC granted at %0d retired at %0d, %0d cycles (others %0d)",
            i,
            gnt_cyc[i],
            ret_cyc[i],
            ret_cyc[i] - gnt_cyc[i],
            k
            ));
    end
    if (k < 0) begin
      fail("no SC was granted");
      return;
    end
    for (int unsigned i = 0; i < SweepN; i++) begin
      int unsigned t = i % NTargets;
      longint      s = (gnt_cyc[i] != 0) ? longint'(gnt_cyc[i]) : longint'(ret_cyc[i]) - k;
      longint      off = longint'(rep_cyc[i]) - s;
      bit          exp_fail = (t != NTargets - 1) && (off <= 0);
      bit          dut_fail = sc_rd[i] != 0;
      if (rep_cyc[i] == 0 || ret_cyc[i] == 0) begin
        fail($sformatf("iteration %0d: target write or SC not seen", i));
        continue;
      end
      check(dut_fail == (gnt_cyc[i] == 0), $sformatf(
            "iteration %0d: SC result %0d, DTCM grant %0d", i, sc_rd[i], gnt_cyc[i]));
      check(dut_fail == exp_fail, $sformatf(
            {
              "iteration %0d (target +%0h, delay %0d): DMA write reported at %0d, SC %s at %0d ",
              "(offset %0d): result %0d, expected %0d"
            },
            i,
            target_off[t],
            i / NTargets,
            rep_cyc[i],
            gnt_cyc[i] != 0 ? "granted" : "checked",
            s,
            off,
            sc_rd[i],
            exp_fail
            ));
      hit[t][int'(off)] = 1'b1;
      note($sformatf(
           "iteration %0d: target +%0h delay %0d: report %0d, SC %s %0d, offset %0d, result %0d",
           i,
           target_off[t],
           i / NTargets,
           rep_cyc[i],
           gnt_cyc[i] != 0 ? "grant" : "check",
           s,
           off,
           sc_rd[i]
           ));
    end
    for (int unsigned t = 0; t < NTargets; t++) begin
      for (int off = -OffMax; off <= OffMax; off++) begin
        if ((off == 1 || off == 2) && !target_off[t][3]) continue;
        check(hit[t].exists(off), $sformatf(
              "target +%0h: no iteration with the DMA write at offset %0d from the SC",
              target_off[t],
              off
              ));
      end
    end
    note($sformatf(
         "SC retires %0d cycles after its grant; %0d writes applied after the SC", k, n_deferred));
  endfunction

  task body();
    ib_mem_image     img;
    int              code;
    bit              ok;
    longint unsigned t0;
    reset_dut();
    img = load_program("lr_sc_dma_sweep");
    if (errors.size() != 0) return;
    resv                = img.sym("resv");
    flag                = img.sym("flag");
    env.dma_wr.to_model = 1'b0;
    fork
      watch();
    join_none
    start_fetch();
    t0 = cycle();
    for (int unsigned i = 0; i < SweepN && errors.size() == 0 && env.failure() == ""; i++) begin
      while (n_lr <= i && cycle() - t0 < 300_000 && env.failure() == "") clks(1);
      if (n_lr <= i) begin
        fail($sformatf("LR %0d did not retire", i));
        break;
      end
      clks(i / NTargets);
      dma_write(resv + target_off[i%NTargets], 32'hd000_0000 + i, int'(i), ok);
      if (!ok) break;
      dma_write(flag, i + 1, -1, ok);
      if (!ok) break;
    end
    run_program(50_000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    check(n_sc == SweepN, $sformatf("%0d SC.W retired, %0d expected", n_sc, SweepN));
    if (errors.size() == 0 && env.failure() == "") check_sweep();
  endtask

endclass : ib_test_lr_sc_dma_sweep
