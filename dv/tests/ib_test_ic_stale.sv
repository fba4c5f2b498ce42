// ib_test_ic_stale: program ic_stale (code in AXI memory): FENCE.I and a line invalidate while a
// fill of the rewritten line is outstanding. The memory model takes read data at the address
// handshake and gives the first reads of the lines of st_b and st_d (the prefetches after the
// misses of st_a and st_c) a latency of StaleLat cycles. On the program's request 2 (4) the test
// rewrites the first instruction of st_b (st_d) to "addi a0, zero, 2" (4) in the memory model
// and the reference model. The specification makes every fill buffer stale at invalidate-all,
// and the buffer of the line at a line invalidate: it answers no request and is not allocated,
// so every later call runs the new code (checked by the program and the scoreboard). The test
// checks that the scenario was reached: a read of each line outstanding across its rewrite.
class ib_test_ic_stale extends ib_test_ic_base;

  localparam int unsigned StaleLat = 600;

  longint unsigned t_req[bit [31:0]];  // cycle of each rewrite, by function address

  function new(ib_tb_vifs vifs);
    super.new("ic_stale", "ic_stale", vifs);
  endfunction

  function void on_request(bit [31:0] r);
    bit [31:0] a = sym((r == 2) ? "st_b" : "st_d");
    // addi a0, zero, r
    bit [31:0] insn = {r[11:0], 5'd0, 3'b000, 5'd10, 7'b0010011};
    for (int i = 0; i < 4; i++) begin
      env.ext_mem.write8(a + i, insn[8*i+:8]);
      ib_ref_dpi_pkg::ib_ref_mem_write8(a + i, insn[8*i+:8]);
    end
    t_req[a] = cycle();
    note($sformatf("%h rewritten to return %0d", a, r));
  endfunction

  local function void check_in_flight(string fn);
    bit [31:0] a = sym(fn);
    bit        seen = 1'b0;
    if (!t_req.exists(a)) begin
      fail($sformatf("%s was not rewritten", fn));
      return;
    end
    foreach (env.ifetch_mon.done_q[i]) begin
      if ((env.ifetch_mon.done_q[i].addr & ~32'h1f) == a && env.ifetch_mon.done_q[i].t_ar < t_req[a]
          && env.ifetch_mon.done_q[i].t_progress > t_req[a])
        seen = 1'b1;
    end
    check(seen, $sformatf("no read of the line of %s outstanding across its rewrite", fn));
  endfunction

  function void final_checks();
    check_in_flight("st_b");
    check_in_flight("st_d");
  endfunction

  task body();
    reset_dut();
    if (!load()) return;
    env.ifetch_mon.keep      = 1'b1;
    env.axi_i.cfg.data_at_ar = 1'b1;
    env.axi_i.cfg.add_addr_latency(sym("st_b"), StaleLat);
    env.axi_i.cfg.add_addr_latency(sym("st_d"), StaleLat);
    run_ic();
  endtask

endclass : ib_test_ic_stale
