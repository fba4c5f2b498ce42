// ib_test_dc_ecc_ops: SECDED errors met by a partial store's read-modify-write, by AMOs, by the
// copy of a dirty line and by back-to-back loads, flipped in the D-cache RAM models
// (ib_dc_bd_if) with program dc_ecc_ops (cases in its header) under the reference-model
// scoreboard. Expected, from the D-cache specification's error table, with the code words
// computed by the testbench's own SECDED model (ib_secded_model):
//  1  a byte store into a word with a single-bit error merges with the corrected word: the RAM
//     word is the clean code word of the merged value; ECC single, corrected
//  2  a byte store into a word with a double-bit error is dropped for that word: the RAM word is
//     left as it was (never re-encoded over bad data); ECC double, fatal
//  3  an AMO on a word with a single-bit error reads the corrected word (scoreboard); the RAM
//     word is the clean code word of the new value; ECC single, corrected
//  4  an AMO on a word with a double-bit error of a clean line: precise store/AMO access fault
//     (accepted by ib_dc_checker for that block only), line invalidated (the next load
//     refetches); ECC double, uncorrected
//  5  a double-bit error in a dirty line copied by cbo.clean: written back as read (the AXI
//     memory word holds the flipped data bits, the other words their values; one write burst);
//     ECC double, fatal. The model's word is set to the flipped data (what the specification
//     says memory receives), so the scoreboard's check after the clean compares the rest.
//  6  eight back-to-back loads of words with a single-bit error each: every load corrected
//     (scoreboard); each RAM word is afterwards the clean code word (scrubbed) or still the word
//     with its single flip (scrub skipped because the scrub register was busy), the first one
//     scrubbed; after the same loads one at a time every word is clean. The number of skipped
//     scrubs is printed.
// The error events are the expected ones (one or more per case, none other).
class ib_test_dc_ecc_ops extends ib_test_dc_base;

  localparam bit [31:0] Eo = DcBase + 32'h5000;

  ib_secded_model ecc = new();

  function new(ib_tb_vifs vifs);
    super.new("dc_ecc_ops", vifs);
    max_cycles = 200_000;
  endfunction

  function bit [31:0] init_word(bit [31:0] addr);
    return InitWord + (addr - DcBase);
  endfunction

  function void check_code(string what, bit [31:0] addr, bit [38:0] exp);
    bit [38:0] got = code_word(addr);
    check(got == exp, $sformatf("%s: the RAM word at %h holds %h, expected %h", what, addr, got, exp
          ));
  endfunction

  task step(int unsigned n);
    bit ok;
    wait_sync(n, ok);
    if (!ok) return;
    settle();
  endtask

  task body();
    bit [31:0] l1 = Eo, l2 = Eo + 32'h40, l3 = Eo + 32'h80, l4 = Eo + 32'hc0;
    bit [31:0] l5 = Eo + 32'h100, l6 = Eo + 32'h140;
    bit          [38:0] bad2;
    bit          [31:0] flipped5;
    int unsigned        skipped = 0;
    exp_event_t         exp         [$];
    expect_event(exp, l1, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_SINGLE, ib_pkg::ECLS_CORRECTED);
    expect_event(exp, l2, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_DOUBLE, ib_pkg::ECLS_FATAL);
    expect_event(exp, l3, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_SINGLE, ib_pkg::ECLS_CORRECTED);
    expect_event(exp, l4, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_DOUBLE, ib_pkg::ECLS_UNCORRECTED);
    expect_event(exp, l5, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_DOUBLE, ib_pkg::ECLS_FATAL);
    expect_event(exp, l6, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_SINGLE, ib_pkg::ECLS_CORRECTED);
    reset_dut();
    void'(start_program("dc_ecc_ops", 32'h6000));
    if (errors.size() != 0) return;
    fork
      watch_events();
    join_none
    // 1: partial store over a single-bit error
    step(1);
    if (errors.size() != 0) return;
    check_code("1: before the flip", l1 + 4, ecc.encode(init_word(l1 + 4)));
    flip_data(l1 + 4, 39'h1 << 17);
    ack(1);
    step(2);
    if (errors.size() != 0) return;
    check_code("1: byte store merged with the corrected word", l1 + 4, ecc.encode(
               {init_word(l1 + 4) >> 8, 8'ha5}));
    ack(2);
    // 2: partial store over a double-bit error
    step(3);
    if (errors.size() != 0) return;
    flip_data(l2 + 4, (39'h1 << 2) | (39'h1 << 27));
    bad2 = code_word(l2 + 4);
    ack(3);
    step(4);
    if (errors.size() != 0) return;
    check_code("2: byte store over a double-bit error", l2 + 4, bad2);
    ack(4);
    // 3: AMO over a single-bit error
    step(5);
    if (errors.size() != 0) return;
    flip_data(l3 + 8, 39'h1 << 30);
    ack(5);
    step(6);
    if (errors.size() != 0) return;
    check_code("3: AMO result", l3 + 8, ecc.encode(init_word(l3 + 8) + 32'h100));
    ack(6);
    // 4: AMO over a double-bit error
    step(7);
    if (errors.size() != 0) return;
    flip_data(l4 + 8, (39'h1 << 0) | (39'h1 << 36));
    env.dc_chk.expect_fault(l4 + 8);
    ack(7);
    // 5: double-bit error in a dirty line copied by cbo.clean
    step(8);
    if (errors.size() != 0) return;
    check_code("5: before the flip", l5 + 12, ecc.encode(init_word(l5 + 12)));
    flip_data(l5 + 12, (39'h1 << 4) | (39'h1 << 9));
    flipped5 = init_word(l5 + 12) ^ 32'h210;
    for (int b = 0; b < 4; b++) ib_ref_dpi_pkg::ib_ref_mem_write8(l5 + 12 + b, flipped5[8*b+:8]);
    ack(8);
    step(9);
    if (errors.size() != 0) return;
    check(env.ext_mem.read32(l5) == 32'h55, $sformatf(
          "5: AXI memory word %h holds %h after cbo.clean, expected 00000055",
          l5,
          env.ext_mem.read32(
              l5
          )
          ));
    check(env.ext_mem.read32(l5 + 12) == flipped5, $sformatf(
          "5: AXI memory word %h holds %h after cbo.clean, expected %h (written back as read)",
          l5 + 12,
          env.ext_mem.read32(
              l5 + 12
          ),
          flipped5
          ));
    for (int k = 1; k < 8; k++) begin
      if (k != 3)
        check(env.ext_mem.read32(l5 + 4 * k) == init_word(l5 + 4 * k), $sformatf(
              "5: AXI memory word %h holds %h after cbo.clean",
              l5 + 4 * k,
              env.ext_mem.read32(
                  l5 + 4 * k
              )
              ));
    end
    check_writes("5: cbo.clean of the dirty line", l5, 1);
    ack(9);
    // 6: back-to-back corrected loads
    step(10);
    if (errors.size() != 0) return;
    for (int k = 0; k < 8; k++) flip_data(l6 + 4 * k, 39'h1 << (3 * k + 1));
    ack(10);
    step(11);
    if (errors.size() != 0) return;
    for (int k = 0; k < 8; k++) begin
      bit [38:0] good = ecc.encode(init_word(l6 + 4 * k));
      bit [38:0] got = code_word(l6 + 4 * k);
      if (got == (good ^ (39'h1 << (3 * k + 1))) && k != 0) begin
        skipped++;
      end else if (got != good) begin
        fail($sformatf(
             "6: word %0d: the RAM word holds %h, expected %h (scrubbed)%s",
             k,
             got,
             good,
             (k == 0) ? "" : $sformatf(
                 " or %h (scrub skipped)", good ^ (39'h1 << (3 * k + 1))
             )
             ));
        return;
      end
    end
    note($sformatf("6: %0d of 7 scrubs skipped behind a busy scrub register", skipped));
    ack(11);
    step(12);
    if (errors.size() != 0) return;
    for (int k = 0; k < 8; k++)
      check_code($sformatf("6: word %0d after the single loads", k), l6 + 4 * k, ecc.encode(
                 init_word(l6 + 4 * k)));
    ack(12);
    finish_program();
    clks(50);
    events_done(exp);
  endtask

endclass : ib_test_dc_ecc_ops
