// ib_test_fault_tcm: TCM error events through the fault collector's log, with program
// fault_tcm. After loading, the test flips by backdoor one random bit (data or check bit) in
// each of the 16 words of flip_data (DTCM) and of flip_code (ITCM, the code that loads them),
// and two random bits in the first word of dbl_word (DTCM; its access fault is the expected
// answer for the scoreboard), then reads flip_data and dbl_word through the AXI slave port
// (SLVERR expected on the double-bit beat). Checked besides the program's own checks, the reference-model
// scoreboard and the fault-collector model (every page read, so every record, counter and flag
// software reads, and the NMI, fault and safe-state outputs):
// * events of two sources in one input cycle happened, and cycles with two events of one TCM
//   (two detectors: both halves of a 64-bit access) happened, so both simultaneous paths were
//   taken;
// * the log overflowed (CNT_DROP and STATUS.OVERFLOW read non-zero) and the program drained at
//   least a full queue;
// * every DTCM or ITCM single-bit record popped names a flipped word, with the syndrome that the
//   testbench's SECDED model gives for the flipped bit; the double-bit records are uncorrected,
//   with the address of dbl_word; records of both kinds from the AXI slave (requester AXI) were
//   popped.
class ib_test_fault_tcm extends ib_test_fault_base;

  bit [5:0] flip_bit[bit [31:0]];  // flipped code bit per word address
  bit [31:0] dbl_addr;
  int unsigned n_multi;  // input cycles with events of two or more sources
  int unsigned n_same;  // cycles with two or more events of one TCM
  int unsigned n_axi_single;  // popped records of AXI slave reads, corrected
  int unsigned n_axi_double;  // ... uncorrected
  ib_secded_model ecc = new();

  function new(ib_tb_vifs vifs);
    super.new("fault_tcm", vifs);
    max_cycles = 100_000;
  endfunction

  function void flip(bit [31:0] addr, bit [38:0] mask);
    env.loader.write_raw(addr, env.loader.read_raw(addr) ^ mask);
  endfunction

  task watch_events();
    forever begin
      @(posedge vifs.fault.clk);
      if (vifs.fault.core_rst_n !== 1'b1) continue;
      if ($countones(vifs.fault.ev_valid) >= 2) n_multi++;
      if ($countones(
              vifs.fault.ev_valid[ib_fault_pkg::FltPortItcm+:ib_pkg::IbErrTcmDets]
          ) >= 2 || $countones(
              vifs.fault.ev_valid[ib_fault_pkg::FltPortDtcm+:ib_pkg::IbErrTcmDets]
          ) >= 2)
        n_same++;
    end
  endtask

  task dma_read(bit [31:0] addr);
    ib_axi_pkg::ib_axi_txn t = new();
    bit                    ok;
    t.is_write = 1'b0;
    t.id       = 4'(addr >> 3);
    t.addr     = addr & ~32'(vifs.axi_s.bus_bytes - 1);
    t.len      = 8'd0;
    t.size     = 3'($clog2(vifs.axi_s.bus_bytes));
    t.burst    = ib_pkg::AXI_BURST_INCR;
    env.dma.drv.queue_read(t);
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, $sformatf("DMA read of %h did not complete", addr));
  endtask

  task body();
    int                 code;
    ib_mem_image        img;
    bit          [31:0] d0;
    bit          [31:0] c0;
    int unsigned        b1;
    int unsigned        b2;
    reset_fault();
    img = load_fault_program("fault_tcm");
    if (errors.size() != 0) return;
    d0 = img.sym("flip_data");
    c0 = img.sym("flip_code");
    check(img.sym("flip_code_end") - c0 == 64, "flip_code is not 16 words");
    for (int i = 0; i < 16; i++) begin
      flip_bit[d0+4*i] = 6'($urandom_range(38, 0));
      flip_bit[c0+4*i] = 6'($urandom_range(38, 0));
    end
    foreach (flip_bit[a]) flip(a, 39'(1) << flip_bit[a]);
    dbl_addr = img.sym("dbl_word");
    b1       = $urandom_range(38, 0);
    b2       = (b1 + $urandom_range(38, 1)) % 39;
    flip(dbl_addr, (39'(1) << b1) | (39'(1) << b2));
    env.sb.ecc_fault_words.push_back(dbl_addr);
    // AXI slave reads before the start: a corrected beat and the uncorrectable one (SLVERR).
    env.dma_sb.expect_slverr = 1'b1;
    dma_read(d0);
    dma_read(dbl_addr);
    fork
      watch_events();
    join_none
    run_program(max_cycles - 1000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    note($sformatf("%0d cycles with simultaneous events, %0d with two of one TCM", n_multi, n_same
         ));
    check(n_multi > 0, "no two events in the same cycle");
    check(n_same > 0, "no two events of one TCM in the same cycle");
    check(result(2) != 0 && result(0) [ib_fault_pkg::FLT_STATUS_OVERFLOW_BIT], $sformatf(
          "no overflow: STATUS %h, CNT_DROP %0d", result(0), result(2)));
    check(result(3) >= ib_fault_pkg::FltLogDepth, $sformatf(
          "%0d records drained, at least %0d expected", result(3), ib_fault_pkg::FltLogDepth));
    note($sformatf(
         "CNT_CORRECTED %0d, CNT_DROP %0d, %0d records drained", result(1), result(2), result(3)));
    foreach (env.fault_model.popped[i]) begin
      ib_pkg::ib_err_event_t e = env.fault_model.popped[i].ev;
      if (e.requester == ib_pkg::EREQ_AXI) begin
        if (e.kind == ib_pkg::EKIND_ECC_SINGLE) n_axi_single++;
        else n_axi_double++;
      end
      if (e.kind == ib_pkg::EKIND_ECC_SINGLE) begin
        bit [6:0] synd;
        if (!flip_bit.exists(e.addr)) begin
          fail($sformatf("record %0d: single-bit error at %h, not a flipped word", i, e.addr));
          continue;
        end
        synd = ecc.syndrome(39'(1) << flip_bit[e.addr]);
        check(
            e.syndrome == synd && e.cls == ib_pkg::ECLS_CORRECTED &&
              e.src == ((e.addr < env.cfg.DtcmBase) ? ib_pkg::ESRC_ITCM : ib_pkg::ESRC_DTCM),
            $sformatf(
            "record %0d: %p, expected syndrome %h (bit %0d), corrected",
            i,
            e,
            synd,
            flip_bit[e.addr]
            ));
      end else begin
        check(
            e.kind == ib_pkg::EKIND_ECC_DOUBLE && e.addr == dbl_addr &&
              e.cls == ib_pkg::ECLS_UNCORRECTED && e.src == ib_pkg::ESRC_DTCM,
            $sformatf("record %0d: %p, expected the double-bit error at %h", i, e, dbl_addr));
      end
    end
    check(n_axi_single > 0 && n_axi_double > 0, $sformatf(
          "records with requester AXI: %0d corrected, %0d uncorrected", n_axi_single, n_axi_double
          ));
    check(nmi_cycles.size() == 1, $sformatf("%0d NMIs taken, 1 expected", nmi_cycles.size()));
    check(vifs.probe.safe_state === 1'b1, "safe state not held");
    check_model();
  endtask

endclass : ib_test_fault_tcm
