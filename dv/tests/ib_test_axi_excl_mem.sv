// ib_test_axi_excl_mem: LR/SC and AMO counters on non-cacheable AXI memory, the memory attribute
// regions and an uncached fetch, with program excl_mem under the reference-model scoreboard and
// the data-master checker (ib_dc_checker: exclusive accesses on ID 3, single aligned words,
// AxCACHE 0011, each exclusive write after the EXOKAY exclusive read of its address). The data
// master's memory model has an exclusive monitor per ID and fails one exclusive write in ten at
// random; another master (ib_axi_peer_ref) increments a counter, with one chance in four, when
// the core's exclusive read of it is accepted (so that exclusive write fails). Checks: each
// counter ends at its initial word + the program's increments + the other master's; no refill
// (ID 0 or 1) of a line of the two regions on the data master; every instruction-master read of
// the fetch region is one 64-bit block; the loads and stores in the data region are uncached
// single transfers (ID 3 reads, ID 5 writes); failures of each kind happened.
class ib_test_axi_excl_mem extends ib_test_dc_base;

  localparam int unsigned N = 40;  // increments per counter (excl_mem.S)

  ib_axi_peer_ref peer;
  bit [31:0] ctr[4];

  function new(ib_tb_vifs vifs);
    super.new("axi_excl_mem", vifs);
    max_cycles = 1_500_000;
  endfunction

  function void configure();
    env.axi_d.cfg.excl_en = 1'b1;
    env.axi_d.cfg.excl_fail_pct = 10;
    env.axi_d.drv.keep_log = 1'b1;
    env.axi_i.drv.keep_log = 1'b1;
    ctr = '{DcBase + 32'h1000, DcBase + 32'h1040, DcBase + 32'h2000, DcBase + 32'h2040};
    peer = new(env.ext_mem);
    peer.pct = 25;
    foreach (ctr[i]) peer.words.push_back(ctr[i]);
    env.axi_d.drv.peer = peer;
  endfunction

  function bit in_page(bit [31:0] a, bit [31:0] page);
    return (a & ~32'hfff) == page;
  endfunction

  task body();
    ib_mem_image        img;
    bit          [31:0] p2 = DcBase + 32'h2000;
    bit          [31:0] p3 = DcBase + 32'h3000;
    int unsigned        n_uc_rd = 0;
    int unsigned        n_uc_wr = 0;
    int unsigned        n_fetch = 0;
    reset_dut();
    img = load_dc_program("excl_mem");
    if (errors.size() != 0) return;
    init_axi(32'h4000);
    finish_program(1_000_000);
    if (errors.size() != 0 || env.failure() != "") return;
    clks(50);
    foreach (ctr[i]) begin
      bit [31:0] init = InitWord + (ctr[i] - DcBase);
      bit [31:0] inc = peer.n_inc.exists(ctr[i]) ? peer.n_inc[ctr[i]] : 0;
      bit [31:0] got = env.ext_mem.read32(ctr[i]);
      check(got == init + N + inc, $sformatf(
            "counter %0d at %h: %h, expected %h + %0d + %0d (other master)",
            i,
            ctr[i],
            got,
            init,
            N,
            inc
            ));
    end
    foreach (env.axi_d.drv.log_q[i]) begin
      ib_axi_pkg::ib_axi_txn t = env.axi_d.drv.log_q[i];
      if (!(in_page(t.addr, p2) || in_page(t.addr, p3))) continue;
      if (!t.is_write && t.id inside {4'd0, 4'd1})
        fail($sformatf("data master: %s refills a line of a non-cacheable region", t.sprint()));
      if (in_page(t.addr, p2) && !t.is_write && t.id == 4'd3 && t.len == 0) n_uc_rd++;
      if (in_page(t.addr, p2) && t.is_write && t.id == 4'd5 && t.len == 0) n_uc_wr++;
    end
    foreach (env.axi_i.drv.log_q[i]) begin
      ib_axi_pkg::ib_axi_txn t = env.axi_i.drv.log_q[i];
      if (!in_page(t.addr, p3)) continue;
      n_fetch++;
      check(t.beats() * t.bytes_per_beat() <= 8, $sformatf(
            "instruction master: %s is more than one 64-bit block in the fetch region", t.sprint()
            ));
    end
    note($sformatf(
         {
           "exclusive reads %0d, writes EXOKAY %0d, OKAY %0d (at random %0d); other ",
           "master increments %0d; SC failures %0d, %0d; uncached reads %0d, writes ",
           "%0d in the data region; fetches from the fetch region %0d; %s"
         },
         env.axi_d.drv.n_excl_rd,
         env.axi_d.drv.n_excl_wr_ok,
         env.axi_d.drv.n_excl_wr_fail,
         env.axi_d.drv.n_excl_rand_fail,
         peer.n_total,
         result(
             0
         ),
         result(
             1
         ),
         n_uc_rd,
         n_uc_wr,
         n_fetch,
         env.dc_chk.summary()
         ));
    check(env.axi_d.drv.n_excl_wr_ok >= 4 * N, "fewer EXOKAY exclusive writes than increments");
    check(env.axi_d.drv.n_excl_rand_fail > 0, "no exclusive write failed at random");
    check(peer.n_total > 0, "the other master never wrote between an exclusive pair");
    check(result(0) > 0 && result(1) > 0, "no SC failure in a phase");
    check(n_uc_rd >= 9 && n_uc_wr >= 8, "loads or stores of the data region not uncached");
    check(n_fetch > 0, "no fetch from the fetch region");
  endtask

endclass : ib_test_axi_excl_mem
