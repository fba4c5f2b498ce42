// ib_test_dc_wbb: loads, stores, byte stores and AMOs to a dirty victim while the write-back
// buffer holds it (D-cache specification, write-back buffer: a lookup of that line waits, no
// access refetches stale memory data, no dirty data is lost or written twice), with program
// dc_wbb (iterations in its header) under the reference-model scoreboard. Before each evicting
// miss the test stops the data master's AW and W channels, so the victim's write-back stays in
// the buffer; it takes the victim's address from the pending AW (a write-back ID: 4, or 6 for
// the second write-back line where the configuration has two; a line of the iteration's set),
// passes it to the program, and reopens the channels 300 cycles after releasing it. In
// iterations 8..15 the victim is the only dirty line of its set, so the refill that its access
// needs may replace a clean line at once: only the write-back buffer holds that access back.
// Checked: every access met its line in the write-back buffer (the AW was still pending 300
// cycles after the program was released: counted, all 16 iterations); the load and AMO retire no
// earlier than
// the B of the write-back unless they retire before its AW (served from the buffer); no read of
// the victim's line starts before that B; after the final whole-cache flush the AXI memory model
// holds the model's bytes; the victim is written twice (eviction, final flush) with different
// data after a store, byte store or AMO, once after a load; every other line of the set once
// when it was written (iterations 0..7), else never; the missing line never.
class ib_test_dc_wbb extends ib_test_dc_base;

  localparam bit [31:0] WbBase = DcBase + 32'h6000;
  localparam int unsigned Iters = 16;

  typedef struct {
    bit              is_ar;
    bit              is_b;
    bit [3:0]        id;
    bit [31:0]       addr;
    longint unsigned cycle;
  } bus_ev_t;

  bus_ev_t bus_q[$];  // AR, AW and B handshakes of the data master, in cycle order
  int unsigned n_met;  // accesses made while the write-back buffer held their line

  function new(ib_tb_vifs vifs);
    super.new("dc_wbb", vifs);
    max_cycles = 400_000;
  endfunction

  function void configure();
    env.axi_d.cfg.lat_min   = 5;
    env.axi_d.cfg.lat_max   = 30;
    env.axi_d.cfg.b_lat_min = 5;
    env.axi_d.cfg.b_lat_max = 30;
    env.axi_d.drv.keep_log  = 1'b1;
  endfunction

  function void bus_event(bit is_ar, bit is_b, bit [3:0] id, bit [31:0] addr);
    bus_ev_t e;
    e.is_ar = is_ar;
    e.is_b  = is_b;
    e.id    = id;
    e.addr  = addr & ~32'h1f;
    e.cycle = cycle();
    bus_q.push_back(e);
  endfunction

  task watch_bus();
    ib_axi_pkg::ib_axi_vif v = env.dc_chk.vif;
    forever begin
      @(posedge v.clk);
      if (v.rst_n !== 1'b1) continue;
      if (v.arvalid === 1'b1 && v.arready === 1'b1) bus_event(1'b1, 1'b0, v.arid, v.araddr);
      if (v.awvalid === 1'b1 && v.awready === 1'b1) bus_event(1'b0, 1'b0, v.awid, v.awaddr);
      if (v.bvalid === 1'b1 && v.bready === 1'b1) bus_event(1'b0, 1'b1, v.bid, 32'h0);
    end
  endtask

  // First retirement at or after cycle t0 of an access (load, store or AMO) to the line of addr.
  longint unsigned acc_cycle;
  bit [31:0] acc_line;
  bit acc_armed;

  task watch_access();
    forever begin
      @(posedge vifs.probe.clk);
      for (int s = 0; s < 2; s++) begin
        ib_pkg::ib_retire_t r = vifs.probe.retire[s];
        if (acc_armed && vifs.probe.rst_n === 1'b1 && r.kind == ib_pkg::RET_INSN &&
            r.mem_valid && (r.mem_addr & ~32'h1f) == acc_line) begin
          acc_cycle = cycle();
          acc_armed = 1'b0;
        end
      end
    end
  endtask

  // Write IDs of the write-back lines (D-cache specification, AXI4 data master).
  function bit is_wb_id(bit [3:0] id);
    return id == 4 || (id == 6 && ib_dcache_pkg::dc_wb_lines(env.cfg) > 1);
  endfunction

  function void write_channels(bit open);
    env.axi_d.cfg.aw_ready_pct = open ? 70 : 0;
    env.axi_d.cfg.w_ready_pct  = open ? 80 : 0;
  endfunction

  // Iteration k: the AW handshake and B of the victim's write-back, and the reads of its line
  // after the release.
  function void check_order(int unsigned k, bit [31:0] victim, longint unsigned t_rel,
                            longint unsigned t_acc);
    longint unsigned t_aw = 0, t_b = 0;
    int unsigned       v = k % 4;
    bit          [3:0] wid = 0;
    foreach (bus_q[i]) begin
      if (bus_q[i].cycle < t_rel) continue;
      if (t_aw == 0 && !bus_q[i].is_ar && !bus_q[i].is_b && is_wb_id(
              bus_q[i].id
          ) && bus_q[i].addr == victim) begin
        t_aw = bus_q[i].cycle;
        wid  = bus_q[i].id;
      end else if (t_aw != 0 && t_b == 0 && bus_q[i].is_b && bus_q[i].id == wid)
        t_b = bus_q[i].cycle;
      if (bus_q[i].is_ar && bus_q[i].addr == victim && (t_b == 0 || bus_q[i].cycle <= t_b))
        fail($sformatf(
             "%0d: read of the victim %h at cycle %0d before its write-back's B",
             k,
             victim,
             bus_q[i].cycle
             ));
    end
    if (t_aw == 0 || t_b == 0) begin
      fail($sformatf("%0d: no write-back of the victim %h after cycle %0d", k, victim, t_rel));
      return;
    end
    if (t_acc == 0) begin
      fail($sformatf("%0d: the access to the victim %h did not retire", k, victim));
      return;
    end
    // A store retires into the store buffer; a load or AMO waits for the B or is served from
    // the buffer before its AW.
    if ((v == 0 || v == 3) && t_acc < t_b && t_acc >= t_aw)
      fail($sformatf(
           "%0d: access to the victim %h retired at %0d, between its AW (%0d) and B (%0d)",
           k,
           victim,
           t_acc,
           t_aw,
           t_b
           ));
    note($sformatf(
         "%0d: victim %h, access retired at %0d, write-back AW %0d, B %0d",
         k,
         victim,
         t_acc,
         t_aw,
         t_b
         ));
  endfunction

  task body();
    int unsigned                  way_bytes = env.cfg.DcacheBytes / env.cfg.DcacheWays;
    int unsigned                  ways = env.cfg.DcacheWays;
    ib_axi_pkg::ib_axi_vif        bus = env.dc_chk.vif;
    bit                    [31:0] victims                                              [Iters];
    bit                           ok;
    reset_dut();
    void'(start_program("dc_wbb", 32'h1_0000));
    if (errors.size() != 0) return;
    fork
      watch_bus();
      watch_access();
    join_none
    for (int unsigned k = 0; k < Iters; k++) begin
      bit              [31:0] first = WbBase + 32 * k;
      longint unsigned        t_rel;
      int unsigned            n;
      wait_sync(10 + 2 * k, ok);
      if (!ok) return;
      write_channels(1'b0);
      ack(10 + 2 * k);
      wait_sync(11 + 2 * k, ok);
      if (!ok) return;
      // The victim's write-back waits on AW.
      n = 0;
      while (!(bus.awvalid === 1'b1 && is_wb_id(
          bus.awid
      )) && n < 1000) begin
        clks(1);
        n++;
      end
      if (bus.awvalid !== 1'b1 || !is_wb_id(bus.awid)) begin
        fail($sformatf("%0d: no write-back pending after the miss", k));
        return;
      end
      victims[k] = bus.awaddr & ~32'h1f;
      if (victims[k] < first || (victims[k] - first) % way_bytes != 0 ||
          (victims[k] - first) / way_bytes >= ways) begin
        fail($sformatf("%0d: write-back of %h, not a line of the set", k, victims[k]));
        return;
      end
      acc_line  = victims[k];
      acc_cycle = 0;
      acc_armed = 1'b1;
      t_rel     = cycle();
      ack_arg(11 + 2 * k, victims[k]);
      clks(300);
      // Still pending: the access was made while the buffer held the line.
      if (bus.awvalid === 1'b1 && is_wb_id(bus.awid) && (bus.awaddr & ~32'h1f) == victims[k])
        n_met++;
      write_channels(1'b1);
      n = 0;
      while (acc_armed && n < 5000) begin
        clks(1);
        n++;
      end
      acc_armed = 1'b0;
      clks(100);
      check_order(k, victims[k], t_rel, acc_cycle);
      if (errors.size() != 0) return;
    end
    finish_program();
    if (errors.size() != 0 || env.failure() != "") return;
    clks(200);
    check(env.axi_d.drv.outstanding() == 0, "data master not idle after the program");
    compare_area("after the final flush", 32'h1_0000);
    for (int unsigned k = 0; k < Iters; k++) begin
      for (int unsigned j = 0; j <= ways; j++) begin
        bit                    [31:0] line = WbBase + 32 * k + j * way_bytes;
        ib_axi_pkg::ib_axi_txn        q                                               [$];
        // Iterations 8..15: only X0 dirty.
        int unsigned                  exp = (j == ways || (k >= 8 && j != 0)) ? 0 : 1;
        if (line == victims[k]) exp = (k % 4 == 0) ? 1 : 2;
        writes_to(line, q);
        check(q.size() == exp, $sformatf(
              "%0d: line %h written %0d times, expected %0d", k, line, q.size(), exp));
        if (q.size() == 2 && exp == 2)
          check(q[0].data != q[1].data, $sformatf(
                "%0d: victim %h written twice with the same data", k, line));
      end
    end
    check(n_met == Iters, $sformatf(
          "%0d of %0d accesses met their line in the write-back buffer", n_met, Iters));
    note($sformatf(
         "%0d accesses met their line in the write-back buffer; %s", n_met, env.dc_chk.summary()));
  endtask

endclass : ib_test_dc_wbb
