// ib_test_axi_excl_err: the retry limit and the errors of the exclusive accesses on
// non-cacheable AXI memory (program excl_err, D-cache disabled), under the reference-model
// scoreboard and the data-master checker, which accepts an access fault only where the bus
// answered an exclusive read OKAY or with an error, an exclusive write with an error, or
// EXCL_RETRY.LIMIT + 1 exclusive writes of the word in a row OKAY. At SYNC 1 every exclusive
// write of the memory model fails (LIMIT 3: the AMO makes four attempts, then faults); at SYNC 2
// LIMIT 0 (one attempt); at SYNC 3 they succeed again and error rules are installed (SLVERR on
// an exclusive read, DECERR on an exclusive write, DECERR on an AMO's read, SLVERR on an AMO's
// write) and a word without an exclusive monitor. The test counts the exclusive attempts of the
// bus per phase and checks the error events of the data master: one at each faulting word,
// syndrome 0x01 for the exhausted retry limit, 0x02 for an exclusive read answered OKAY.
class ib_test_axi_excl_err extends ib_test_dc_base;

  bit [31:0] w[8];
  int unsigned n_aw[8];  // exclusive writes per word
  int unsigned n_ar[8];  // exclusive reads per word

  function new(ib_tb_vifs vifs);
    super.new("axi_excl_err", vifs);
    max_cycles = 800_000;
  endfunction

  function void configure();
    env.axi_d.cfg.excl_en = 1'b1;
    foreach (w[k]) w[k] = DcBase + 32'h1000 + 32'h40 * k;
  endfunction

  task watch_excl();
    forever begin
      @(posedge vifs.axi_d.clk);
      foreach (w[k]) begin
        if (vifs.axi_d.awvalid === 1'b1 && vifs.axi_d.awready === 1'b1 &&
            vifs.axi_d.awlock === 1'b1 && vifs.axi_d.awaddr == w[k])
          n_aw[k]++;
        if (vifs.axi_d.arvalid === 1'b1 && vifs.axi_d.arready === 1'b1 &&
            vifs.axi_d.arlock === 1'b1 && vifs.axi_d.araddr == w[k])
          n_ar[k]++;
      end
    end
  endtask

  // Events of the data master at word a (and their syndromes).
  function int unsigned events_at(bit [31:0] a, int synd = -1);
    int unsigned n = 0;
    foreach (events[i]) begin
      if (events[i].src == ib_pkg::ESRC_AXI_D && events[i].kind == ib_pkg::EKIND_BUS &&
          (events[i].addr & ~32'h1f) == (a & ~32'h1f) && (synd < 0 || events[i].syndrome == synd))
        n++;
    end
    return n;
  endfunction

  task body();
    ib_mem_image                   img;
    bit                            ok;
    ib_axi_mem_pkg::ib_axi_mem_cfg c = env.axi_d.cfg;
    reset_dut();
    img = start_program("excl_err", 32'h2000);
    if (errors.size() != 0) return;
    fork
      watch_events();
      watch_excl();
    join_none
    wait_sync(1, ok);
    if (!ok) return;
    c.excl_fail_pct       = 100;
    env.dc_chk.excl_limit = 3;
    ack(1);
    wait_sync(2, ok);
    if (!ok) return;
    check(n_ar[0] == 4 && n_aw[0] == 4, $sformatf(
          "LIMIT 3: %0d exclusive reads and %0d writes of the AMO, 4 expected", n_ar[0], n_aw[0]));
    check(n_ar[1] == 1 && n_aw[1] == 1, "the LR/SC pair: not one exclusive read and one write");
    env.dc_chk.excl_limit = 0;
    ack(2);
    wait_sync(3, ok);
    if (!ok) return;
    check(n_ar[0] == 5 && n_aw[0] == 5, $sformatf(
          "LIMIT 0: %0d exclusive reads and %0d writes of the AMO in all, 5 expected",
          n_ar[0],
          n_aw[0]
          ));
    c.excl_fail_pct       = 0;
    env.dc_chk.excl_limit = 15;
    c.add_err_rule(1'b0, w[2], 4, ib_pkg::AXI_RESP_SLVERR);
    c.add_err_rule(1'b1, w[3], 4, ib_pkg::AXI_RESP_DECERR);
    c.add_err_rule(1'b0, w[4], 4, ib_pkg::AXI_RESP_DECERR);
    c.add_err_rule(1'b1, w[5], 4, ib_pkg::AXI_RESP_SLVERR);
    c.excl_none_base = w[6];
    c.excl_none_size = 4;
    ack(3);
    finish_program(200_000);
    clks(100);
    check(c.rules_left() == 0, $sformatf("%0d error rules not hit", c.rules_left()));
    check(events_at(w[0], 8'h01) == 2, $sformatf(
          "%0d events with syndrome 0x01 (retry limit) at W0, 2 expected", events_at(w[0], 8'h01)));
    check(events_at(w[6], 8'h02) == 2, $sformatf(
          "%0d events with syndrome 0x02 (no monitor) at W6, 2 expected", events_at(w[6], 8'h02)));
    for (int k = 2; k <= 5; k++)
      check(events_at(w[k]) >= 1, $sformatf("no error event of the data master at W%0d", k));
    check(events_at(w[1]) == 0 && events_at(w[7]) == 0, "an error event at W1 or W7");
    check(env.ext_mem.read32(w[0]) == InitWord + 32'h1000, "W0 written by a failed AMO");
    note($sformatf(
         "exclusive reads per word %p, writes %p; %0d events; %s",
         n_ar,
         n_aw,
         events.size(),
         env.dc_chk.summary()
         ));
  endtask

endclass : ib_test_axi_excl_err
