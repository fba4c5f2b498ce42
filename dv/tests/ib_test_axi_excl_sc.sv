// ib_test_axi_excl_sc: exclusive writes of the AXI slave port racing the core's SC.W in one DTCM
// granule (corner case of the exclusive-access feature). Program excl_sc increments word 0 of
// the granule cnt by LR.W/SC.W (retried until the SC succeeds) under the reference-model
// scoreboard; the DMA write monitor gives the model every slave write in the cycle it reaches the
// TCM, so the model predicts each SC from the reservation rules (a slave write into the granule
// clears the reservation). Meanwhile three slave lanes increment by exclusive read/write pairs,
// retried until EXOKAY: ID 1 word 0 (the core's word), ID 2 the 32-bit word at byte 8, ID 3 the
// bus-wide word at byte 16; 0 to 10 cycles between read and write. Every answer is judged by the
// reference exclusive monitor (a core SC that succeeds is a core write that clears the slave's
// monitor). At the end, read through the slave port: word 0 = the program's increments plus ID
// 1's EXOKAY writes, the others = their lanes' EXOKAY writes (no increment lost or doubled).
class ib_test_axi_excl_sc extends ib_test_base;

  localparam int unsigned Iters = 200;  // increments of the program (excl_sc.S)

  bit [31:0] cnt;
  bit stop;
  int unsigned n_lanes_done;
  int unsigned bus;
  int unsigned n_ok[3];
  int unsigned n_retry[3];

  function new(ib_tb_vifs vifs);
    super.new("axi_excl_sc", vifs);
    max_cycles = 1_000_000;
  endfunction

  function void configure();
    env.dma_sb.enable      = 1'b0;
    env.dma.cfg.bready_pct = 90;
    env.dma.cfg.rready_pct = 90;
  endfunction

  task issue(ib_axi_pkg::ib_axi_txn t, output bit ok);
    if (t.is_write) env.dma.drv.queue_write(t);
    else env.dma.drv.queue_read(t);
    env.dma.drv.wait_done(t, 20_000, ok);
    if (!ok) fail($sformatf("%s did not complete", t.sprint()));
  endtask

  // The value of the 2**size bytes at addr in a bus-aligned beat, and the beat holding v there.
  function bit [63:0] get(bit [63:0] beat, bit [31:0] addr, bit [2:0] size);
    bit [63:0] v = beat >> (8 * (addr % bus));
    return (size == 3) ? v : v & ((64'(1) << (8 << size)) - 1);
  endfunction

  function bit [63:0] put(bit [63:0] v, bit [31:0] addr);
    return v << (8 * (addr % bus));
  endfunction

  task inc_lane(int unsigned k, bit [3:0] id, bit [31:0] addr, bit [2:0] size);
    bit ok = 1'b1;
    while (!stop && ok && errors.size() == 0 && env.failure() == "") begin
      ib_axi_dma_pkg::ib_axi_dma_txn        r = env.dma.seq.excl_burst(1'b0, id, addr, size, 8'd0);
      ib_axi_dma_pkg::ib_axi_dma_txn        w;
      bit                            [63:0] v;
      issue(r, ok);
      if (!ok) break;
      v = get(r.data[0], addr, size) + 1;
      clks($urandom % 11);
      w         = env.dma.seq.excl_burst(1'b1, id, addr, size, 8'd0);
      w.data[0] = put(v, addr);
      issue(w, ok);
      if (!ok) break;
      if (w.resp[0] == ib_pkg::AXI_RESP_EXOKAY) n_ok[k]++;
      else n_retry[k]++;
      clks($urandom % 6);
    end
    n_lanes_done++;
  endtask

  task body();
    ib_mem_image                          img;
    int                                   code;
    bit                                   ok;
    bit                            [31:0] addr [3];
    bit                            [ 2:0] size [3];
    bit                            [63:0] exp  [3];
    ib_axi_dma_pkg::ib_axi_dma_txn        t;
    bus = vifs.axi_s.bus_bytes;
    reset_dut();
    img = load_program("excl_sc");
    if (errors.size() != 0) return;
    cnt     = img.sym("cnt");
    addr[0] = cnt;
    size[0] = 3'd2;
    addr[1] = cnt + 8;
    size[1] = 3'd2;
    addr[2] = cnt + 16;
    size[2] = 3'($clog2(bus));
    fork
      env.excl_ref.run();
    join_none
    for (int unsigned k = 0; k < 3; k++) begin
      automatic int unsigned kk = k;
      fork
        inc_lane(kk, 4'(kk + 1), addr[kk], size[kk]);
      join_none
    end
    start_fetch();
    run_program(800_000, code);
    stop = 1'b1;
    while (n_lanes_done < 3 && cycle() < max_cycles) clks(16);
    env.dma.drv.wait_idle(20_000, ok);
    check(ok, "slave port not idle at the end");
    if (code != 0) fail($sformatf("exit code %0d", code));
    exp[0] = 64'(Iters) + n_ok[0];
    exp[1] = 64'(n_ok[1]);
    exp[2] = 64'(n_ok[2]);
    for (int unsigned k = 0; k < 3 && errors.size() == 0; k++) begin
      t      = env.dma.seq.excl_burst(1'b0, 4'd8, addr[k], size[k], 8'd0);
      t.lock = 1'b0;
      issue(t, ok);
      if (!ok) break;
      check(get(t.data[0], addr[k], size[k]) == exp[k], $sformatf(
            "counter %0d at %h: %0d, expected %0d",
            k,
            addr[k],
            get(
                t.data[0], addr[k], size[k]
            ),
            exp[k]
            ));
    end
    note($sformatf(
         "program: %0d increments, %0d SC failures; slave EXOKAY %p, OKAY %p",
         Iters,
         env.sb.results.exists(
             0
         ) ? env.sb.results[0] : -1,
         n_ok,
         n_retry
         ));
    note(env.excl_ref.report());
    check(n_ok[0] > 10 && n_ok[1] > 10 && n_ok[2] > 10, "fewer than 10 increments in a lane");
    check(n_retry[0] > 2, "fewer than 3 failed exclusive writes on the core's word");
    check(env.sb.results.exists(0) && env.sb.results[0] > 2, "fewer than 3 SC failures");
    check(env.excl_ref.n_fail_core > 2, "fewer than 3 failures required by a core write");
  endtask

endclass : ib_test_axi_excl_sc
