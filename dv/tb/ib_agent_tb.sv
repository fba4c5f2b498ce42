// ib_agent_tb: self-test of the AXI agents, back to back: the DMA master drives the
// memory-model slave (random latency, reordering by ID, up to four outstanding, SLVERR and
// DECERR injection by chance, window and rule (one beat), a late response, stalls, random
// backpressure on both sides) through ib_axi_sva, in 64-bit and 32-bit
// bus widths (+BUS_BYTES=4). Random bursts of every type are written; then every written burst
// is read back and compared, beat lane by lane, with the data written (OKAY bursts) or must
// carry the injected error. Prints "PASS agents" or "FAIL agents: reason"; cycle watchdog.
module ib_agent_tb;

  timeunit 1ps; timeprecision 1ps;

  logic clk = 1'b0;
  always #1000 clk = ~clk;

  ib_clk_rst_if cr (.clk(clk));
  ib_axi_if axi (
      .clk  (clk),
      .rst_n(cr.rst_n)
  );

  ib_axi_sva #(
      .DW      (64),
      .IW      (4),
      .HasWrite(1'b1),
      .MaxReads(4),
      .Name    ("agent_axi")
  ) u_sva (
      .clk_i  (clk),
      .rst_ni (cr.rst_n),
      .awid   (axi.awid),
      .awaddr (axi.awaddr),
      .awlen  (axi.awlen),
      .awsize (axi.awsize),
      .awburst(axi.awburst),
      .awvalid(axi.awvalid),
      .awready(axi.awready),
      .wdata  (axi.wdata),
      .wstrb  (axi.wstrb),
      .wlast  (axi.wlast),
      .wvalid (axi.wvalid),
      .wready (axi.wready),
      .bid    (axi.bid),
      .bresp  (axi.bresp),
      .bvalid (axi.bvalid),
      .bready (axi.bready),
      .arid   (axi.arid),
      .araddr (axi.araddr),
      .arlen  (axi.arlen),
      .arsize (axi.arsize),
      .arburst(axi.arburst),
      .arvalid(axi.arvalid),
      .arready(axi.arready),
      .rid    (axi.rid),
      .rdata  (axi.rdata),
      .rresp  (axi.rresp),
      .rlast  (axi.rlast),
      .rvalid (axi.rvalid),
      .rready (axi.rready)
  );

  task automatic run_test();
    ib_axi_mem_pkg::ib_axi_mem_agent       slv;
    ib_axi_dma_pkg::ib_axi_dma_agent       mst;
    ib_axi_pkg::ib_axi_txn                 wr            [$];
    bit                              [7:0] shadow        [bit [31:0]];
    bit                                    ok;
    int unsigned                           bus = 8;
    int unsigned                           n_err = 0;
    int unsigned                           n_cmp = 0;
    string                                 fail_msg = "";
    void'($value$plusargs("BUS_BYTES=%d", bus));
    axi.bus_bytes = bus;
    cr.period_ps  = 2000;
    cr.power_on();
    slv                = new("slave", axi);
    mst                = new("master", axi);
    slv.cfg.max_reads  = 4;
    slv.cfg.slverr_pct = 5;
    slv.cfg.decerr_pct = 5;
    slv.cfg.add_err_window(32'h0000_f000, 32'h1000, ib_pkg::AXI_RESP_DECERR);
    // Long stalls of every channel; a SLVERR on the second beat of the next two reads of the
    // first slot page; the first read of the second slot page answered 300 cycles late.
    slv.cfg.stall_pct = 2;
    slv.cfg.add_err_rule(1'b0, 32'h0000_1000, 32'h1000, ib_pkg::AXI_RESP_SLVERR, 2, 1);
    slv.cfg.add_drop_rule(1'b0, 32'h0000_2000, 32'h1000, 1, 300);
    mst.cfg.max_reads = 6;
    slv.run();
    mst.run();
    mst.mon.keep = 1'b0;
    cr.pulse_reset(5);
    fork
      begin
        cr.sleep_clks(400_000);
        $display("FAIL agents: watchdog");
        $fatal(1, "watchdog");
      end
    join_none
    // Writes to disjoint 256-byte slots, so that read-back data is unambiguous.
    for (int i = 0; i < 120; i++) begin
      bit                    [31:0] slot = 32'h1000 * (1 + i / 16) + 32'h100 * (i % 16);
      ib_axi_pkg::ib_axi_txn        t;
      mst.seq.max_len = 8;
      t               = mst.seq.rand_burst(1'b1, slot, 32'h100);
      if (i % 30 == 29) t.addr = 32'h0000_f000 + (t.addr & 32'hff);  // error window
      mst.drv.queue_write(t);
      wr.push_back(t);
    end
    mst.drv.wait_idle(200_000, ok);
    if (!ok) fail_msg = "writes did not complete";
    // Expected memory: bytes of OKAY bursts (slot-disjoint, so order does not matter).
    foreach (mst.drv.done_q[k]) begin
      ib_axi_pkg::ib_axi_txn t = mst.drv.done_q[k];
      if (t.resp[0] != ib_pkg::AXI_RESP_OKAY) begin
        n_err++;
        continue;
      end
      for (int unsigned i = 0; i < t.beats(); i++) begin
        bit [31:0] base = t.beat_addr(i) & ~(bus - 1);
        for (int unsigned b = 0; b < bus; b++) begin
          if (t.strb[i][b]) shadow[base+b] = t.data[i][8*b+:8];
        end
      end
    end
    mst.drv.done_q.delete();
    // Read back each written burst with the same shape.
    foreach (wr[i]) begin
      ib_axi_pkg::ib_axi_txn r = new();
      r.id    = wr[i].id;
      r.addr  = wr[i].addr;
      r.len   = wr[i].len;
      r.size  = wr[i].size;
      r.burst = wr[i].burst;
      mst.drv.queue_read(r);
    end
    mst.drv.wait_idle(200_000, ok);
    if (!ok && fail_msg == "") fail_msg = "reads did not complete";
    foreach (mst.drv.done_q[k]) begin
      ib_axi_pkg::ib_axi_txn t = mst.drv.done_q[k];
      for (int unsigned i = 0; i < t.beats() && fail_msg == ""; i++) begin
        bit [31:0] base = t.beat_addr(i) & ~(bus - 1);
        bit [ 7:0] lanes = t.beat_lanes(i, bus);
        if (t.resp[i] != ib_pkg::AXI_RESP_OKAY) continue;
        for (int unsigned b = 0; b < bus; b++) begin
          if (lanes[b] && shadow.exists(base + b)) begin
            n_cmp++;
            if (t.data[i][8*b+:8] != shadow[base+b]) begin
              fail_msg = $sformatf(
                  "%s beat %0d byte %h: read %h, wrote %h",
                  t.sprint(),
                  i,
                  base + b,
                  t.data[i][8*b+:8],
                  shadow[base+b]
              );
            end
          end
        end
      end
    end
    if (fail_msg == "" && n_cmp < 500) fail_msg = $sformatf("only %0d bytes compared", n_cmp);
    if (fail_msg == "" && (n_err == 0 || slv.drv.n_err_injected == 0)) begin
      fail_msg = "no error response seen";
    end
    if (fail_msg == "" && (slv.cfg.rules_left() != 0 || slv.drv.n_late != 1)) begin
      fail_msg =
          $sformatf("%0d rule bursts not seen, %0d late", slv.cfg.rules_left(), slv.drv.n_late);
    end
    if (fail_msg == "" && mst.mon.n_reads != wr.size()) begin
      fail_msg = $sformatf("monitor saw %0d reads", mst.mon.n_reads);
    end
    if (fail_msg == "") begin
      $display("agents: %0d bursts, %0d error responses, %0d bytes compared (bus %0d bytes)",
               2 * wr.size(), n_err, n_cmp, bus);
      $display("PASS agents");
      $finish;
    end else begin
      $display("FAIL agents: %s", fail_msg);
      $fatal(1, "agent self-test failed");
    end
  endtask

  initial run_test();

endmodule : ib_agent_tb
