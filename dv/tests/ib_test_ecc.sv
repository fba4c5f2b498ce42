// ib_test_ecc: TCM SECDED recovery at the top level. Before the core starts, single- and
// double-bit errors are planted by backdoor in the words of the program ecc.S (loads, LR, AMOs,
// byte stores, fetches, a wrong-path fetch; see the program) and in free words that the test
// then accesses through the AXI slave port (reads, full and partial writes, in both TCMs).
// Checks (from the TCM chapter): AXI reads of a corrected word answer OKAY with the clean data,
// of an uncorrectable word SLVERR; a partial AXI write over an uncorrectable word answers
// SLVERR and leaves the word unchanged, over a corrected word OKAY with the merged data; the
// program runs under the scoreboard (double-error words accepted as injected access faults);
// afterwards every single-bit error that a read or merge met is written back (the stored code
// word is clean), every double-bit error is still there and the dropped store left its word
// unchanged; the error events name each word with its class (corrected, uncorrected, fatal,
// latent for fetches, the wrong-path one included).
class ib_test_ecc extends ib_test_base;

  ib_pkg::ib_err_event_t events[$];  // ITCM and DTCM error events seen

  function new(ib_tb_vifs vifs);
    super.new("ecc", vifs);
    max_cycles = 400_000;
  endfunction

  function void configure();
    env.dma_sb.expect_slverr = 1'b1;
  endfunction

  task collect_events();
    forever begin
      @(posedge vifs.probe.clk);
      for (int unsigned p = 0; p < ib_pkg::IbErrTcmDets; p++) begin
        if (vifs.probe.itcm_err_valid[p] === 1'b1) events.push_back(vifs.probe.itcm_err[p]);
        if (vifs.probe.dtcm_err_valid[p] === 1'b1) events.push_back(vifs.probe.dtcm_err[p]);
      end
    end
  endtask

  // Flips one (single) or two (double) random bits of the stored code word at addr.
  function bit [38:0] plant(bit [31:0] addr, bit double);
    bit          [38:0] code = env.loader.read_raw(addr);
    int unsigned        b0 = $urandom_range(38);
    int unsigned        b1;
    do b1 = $urandom_range(38); while (b1 == b0);
    code[b0] = !code[b0];
    if (double) code[b1] = !code[b1];
    env.loader.write_raw(addr, code);
    if (double) env.sb.ecc_bad[addr] = 1'b1;
    return code;
  endfunction

  function int unsigned status_of(bit [31:0] addr);
    int unsigned st;
    void'(env.loader.read_word(addr, st));
    return st;
  endfunction

  function void expect_status(bit [31:0] addr, int unsigned st, string what);
    int unsigned got = status_of(addr);
    check(got == st, $sformatf("%s at %h: stored word status %0d, expected %0d", what, addr, got, st
          ));
  endfunction

  function void expect_event(bit [31:0] addr, ib_pkg::ib_err_class_e cls,
                             ib_pkg::ib_err_kind_e kind, string what);
    bit found = 1'b0;
    foreach (events[i]) begin
      if (events[i].addr == addr && events[i].cls == cls && events[i].kind == kind) found = 1'b1;
    end
    check(found, $sformatf("%s: no %s %s event at %h", what, kind.name(), cls.name(), addr));
  endfunction

  // One AXI beat (the bus width, INCR) at addr: read, or write of data with strobes strb.
  task axi_beat(bit is_write, bit [31:0] addr, bit [63:0] data, bit [7:0] strb,
                output ib_axi_pkg::ib_axi_txn t);
    bit ok;
    t       = new();
    t.id    = 4'h3;
    t.addr  = addr;
    t.len   = 8'd0;
    t.size  = 3'($clog2(vifs.axi_s.bus_bytes));
    t.burst = ib_pkg::AXI_BURST_INCR;
    if (is_write) begin
      t.data.push_back(data);
      t.strb.push_back(strb);
      env.dma.drv.queue_write(t);
    end else begin
      env.dma.drv.queue_read(t);
    end
    env.dma.drv.wait_idle(10_000, ok);
    check(ok, $sformatf("AXI beat at %h did not complete", addr));
  endtask

  task axi_part();
    int unsigned                  bus = vifs.axi_s.bus_bytes;
    bit                    [31:0] d_base = env.cfg.DtcmBase + env.cfg.DtcmBytes / 2;
    bit                    [31:0] i_base = env.cfg.ItcmBase + env.cfg.ItcmBytes / 2;
    bit                    [31:0] w_rd1 = d_base;  // single, read
    bit                    [31:0] w_rd2 = d_base + 32'h40;  // double, read
    bit                    [31:0] w_wr1 = d_base + 32'h80;  // single, byte write
    bit                    [31:0] w_wr2 = d_base + 32'hc0;  // double, byte write
    bit                    [31:0] w_ird = i_base + 32'h40;  // ITCM single, read
    bit                    [38:0] code2;
    bit                    [63:0] lane_data;
    ib_axi_pkg::ib_axi_txn        t;
    env.loader.write_word(w_rd1, 32'hcafe_0001);
    env.loader.write_word(w_rd2, 32'hcafe_0002);
    env.loader.write_word(w_wr1, 32'hcafe_0003);
    env.loader.write_word(w_wr2, 32'hcafe_0004);
    env.loader.write_word(w_ird, 32'hcafe_0005);
    void'(plant(w_rd1, 1'b0));
    void'(plant(w_rd2, 1'b1));
    void'(plant(w_wr1, 1'b0));
    code2 = plant(w_wr2, 1'b1);
    void'(plant(w_ird, 1'b0));
    // Reads: the word is in the low four bytes of the beat (addresses are 64-bit aligned).
    axi_beat(1'b0, w_rd1, '0, '0, t);
    check(t.resp[0] == ib_pkg::AXI_RESP_OKAY && t.data[0][31:0] == 32'hcafe_0001, $sformatf(
          "AXI read of a corrected word: resp %0d data %h", t.resp[0], t.data[0]));
    axi_beat(1'b0, w_rd2, '0, '0, t);
    check(t.resp[0] == ib_pkg::AXI_RESP_SLVERR, $sformatf(
          "AXI read of an uncorrectable word: resp %0d", t.resp[0]));
    axi_beat(1'b0, w_ird, '0, '0, t);
    check(t.resp[0] == ib_pkg::AXI_RESP_OKAY && t.data[0][31:0] == 32'hcafe_0005, $sformatf(
          "AXI read of a corrected ITCM word: resp %0d data %h", t.resp[0], t.data[0]));
    // Partial writes: byte 1 of the word.
    lane_data = 64'h0000_0000_0000_a500;
    axi_beat(1'b1, w_wr1, lane_data, 8'h02, t);
    check(t.resp[0] == ib_pkg::AXI_RESP_OKAY, $sformatf(
          "partial AXI write over a corrected word: resp %0d", t.resp[0]));
    axi_beat(1'b1, w_wr2, lane_data, 8'h02, t);
    check(t.resp[0] == ib_pkg::AXI_RESP_SLVERR, $sformatf(
          "partial AXI write over an uncorrectable word: resp %0d", t.resp[0]));
    clks(20);
    expect_status(w_rd1, 0, "AXI read, corrected word written back");
    expect_status(w_ird, 0, "AXI ITCM read, corrected word written back");
    expect_status(w_rd2, 2, "AXI read of a double error");
    expect_status(w_wr1, 0, "AXI merge over a single error");
    begin
      int unsigned        st;
      bit          [31:0] d = env.loader.read_word(w_wr1, st);
      check(d == 32'hcafe_a503, $sformatf("AXI merge result %h, expected cafea503", d));
    end
    check(env.loader.read_raw(w_wr2) == code2, "dropped AXI merge changed the stored word");
    expect_event(w_rd1, ib_pkg::ECLS_CORRECTED, ib_pkg::EKIND_ECC_SINGLE, "AXI read");
    expect_event(w_rd2, ib_pkg::ECLS_UNCORRECTED, ib_pkg::EKIND_ECC_DOUBLE, "AXI read");
    expect_event(w_wr1, ib_pkg::ECLS_CORRECTED, ib_pkg::EKIND_ECC_SINGLE, "AXI merge");
    expect_event(w_wr2, ib_pkg::ECLS_UNCORRECTED, ib_pkg::EKIND_ECC_DOUBLE, "AXI merge");
    expect_event(w_ird, ib_pkg::ECLS_CORRECTED, ib_pkg::EKIND_ECC_SINGLE, "AXI ITCM read");
    if (bus < 8) note("32-bit AXI bus: each beat is one half of the TCM word");
  endtask

  task body();
    ib_mem_image        img;
    int                 code;
    bit          [38:0] sb2_code;
    string              singles  [] = '{"e_ld1", "e_amo1", "e_sb1", "f_fn1"};
    string              doubles  [] = '{"e_ld2", "e_lr2", "e_amo2", "f_fn2", "e_pair_hi", "wp_bad"};
    reset_dut();
    img = load_program("ecc");
    if (errors.size() != 0) return;
    fork
      collect_events();
    join_none
    // Program words: planted before the core starts.
    foreach (singles[i]) void'(plant(img.sym(singles[i]), 1'b0));
    foreach (doubles[i]) void'(plant(img.sym(doubles[i]), 1'b1));
    sb2_code = plant(img.sym("e_sb2"), 1'b1);
    axi_part();
    run_program(max_cycles - 10_000, code);
    if (code != 0) fail($sformatf("exit code %0d", code));
    clks(50);
    foreach (singles[i]) expect_status(img.sym(singles[i]), 0, {singles[i], " written back"});
    foreach (doubles[i])
      expect_status(img.sym(doubles[i]), 2, {doubles[i], " still uncorrectable"});
    check(env.loader.read_raw(img.sym("e_sb2")) == sb2_code,
          "dropped store-buffer merge changed the stored word");
    expect_event(img.sym("e_ld1"), ib_pkg::ECLS_CORRECTED, ib_pkg::EKIND_ECC_SINGLE, "load");
    expect_event(img.sym("e_amo1"), ib_pkg::ECLS_CORRECTED, ib_pkg::EKIND_ECC_SINGLE, "AMO");
    expect_event(img.sym("e_sb1"), ib_pkg::ECLS_CORRECTED, ib_pkg::EKIND_ECC_SINGLE, "byte store");
    expect_event(img.sym("f_fn1"), ib_pkg::ECLS_CORRECTED, ib_pkg::EKIND_ECC_SINGLE, "fetch");
    expect_event(img.sym("e_ld2"), ib_pkg::ECLS_UNCORRECTED, ib_pkg::EKIND_ECC_DOUBLE, "load");
    expect_event(img.sym("e_lr2"), ib_pkg::ECLS_UNCORRECTED, ib_pkg::EKIND_ECC_DOUBLE, "LR");
    expect_event(img.sym("e_amo2"), ib_pkg::ECLS_UNCORRECTED, ib_pkg::EKIND_ECC_DOUBLE, "AMO");
    expect_event(img.sym("e_sb2"), ib_pkg::ECLS_FATAL, ib_pkg::EKIND_ECC_DOUBLE, "byte store");
    expect_event(img.sym("f_fn2"), ib_pkg::ECLS_LATENT, ib_pkg::EKIND_ECC_DOUBLE, "fetch");
    expect_event(img.sym("wp_bad"), ib_pkg::ECLS_LATENT, ib_pkg::EKIND_ECC_DOUBLE,
                 "wrong-path fetch");
    note($sformatf(
         "%0d error events, %0d instructions, %0d exceptions",
         events.size(),
         env.sb.n_insn,
         env.sb.n_exc
         ));
  endtask

endclass : ib_test_ecc
