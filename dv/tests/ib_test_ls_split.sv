// ib_test_ls_split: ib_top_ls in split mode (IB_TB_LS build, +LS_SPLIT): two different programs
// on the two complexes, each checked by its own reference-model instance, DMA into both TCMs and
// debug access to both through the shared APB port (dbg_paddr_i[12] selects the complex).
// Complex 0 (port set 0, hart ID hart_id_i = 0) runs a constrained-random program under the
// environment (scoreboard on model instance 0, DMA scoreboard, every checker of ib_top) with
// DMA writes and reads into its DTCM beside the program. Complex 1 (port set 1, hart ID 1) gets
// its program and a data word by DMA through port set 1's AXI slave port while its fetch is
// disabled, then runs it: it reads mhartid and the DMA word, sums it in a loop and stores the
// results. Every retirement record of complex 1 is checked against model instance 1
// (ib_ref_select(1)), which was given the same program and word; its result words are read
// back by DMA and compared with the model's memory. After both programs the debugger halts each
// complex in turn, reads mhartid, DPC and a register by abstract command and resumes it; the
// other complex must be running meanwhile.
class ib_test_ls_split extends ib_test_base;

  localparam bit [15:0] CsrMhartid = 16'hF14;
  localparam int unsigned LoopN = 20;  // iterations of complex 1's loop
  localparam bit [31:0] DataOff = 32'h100;  // DTCM offsets of complex 1's data word, results
  localparam bit [31:0] SumOff = 32'h104;
  localparam bit [31:0] IdOff = 32'h108;
  localparam bit [31:0] Dma0Off = 32'h1C00;  // DTCM offset of complex 0's DMA block (8 KiB DTCM)
  localparam int unsigned Dma0Words = 16;

  ib_axi_dma_pkg::ib_axi_dma_agent dma1;
  ib_dbg_ops dbg;
  longint unsigned n1 = 0;  // records of complex 1 checked
  bit c1_check = 1'b1;
  bit [31:0] prog1[$];
  bit [31:0] loop_pc;  // address of complex 1's final jump-to-self
  bit [31:0] data1;

  function new(ib_tb_vifs vifs);
    super.new("ls_split", vifs);
    max_cycles = 2_000_000;
  endfunction

  // RV32I encodings (RISC-V Unprivileged specification, base instruction formats).
  static function bit [31:0] enc_i(int imm, int unsigned rs1, int unsigned f3, int unsigned rd,
                                   bit [6:0] op);
    return {12'(imm), 5'(rs1), 3'(f3), 5'(rd), op};
  endfunction
  static function bit [31:0] enc_r(int unsigned rs2, int unsigned rs1, int unsigned f3,
                                   int unsigned rd);
    return {7'h00, 5'(rs2), 5'(rs1), 3'(f3), 5'(rd), 7'h33};
  endfunction
  static function bit [31:0] enc_s(int imm, int unsigned rs2, int unsigned rs1);
    bit [11:0] i = 12'(imm);
    return {i[11:5], 5'(rs2), 5'(rs1), 3'd2, i[4:0], 7'h23};
  endfunction
  static function bit [31:0] enc_bne(int imm, int unsigned rs1, int unsigned rs2);
    bit [12:0] i = 13'(imm);
    return {i[12], i[10:5], 5'(rs2), 5'(rs1), 3'd1, i[4:1], i[11], 7'h63};
  endfunction

  // Complex 1's program at the ITCM base: x5 = mhartid, x6 = DTCM base, x7 = the DMA word,
  // x9 = LoopN * x7 (x8 counts down), stored to SumOff; x5 stored to IdOff; then a jump to
  // itself.
  function void build_prog1();
    bit [31:0] dtcm = env.cfg.DtcmBase;
    prog1.delete();
    prog1.push_back(enc_i(int'(CsrMhartid), 0, 2, 5, 7'h73));  // csrrs x5, mhartid, x0
    prog1.push_back({dtcm[31:12], 5'd6, 7'h37});  // lui x6, DTCM base
    prog1.push_back(enc_i(int'(DataOff), 6, 2, 7, 7'h03));  // lw x7, DataOff(x6)
    prog1.push_back(enc_i(LoopN, 0, 0, 8, 7'h13));  // addi x8, x0, LoopN
    prog1.push_back(enc_i(0, 0, 0, 9, 7'h13));  // addi x9, x0, 0
    prog1.push_back(enc_r(7, 9, 0, 9));  // loop: add x9, x9, x7
    prog1.push_back(enc_i(-1, 8, 0, 8, 7'h13));  // addi x8, x8, -1
    prog1.push_back(enc_bne(-8, 8, 0));  // bne x8, x0, loop
    prog1.push_back(enc_s(int'(SumOff), 9, 6));  // sw x9, SumOff(x6)
    prog1.push_back(enc_s(int'(IdOff), 5, 6));  // sw x5, IdOff(x6)
    loop_pc = env.cfg.ItcmBase + 32'(4 * prog1.size());
    prog1.push_back(32'h0000_006F);  // jal x0, 0
  endfunction

  // One 32-bit DMA write (a single beat of 4 bytes, lane-aligned on the bus).
  function void dma_wr32(ib_axi_dma_pkg::ib_axi_dma_agent a, bit [31:0] addr, bit [31:0] v);
    ib_axi_pkg::ib_axi_txn t = new();
    int unsigned           lane = addr % vifs.axi_s.bus_bytes;
    t.id    = 4'h1;
    t.addr  = addr;
    t.len   = 8'd0;
    t.size  = 3'd2;
    t.burst = ib_pkg::AXI_BURST_INCR;
    t.data.push_back(64'(v) << (8 * lane));
    t.strb.push_back(8'hF << lane);
    a.drv.queue_write(t);
  endfunction

  function ib_axi_pkg::ib_axi_txn dma_rd32(ib_axi_dma_pkg::ib_axi_dma_agent a, bit [31:0] addr);
    ib_axi_pkg::ib_axi_txn t = new();
    t.id    = 4'h2;
    t.addr  = addr;
    t.len   = 8'd0;
    t.size  = 3'd2;
    t.burst = ib_pkg::AXI_BURST_INCR;
    a.drv.queue_read(t);
    return t;
  endfunction

  function bit [31:0] rd_word(ib_axi_pkg::ib_axi_txn t);
    int unsigned lane = t.addr % vifs.axi_s.bus_bytes;
    if (t.data.size() == 0) return 32'hDEAD_BEEF;
    return 32'(t.data[0] >> (8 * lane));
  endfunction

  task dma_idle(ib_axi_dma_pkg::ib_axi_dma_agent a, string what);
    bit ok;
    a.drv.wait_idle(20_000, ok);
    check(ok, $sformatf("%s: DMA bursts not complete", what));
  endtask

  // Model instance 1: the same program and data word as complex 1, reset to hart ID 1.
  function void model1_load();
    void'(ib_ref_dpi_pkg::ib_ref_select(1));
    ib_ref_dpi_pkg::ib_ref_init(env.cfg_id);
    if (!env.fp_iface) ib_ref_dpi_pkg::ib_ref_set_fpu(0);
    ib_ref_dpi_pkg::ib_ref_reset(env.cfg.ItcmBase, vifs.probe.hart_id + 1);
    ib_ref_dpi_pkg::ib_ref_set_irq(0, 0, 0);
    for (int unsigned i = 0; i < prog1.size(); i++) begin
      for (int unsigned b = 0; b < 4; b++) begin
        ib_ref_dpi_pkg::ib_ref_mem_write8(env.cfg.ItcmBase + 4 * i + b, prog1[i][8*b+:8]);
      end
    end
    for (int unsigned b = 0; b < 4; b++) begin
      ib_ref_dpi_pkg::ib_ref_mem_write8(env.cfg.DtcmBase + DataOff + b, data1[8*b+:8]);
    end
    void'(ib_ref_dpi_pkg::ib_ref_select(0));
  endfunction

  function bit [31:0] model1_word(bit [31:0] addr);
    bit [31:0] v;
    void'(ib_ref_dpi_pkg::ib_ref_select(1));
    for (int unsigned b = 0; b < 4; b++) v[8*b+:8] = ib_ref_dpi_pkg::ib_ref_mem_read8(addr + b);
    void'(ib_ref_dpi_pkg::ib_ref_select(0));
    return v;
  endfunction

  // Every retirement record of complex 1 against model instance 1 (the instance is selected and
  // deselected with no time passing, so the environment's calls always reach instance 0).
  task check_c1();
    forever begin
      @(negedge vifs.ls.clk);
      if (vifs.ls.rst1_n !== 1'b1 || !c1_check) continue;
      for (int unsigned s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.ls.ret1[s];
        int                 res;
        string              msg;
        if (r.kind == ib_pkg::RET_NONE) continue;
        void'(ib_ref_dpi_pkg::ib_ref_select(1));
        res = ib_ref_dpi_pkg::ib_ref_check(
            32'(r.kind),
            r.pc,
            r.insn,
            32'(r.priv),
            r.cause,
            r.tval,
            32'(r.nmi),
            32'(r.rd_we),
            32'(r.rd),
            r.rd_wdata,
            32'(r.mem_valid),
            32'(r.mem_we),
            r.mem_addr,
            32'(r.mem_be),
            r.mem_wdata,
            r.mem_rdata,
            r.next_pc,
            0,
            0
        );
        msg = (res != 0) ? ib_ref_dpi_pkg::ib_ref_last_error() : "";
        void'(ib_ref_dpi_pkg::ib_ref_select(0));
        n1++;
        if (res != 0) begin
          fail($sformatf("complex 1: model instance 1 mismatch, slot %0d: %s", s, msg));
          c1_check = 1'b0;
        end
      end
    end
  endtask

  // Halts complex sel1 over the shared APB port, checks mhartid, DPC and a GPR, resumes it;
  // the other complex must be running meanwhile.
  task debug_visit(bit sel1, bit [31:0] exp_hart, bit [31:0] exp_dpc, bit [4:0] gpr,
                   bit [31:0] exp_gpr);
    bit    [31:0] st;
    bit    [31:0] v;
    bit    [ 2:0] err;
    bit           ok;
    string        who = sel1 ? "complex 1" : "complex 0";
    vifs.ls.dbg_sel1 = sel1;
    dbg.rd_ok(ib_dbg_ops::Did, v);
    check(v == ib_dbg_ops::DidValue, $sformatf("%s: DID %h", who, v));
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::HaltReq);
    dbg.wait_halted(64, 1'b0, st, ok);
    check(ok, $sformatf("%s did not halt within 64 DSTATUS reads", who));
    if (!ok) return;
    dbg.reg_read(CsrMhartid, v, err);
    check(err == 0 && v == exp_hart, $sformatf(
          "%s: mhartid %h (ERR %0d) by abstract command, expected %h", who, v, err, exp_hart));
    dbg.rd_ok(ib_dbg_ops::Dpc, v);
    check(exp_dpc == 32'hFFFF_FFFF || v == exp_dpc, $sformatf(
          "%s: DPC %h, expected %h", who, v, exp_dpc));
    dbg.reg_read(ib_dbg_ops::RegGpr0 + 16'(gpr), v, err);
    check(err == 0 && v == exp_gpr, $sformatf(
          "%s: x%0d %h (ERR %0d), expected %h", who, gpr, v, err, exp_gpr));
    // The other complex answers for itself and is not halted.
    vifs.ls.dbg_sel1 = !sel1;
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(!st[ib_dbg_ops::StHalted] && st[ib_dbg_ops::StRunning], $sformatf(
          "%s halted: the other complex's DSTATUS %h", who, st));
    vifs.ls.dbg_sel1 = sel1;
    dbg.wr_ok(ib_dbg_ops::Dctrl, ib_dbg_ops::ResumeReq);
    dbg.rd_ok(ib_dbg_ops::Dstatus, st);
    check(st[ib_dbg_ops::StResumeAck], $sformatf("%s: DSTATUS %h: no RESUMEACK", who, st));
    vifs.ls.dbg_sel1 = 1'b0;
  endtask

  task body();
    ib_gen_pkg::ib_rand_prog        g;
    ib_mem_image                    img;
    ib_axi_pkg::ib_axi_txn          rd0          [$];
    bit                      [31:0] w0           [$];
    ib_axi_pkg::ib_axi_txn          t_sum;
    ib_axi_pkg::ib_axi_txn          t_id;
    int                             code;
    bit                             done0 = 1'b0;
    bit                      [31:0] exp_sum;
    longint unsigned                t0;
    if (!vifs.ls.present || !vifs.ls.split) begin
      fail("ls_split needs the lockstep build (IB_TB_LS) in split mode (+LS_SPLIT)");
      return;
    end
    dma1 = new("s1_axi", vifs.axi_s1);
    dma1.run();
    dbg = new(this, env.apb, vifs.probe);
    // Both port sets' resets (port set 1's inputs other than the slave port stay idle).
    fork
      reset_dut();
      vifs.p1.core_cr.pulse_reset(8);
      vifs.p1.wdt_cr.pulse_reset(4);
    join
    check(vifs.ls.lock === 1'b0, "the pair is not in split mode");
    // Complex 0: a random program, loaded by backdoor (it reaches both complexes' TCMs, so that
    // complex 1's words are initialized too; complex 1's program overwrites its own below).
    g            = tcm_prog(32'h8000);
    g.n_segments = 300;
    img          = g.generate_program();
    load_image(img);
    if (errors.size() != 0) return;
    // Complex 1: program and data word by DMA on port set 1, fetch still disabled.
    data1 = $urandom;
    build_prog1();
    for (int unsigned i = 0; i < prog1.size(); i++) begin
      dma_wr32(dma1, env.cfg.ItcmBase + 4 * i, prog1[i]);
    end
    dma_wr32(dma1, env.cfg.DtcmBase + DataOff, data1);
    dma_idle(dma1, "complex 1 program");
    model1_load();
    fork
      check_c1();
    join_none
    dbg.settle();
    // Both complexes start; complex 0 takes DMA writes into its DTCM beside its program.
    vifs.p1.probe.fetch_enable = 1'b1;
    for (int unsigned i = 0; i < Dma0Words; i++) begin
      w0.push_back($urandom);
      dma_wr32(env.dma, env.cfg.DtcmBase + Dma0Off + 4 * i, w0[i]);
    end
    run_program(1_000_000, code);
    if (code > 0) fail($sformatf("complex 0: exit code %0d", code));
    check(env.sb.n_insn > 100, "complex 0: fewer than 100 instructions retired");
    dma_idle(env.dma, "complex 0 DMA writes");
    for (int unsigned i = 0; i < Dma0Words; i++) begin
      rd0.push_back(dma_rd32(env.dma, env.cfg.DtcmBase + Dma0Off + 4 * i));
    end
    dma_idle(env.dma, "complex 0 DMA reads");
    for (int unsigned i = 0; i < Dma0Words; i++) begin
      check(rd_word(rd0[i]) == w0[i], $sformatf(
            "complex 0: DTCM word %0d read by DMA %h, written %h", i, rd_word(rd0[i]), w0[i]));
    end
    // Complex 1 has long reached its final loop: its results by DMA, against model 1's memory
    // and against the program's own arithmetic.
    t0 = cycle();
    while (n1 < longint'(prog1.size() + 3 * LoopN) && cycle() - t0 < 10_000) clks(16);
    check(n1 >= longint'(prog1.size() + 3 * LoopN - 3), $sformatf(
          "complex 1: %0d records checked", n1));
    t_sum = dma_rd32(dma1, env.cfg.DtcmBase + SumOff);
    t_id  = dma_rd32(dma1, env.cfg.DtcmBase + IdOff);
    dma_idle(dma1, "complex 1 DMA reads");
    exp_sum = data1 * LoopN;
    check(rd_word(t_sum) == model1_word(env.cfg.DtcmBase + SumOff) && rd_word(t_sum) == exp_sum,
          $sformatf(
          "complex 1: sum %h read by DMA, model %h, %0d * %h = %h",
          rd_word(
              t_sum
          ),
          model1_word(
              env.cfg.DtcmBase + SumOff
          ),
          LoopN,
          data1,
          exp_sum
          ));
    check(rd_word(t_id) == vifs.probe.hart_id + 1 && rd_word(t_id) == model1_word(
          env.cfg.DtcmBase + IdOff), $sformatf(
          "complex 1: mhartid stored %h, hart_id_i + 1 = %h", rd_word(t_id), vifs.probe.hart_id + 1
          ));
    // Debug access to both complexes through the one APB port.
    c1_check = 1'b0;
    debug_visit(1'b1, vifs.probe.hart_id + 1, loop_pc, 5'd9, exp_sum);
    debug_visit(1'b0, vifs.probe.hart_id, 32'hFFFF_FFFF, 5'd0, 32'h0);
    note($sformatf(
         "complex 0: %0d instructions; complex 1: %0d records checked against model instance 1",
         env.sb.n_insn,
         n1
         ));
  endtask

endclass : ib_test_ls_split
