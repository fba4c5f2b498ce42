// tb_icache: unit testbench of the I-cache (ib_icache with ib_axi_imaster, connected as the complex
// connects them), written from the I-cache chapter and the fetch port rules of the interfaces
// chapter. Class-based (ib_icache_tb_pkg): constrained-random fetch traffic with flushes, double
// requests, PMP denials (and a PMP window the unit's own reads must respect), random nonspec_i,
// maintenance pulses, ic_en changes, line rewrites and tag-injection arms; an AXI read slave with
// random latency, reordering and interleaving by ID, SLVERR/DECERR and stalls past the timeout
// limit; a reference memory image; checkers of the fetch port, the fill interface, the AXI read
// channels and the error events; covergroups of the fill-buffer, prefetch and maintenance states.
// Phases: reset and tag walk; random traffic with two resets under traffic; drain (every request
// answered, every owed error event reported); directed restart into the last block of a cached
// line with the next line absent (half miss), then cached. Cycle watchdog: MaxCycles.
// Configuration: ib_pkg::IbCfgDefault (define IB_CFG_CHANNEL for the channel configuration).
`include "ib_axi_typedef.svh"

module tb_icache;
  import ib_common_tb_pkg::*;
  import ib_icache_tb_pkg::*;

  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgDefault;
  localparam int unsigned DataW = Cfg.AxiDataWidth;
  localparam int unsigned IdW = Cfg.AxiIdWidth;
  localparam int unsigned NumIds = 2 ** ib_icache_pkg::IcAxiIdW;
  localparam longint unsigned TrafficCycles = 60000;
  localparam longint unsigned MaxCycles = 200000;
  localparam int unsigned Limit = 200;
  localparam int unsigned PmpW = (Cfg.PmpRegions > 0) ? Cfg.PmpRegions : 1;

  `IB_AXI_TYPEDEF_AX(axi_ax_t, IdW)
  `IB_AXI_TYPEDEF_R(axi_r_t, IdW, DataW)

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  ib_ic_fetch_if fif (
      .clk  (clk),
      .rst_n(rst_n)
  );
  ib_ic_fill_if lif (.clk(clk));
  ib_axi_if axi (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------------------------
  logic                                      fill_valid;
  ib_icache_pkg::ic_fill_req_t               fill_req;
  logic                                      fill_ready;
  logic                                      beat_valid;
  ib_icache_pkg::ic_fill_beat_t              beat;
  logic                         [NumIds-1:0] expire;
  logic                         [NumIds-1:0] quarantine;
  axi_ax_t                                   ar;
  axi_r_t                                    r;

  ib_icache #(
      .Cfg       (Cfg),
      .imem_req_t(ib_pkg::ib_imem_req_t),
      .mem_rsp_t (ib_pkg::ib_mem_rsp_t)
  ) u_icache (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .req_valid_i     (fif.req_valid),
      .req_i           (fif.req),
      .req_dbl_i       (fif.req_dbl),
      .req_dbl_use_i   (fif.req_dbl_use),
      .req_deny_i      (fif.req_deny),
      .gnt_o           (fif.gnt),
      .dbl_gnt_o       (fif.dbl_gnt),
      .flush_i         (fif.flush),
      .rsp_valid_o     (fif.rsp_valid),
      .rsp_o           (fif.rsp),
      .rsp_hi_o        (fif.rsp_hi),
      .rsp_hi_valid_o  (fif.rsp_hi_valid),
      .idle_o          (fif.idle),
      .nonspec_i       (fif.nonspec),
      .pmp_entry_i     (fif.pmp_entry[PmpW-1:0]),
      .ctl_i           (fif.ctl),
      .pma_i           ('0),
      .busy_o          (fif.busy),
      .fill_valid_o    (fill_valid),
      .fill_req_o      (fill_req),
      .fill_ready_i    (fill_ready),
      .beat_valid_i    (beat_valid),
      .beat_i          (beat),
      .expire_i        (expire),
      .quarantine_i    (quarantine),
      .err_valid_o     (fif.err_valid),
      .err_o           (fif.err),
      .perf_miss_o     (),
      .perf_fill_wait_o(),
      .inject_arm_i    (fif.inject_arm),
      .inject_done_o   (fif.inject_done)
  );

  always_comb begin
    r.id   = axi.rid[IdW-1:0];
    r.data = axi.rdata[DataW-1:0];
    r.resp = axi.rresp;
    r.last = axi.rlast;
  end

  ib_axi_imaster #(
      .Cfg      (Cfg),
      .ar_chan_t(axi_ax_t),
      .r_chan_t (axi_r_t)
  ) u_axi_imaster (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .fill_valid_i(fill_valid),
      .fill_req_i  (fill_req),
      .fill_ready_o(fill_ready),
      .beat_valid_o(beat_valid),
      .beat_o      (beat),
      .expire_o    (expire),
      .quarantine_o(quarantine),
      .ar_valid_o  (axi.arvalid),
      .ar_o        (ar),
      .ar_ready_i  (axi.arready),
      .r_valid_i   (axi.rvalid),
      .r_i         (r),
      .r_ready_o   (axi.rready),
      .limit_i     (fif.limit),
      .force_i     (1'b0),
      .err_valid_o (fif.m_err_valid),
      .err_o       (fif.m_err)
  );

  assign axi.arid       = 4'(ar.id);
  assign axi.araddr     = ar.addr;
  assign axi.arlen      = ar.len;
  assign axi.arsize     = ar.size;
  assign axi.arburst    = ar.burst;
  assign axi.arlock     = ar.lock;
  assign axi.arcache    = ar.cache;
  assign axi.arprot     = ar.prot;
  assign axi.arqos      = ar.qos;

  assign lif.fill_valid = fill_valid;
  assign lif.fill_req   = fill_req;
  assign lif.fill_ready = fill_ready;
  assign lif.beat_valid = beat_valid;
  assign lif.beat       = beat;
  assign lif.expire     = 16'(expire);
  assign lif.quarantine = 16'(quarantine);

  // ---------------------------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------------------------
  ib_ic_env env;

  task automatic reset_for(int unsigned cycles);
    @(posedge clk);
    #2 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  // Directed stimulus (traffic off): driven after the fetcher's drive of the cycle, so these
  // values hold; the checkers see it as any traffic.
  task automatic dir_pulse(bit all, bit [31:0] addr);
    @(posedge clk);
    #2;
    fif.flush = 1'b1;
    if (all) fif.ctl.ic_inval_all = 1'b1;
    else fif.ctl.ic_inval_line = 1'b1;
    fif.ctl.ic_inval_addr = addr;
    repeat (2) @(negedge clk);
    while (fif.busy) @(negedge clk);
  endtask

  // A request of block addr (a restart when flush), held until granted; t_gnt its grant cycle.
  task automatic dir_req(bit [31:0] addr, bit flush, bit dbl, output longint unsigned t_gnt,
                         output bit dbl_gnt);
    bit first;
    first = 1'b1;
    forever begin
      @(posedge clk);
      #2;
      fif.req_valid   = 1'b1;
      fif.req.addr    = addr;
      fif.req.user    = 1'b0;
      fif.req_dbl     = dbl;
      fif.req_dbl_use = dbl;
      fif.req_deny    = 1'b0;
      fif.flush       = flush && first;
      first           = 1'b0;
      @(negedge clk);
      if (fif.gnt) break;
    end
    t_gnt   = fif.cycle;
    dbl_gnt = fif.dbl_gnt;
  endtask

  // Cycle of the next response (after the current cycle); hi: it carried the following block.
  task automatic dir_rsp(output longint unsigned t, output bit hi);
    do @(negedge clk); while (!fif.rsp_valid && fif.cycle < MaxCycles);
    t  = fif.cycle;
    hi = fif.rsp_hi_valid;
  endtask

  // I-cache chapter, "Double grant": a restart into the last block of a cached line whose next
  // line is absent is answered at the hit latency (one cycle after the grant) with the lower
  // block alone; the upper block follows as an ordinary miss. Then the same restart with the
  // next line cached answers both blocks in one cycle.
  task automatic half_miss();
    bit              [31:0] line;
    longint unsigned        t_gnt;
    longint unsigned        t_lo;
    longint unsigned        t_hi;
    bit                     dbl;
    bit                     hi;
    int unsigned            n_ar;
    env.slv.err_pct   = 0;
    env.slv.stall_pct = 0;
    line              = Cfg.AxiMemBase + 32'h0040_0000;
    dir_pulse(1'b1, '0);  // invalidate-all: nothing cached
    // Fill the line (its next line is prefetched), then invalidate the next line.
    dir_req(line, 1'b1, 1'b0, t_gnt, dbl);
    dir_rsp(t_lo, hi);
    while (!env.quiet()) @(negedge clk);
    repeat (10) @(negedge clk);
    dir_pulse(1'b0, line + 32);
    n_ar = env.slv.n_ar;
    // The restart into the line's last block.
    dir_req(line + 24, 1'b1, 1'b1, t_gnt, dbl);
    dir_rsp(t_lo, hi);
    if (!dbl) tb_fail("icache", "half miss: restart not double-granted");
    if (hi) tb_fail("icache", "half miss: the upper block of an absent line answered at once");
    dir_rsp(t_hi, hi);
    $display("%s",
             $sformatf(
                 {"icache: restart into the last block of a cached line, next line absent: lower ",
                  "block %0d cycle(s) after the grant, upper block %0d cycles after it"},
                   t_lo - t_gnt, t_hi - t_gnt));
    if (t_lo != t_gnt + 1)
      tb_fail(
          "icache", $sformatf(
          "half miss: lower block answered %0d cycles after the grant, hit latency 1", t_lo - t_gnt
          ));
    if (env.slv.n_ar == n_ar) tb_fail("icache", "half miss: the next line was not read");
    while (!env.quiet()) @(negedge clk);
    repeat (10) @(negedge clk);
    // The same restart with the next line cached: both blocks in the cycle after the grant.
    dir_req(line + 24, 1'b1, 1'b1, t_gnt, dbl);
    dir_rsp(t_lo, hi);
    $display("%s",
             $sformatf(
                 {"icache: the same restart with the next line cached: both blocks %0d cycle(s) ",
                  "after the grant (upper block with the response: %0b)"}, t_lo - t_gnt, hi));
    if (t_lo != t_gnt + 1 || !hi)
      tb_fail("icache", "full hit: restart not answered with both blocks in the next cycle");
    @(posedge clk);
    #2;
    fif.req_valid = 1'b0;
    while (!env.quiet()) @(negedge clk);
  endtask

  // I-cache chapter, "Port arbitration": a restart's read goes before an allocation, so a
  // restart into a cached line is answered at the hit latency also in the cycle an allocation
  // reads its tags (wr = 0) or writes its way (wr = 1). The cycle is found from the unit's
  // allocation state (registered), only to aim the stimulus.
  task automatic alloc_collide(bit wr);
    bit              [31:0] hot;
    bit              [31:0] cold;
    longint unsigned        t_gnt;
    longint unsigned        t_rsp;
    bit                     dbl;
    bit                     hi;
    bit                     hit_aim;
    hot  = Cfg.AxiMemBase + 32'h0040_0100;
    cold = Cfg.AxiMemBase + 32'h0040_0200 + (wr ? 32'h100 : 32'h0);
    // The hot line cached.
    dir_req(hot, 1'b1, 1'b0, t_gnt, dbl);
    dir_rsp(t_rsp, hi);
    while (!env.quiet()) @(negedge clk);
    repeat (10) @(negedge clk);
    // A miss on the cold line; the restart into the hot line when its allocation starts.
    dir_req(cold, 1'b1, 1'b0, t_gnt, dbl);
    dir_rsp(t_rsp, hi);
    hit_aim = 1'b0;
    for (int unsigned k = 0; k < 4000 && !hit_aim; k++) begin
      @(posedge clk);
      #2;
      if (wr ? u_icache.u_ram.alloc_wr_q : (u_icache.alloc_req && !u_icache.u_ram.alloc_wr_q))
        hit_aim = 1'b1;
    end
    if (!hit_aim) tb_fail("icache", "allocation collision: no allocation of the cold line seen");
    fif.req_valid   = 1'b1;
    fif.req.addr    = hot;
    fif.req.user    = 1'b0;
    fif.req_dbl     = 1'b0;
    fif.req_dbl_use = 1'b0;
    fif.req_deny    = 1'b0;
    fif.flush       = 1'b1;
    @(negedge clk);
    if (!fif.gnt) tb_fail("icache", "allocation collision: restart not granted");
    t_gnt = fif.cycle;
    dir_rsp(t_rsp, hi);
    $display("%s",
             $sformatf(
                 {"icache: restart into a cached line in the cycle an allocation %s: answered ",
                  "%0d cycle(s) after the grant"}, wr ? "writes" : "reads its tags",
                   t_rsp - t_gnt));
    if (t_rsp != t_gnt + 1)
      tb_fail("icache", $sformatf(
              "allocation collision (%s): restart answered %0d cycles after its grant, not 1",
              wr ? "write" : "tag read",
              t_rsp - t_gnt
              ));
    while (!env.quiet()) @(negedge clk);
    repeat (10) @(negedge clk);
  endtask

  // Cycle watchdog.
  initial begin
    wait (fif.cycle >= MaxCycles);
    tb_fail("icache", $sformatf("watchdog: %0d cycles", MaxCycles));
  end

  initial begin
    longint unsigned t_reset[2];
    longint unsigned t_end;
    axi.bus_bytes   = DataW / 8;
    rst_n           = 1'b0;
    fif.req_valid   = 1'b0;
    fif.req         = '0;
    fif.flush       = 1'b0;
    fif.ctl         = '0;
    fif.ctl.ic_en   = 1'b1;
    fif.inject_arm  = 1'b0;
    fif.req_dbl     = 1'b0;
    fif.req_dbl_use = 1'b0;
    fif.req_deny    = 1'b0;
    fif.nonspec     = 1'b0;
    for (int i = 0; i < 16; i++) fif.pmp_entry[i] = ib_ic_pmp_map::entry(i);
    fif.limit     = Limit;
    axi.arready   = 1'b0;
    axi.rvalid    = 1'b0;
    axi.rid       = '0;
    axi.rdata     = '0;
    axi.rresp     = '0;
    axi.rlast     = 1'b0;
    env           = new(fif, lif, axi);
    env.slv.limit = Limit;
    env.run();
    repeat ($urandom_range(5, 2)) @(posedge clk);
    #2 rst_n = 1'b1;
    // Random traffic with two resets at random cycles.
    t_reset[0] = fif.cycle + $urandom_range(TrafficCycles / 2, TrafficCycles / 8);
    t_reset[1] = t_reset[0] + $urandom_range(TrafficCycles / 2, TrafficCycles / 8);
    t_end      = fif.cycle + TrafficCycles;
    while (fif.cycle < t_end) begin
      @(posedge clk);
      if (fif.cycle == t_reset[0] || fif.cycle == t_reset[1]) reset_for($urandom_range(4, 1));
    end
    // Drain: no new stimulus; every request answered, the bus idle, owed events reported.
    env.fet.enable_traffic = 1'b0;
    while (!env.quiet()) @(posedge clk);
    repeat (2 * Limit + 50) @(posedge clk);
    half_miss();
    alloc_collide(1'b0);
    alloc_collide(1'b1);
    $display("icache: %0d grants, %0d responses, %0d flushed", env.chk.n_gnt, env.chk.n_rsp,
             env.chk.n_flushed);
    $display("icache: responses: %0d err, %0d device, %0d outside, %0d old line",
             env.chk.n_err_rsp, env.chk.n_rsp_dev, env.chk.n_rsp_none, env.chk.n_rsp_old);
    $display("icache: AXI %0d reads (%0d WRAP, %0d single), %0d beats, max %0d outstanding",
             env.slv.n_ar, env.slv.n_wrap, env.slv.n_single, env.slv.n_beats, env.slv.max_outst);
    $display("icache: AXI %0d with an error beat, %0d stalled past the timeout", env.slv.n_err,
             env.slv.n_stall);
    $display("icache: events %0d bus, %0d timeout, %0d parity; %0d injections applied of %0d armed",
             env.evc.n_bus, env.evc.n_timeout, env.evc.n_parity, env.evc.n_done, env.fet.n_inject);
    $display("icache: %0d flushes, %0d invalidate-all, %0d line invalidates, %0d ic_en changes",
             env.fet.n_flush, env.fet.n_inval_all, env.fet.n_inval_line, env.fet.n_en_toggle);
    $display("icache: %0d line rewrites, %0d resets", env.fet.n_rewrite, env.n_resets);
    $display("icache: states (requested filling streaming complete expired):%s", env.mon.summary());
    $display("icache: response latency 1: %0d, 2: %0d, 3..9: %0d, 10 and more: %0d",
             env.chk.lat_count(1, 1), env.chk.lat_count(2, 2), env.chk.lat_count(3, 9),
             env.chk.lat_count(10, 1 << 30));
    $display("%s",
             $sformatf(
                 {"icache: %0d used double grants answered with both blocks, %0d of them in the ",
                  "cycle after the grant; %0d answered with the lower block alone"},
                   env.chk.n_rsp_dbl, env.chk.n_rsp_dbl_fast, env.chk.n_rsp_lone));
    $display("icache: %0d PMP-denied blocks answered", env.chk.n_rsp_deny);
    $display("icache: %0d cycles", fif.cycle);
    env.evc.final_check();
    env.mon.final_check();
    tb_pass("icache");
    $finish;
  end

endmodule : tb_icache
