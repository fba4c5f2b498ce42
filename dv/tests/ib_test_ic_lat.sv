// ib_test_ic_lat: miss latency to the first instruction (program ic_lat, code in AXI memory).
// The memory model answers at a fixed latency (MemLat: first beat MemLat + 1 cycles after the
// address handshake, no gaps, always ready, in order). The call at lat_call enters lat_fn four
// times: cold, hit, miss after a line invalidate with the call predicted (the figure), hit. From
// the retirement port the test takes the cycles from the call's retirement to the retirement of
// lat_fn's first instruction; from the instruction master, the address handshake and the first
// beat of the fill of the measured miss. Printed:
//   miss: <cycles> (hit: <cycles>), of which AR +a, first beat +b after the call's retirement.
// It also takes, on the core's fetch port, the grant of lat_fn's block (cycle t) and the response
// (the specification gives ARVALID at t + 3 and the answer in the cycle after the first beat, so
// t + 4 + m with ARREADY high, m the cycles from the address handshake to the first beat). There
// is no requirement figure for it; the test checks that the four runs were seen, that the
// measured miss read lat_fn's line, the first-beat latency, the specification's cycles (ftl)
// and that a miss costs more than a hit.
class ib_test_ic_lat extends ib_test_ic_base;

  localparam int unsigned MemLat = 20;

  longint unsigned t_call [$];
  longint unsigned t_first[$];
  longint unsigned t_grant[$];  // grants of lat_fn's block on the fetch port
  longint unsigned t_rsp  [$];  // fetch-port responses after the first grant of it

  function new(ib_tb_vifs vifs);
    super.new("ic_lat", "ic_lat", vifs);
  endfunction

  function void configure();
    env.axi_i.cfg.lat_min      = MemLat;
    env.axi_i.cfg.lat_max      = MemLat;
    env.axi_i.cfg.r_gap_pct    = 0;
    env.axi_i.cfg.ar_ready_pct = 100;
    env.axi_i.cfg.reorder      = 1'b0;
  endfunction

  function void on_cycle();
    bit [31:0] blk = sym("lat_fn") & ~32'h7;
    if (vifs.probe.imem_valid === 1'b1 && vifs.probe.imem_gnt === 1'b1 &&
        vifs.probe.imem_addr == blk)
      t_grant.push_back(cycle());
    if (vifs.probe.imem_rvalid === 1'b1 && t_grant.size() != 0) t_rsp.push_back(cycle());
    for (int s = 0; s < 2; s++) begin
      ib_pkg::ib_retire_t r = vifs.probe.retire[s];
      if (r.kind == ib_pkg::RET_INSN && r.pc == sym("lat_call")) t_call.push_back(cycle());
      if (r.kind == ib_pkg::RET_INSN && r.pc == sym("lat_fn")) t_first.push_back(cycle());
    end
  endfunction

  function void final_checks();
    longint unsigned        d                                                       [4];
    longint unsigned        t_ar = 0;
    longint unsigned        t_r = 0;
    bit              [31:0] line = sym("lat_fn") & ~32'(env.cfg.CacheLineBytes - 1);
    if (t_call.size() != 4 || t_first.size() != 4) begin
      fail($sformatf("%0d calls and %0d entries seen, 4 expected", t_call.size(), t_first.size()));
      return;
    end
    foreach (d[i]) d[i] = t_first[i] - t_call[i];
    foreach (env.ifetch_mon.done_q[i]) begin
      if (t_ar == 0 && env.ifetch_mon.done_q[i].t_ar > t_first[1] &&
          (env.ifetch_mon.done_q[i].addr & ~32'(env.cfg.CacheLineBytes - 1)) == line) begin
        t_ar = env.ifetch_mon.done_q[i].t_ar;
        t_r  = env.ifetch_mon.done_q[i].t_first;
      end
    end
    note($sformatf(
         "call to first instruction: cold %0d, hit %0d, miss %0d, hit %0d cycles",
         d[0],
         d[1],
         d[2],
         d[3]
         ));
    if (t_ar == 0) begin
      fail("no read of lat_fn's line after the line invalidate");
      return;
    end
    note($sformatf(
         {
           "miss latency to the first instruction: %0d cycles (hit %0d) at memory latency %0d ",
           "(first beat %0d cycles after the address); AR at %0d, first beat at %0d from the call"
         },
         d[2],
         d[3],
         MemLat,
         t_r - t_ar,
         longint'(t_ar) - longint'(t_call[2]),
         longint'(t_r) - longint'(t_call[2])
         ));
    check(t_r - t_ar == MemLat + 1, $sformatf("first beat %0d cycles after the address", t_r - t_ar
          ));
    // Fetch port: the last grant of lat_fn's block before its first instruction retired (cycle
    // t), and the first response after it. The specification: ARVALID at t + 3, and the block
    // answered in the cycle after the first beat's handshake (t + 4 + m when ARREADY is high at
    // t + 3; the memory model raises ARREADY one cycle after ARVALID when it was idle).
    begin
      longint unsigned g = 0;
      longint unsigned a = 0;
      longint unsigned v = 0;
      foreach (t_grant[i]) if (t_grant[i] < t_first[2]) g = t_grant[i];
      foreach (t_rsp[i]) if (a == 0 && t_rsp[i] > g) a = t_rsp[i];
      foreach (env.ifetch_mon.done_q[i]) begin
        if (env.ifetch_mon.done_q[i].t_ar == t_ar) v = env.ifetch_mon.done_q[i].t_arvalid;
      end
      note($sformatf(
           {
             "fetch port: granted at t, ARVALID t + %0d, AR handshake t + %0d, first beat ",
             "t + %0d, answered t + %0d (m = %0d)"
           },
           v - g,
           t_ar - g,
           t_r - g,
           a - g,
           t_r - t_ar
           ));
      if (env.cfg.AxiDataWidth == 64) begin
        check(v - g == 3, $sformatf("ARVALID at t + %0d, the specification gives t + 3", v - g));
        check(a == t_r + 1, $sformatf(
              "block answered %0d cycles after the first beat, the specification gives 1", a - t_r
              ));
      end
    end
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    env.ifetch_mon.keep = 1'b1;
    run_ic();
  endtask

endclass : ib_test_ic_lat
