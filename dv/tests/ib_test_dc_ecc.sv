// ib_test_dc_ecc: SECDED single- and double-bit errors and tag parity errors flipped in the
// D-cache RAM models (ib_dc_bd_if, paths from the D-cache specification) with program dc_ecc
// (cases in its header) under the reference-model scoreboard, which accepts the two expected
// load access faults (ib_dc_checker expect_fault). Checked besides the program's own checks: the
// single-bit error is scrubbed (the RAM word holds the correct code word again); the error events
// of the D-cache are one or more per case with its kind and class (a tag parity event matches by
// set, since its address may be rebuilt from the flipped tag): ECC single corrected, ECC double
// uncorrected (clean line), ECC double fatal (dirty line), parity corrected (clean), parity
// fatal (dirty), each at its line; and no data-master event.
class ib_test_dc_ecc extends ib_test_dc_base;

  function new(ib_tb_vifs vifs);
    super.new("dc_ecc", vifs);
    max_cycles = 200_000;
  endfunction

  task body();
    bit         [31:0] ec = DcBase + 32'h3000;
    bit                ok;
    int                w1;
    bit         [38:0] good;
    exp_event_t        exp                    [$];
    expect_event(exp, ec, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_SINGLE, ib_pkg::ECLS_CORRECTED);
    expect_event(exp, ec + 32'h40, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_DOUBLE,
                 ib_pkg::ECLS_UNCORRECTED);
    expect_event(exp, ec + 32'h80, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_DOUBLE,
                 ib_pkg::ECLS_FATAL);
    expect_event(exp, ec + 32'hc0, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_PARITY,
                 ib_pkg::ECLS_CORRECTED);
    expect_event(exp, ec + 32'h100, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_PARITY, ib_pkg::ECLS_FATAL);
    reset_dut();
    void'(start_program("dc_ecc", 32'h4000));
    if (errors.size() != 0) return;
    fork
      watch_events();
    join_none
    // 1: one data bit of word 0 of L1
    wait_sync(1, ok);
    if (!ok) return;
    settle();
    w1 = way_of(ec);
    if (w1 < 0) return;
    good = vifs.dc_bd.read_data(w1, 0, vifs.dc_bd.data_idx(ec));
    flip_data(ec, 39'h1 << 5);
    ack(1);
    // 3: two data bits of word 0 of the dirty L3
    wait_sync(3, ok);
    if (!ok) return;
    settle();
    check(vifs.dc_bd.read_data(w1, 0, vifs.dc_bd.data_idx(ec)) == good,
          "1: the corrected word was not scrubbed");
    flip_data(ec + 32'h80, (39'h1 << 1) | (39'h1 << 34));
    env.dc_chk.expect_fault(ec + 32'h80);
    ack(3);
    // 4: a tag bit of L4
    wait_sync(4, ok);
    if (!ok) return;
    settle();
    flip_tag(ec + 32'hc0, 2);
    ack(4);
    // 5: a tag bit of the dirty L5: its data is lost, the model takes memory's copy
    wait_sync(5, ok);
    if (!ok) return;
    settle();
    flip_tag(ec + 32'h100, 0);
    for (int k = 0; k < 8; k++)
      write_behind(ec + 32'h100 + 4 * k, env.ext_mem.read32(ec + 32'h100 + 4 * k));
    ack(5);
    // 2: two data bits of word 0 of L2
    wait_sync(2, ok);
    if (!ok) return;
    settle();
    flip_data(ec + 32'h40, (39'h1 << 3) | (39'h1 << 20));
    env.dc_chk.expect_fault(ec + 32'h40);
    ack(2);
    finish_program();
    clks(50);
    check_events(exp);
    if (errors.size() != 0) return;
    note($sformatf("%0d error events as injected", events.size()));
  endtask

endclass : ib_test_dc_ecc
