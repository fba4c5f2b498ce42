// ib_l2_test: runs the L2 unit bench: reset, the tag initialization, random traffic of both
// agents on the line pool of the mode (few: L2Ways + 1 lines in one set of each bank, so that
// the agents conflict, snoop each other and the L2 evicts and back-invalidates; many: 3 *
// L2Ways lines in each of 16 sets of each bank, 768 in ftl, 384 in channel), then a whole-L2
// flush through the control port, then the final checks: no L1 copy left, nothing outstanding,
// every line's memory equal to the reference, every uncached word equal to its core's
// reference. Modes flush and excl run a directed scenario (ib_l2_flush_dir, ib_l2_excl_dir)
// instead of the random traffic, then the same flush and final checks; mode waysel runs the unit
// check of the stand-alone ib_l2_waysel (ib_l2_waysel_chk) with the L2 held in reset. Every
// class samples at the falling edge and drives 1 ps after the rising edge, in a fixed order.
// Error events of the arrays and timeouts fail the run (nothing injects them); a cycle watchdog
// ends it with FAIL.
class ib_l2_test;
  virtual ib_l2_axi_if vif;
  ib_l2_ref ref_m;
  ib_l2_agent ag[2];
  ib_l2_axi_mem mem;
  ib_l2_flush_dir fdir;
  ib_l2_excl_dir xdir;
  ib_l2_waysel_chk wchk;
  string mode = "few";
  int unsigned ops = 3000;
  longint unsigned max_cycles = 2_000_000;
  int unsigned n_axi_rd_err_ev, n_axi_wr_err_ev;
  int unsigned n_hit, n_miss, n_binv, n_vwb;  // the L2's event pulses

  function new(virtual ib_l2_axi_if v, virtual ib_l2_core_if c0, virtual ib_l2_core_if c1,
               virtual ib_l2_waysel_if w);
    vif        = v;
    ref_m      = new();
    wchk       = new();
    wchk.vif   = w;
    wchk.ref_m = ref_m;
    mem        = new();
    mem.vif    = v;
    mem.ref_m  = ref_m;
    for (int c = 0; c < 2; c++) begin
      ag[c]         = new(c);
      ag[c].ref_m   = ref_m;
      mem.agents[c] = ag[c];
    end
    ag[0].vif   = c0;
    ag[1].vif   = c1;
    ag[0].other = ag[1];
    ag[1].other = ag[0];
  endfunction

  function void make_pool();
    int unsigned base = 32'h0010_0000 >> 5;
    int unsigned pool                      [$];
    if (mode == "few") begin
      for (int unsigned b = 0; b < L2Banks; b++)
      for (int unsigned t = 0; t <= Ways; t++)
      pool.push_back(base + b + 2 * 3 + t * (SetStride / L2LineBytes));
    end else begin
      // Three times L2Ways lines in each of 16 sets of each bank.
      for (int unsigned b = 0; b < L2Banks; b++)
      for (int unsigned x = 0; x < 16; x++)
      for (int unsigned t = 0; t < 3 * Ways; t++)
      pool.push_back(base + b + 2 * x + t * (SetStride / L2LineBytes));
    end
    for (int c = 0; c < 2; c++) begin
      ag[c].lines    = pool;
      ag[c].ops_left = ops;
    end
  endfunction

  function void check_events();
    n_hit += $countones(vif.perf_hit);
    n_miss += $countones(vif.perf_miss);
    n_binv += $countones(vif.perf_back_inval);
    n_vwb += $countones(vif.perf_victim_wb);
    for (int unsigned d = 0; d < L2ErrDets; d++)
    if (vif.err_valid[d]) begin
      if (d == L2ErrAxiRd) n_axi_rd_err_ev++;
      else if (d == L2ErrAxiWr) n_axi_wr_err_ev++;
      else ref_m.err($sformatf("error event on detector %0d (nothing injected)", d));
    end
  endfunction

  function void final_checks();
    int unsigned n_lines = 0, n_words = 0;
    for (int c = 0; c < 2; c++) begin
      if (!ag[c].idle()) ref_m.err($sformatf("core %0d: transactions left at the end", c));
      if (ag[c].nsq_w.size() != 0)
        ref_m.err($sformatf("core %0d: NoSnoop requests never seen at the AXI master", c));
      foreach (ag[c].st[ln])
      if (ag[c].st[ln] != COH_I)
        ref_m.err(
            $sformatf(
            "core %0d holds line %h %s after the whole-L2 flush", c, ln << 5, ag[c].st[ln].name()));
      foreach (ag[c].nsref[w]) begin
        logic [31:0] a = ag[c].ns_addr(w);
        logic [31:0] m = {
          mem.rd_byte(a + 3), mem.rd_byte(a + 2), mem.rd_byte(a + 1), mem.rd_byte(a)
        };
        n_words++;
        if (m != ag[c].nsref[w])
          ref_m.err($sformatf("uncached word %h: memory %h, expected %h", a, m, ag[c].nsref[w]));
      end
    end
    foreach (ref_m.lines[ln]) begin
      logic [L2LineW-1:0] d = ref_m.lines[ln].cur();
      logic [L2LineW-1:0] m;
      for (int unsigned b = 0; b < L2LineBytes; b++) m[b*8+:8] = mem.rd_byte({ln[26:0], 5'(b)});
      n_lines++;
      if (m != d)
        ref_m.err($sformatf("line %h after the flush: memory %h, expected %h", ln << 5, m, d));
    end
    if (mem.rq.size() != 0 || mem.bq.size() != 0 || mem.awq.size() != 0 || mem.cur_r != null ||
        mem.cur_b != null)
      ref_m.err("AXI transactions left at the end");
    $display("l2: final memory compared: %0d lines, %0d uncached words", n_lines, n_words);
  endfunction

  function bit dir_done();
    return (fdir == null || fdir.done) && (xdir == null || xdir.done);
  endfunction

  task run_waysel();
    vif.rst_n        = 0;
    vif.ctl_en       = 1;
    vif.ctl_op_valid = 0;
    for (int c = 0; c < 2; c++) ag[c].drive();
    mem.drive();
    wchk.run();
    if (ref_m.errors == 0) $display("PASS l2");
    else $display("FAIL l2: %0d errors", ref_m.errors);
    $finish;
  endtask

  task run();
    int unsigned phase = 0;
    longint unsigned t_flush = 0, t_end = 0, quiet = 0;
    bit gen;
    void'($value$plusargs("mode=%s", mode));
    void'($value$plusargs("ops=%d", ops));
    if (mode == "waysel") run_waysel();
    // The stand-alone ib_l2_waysel is held in reset outside mode waysel.
    wchk.vif.rst_n = 0;
    wchk.vif.valid = 0;
    if (mode == "flush") begin
      fdir       = new();
      fdir.vif   = vif;
      fdir.ref_m = ref_m;
      fdir.ag    = ag;
      fdir.setup(mem);
    end
    if (mode == "excl") begin
      xdir       = new();
      xdir.ref_m = ref_m;
      xdir.ag    = ag;
      xdir.setup(mem);
    end
    if (mode != "many") mode = "few";
    if (fdir != null || xdir != null) ops = 0;
    make_pool();
    $display("l2: mode %s, %0d lines, %0d operations per core, %0d-bit bus", mode,
             ag[0].lines.size(), ops, 8 * BusBytes);
    vif.rst_n        = 0;
    vif.ctl_en       = 1;
    vif.ctl_op_valid = 0;
    vif.ctl_op       = 2'(L2OP_FLUSH);
    vif.ctl_op_all   = 1;
    vif.ctl_op_addr  = '0;
    for (int c = 0; c < 2; c++) ag[c].drive();
    mem.drive();
    repeat (4) @(posedge vif.clk);
    #1 vif.rst_n = 1;
    $asserton;
    forever begin
      @(negedge vif.clk);
      ref_m.cycle = vif.cycle;
      if (vif.cycle > max_cycles) begin
        $display("FAIL l2: watchdog, %0d cycles (phase %0d)", vif.cycle, phase);
        $finish;
      end
      check_events();
      gen = phase == 1 && fdir == null && xdir == null;
      for (int c = 0; c < 2; c++) ag[c].sample(gen);
      mem.sample();
      if (phase == 1 && fdir != null && !fdir.done) fdir.step();
      if (phase == 1 && xdir != null && !xdir.done) xdir.step();
      case (phase)
        0:       if (!vif.ctl_busy) phase = 1;  // tag initialization done
        1:
        if (ag[0].ops_left == 0 && ag[1].ops_left == 0 && ag[0].idle() && ag[1].idle() &&
            dir_done()) begin
          phase   = 2;
          t_flush = vif.cycle;
        end
        2:       if (vif.ctl_op_valid && vif.ctl_op_ready) phase = 3;
        3: begin
          quiet = (!vif.ctl_busy && ag[0].idle() && ag[1].idle()) ? quiet + 1 : 0;
          if (quiet > 200) begin
            t_end = vif.cycle;
            break;
          end
        end
        default: ;
      endcase
      @(posedge vif.clk);
      #1;
      for (int c = 0; c < 2; c++) ag[c].drive();
      mem.drive();
      if (fdir != null && phase == 1) fdir.drive();
      else begin
        vif.ctl_en       = 1;
        vif.ctl_op_valid = phase == 2;
        vif.ctl_op       = 2'(L2OP_FLUSH);
        vif.ctl_op_all   = 1;
      end
    end
    final_checks();
    if (fdir != null) fdir.report();
    if (xdir != null) xdir.report();
    for (int c = 0; c < 2; c++)
      $display(
          "l2: core %0d: %s %0d %s %0d %s %0d %s %0d %s %0d %s %0d %s %0d %s %0d, %s",
          c,
          "ReadShared",
          ag[c].n_issued[0],
          "ReadUnique",
          ag[c].n_issued[1],
          "CleanUnique",
          ag[c].n_issued[2],
          "WriteBack",
          ag[c].n_issued[3],
          "Evict",
          ag[c].n_issued[4],
          "ReadOnce",
          ag[c].n_issued[5],
          "ReadNoSnoop",
          ag[c].n_issued[6],
          "WriteNoSnoop",
          ag[c].n_issued[7],
          $sformatf(
              "%0d completed, %0d snoops; granted S %0d E %0d M %0d",
              ag[c].n_done,
              ag[c].n_snp,
              ag[c].n_grant[0],
              ag[c].n_grant[1],
              ag[c].n_grant[3]
          )
      );
    $display("l2: checks: %0d fills, %0d ReadOnce snapshots, %0d stores, %0d snoops %s",
             ref_m.n_fill_checked, ref_m.n_ro_checked, ref_m.n_stores, ref_m.n_snoops,
             $sformatf("(%0d with data), %0d error answers", ref_m.n_snoop_data, ref_m.n_err_rsp));
    $display("l2: AXI: %0d AR (%0d line reads, %0d SLVERR), %0d AW (%0d line writes, %s", mem.n_ar,
             mem.n_line_rd, mem.n_rerr, mem.n_aw, mem.n_line_wr,
             $sformatf("%0d SLVERR), events: %0d read errors, %0d write errors", mem.n_berr,
                       n_axi_rd_err_ev, n_axi_wr_err_ev));
    $display("l2: exclusive: %0d reads, %0d writes EXOKAY, %0d writes OKAY", mem.n_excl_rd,
             mem.n_excl_ok, mem.n_excl_fail);
    $display("l2: L2 events: %0d hits, %0d misses, %0d back-invalidations, %0d dirty victims",
             n_hit, n_miss, n_binv, n_vwb);
    $display("l2: cycles: traffic %0d, flush %0d, total %0d", t_flush, t_end - t_flush, t_end);
    if (ref_m.errors == 0) $display("PASS l2");
    else $display("FAIL l2: %0d errors", ref_m.errors);
    $finish;
  endtask
endclass
