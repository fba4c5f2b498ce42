// ib_test_axi_excl_race: exclusive read/write pairs of the AXI slave port into DTCM and ITCM
// racing core stores, normal slave writes and each other, every answer judged by the reference
// exclusive monitor (ib_excl_ref_monitor). Program excl_race stores into the 128-byte windows
// race_d (DTCM) and race_i (ITCM) under the reference-model scoreboard. Concurrently, until the
// program ends, these lanes of the slave port run, each with its own ID:
// - pair lanes (IDs 1, 5, 13: one monitor group in both configurations; 2, 6: another): a random
//   exclusive read into one window (one in ten breaking a rule), 0 to 15 cycles, then the
//   exclusive write with the same address, size and length (one in eight at the next granule
//   instead, one in sixteen followed by a second write of the same pair);
// - a lane (ID 11) of exclusive writes without an exclusive read;
// - a normal write lane (ID 7: INCR bursts of 1 to 4 beats into the windows, random gaps) and a
//   normal read lane (ID 9).
// The DMA scoreboard and the DMA write monitor are off: the windows' contents follow the race
// order, which the program does not read. Cover counts (reference monitor) are checked at the end.
class ib_test_axi_excl_race extends ib_test_base;

  bit [31:0] win[2];
  bit stop;
  int unsigned n_lanes_done;
  int unsigned bus;

  function new(ib_tb_vifs vifs);
    super.new("axi_excl_race", vifs);
    max_cycles = 1_500_000;
  endfunction

  function void configure();
    env.dma_sb.enable      = 1'b0;
    env.dma_wr.enable      = 1'b0;
    env.dma.cfg.bready_pct = 90;
    env.dma.cfg.rready_pct = 90;
    env.dma.cfg.max_writes = 8;
    env.dma.cfg.max_reads  = 8;
  endfunction

  task issue(ib_axi_pkg::ib_axi_txn t, output bit ok);
    if (t.is_write) env.dma.drv.queue_write(t);
    else env.dma.drv.queue_read(t);
    env.dma.drv.wait_done(t, 20_000, ok);
    if (!ok) fail($sformatf("%s did not complete", t.sprint()));
  endtask

  task pair_lane(bit [3:0] id);
    bit ok = 1'b1;
    while (!stop && ok && errors.size() == 0 && env.failure() == "") begin
      bit                            [31:0] base = win[$urandom%2];
      ib_axi_dma_pkg::ib_axi_dma_txn        r = env.dma.seq.rand_excl_read(id, base, 10);
      ib_axi_dma_pkg::ib_axi_dma_txn        w;
      bit                            [31:0] addr = r.addr;
      int unsigned                          total = r.beats() * r.bytes_per_beat();
      issue(r, ok);
      if (!ok) break;
      clks($urandom % 16);
      if ($urandom % 8 == 0 && total <= 32) addr = base + ((addr - base + 32) & 32'h7f);
      w = env.dma.seq.excl_burst(1'b1, id, addr, r.size, r.len);
      issue(w, ok);
      if (!ok) break;
      if ($urandom % 16 == 0) begin
        w = env.dma.seq.excl_burst(1'b1, id, addr, r.size, r.len);
        issue(w, ok);
      end
      clks($urandom % 8);
    end
    n_lanes_done++;
  endtask

  task lone_write_lane(bit [3:0] id);
    bit ok = 1'b1;
    while (!stop && ok && errors.size() == 0 && env.failure() == "") begin
      bit [31:0] base = win[$urandom%2];
      ib_axi_dma_pkg::ib_axi_dma_txn w = env.dma.seq.excl_burst(
          1'b1, id, base + ($urandom % 4) * 32, 3'($clog2(bus)), 8'(32 / bus - 1)
      );
      issue(w, ok);
      clks(40 + $urandom % 80);
    end
    n_lanes_done++;
  endtask

  task normal_lane(bit is_write, bit [3:0] id);
    bit ok = 1'b1;
    while (!stop && ok && errors.size() == 0 && env.failure() == "") begin
      bit                            [31:0] base = win[$urandom%2];
      ib_axi_dma_pkg::ib_axi_dma_txn        t = new();
      t.is_write = is_write;
      t.id       = id;
      t.burst    = ib_pkg::AXI_BURST_INCR;
      t.size     = 3'($clog2(bus));
      t.len      = 8'($urandom % 4);
      t.addr     = base + (($urandom % 128) & ~32'(bus - 1));
      if (t.addr + t.beats() * bus > base + 128) t.addr = base;
      if (is_write) begin
        for (int unsigned i = 0; i < t.beats(); i++) begin
          t.data.push_back({$urandom, $urandom});
          t.strb.push_back(8'($urandom) & t.beat_lanes(i, bus));
        end
      end
      issue(t, ok);
      clks(10 + $urandom % 60);
    end
    n_lanes_done++;
  endtask

  task body();
    ib_mem_image       img;
    int                code;
    bit                ok;
    bit          [3:0] pair_ids                      [5] = '{4'd1, 4'd5, 4'd13, 4'd2, 4'd6};
    int unsigned       n_lanes = $size(pair_ids) + 3;
    bus = vifs.axi_s.bus_bytes;
    reset_dut();
    img = load_program("excl_race");
    if (errors.size() != 0) return;
    win[0] = img.sym("race_d");
    win[1] = img.sym("race_i");
    fork
      env.excl_ref.run();
    join_none
    foreach (pair_ids[i]) begin
      automatic bit [3:0] id = pair_ids[i];
      fork
        pair_lane(id);
      join_none
    end
    fork
      lone_write_lane(4'd11);
      normal_lane(1'b1, 4'd7);
      normal_lane(1'b0, 4'd9);
    join_none
    start_fetch();
    run_program(1_200_000, code);
    stop = 1'b1;
    while (n_lanes_done < n_lanes && cycle() < max_cycles) clks(16);
    env.dma.drv.wait_idle(20_000, ok);
    check(ok, "slave port not idle at the end");
    clks(16);
    if (code != 0) fail($sformatf("exit code %0d", code));
    note(env.excl_ref.report());
    check(env.excl_ref.n_ex_ok > 50, "fewer than 50 EXOKAY exclusive writes");
    check(env.excl_ref.n_must_ok > 10, "fewer than 10 exclusive writes with EXOKAY required");
    check(env.excl_ref.n_fail_core > 3, "fewer than 4 failures required by a core write");
    check(env.excl_ref.n_fail_slave > 3, "fewer than 4 failures required by a slave write");
    check(env.excl_ref.n_fail_repl > 3, "fewer than 4 failures required by a monitor taken");
    check(env.excl_ref.n_fail_rule > 3, "fewer than 4 rule-breaking exclusive writes");
    check(env.excl_ref.n_fail_region > 3, "fewer than 4 exclusive writes without their read");
    check(env.excl_ref.n_viol_rd > 3, "fewer than 4 rule-breaking exclusive reads");
    check(env.excl_ref.n_either > 3, "fewer than 4 exclusive writes racing in their window");
  endtask

endclass : ib_test_axi_excl_race
