// ib_test_irq_cbo_dirty: forward progress and effect of cbo.clean and cbo.flush of a line that
// the interrupt handler makes dirty again at every take (program irq_cbo_dirty: NCBO times a
// store to word 1 of the line, a pause, cbo.clean or cbo.flush in turn, a marker store; the
// handler adds 1 to word 0). The AXI memory answers a read 20 cycles after its address and B 10
// cycles after the last W. Two cycles after the AW handshake of a write of the line (the
// CBO's write-back, whose B the CBO waits for) the test raises the level source 1, when at
// least Gap cycles (some thirty times a take) have passed since the last handler's store, and
// drops it at the handler's store; the handler then makes the line dirty again before the CBO
// is executed again. The rule (D-cache chapter, forward progress): the CBO executed again must
// write back the line the handler made dirty, one write-back, and completes at its first
// execution after which no interrupt is requested until that write-back has its B. Bound per
// CBO, from its previous marker (as irq_amo_flush's: the write-backs of both executions, the
// pause, the handler's refill of a flushed line, one take, the commit):
//   2 * WbCost + Pause + 2 * Refill + TakeMax + Commit.
// Checks: every CBO's marker within its bound and with at most one take; takes seen on both
// kinds of CBO; at each CBO's retirement the AXI memory holds word 1 = the iteration and word 0 =
// the initial word + the handler runs so far (stores before the CBO in program order, against
// the program and the reference model); every take's latency at most 20 cycles; the program's
// exit code and the reference model.
class ib_test_irq_cbo_dirty extends ib_test_irq_axi_base;

  localparam int unsigned NCbo = 64;
  localparam int unsigned RLat = 20;
  localparam int unsigned BLat = 10;
  localparam int unsigned Gap = 1500;
  localparam int unsigned LatTarget = 20;
  localparam int unsigned TakeMax = 120;
  localparam int unsigned Pause = 50 * 5;
  localparam int unsigned Commit = 20;
  localparam int unsigned MinTakes = 3;  // per kind of CBO
  localparam bit [31:0] CboAddr = DcBase + 32'h3000;

  bit              [31:0] marker_addr;
  bit              [31:0] clean_pc;
  bit              [31:0] flush_pc;
  int unsigned            n_marker;
  longint unsigned        marker_cycle;
  int unsigned            n_cbo;
  string                  mem_msg      [$];

  function new(ib_tb_vifs vifs);
    super.new("irq_cbo_dirty", vifs);
    max_cycles    = 400_000;
    drop_at_store = 1'b1;
  endfunction

  function void configure();
    set_axi_timing(RLat, BLat);
  endfunction

  function int unsigned op_bound();
    int unsigned beats = env.cfg.CacheLineBytes / (env.cfg.AxiDataWidth / 8);
    int unsigned wb_cost = 4 + beats + BLat + 6;
    int unsigned refill = RLat + beats + 12;
    return 2 * wb_cost + Pause + 2 * refill + TakeMax + Commit;
  endfunction

  function bit [31:0] ref_word(bit [31:0] a);
    bit [31:0] w;
    for (int b = 0; b < 4; b++) w[8*b+:8] = ib_ref_dpi_pkg::ib_ref_mem_read8(a + b);
    return w;
  endfunction

  // At a CBO's retirement: the line's two words in the AXI memory.
  function void check_memory();
    bit [31:0] w0 = env.ext_mem.read32(CboAddr);
    bit [31:0] w1 = env.ext_mem.read32(CboAddr + 4);
    bit [31:0] e0 = InitWord + 32'h3000 + n_ret;
    bit [31:0] e1 = n_cbo;
    if (w0 != e0 || w1 != e1 || ref_word(CboAddr) != e0 || ref_word(CboAddr + 4) != e1)
      mem_msg.push_back($sformatf(
                        "CBO %0d at cycle %0d: AXI words 0, 1 %h %h (program %h %h, model %h %h)",
                        n_cbo,
                        vifs.probe.cycle,
                        w0,
                        w1,
                        e0,
                        e1,
                        ref_word(
                            CboAddr
                        ),
                        ref_word(
                            CboAddr + 4
                        )
                        ));
  endfunction

  function void retired(ib_pkg::ib_retire_t r);
    if (r.pc == handler_pc) count_lat(LatTarget);
    if ((r.pc == clean_pc || r.pc == flush_pc) && n_cbo < NCbo) begin
      check_memory();
      n_cbo++;
    end
    if (r.mem_valid && r.mem_we && r.mem_addr == marker_addr) begin
      n_marker++;
      marker_cycle = vifs.probe.cycle;
    end
  endfunction

  // A write of the line: the source raised two cycles after its AW handshake, once Gap cycles
  // have passed since the last handler's store.
  task watch_aw();
    forever begin
      @(posedge vifs.probe.clk);
      if (vifs.probe.rst_n !== 1'b1) continue;
      if (vifs.axi_d.awvalid === 1'b1 && vifs.axi_d.awready === 1'b1 &&
          (vifs.axi_d.awaddr & ~32'h1f) == CboAddr && n_marker < NCbo &&
          !env.irq.drv.level[1] && (n_store == 0 || cycle() >= store_cycle + Gap)) begin
        raise_later();
      end
    end
  endtask

  task body();
    ib_mem_image     img;
    int              code;
    int unsigned     takes_kind[2];
    longint unsigned worst_op;
    longint unsigned t_prev;
    load_irq_program("irq_cbo_dirty", 32'h3000 + 32'h20, img);
    if (errors.size() != 0) return;
    marker_addr = img.sym("marker");
    clean_pc    = img.sym("cbo_clean_pc");
    flush_pc    = img.sym("cbo_flush_pc");
    worst_lat   = -1;
    fork
      watch();
      watch_aw();
    join_none
    start_fetch();
    t_prev = cycle();
    for (int unsigned i = 0; i < NCbo && env.failure() == ""; i++) begin
      int unsigned     e0 = n_entry;
      int unsigned     takes;
      longint unsigned d;
      longint unsigned lim = op_bound() + (i == 0 ? 2_000 : 0);
      while (n_marker <= i && cycle() - t_prev < 20 * lim && env.failure() == "") clks(1);
      takes = n_entry - e0;
      if (n_marker <= i) begin
        fail($sformatf(
             "CBO %0d (%s) not completed in %0d cycles from the previous marker: %0d takes",
             i,
             i % 2 ? "flush" : "clean",
             20 * lim,
             takes
             ));
        break;
      end
      d = marker_cycle - t_prev;
      if (d > worst_op) worst_op = d;
      takes_kind[i%2] += takes;
      check(d <= lim, $sformatf(
            "CBO %0d (%s): marker %0d cycles after the previous one (%0d takes), bound %0d",
            i,
            i % 2 ? "flush" : "clean",
            d,
            takes,
            lim
            ));
      check(takes <= 1, $sformatf(
            "CBO %0d (%s): %0d takes before it completed, at most 1 expected (interval %0d)",
            i,
            i % 2 ? "flush" : "clean",
            takes,
            Gap
            ));
      t_prev = marker_cycle;
    end
    env.irq.drv.set_irq(1, 1'b0);
    foreach (mem_msg[i]) fail(mem_msg[i]);
    if (errors.size() != 0 || env.failure() != "") return;
    check(takes_kind[0] >= MinTakes && takes_kind[1] >= MinTakes, $sformatf(
          "takes during cbo.clean %0d, during cbo.flush %0d: fewer than %0d",
          takes_kind[0],
          takes_kind[1],
          MinTakes
          ));
    run_program(100_000, code);
    if (env.failure() != "") return;
    check(code == 0, $sformatf("program exit code %0d", code));
    check(n_late == 0, $sformatf(
          "%0d takes over %0d cycles (worst %0d)", n_late, LatTarget, worst_lat));
    note($sformatf(
         "%0d CBOs: %0d takes on clean, %0d on flush, worst %0d cycles (bound %0d)",
         NCbo,
         takes_kind[0],
         takes_kind[1],
         worst_op,
         op_bound()
         ));
  endtask

endclass : ib_test_irq_cbo_dirty
