// ib_test_scrub: the background scrubbers at the top level, with DMA and core traffic. Before
// the core starts, single-bit errors are planted by backdoor in free words of both TCMs (DTCM
// second quarter, ITCM upper half) and one double-bit error in the DTCM; the program scrub.S
// sets both scrubbers to one read per cycle, enables them and runs a load/store loop on the
// DTCM while the DMA master streams zero-wait full-strobe bursts into the DTCM's third quarter.
// Checks (TCM chapter, ib_tcm_scrub; register map): each planted single-bit error is found by
// the scrubber (corrected event, requester scrub) within the first pass after enabling and is
// corrected in place (stored word clean afterwards); the double-bit error is reported (fatal,
// scrub) and left unchanged; every TCM completed at least one pass; the page's counters count
// exactly the planted corrected words and at least one uncorrectable read; no core DTCM request
// waited more than four cycles with DMA and scrubbing running.
class ib_test_scrub extends ib_test_base;

  localparam int unsigned NumPlant = 8;  // single-bit errors per TCM

  bit stop_dma;
  bit [31:0] planted[2][$];  // per TCM (0 ITCM, 1 DTCM)
  bit [31:0] dbl_addr;
  int unsigned passes[2];
  longint unsigned pass_at[2];  // cycle of the first pass pulse
  longint unsigned found_at[bit [31:0]];  // first scrub correction per word
  int unsigned found_pass[bit [31:0]];  // passes completed before it
  bit dbl_seen;

  function new(ib_tb_vifs vifs);
    super.new("scrub", vifs);
    max_cycles = 3_000_000;
  endfunction

  function void configure();
    env.dma.cfg.set_zero_wait();
    env.dma_sb.check_reads = 1'b0;
  endfunction

  task monitor();
    forever begin
      @(posedge vifs.probe.clk);
      for (int t = 0; t < 2; t++) begin
        for (int unsigned p = 0; p < ib_pkg::IbErrTcmDets; p++) begin
          ib_pkg::ib_err_event_t e;
          bit                    v;
          v = (t == 0) ? vifs.probe.itcm_err_valid[p] : vifs.probe.dtcm_err_valid[p];
          e = (t == 0) ? vifs.probe.itcm_err[p] : vifs.probe.dtcm_err[p];
          if (v === 1'b1 && e.requester == ib_pkg::EREQ_SCRUB) begin
            if (e.kind == ib_pkg::EKIND_ECC_SINGLE && e.cls == ib_pkg::ECLS_CORRECTED) begin
              if (found_at.exists(e.addr)) begin
                fail($sformatf("scrubber found the corrected word %h twice", e.addr));
              end
              found_at[e.addr]   = cycle();
              found_pass[e.addr] = passes[t];
            end else if (e.kind == ib_pkg::EKIND_ECC_DOUBLE && e.addr == dbl_addr
                       && e.cls == ib_pkg::ECLS_FATAL) begin
              dbl_seen = 1'b1;
            end else begin
              fail($sformatf("unexpected scrub event %p", e));
            end
          end
        end
        if (vifs.probe.scrub_pass[t] === 1'b1) begin
          if (passes[t] == 0) pass_at[t] = cycle();
          passes[t]++;
        end
      end
    end
  endtask

  task dma_stream();
    bit          [31:0] quarter = env.cfg.DtcmBytes / 4;
    int unsigned        bus = vifs.axi_s.bus_bytes;
    int unsigned        b = 0;
    while (!stop_dma) begin
      if (env.dma.drv.n_done + 4 > b) begin
        bit [31:0] addr = env.cfg.DtcmBase + 2 * quarter + ((b * 64 * bus) % (quarter - 64 * bus));
        env.dma.drv.queue_write(env.dma.seq.full_write(addr & ~32'(bus * 64 - 1), 64, 4'(b)));
        b++;
      end
      clks(1);
    end
  endtask

  // Flips one (or two) distinct random bits of the stored word at addr.
  function void flip(bit [31:0] addr, bit double);
    bit          [38:0] code = env.loader.read_raw(addr);
    int unsigned        b0 = $urandom_range(38);
    int unsigned        b1;
    do b1 = $urandom_range(38); while (b1 == b0);
    code[b0] = !code[b0];
    if (double) code[b1] = !code[b1];
    env.loader.write_raw(addr, code);
  endfunction

  function void plant_errors();
    bit [31:0] lo  [2];
    bit [31:0] span[2];
    bit        used[bit [31:0]];
    lo[0]   = env.cfg.ItcmBase + env.cfg.ItcmBytes / 2;
    span[0] = env.cfg.ItcmBytes / 2;
    lo[1]   = env.cfg.DtcmBase + env.cfg.DtcmBytes / 4;
    span[1] = env.cfg.DtcmBytes / 4;
    for (int t = 0; t < 2; t++) begin
      while (planted[t].size() < NumPlant) begin
        bit [31:0] a = lo[t] + ($urandom_range(span[t] / 4 - 1) * 4);
        if (!used.exists(a & ~32'h7)) begin
          used[a&~32'h7] = 1'b1;
          flip(a, 1'b0);
          planted[t].push_back(a);
        end
      end
    end
    do
    dbl_addr = lo[1] + ($urandom_range(span[1] / 4 - 1) * 4);
    while (used.exists(
        dbl_addr & ~32'h7
    ));
    flip(dbl_addr, 1'b1);
  endfunction

  task body();
    ib_mem_image     img;
    int              code;
    bit              ok;
    longint unsigned t_start;
    int unsigned     words   [2];
    reset_dut();
    img = load_program("scrub");
    if (errors.size() != 0) return;
    plant_errors();
    words[0] = env.cfg.ItcmBytes / 8;
    words[1] = env.cfg.DtcmBytes / 8;
    fork
      monitor();
      dma_stream();
    join_none
    t_start = cycle();
    clks(100);
    env.dtcm_mon.clear();
    run_program(max_cycles - 100_000, code);
    stop_dma = 1'b1;
    env.dma.drv.wait_idle(50_000, ok);
    check(ok, "DMA stream did not drain");
    if (code != 0) fail($sformatf("exit code %0d", code));
    clks(20);
    for (int t = 0; t < 2; t++) begin
      string tn = (t == 0) ? "ITCM" : "DTCM";
      check(passes[t] >= 1, $sformatf("%s scrubber completed no pass", tn));
      foreach (planted[t][i]) begin
        bit          [31:0] a = planted[t][i];
        int unsigned        st;
        void'(env.loader.read_word(a, st));
        check(st == 0, $sformatf("%s word %h still has its planted error", tn, a));
        if (!found_at.exists(a)) begin
          fail($sformatf("%s scrubber did not report the planted error at %h", tn, a));
        end else begin
          check(found_pass[a] == 0, $sformatf(
                "%s planted error at %h found only after %0d passes", tn, a, found_pass[a]));
        end
      end
      check(vifs.probe.scrub_cnt[t][1] == NumPlant, $sformatf(
            "%s scrub corrected-word counter %0d, %0d planted",
            tn,
            vifs.probe.scrub_cnt[t][1],
            NumPlant
            ));
      check(vifs.probe.scrub_cnt[t][3] == passes[t], $sformatf(
            "%s scrub pass counter %0d, %0d passes seen", tn, vifs.probe.scrub_cnt[t][3], passes[t]
            ));
      check(vifs.probe.scrub_cnt[t][0] >= passes[t] * words[t], $sformatf(
            "%s scrub word counter %0d after %0d passes of %0d words",
            tn,
            vifs.probe.scrub_cnt[t][0],
            passes[t],
            words[t]
            ));
      note($sformatf(
           "%s: %0d passes of %0d words, first pass done %0d cycles after the start",
           tn,
           passes[t],
           words[t],
           pass_at[t] - t_start
           ));
    end
    begin
      int unsigned st;
      void'(env.loader.read_word(dbl_addr, st));
      check(st == 2, $sformatf("double-bit error at %h changed (status %0d)", dbl_addr, st));
    end
    check(dbl_seen, $sformatf("no fatal scrub event for the double-bit error at %h", dbl_addr));
    check(vifs.probe.scrub_cnt[1][2] >= 1, "DTCM uncorrectable-word counter did not count");
    note($sformatf(
         "core DTCM requests %0d under DMA and scrubbing (%0d bursts): max wait %0d cycles",
         env.dtcm_mon.n_req,
         env.dma.drv.n_done,
         env.dtcm_mon.max_wait
         ));
    check(env.dtcm_mon.n_req > 1000, $sformatf("only %0d core DTCM requests", env.dtcm_mon.n_req));
    check(env.dtcm_mon.max_wait <= 4, $sformatf(
          "core DTCM wait %0d cycles, more than 4", env.dtcm_mon.max_wait));
  endtask

endclass : ib_test_scrub
