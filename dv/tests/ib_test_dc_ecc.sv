// ib_test_dc_ecc: SECDED single- and double-bit errors and tag parity errors flipped in the
// D-cache RAM models (ib_dc_bd_if, paths from the D-cache specification) with program dc_ecc
// (cases in its header) under the reference-model scoreboard, which accepts the two expected
// load access faults (ib_dc_checker expect_fault). Checked besides the program's own checks: the
// single-bit error is scrubbed (the RAM word holds the correct code word again); the error events
// of the D-cache are one or more per case with its kind and class (a tag parity event matches by
// set, since its address may be rebuilt from the flipped tag): ECC single corrected, ECC double
// uncorrected (clean line), ECC double fatal (dirty line), parity corrected (clean), parity
// fatal (dirty), each at its line; two corrected events of the write-back copy of one row
// (case 6) in one cycle, at the two word addresses with the syndromes of the flipped bits; the
// parity events carry the set (index bits of the address, other bits zero) and the way with
// the tag flag in the syndrome; a second fatal parity event (case 7, the reserved line); and no
// data-master event.
class ib_test_dc_ecc extends ib_test_dc_base;

  ib_pkg::ib_err_event_t pair_ev[$];  // both write-back copy events, per cycle with both
  longint unsigned pair_t[$];
  ib_secded_model ecc = new();

  function new(ib_tb_vifs vifs);
    super.new("dc_ecc", vifs);
    max_cycles = 200_000;
  endfunction

  // Case 6: the two write-back copy events of row 0 of line a in one cycle, each at its word
  // with the syndrome of its flipped bit.
  function void check_wb_pair(bit [31:0] a, int unsigned bits[2]);
    int n = 0;
    foreach (pair_t[i]) begin
      ib_pkg::ib_err_event_t e0 = pair_ev[2*i];
      ib_pkg::ib_err_event_t e1 = pair_ev[2*i+1];
      if (e0.addr == a && e1.addr == a + 4) begin
        n++;
        check(e0.syndrome == ecc.syndrome(39'h1 << bits[0]) && e1.syndrome == ecc.syndrome(
              39'h1 << bits[1]
              ) && e0.requester == ib_pkg::EREQ_SCRUB && e1.requester == ib_pkg::EREQ_SCRUB,
              $sformatf(
              "case 6: events %p and %p, syndromes of bits %0d and %0d expected",
              e0,
              e1,
              bits[0],
              bits[1]
              ));
      end
    end
    check(n == 1, $sformatf("case 6: %0d cycles with both write-back copy events of %h", n, a));
  endfunction

  // Every tag parity event carries the set and the way with the tag flag.
  function void check_parity_fields(bit [31:0] set_mask);
    foreach (events[i]) begin
      if (events[i].kind != ib_pkg::EKIND_PARITY) continue;
      check(
          (events[i].addr & ~set_mask) == 0 && events[i].syndrome[3] &&
                int'(events[i].syndrome[2:0]) < int'(env.cfg.DcacheWays),
          $sformatf(
          "parity event address %h syndrome %b: set and way expected",
          events[i].addr,
          events[i].syndrome
          ));
    end
  endfunction

  // Events of both write-back copy ports in one cycle (ports 1 and 2 of the D-cache).
  task watch_pairs();
    forever begin
      @(posedge vifs.dc.clk);
      if (vifs.dc.rst_n === 1'b1 && vifs.dc.dc_err_valid[1] === 1'b1
          && vifs.dc.dc_err_valid[2] === 1'b1) begin
        pair_ev.push_back(vifs.dc.dc_err[1]);
        pair_ev.push_back(vifs.dc.dc_err[2]);
        pair_t.push_back(cycle());
      end
    end
  endtask

  task body();
    bit          [31:0] ec = DcBase + 32'h3000;
    bit          [31:0] set_mask = (env.cfg.DcacheBytes / env.cfg.DcacheWays - 1) & ~32'h1f;
    int unsigned        wb_bits                                                             [2];
    bit                 ok;
    int                 w1;
    bit          [38:0] good;
    exp_event_t         exp                                                                 [$];
    expect_event(exp, ec, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_SINGLE, ib_pkg::ECLS_CORRECTED);
    expect_event(exp, ec + 32'h40, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_DOUBLE,
                 ib_pkg::ECLS_UNCORRECTED);
    expect_event(exp, ec + 32'h80, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_DOUBLE,
                 ib_pkg::ECLS_FATAL);
    expect_event(exp, ec + 32'hc0, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_PARITY,
                 ib_pkg::ECLS_CORRECTED);
    expect_event(exp, ec + 32'h100, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_PARITY, ib_pkg::ECLS_FATAL);
    expect_event(exp, ec + 32'h140, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_ECC_SINGLE,
                 ib_pkg::ECLS_CORRECTED);
    expect_event(exp, ec + 32'h180, ib_pkg::ESRC_DCACHE, ib_pkg::EKIND_PARITY, ib_pkg::ECLS_FATAL);
    reset_dut();
    void'(start_program("dc_ecc", 32'h4000));
    if (errors.size() != 0) return;
    fork
      watch_events();
      watch_pairs();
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
    // 6: one data bit in each word of row 0 of the dirty L6
    wait_sync(6, ok);
    if (!ok) return;
    settle();
    wb_bits[0] = $urandom_range(38, 0);
    wb_bits[1] = $urandom_range(38, 0);
    flip_data(ec + 32'h140, 39'h1 << wb_bits[0]);
    flip_data(ec + 32'h144, 39'h1 << wb_bits[1]);
    ack(6);
    // 7: a tag bit of the dirty, reserved L7: its data is lost, the model takes memory's copy
    wait_sync(7, ok);
    if (!ok) return;
    settle();
    flip_tag(ec + 32'h180, 1);
    for (int k = 0; k < 8; k++)
      write_behind(ec + 32'h180 + 4 * k, env.ext_mem.read32(ec + 32'h180 + 4 * k));
    ack(7);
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
    check_wb_pair(ec + 32'h140, wb_bits);
    check_parity_fields(set_mask);
    if (errors.size() != 0) return;
    note($sformatf("%0d error events as injected", events.size()));
  endtask

endclass : ib_test_dc_ecc
