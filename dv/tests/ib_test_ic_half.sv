// ib_test_ic_half: mispredicts into the last block of a cached line whose next line is absent
// (program ic_half, code in AXI memory, memory at a fixed latency of MemLat cycles). I-cache
// chapter, "Double grant": the restart's lower block hits and is answered at the hit latency on
// its own; the upper block (the next line's first block) follows as an ordinary miss. Per round
// (four, each its own target line and cold branch), checked in both configurations:
//  - fetch port: the target block's restart grant (the last grant of it before the target
//    retires) is answered in the next cycle (the hit latency);
//  - retirement port: the cycles from the branch half_br<r> to the retirement of its target
//    half_tgt<r>, less one (the architecture's mispredict cost), at most 4, as for a hit;
//  - instruction master: the next line is read after its invalidate (the upper block missed).
// Printed: the per-round figures.
class ib_test_ic_half extends ib_test_ic_base;

  localparam int unsigned MemLat = 20;
  localparam int unsigned Rounds = 4;

  longint unsigned t_br    [Rounds];  // branch retirement
  longint unsigned t_tgt   [Rounds];  // target retirement after the branch
  longint unsigned t_gnt   [Rounds];  // last grant of the target block so far
  longint unsigned t_rsp   [Rounds];  // first response after it
  bit              rsp_wait[Rounds];

  function new(ib_tb_vifs vifs);
    super.new("ic_half", "ic_half", vifs);
  endfunction

  function void configure();
    env.axi_i.cfg.lat_min      = MemLat;
    env.axi_i.cfg.lat_max      = MemLat;
    env.axi_i.cfg.r_gap_pct    = 0;
    env.axi_i.cfg.ar_ready_pct = 100;
    env.axi_i.cfg.reorder      = 1'b0;
  endfunction

  function void on_cycle();
    for (int unsigned r = 0; r < Rounds; r++) begin
      bit [31:0] blk = sym($sformatf("half_tgt%0d", r)) & ~32'h7;
      if (t_tgt[r] != 0) continue;
      if (rsp_wait[r] && vifs.probe.imem_rvalid === 1'b1) begin
        t_rsp[r]    = cycle();
        rsp_wait[r] = 1'b0;
      end
      if (vifs.probe.imem_valid === 1'b1 && vifs.probe.imem_gnt === 1'b1 &&
          vifs.probe.imem_addr == blk) begin
        t_gnt[r]    = cycle();
        rsp_wait[r] = 1'b1;
      end
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t ret = vifs.probe.retire[s];
        if (ret.kind != ib_pkg::RET_INSN) continue;
        if (ret.pc == sym($sformatf("half_br%0d", r))) t_br[r] = cycle();
        else if (ret.pc == blk && t_br[r] != 0) t_tgt[r] = cycle();
      end
    end
  endfunction

  function void final_checks();
    for (int unsigned r = 0; r < Rounds; r++) begin
      bit          [31:0] nxt = sym($sformatf("half_fn%0d", r)) + 32;
      int unsigned        n_rd = 0;
      if (t_br[r] == 0 || t_tgt[r] == 0 || t_rsp[r] == 0) begin
        fail($sformatf("round %0d: branch, target or its response not seen", r));
        continue;
      end
      foreach (env.ifetch_mon.done_q[i]) begin
        if ((env.ifetch_mon.done_q[i].addr & ~32'(env.cfg.CacheLineBytes - 1)) == nxt) n_rd++;
      end
      note($sformatf(
           {
             "round %0d: target block answered %0d cycle(s) after its restart grant; branch to ",
             "target retirement %0d cycles (mispredict cost %0d); next line read %0d times"
           },
           r,
           t_rsp[r] - t_gnt[r],
           t_tgt[r] - t_br[r],
           t_tgt[r] - t_br[r] - 1,
           n_rd
           ));
      check(t_rsp[r] == t_gnt[r] + 1, $sformatf(
            "round %0d: target block answered %0d cycles after its grant, hit latency 1",
            r,
            t_rsp[r] - t_gnt[r]
            ));
      check(t_tgt[r] - t_br[r] - 1 <= 4, $sformatf(
            "round %0d: mispredict cost %0d cycles, more than 4", r, t_tgt[r] - t_br[r] - 1));
      check(n_rd >= 2, $sformatf(
            "round %0d: the next line was read %0d times (not again after its invalidate)", r, n_rd
            ));
    end
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    env.ifetch_mon.keep = 1'b1;
    run_ic();
  endtask

endclass : ib_test_ic_half
