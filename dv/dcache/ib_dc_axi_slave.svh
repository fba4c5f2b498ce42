// ib_dc_axi_slave: AXI4 memory slave of the D-cache bench. Random AR/AW/W readiness, a random
// latency per transaction, responses of different IDs in any order (read beats of different IDs
// interleaved), SLVERR/DECERR on read beats of read-only lines and device error offsets, late
// answers past the data master's timeout on those reads, SLVERR/DECERR on B (the data is written
// all the same; no late B, which would let a refetch read memory before the late write). Read
// data is taken at the AR handshake and writes land at the B handshake, the widest window AXI
// allows between transactions of different IDs. sample() runs at the falling edge, drive() 1 ps
// after the rising edge.
class ib_dc_axi_slave;
  virtual ib_axi_if vif;
  ib_dc_cfg cfg;
  byte unsigned mem[int unsigned];
  ib_dc_axi_txn rd_q[$];  // reads with beats to send
  ib_dc_axi_txn aw_q[$];  // writes waiting for W beats, in AW order
  ib_dc_axi_txn b_q[$];  // writes waiting for their B
  ib_dc_axi_txn failed_rd[$];  // reads that answered an error or late (for the checkers)
  ib_dc_axi_txn r_cur;
  ib_dc_axi_txn b_cur;
  logic [63:0] w_early_data[$];  // W beats before their AW
  logic [7:0] w_early_strb[$];
  mailbox #(ib_dc_axi_txn) done_mbx;  // every completed transaction, to the coverage
  int unsigned n_err;  // error responses and late transactions issued
  int unsigned n_rd;
  int unsigned n_wr;
  bit w_stall;  // hold WREADY low (write timeout with W beats owed)
  int unsigned force_rd_err;  // the next read answers SLVERR on every beat
  bit force_rd_late;  // the next read expires (forced timeout): log it failed
  bit force_b_err;  // the next B answers SLVERR
  // Sampled handshakes of the cycle
  bit ar_hs;
  bit aw_hs;
  bit w_hs;
  bit r_hs;
  bit b_hs;
  ib_dc_axi_txn ar_s;
  ib_dc_axi_txn aw_s;
  logic [63:0] w_data_s;
  logic [7:0] w_strb_s;

  function new(virtual ib_axi_if vif, ib_dc_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    done_mbx = new();
  endfunction

  function automatic byte unsigned rd_byte(logic [31:0] a);
    if (mem.exists(a)) return mem[a];
    return mem_init(a);
  endfunction

  function automatic logic [31:0] word(logic [31:0] a);
    logic [31:0] w;
    for (int i = 0; i < 4; i++) w[8*i+:8] = rd_byte({a[31:2], 2'b00} + i);
    return w;
  endfunction

  // A write of this ID is on the AW channel, waits for W beats or for its B.
  function automatic bit in_flight(logic [3:0] id);
    if (vif.awvalid && vif.awid == id) return 1;
    foreach (aw_q[k]) if (aw_q[k].id == id) return 1;
    foreach (b_q[k]) if (b_q[k].id == id) return 1;
    return 0;
  endfunction

  function automatic bit err_allowed(logic [31:0] a);
    return cfg.is_ro(a) || (a >= DevBase + DevErrOff && a < MemBase);
  endfunction

  function automatic ib_dc_axi_txn take_ax(bit w);
    ib_dc_axi_txn t;
    t          = new();
    t.is_write = w;
    t.id       = w ? vif.awid : vif.arid;
    t.addr     = w ? vif.awaddr : vif.araddr;
    t.len      = w ? vif.awlen : vif.arlen;
    t.size     = w ? vif.awsize : vif.arsize;
    t.burst    = w ? vif.awburst : vif.arburst;
    t.cache    = w ? vif.awcache : vif.arcache;
    return t;
  endfunction

  function automatic void sample ();
    ar_hs = vif.arvalid && vif.arready;
    aw_hs = vif.awvalid && vif.awready;
    w_hs  = vif.wvalid && vif.wready;
    r_hs  = vif.rvalid && vif.rready;
    b_hs  = vif.bvalid && vif.bready;
    if (ar_hs) ar_s = take_ax(1'b0);
    if (aw_hs) aw_s = take_ax(1'b1);
    w_data_s = vif.wdata;
    w_strb_s = vif.wstrb;
  endfunction

  function automatic void reset();
    rd_q.delete();
    aw_q.delete();
    b_q.delete();
    w_early_data.delete();
    w_early_strb.delete();
    r_cur       = null;
    b_cur       = null;
    w_stall     = 1'b0;
    vif.arready = 1'b0;
    vif.awready = 1'b0;
    vif.wready  = 1'b0;
    vif.rvalid  = 1'b0;
    vif.bvalid  = 1'b0;
  endfunction

  function automatic void accept_read(ib_dc_axi_txn t);
    logic [31:0] ba;
    logic [63:0] d;
    bit          err_ok;
    bit          err;
    t.start_cycle = vif.cycle;
    t.ready_cycle = vif.cycle + $urandom_range(cfg.lat_max);
    err_ok        = err_allowed(t.addr);
    err           = err_ok && $urandom_range(99) < cfg.rd_err_pct;
    if (force_rd_late) begin
      // The forced expiry fires in the first cycle without an R beat: answer some cycles later.
      force_rd_late = 0;
      t.late        = 1'b1;
      t.failed      = 1'b1;
      t.ready_cycle = vif.cycle + 8 + $urandom_range(cfg.lat_max);
    end
    if (err_ok && cfg.timeout_limit != 0 && $urandom_range(99) < cfg.rd_tmo_pct) begin
      t.late        = 1'b1;
      t.failed      = 1'b1;
      t.ready_cycle = vif.cycle + cfg.timeout_limit + 4 + $urandom_range(20);
    end
    for (int k = 0; k <= t.len; k++) begin
      ba = t.beat_addr(k) & ~(BusBytes - 1);
      for (int i = 0; i < BusBytes; i++) d[8*i+:8] = rd_byte(ba + i);
      t.data.push_back(d);
      if (force_rd_err != 0 || (err && ($urandom_range(
              t.len
          ) == k || $urandom_range(
              3
          ) == 0))) begin
        t.resp.push_back($urandom_range(1) ? 2'b10 : 2'b11);
        t.failed = 1'b1;
      end else begin
        t.resp.push_back(2'b00);
      end
    end
    if (force_rd_err != 0) force_rd_err--;
    if (t.failed) begin
      n_err++;
      failed_rd.push_back(t);
    end
    n_rd++;
    trace(t.addr, vif.cycle, $sformatf("AR id %0d failed %0d late %0d", t.id, t.failed, t.late));
    rd_q.push_back(t);
  endfunction

  function automatic void take_w(ib_dc_axi_txn t, logic [63:0] d, logic [7:0] s);
    t.data.push_back(d);
    t.strb.push_back(s);
    t.beat++;
    if (t.beat == t.len + 1) begin
      t.ready_cycle = vif.cycle + cfg.b_lat_min + $urandom_range(cfg.lat_max);
      if (force_b_err || (cfg.b_err_pct != 0 && $urandom_range(99) < cfg.b_err_pct)) begin
        force_b_err = 0;
        t.failed    = 1'b1;
        n_err++;
        t.resp.push_back($urandom_range(1) ? 2'b10 : 2'b11);
      end
      if (t.resp.size() == 0) t.resp.push_back(2'b00);
      b_q.push_back(t);
      void'(aw_q.pop_front());
    end
  endfunction

  function automatic void write_mem(ib_dc_axi_txn t);
    logic [31:0] ba;
    for (int k = 0; k < t.data.size(); k++) begin
      ba = t.beat_addr(k) & ~(BusBytes - 1);
      for (int i = 0; i < BusBytes; i++) if (t.strb[k][i]) mem[ba+i] = t.data[k][8*i+:8];
    end
  endfunction

  function automatic void drive();
    int unsigned cand[$];
    // Handshakes of the cycle that ended
    if (ar_hs) accept_read(ar_s);
    if (aw_hs) begin
      aw_s.start_cycle = vif.cycle;
      trace(aw_s.addr, vif.cycle, $sformatf("AW id %0d", aw_s.id));
      n_wr++;
      aw_q.push_back(aw_s);
      while (w_early_data.size() != 0 && aw_q.size() != 0) begin
        take_w(aw_q[0], w_early_data.pop_front(), w_early_strb.pop_front());
      end
    end
    if (w_hs) begin
      if (aw_q.size() != 0) take_w(aw_q[0], w_data_s, w_strb_s);
      else begin
        w_early_data.push_back(w_data_s);
        w_early_strb.push_back(w_strb_s);
      end
    end
    if (r_hs && r_cur != null) begin
      r_cur.beat++;
      if (r_cur.beat == r_cur.len + 1) begin
        r_cur.end_cycle = vif.cycle;
        foreach (rd_q[k])
        if (rd_q[k] == r_cur) begin
          rd_q.delete(k);
          break;
        end
        void'(done_mbx.try_put(r_cur));
      end
      r_cur = null;
    end
    if (b_hs && b_cur != null) begin
      b_cur.end_cycle = vif.cycle;
      trace(b_cur.addr, vif.cycle, $sformatf("B id %0d, write lands", b_cur.id));
      write_mem(b_cur);
      foreach (b_q[k])
      if (b_q[k] == b_cur) begin
        b_q.delete(k);
        break;
      end
      void'(done_mbx.try_put(b_cur));
      b_cur = null;
    end
    // Next outputs
    vif.arready = $urandom_range(99) < cfg.ready_pct;
    vif.awready = $urandom_range(99) < cfg.ready_pct;
    vif.wready  = !w_stall && $urandom_range(99) < cfg.ready_pct;
    if (r_cur == null) begin
      cand.delete();
      foreach (rd_q[k]) if (rd_q[k].ready_cycle <= vif.cycle) cand.push_back(k);
      if (cand.size() != 0 && $urandom_range(99) < 80) begin
        r_cur = rd_q[cand[$urandom_range(cand.size()-1)]];
      end
    end
    if (r_cur != null) begin
      trace(r_cur.addr, vif.cycle, $sformatf(
            "R id %0d beat %0d resp %0d", r_cur.id, r_cur.beat, r_cur.resp[r_cur.beat]));
      vif.rvalid = 1'b1;
      vif.rid    = r_cur.id;
      vif.rdata  = r_cur.data[r_cur.beat];
      vif.rresp  = r_cur.resp[r_cur.beat];
      vif.rlast  = r_cur.beat == r_cur.len;
    end else begin
      vif.rvalid = 1'b0;
      vif.rdata  = 'x;
    end
    if (b_cur == null) begin
      cand.delete();
      foreach (b_q[k]) if (b_q[k].ready_cycle <= vif.cycle) cand.push_back(k);
      if (cand.size() != 0 && $urandom_range(99) < 80) begin
        b_cur = b_q[cand[$urandom_range(cand.size()-1)]];
      end
    end
    if (b_cur != null) begin
      vif.bvalid = 1'b1;
      vif.bid    = b_cur.id;
      vif.bresp  = b_cur.resp[0];
    end else begin
      vif.bvalid = 1'b0;
    end
  endfunction

  // A read of the word at a may answer err: a failed read transaction covering it was
  // outstanding between (gnt - slack) and ans.
  function automatic bit rd_err_ok(logic [31:0] a, longint unsigned gnt, longint unsigned ans);
    foreach (failed_rd[k]) begin
      ib_dc_axi_txn t;
      t = failed_rd[k];
      if (t.start_cycle > ans) continue;
      if (t.end_cycle != 0 && t.end_cycle + 16 < gnt) continue;
      if (t.late && line_of(t.addr) == line_of(a)) return 1'b1;
      for (int b = 0; b <= t.len; b++) if (t.resp[b] != 2'b00 && t.covers(b, a)) return 1'b1;
    end
    return 1'b0;
  endfunction
endclass : ib_dc_axi_slave
