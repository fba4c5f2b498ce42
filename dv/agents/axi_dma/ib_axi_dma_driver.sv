// ib_axi_dma_driver: AXI4 master on the slave port of ib_top. Bursts queued with
// queue_write/queue_read are presented in order on AW and AR (up to cfg.max_writes / max_reads
// outstanding); W beats of a burst follow from the cycle its AW is presented, bursts back to back;
// B and R are accepted with random backpressure and matched per ID in order. AWLOCK / ARLOCK
// come from an ib_axi_dma_txn's lock (exclusive access), else they are low. Completed bursts
// (with responses and read data) are appended to done_q. All outputs change right after a
// rising edge; a valid stays up until its handshake.
class ib_axi_dma_driver;

  ib_axi_vif vif;
  ib_axi_dma_cfg cfg;
  string name;
  ib_axi_txn done_q[$];
  int unsigned n_done;

  local ib_axi_txn wr_q[$];  // queued, AW not yet presented
  local ib_axi_txn rd_q[$];
  local ib_axi_txn w_q[$];  // AW presented, data not complete
  local ib_axi_txn b_q[16][$];  // waiting for B, per ID
  local ib_axi_txn r_q[16][$];  // waiting for R, per ID
  local ib_axi_txn aw_cur;
  local ib_axi_txn ar_cur;
  local bit awvalid_q;
  local bit arvalid_q;
  local bit wvalid_q;
  local int unsigned w_beat;
  local int unsigned wr_out;
  local int unsigned rd_out;
  local longint unsigned cycle;
  local event kick;  // a burst was queued

  function new(string name, ib_axi_vif vif, ib_axi_dma_cfg cfg);
    this.name = name;
    this.vif  = vif;
    this.cfg  = cfg;
  endfunction

  // AxLOCK of a burst.
  local function bit lock_of(ib_axi_txn t);
    ib_axi_dma_txn x;
    if ($cast(x, t)) return x.lock;
    return 1'b0;
  endfunction

  local function bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function void queue_write(ib_axi_txn t);
    t.is_write = 1'b1;
    wr_q.push_back(t);
    ->kick;
  endfunction

  function void queue_read(ib_axi_txn t);
    t.is_write = 1'b0;
    t.data.delete();
    t.resp.delete();
    rd_q.push_back(t);
    ->kick;
  endfunction

  function bit idle();
    return wr_q.size() == 0 && rd_q.size() == 0 && wr_out == 0 && rd_out == 0 && !awvalid_q
           && !arvalid_q;
  endfunction

  // Waits until every queued burst has completed, at most max_cycles; returns 0 on time-out.
  task wait_idle(longint unsigned max_cycles, output bit ok);
    longint unsigned n = 0;
    ok = 1'b1;
    while (!idle()) begin
      @(posedge vif.clk);
      n++;
      if (n > max_cycles) begin
        ok = 1'b0;
        return;
      end
    end
  endtask

  // Waits until burst t (queued here) has completed, at most max_cycles; returns 0 on time-out.
  task wait_done(ib_axi_txn t, longint unsigned max_cycles, output bit ok);
    longint unsigned n = 0;
    ok = 1'b1;
    while (t.t_done == 0) begin
      @(posedge vif.clk);
      n++;
      if (n > max_cycles) begin
        ok = 1'b0;
        return;
      end
    end
  endtask

  function void reset_state();
    // Bursts in flight are lost with a reset; queued ones are kept.
    w_q.delete();
    for (int i = 0; i < 16; i++) begin
      b_q[i].delete();
      r_q[i].delete();
    end
    awvalid_q = 1'b0;
    arvalid_q = 1'b0;
    wvalid_q  = 1'b0;
    w_beat    = 0;
    wr_out    = 0;
    rd_out    = 0;
  endfunction

  task drive_idle();
    vif.awvalid <= 1'b0;
    vif.awid    <= '0;
    vif.awaddr  <= '0;
    vif.awlen   <= '0;
    vif.awsize  <= '0;
    vif.awburst <= '0;
    vif.awlock  <= 1'b0;
    vif.awcache <= '0;
    vif.awprot  <= '0;
    vif.awqos   <= '0;
    vif.wvalid  <= 1'b0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.wlast   <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.arid    <= '0;
    vif.araddr  <= '0;
    vif.arlen   <= '0;
    vif.arsize  <= '0;
    vif.arburst <= '0;
    vif.arlock  <= 1'b0;
    vif.arcache <= '0;
    vif.arprot  <= '0;
    vif.arqos   <= '0;
    vif.rready  <= 1'b0;
  endtask

  local function void complete(ib_axi_txn t);
    t.t_done = cycle;
    n_done++;
    done_q.push_back(t);
  endfunction

  local task step_write();
    // Handshakes of the last cycle
    if (awvalid_q && vif.awready === 1'b1) begin
      awvalid_q     = 1'b0;
      aw_cur.t_addr = cycle;
    end
    if (wvalid_q && vif.wready === 1'b1) begin
      wvalid_q = 1'b0;
      w_beat++;
      if (w_beat == w_q[0].beats()) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      if (b_q[vif.bid].size() == 0) begin
        $error("%s: B for ID %0d without an outstanding write", name, vif.bid);
      end else begin
        ib_axi_txn t = b_q[vif.bid].pop_front();
        t.resp.push_back(vif.bresp);
        wr_out--;
        complete(t);
      end
    end
    // Next address
    if (!awvalid_q && wr_q.size() != 0 && wr_out < cfg.max_writes && !chance(
            cfg.valid_gap_pct
        )) begin
      aw_cur    = wr_q.pop_front();
      awvalid_q = 1'b1;
      wr_out++;
      w_q.push_back(aw_cur);
      b_q[aw_cur.id].push_back(aw_cur);
      vif.awid    <= aw_cur.id;
      vif.awaddr  <= aw_cur.addr;
      vif.awlen   <= aw_cur.len;
      vif.awsize  <= aw_cur.size;
      vif.awburst <= aw_cur.burst;
      vif.awlock  <= lock_of(aw_cur);
    end
    vif.awvalid <= awvalid_q;
    // Next data beat
    if (!wvalid_q && w_q.size() != 0 && !chance(cfg.valid_gap_pct)) begin
      wvalid_q = 1'b1;
      vif.wdata <= w_q[0].data[w_beat];
      vif.wstrb <= w_q[0].strb[w_beat];
      vif.wlast <= (w_beat + 1 == w_q[0].beats());
    end
    vif.wvalid <= wvalid_q;
    vif.bready <= cfg.zero_wait || chance(cfg.bready_pct);
  endtask

  local task step_read();
    if (arvalid_q && vif.arready === 1'b1) begin
      arvalid_q     = 1'b0;
      ar_cur.t_addr = cycle;
    end
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
      if (r_q[vif.rid].size() == 0) begin
        $error("%s: R beat for ID %0d without an outstanding read", name, vif.rid);
      end else begin
        ib_axi_txn t = r_q[vif.rid][0];
        t.data.push_back(vif.rdata);
        t.resp.push_back(vif.rresp);
        if (t.data.size() == t.beats()) begin
          void'(r_q[vif.rid].pop_front());
          rd_out--;
          complete(t);
        end
      end
    end
    if (!arvalid_q && rd_q.size() != 0 && rd_out < cfg.max_reads && !chance(
            cfg.valid_gap_pct
        )) begin
      ar_cur    = rd_q.pop_front();
      arvalid_q = 1'b1;
      rd_out++;
      r_q[ar_cur.id].push_back(ar_cur);
      vif.arid    <= ar_cur.id;
      vif.araddr  <= ar_cur.addr;
      vif.arlen   <= ar_cur.len;
      vif.arsize  <= ar_cur.size;
      vif.arburst <= ar_cur.burst;
      vif.arlock  <= lock_of(ar_cur);
    end
    vif.arvalid <= arvalid_q;
    vif.rready  <= cfg.zero_wait || chance(cfg.rready_pct);
  endtask

  task run();
    drive_idle();
    forever begin
      // Nothing queued or outstanding: sleep until a burst is queued or the reset changes.
      if (idle() && !wvalid_q && vif.rst_n === 1'b1) begin
        @(kick or vif.rst_n);
      end
      @(posedge vif.clk);
      cycle = vif.cycle;
      if (vif.rst_n !== 1'b1) begin
        reset_state();
        drive_idle();
        continue;
      end
      step_write();
      step_read();
    end
  endtask

endclass : ib_axi_dma_driver
